// ============================================================================
// csh_dma_ret_binds.sv
// Checker bind for the return and error arbiters
// ============================================================================

bind csh_dma_ret csh_dma_ret_chk u_csh_dma_ret_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .prp_chunk_valid   (prp_chunk_valid),
    .prp_chunk_ready   (prp_chunk_ready),
    .dma_rd_chunk_valid(dma_rd_chunk_valid),
    .dma_rd_chunk_ready(dma_rd_chunk_ready),
    .dma_wr_chunk_valid(dma_wr_chunk_valid),
    .dma_wr_chunk_ready(dma_wr_chunk_ready),
    .dma_rd_err_valid  (dma_rd_err_valid),
    .dma_rd_err_ready  (dma_rd_err_ready),
    .dma_rd_err_kind   (dma_rd_err_kind),
    .dma_rd_err_addr   (dma_rd_err_addr),
    .dma_rd_err_ctx    (dma_rd_err_ctx),
    .dma_rd_err_resp   (dma_rd_err_resp),
    .dma_wr_err_valid  (dma_wr_err_valid),
    .dma_wr_err_ready  (dma_wr_err_ready),
    .dma_wr_err_kind   (dma_wr_err_kind),
    .dma_wr_err_addr   (dma_wr_err_addr),
    .dma_wr_err_ctx    (dma_wr_err_ctx),
    .dma_wr_err_resp   (dma_wr_err_resp),
    .dma_err_valid     (dma_err_valid),
    .dma_err_kind      (dma_err_kind),
    .dma_err_addr      (dma_err_addr),
    .dma_err_ctx       (dma_err_ctx),
    .dma_err_resp      (dma_err_resp)
);
