// ============================================================================
// csh_fw_binds.sv
// Checker binds for csh_fw
// ============================================================================

bind csh_fw csh_fw_chk #(
    .SLOTS(CSH_ABORT_SLOTS),
    .QID_W(CSH_QID_W),
    .SEQ_W(CSH_SEQ_W),
    .CTX_W(CSH_CTX_W),
    .DEPTH(CSH_APB_MBOX_DEPTH),
    .CNT_W(CSH_FW_MBOX_CNT_W)
) u_csh_fw_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_pready(apb_pready),
    .apb_prdata(apb_prdata),
    .apb_pslverr(apb_pslverr),
    .fw_qctx_valid(fw_qctx_valid),
    .fw_qctx_ready(fw_qctx_ready),
    .fw_qctx_payload({
      fw_qctx_op,
      fw_qctx_qid,
      fw_qctx_base[63:12],
      fw_qctx_qsize,
      fw_qctx_cqid,
      fw_qctx_prio,
      fw_qctx_iv,
      fw_qctx_ien,
      fw_qctx_thr,
      fw_qctx_time,
      fw_qctx_cd
    }),
    .qctx_fw_done_valid(qctx_fw_done_valid),
    .prp_mbox_valid(prp_mbox_valid),
    .prp_mbox_ready(prp_mbox_ready),
    .prp_mbox_payload({prp_mbox_ctx, prp_mbox_sqid, prp_mbox_seq, prp_mbox_sqe}),
    .mbox_count(u_mbox.fw_mbox_count_q),
    .fw_cpl_valid(fw_cpl_valid),
    .fw_cpl_ready(fw_cpl_ready),
    .fw_cpl_payload({fw_cpl_ctx, fw_cpl_status, fw_cpl_dw0, fw_cpl_dw1, fw_cpl_nreq}),
    .fw_dma_valid(fw_dma_valid),
    .fw_dma_ready(fw_dma_ready),
    .fw_dma_payload({
      fw_dma_ctx, fw_dma_chunk, fw_dma_total_len, fw_dma_nbytes, fw_dma_buf_addr, fw_dma_dir
    }),
    .cmd_dmaret_valid(cmd_dmaret_valid),
    .cmd_dmaret_ready(cmd_dmaret_ready),
    .cmd_dmaret_payload({cmd_dmaret_ctx, cmd_dmaret_chunk, cmd_dmaret_status}),
    .dma_outstanding(u_xfer.fw_xfer_dma_out_q),
    .ret_count(u_xfer.fw_xfer_ret_count_q),
    .fw_abort_armed(fw_abort_armed),
    .fw_abort_sqid_flat(fw_abort_sqid_flat),
    .fw_abort_cid_flat(fw_abort_cid_flat),
    .fw_abort_seq_flat(fw_abort_seq_flat),
    .abort_state(u_abort.fw_abt_state_q),
    .fw_beabort_valid(fw_beabort_valid),
    .fw_beabort_ready(fw_beabort_ready),
    .fw_beabort_kind(fw_beabort_kind),
    .fw_beabort_sqid(fw_beabort_sqid),
    .fw_beabort_cid(fw_beabort_cid),
    .fw_beabort_seq(fw_beabort_seq),
    .fw_shutdown_ack(fw_shutdown_ack),
    .fw_msixrd_valid(fw_msixrd_valid),
    .fw_irq(fw_irq)
);
