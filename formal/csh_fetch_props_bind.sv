// ============================================================================
// csh_fetch_props_bind.sv
// Property bind for csh_fetch
// ============================================================================

bind csh_fetch csh_fetch_props #(
    .NUM_QUEUES(NUM_QUEUES),
    .QID_W     (CSH_QID_W),
    .QPTR_W    (CSH_QPTR_W),
    .CNT_W     (CSH_FETCH_CNT_W),
    .SLOTS     (CSH_SQE_SLOTS)
) u_csh_fetch_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .create        (fetch_create),
    .create_qid    (qctx_evt_qid),
    .row_pick      (fetch_row_pick),
    .row_qid       (fetch_row_qid),
    .row_size      (fetch_row_size),
    .tail_flat     (regs_sq_tail_flat),
    .ptr_flat      (fetch_ptr_q),
    .head_flat     (fetch_head_q),
    .sq_idle       (fetch_sq_idle),
    .ring_rsv      (u_ring.ring_rsv_q),
    .ring_sqid_flat(u_ring.ring_sqid_q),
    .cmd_valid     (fetch_cmd_valid),
    .cmd_sqid      (fetch_cmd_sqid)
);
