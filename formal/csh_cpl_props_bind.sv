// ============================================================================
// csh_cpl_props_bind.sv
// Property bind for csh_cpl
// ============================================================================

bind csh_cpl csh_cpl_props #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX),
    .QID_W     (CSH_QID_W),
    .CTX_W     (CSH_CTX_W),
    .QPTR_W    (CSH_QPTR_W)
) u_csh_cpl_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .cq_create    (qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_CQ)),
    .cq_create_qid(qctx_evt_qid),
    .attr_land    (u_attr.cpl_attr_land && !u_attr.cpl_attr_pend_q[u_attr.cpl_arq_qid_q]),
    .attr_qid     (u_attr.cpl_arq_qid_q),
    .attr_size    (qctx_rd_row[CSH_QROW_CQ_SIZE_LSB+:CSH_QPTR_W]),
    .head_flat    (regs_cq_head_flat),
    .cqe_valid    (cpl_cqe_valid),
    .cqe_ready    (cpl_cqe_ready),
    .cqe_addr     (cpl_cqe_addr),
    .cqe_data     (cpl_cqe_data),
    .cqe_cq       (cpl_cq_s3),
    .cqe_ctx      (cpl_ctx_s3),
    .rec_take     (cpl_ap_take),
    .rec_ctx      (cmd_cpl_ctx),
    .rec_sqid     (cmd_cpl_sqid),
    .rec_cid      (cmd_cpl_cid),
    .free_valid   (cpl_free_valid),
    .free_ctx     (cpl_free_ctx),
    .free_sqid    (cpl_free_sqid)
);
