// ============================================================================
// csh_qctx_binds.sv
// Checker bind for csh_qctx
// ============================================================================

bind csh_qctx csh_qctx_chk #(
    .NUM_QUEUES(NUM_QUEUES),
    .QID_W     (CSH_QID_W),
    .QOP_W     (CSH_QOP_W),
    .ST_W      (CSH_QCTX_ST_W)
) u_csh_qctx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .regs_qctx_valid(regs_qctx_valid),
    .regs_qctx_ready(regs_qctx_ready),
    .regs_qctx_op(regs_qctx_op),
    .regs_qctx_qid(regs_qctx_qid),
    .qctx_regs_done_valid(qctx_regs_done_valid),
    .fw_qctx_valid(fw_qctx_valid),
    .fw_qctx_ready(fw_qctx_ready),
    .fw_qctx_op(fw_qctx_op),
    .fw_qctx_qid(fw_qctx_qid),
    .qctx_fw_done_valid(qctx_fw_done_valid),
    .rd_req_valid({irq_qrd_valid, cpl_qrd_valid, fetch_qrd_valid, regs_qrd_valid}),
    .rd_req_ready({irq_qrd_ready, cpl_qrd_ready, fetch_qrd_ready, regs_qrd_ready}),
    .rd_req_qid({irq_qrd_qid, cpl_qrd_qid, fetch_qrd_qid, regs_qrd_qid}),
    .rd_rsp_valid({qctx_irq_rd_valid, qctx_cpl_rd_valid, qctx_fetch_rd_valid, qctx_regs_rd_valid}),
    .sq_valid(qctx_sq_valid),
    .cq_valid(qctx_cq_valid),
    .sq_deleting(qctx_sq_deleting),
    .sq_cqid(qctx_sq_cqid_q),
    .evt_valid(qctx_evt_valid),
    .evt_op(qctx_evt_op),
    .evt_qid(qctx_evt_qid),
    .state(qctx_state_q),
    .ram_ce(qctx_ram_ce),
    .ram_we(qctx_ram_we)
);
