// ============================================================================
// csh_fetch_binds.sv
// Checker bind for csh_fetch
// ============================================================================

bind csh_fetch csh_fetch_chk #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX),
    .IO_LIMIT  (CSH_FETCH_IO_LIMIT),
    .QID_W     (CSH_QID_W),
    .QPTR_W    (CSH_QPTR_W),
    .CNT_W     (CSH_FETCH_CNT_W),
    .N_W       (CSH_FETCH_N_W)
) u_csh_fetch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .fetch_hrd_valid (fetch_hrd_valid),
    .fetch_hrd_ready (fetch_hrd_ready),
    .fetch_hrd_addr  (fetch_hrd_addr),
    .fetch_hrd_beats (fetch_hrd_beats),
    .fetch_hrd_cookie(fetch_hrd_cookie),
    .fetch_cmd_valid (fetch_cmd_valid),
    .fetch_cmd_ready (fetch_cmd_ready),
    .fetch_cmd_sqid  (fetch_cmd_sqid),
    .fetch_cmd_seq   (fetch_cmd_seq),
    .fetch_qrd_valid (fetch_qrd_valid),
    .fetch_qrd_ready (fetch_qrd_ready),
    .fetch_qrd_qid   (fetch_qrd_qid),
    .c2_issue        (fetch_c2_issue),
    .c2_n            (fetch_c2_n),
    .hrdq_in_ready   (fetch_hrdq_in_ready),
    .credits         (fetch_credits_q),
    .io_count        (fetch_io_q),
    .busy            (fetch_busy_q),
    .pick            (fetch_pick),
    .pick_qid        (fetch_arb_qid),
    .inflight        (fetch_inflight_q)
);
