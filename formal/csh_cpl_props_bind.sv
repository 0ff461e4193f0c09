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
    .db_set       (cpl_db_set_s2),
    .db_qid       (cpl_cq_s2),
    .db_value     (cpl_value_s2),
    .post         (cpl_out_push && !cpl_impl_s2),
    .post_addr    (cpl_addr_s2),
    .post_data    (cpl_entry_s2),
    .post_cq      (cpl_cq_s2),
    .cqe_valid    (cpl_cqe_valid),
    .cqe_data     (cpl_cqe_data),
    .cqe_ctx      (cpl_out_ctx),
    .rec_take     (cpl_link_fire),
    .rec_ctx      (cmd_cpl_ctx),
    .rec_sqid     (cmd_cpl_sqid),
    .rec_cid      (cmd_cpl_cid),
    .free_valid   (cpl_free_valid),
    .free_ctx     (cpl_free_ctx),
    .free_sqid    (cpl_free_sqid)
);
