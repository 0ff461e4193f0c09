// ============================================================================
// csh_dma_rd_formal_binds.sv
// Proof properties bound into the read mover
// ============================================================================

bind csh_dma_rd_tag csh_dma_rd_props #(
    .NUM_TAGS (CSH_NUM_TAGS),
    .DATA_TAGS(CSH_DATA_TAGS),
    .TAG_W    (CSH_DMA_RD_TAG_W),
    .COUNT_W  (CSH_DMA_RD_TAG_CNT_W)
) u_csh_dma_rd_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .arvalid   (m_axi_host_arvalid),
    .arready   (m_axi_host_arready),
    .arid      (m_axi_host_arid),
    .free_valid(dma_rd_land_free_valid),
    .free_tag  (dma_rd_land_free_tag),
    .tag_busy  (dma_rd_tag_busy_vec),
    .tag_data  (dma_rd_tag_data_vec),
    .data_count(dma_rd_tag_data_count)
);

bind csh_dma_rd_chunk csh_dma_rd_split_props u_csh_dma_rd_split_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .chunk_take     (dma_rd_chunk_take),
    .chunk_skip     (dma_rd_chunk_skip),
    .chunk_nbytes   (dma_rd_chunk_nbytes),
    .chunk_seg0_addr(dma_rd_chunk_seg0_addr),
    .chunk_seg0_len (dma_rd_chunk_seg0_len),
    .chunk_seg1_addr(dma_rd_chunk_seg1_addr),
    .load           (dma_rd_chunk_load),
    .step           (dma_rd_split_step),
    .step_addr      (dma_rd_split_addr_q),
    .step_len       (dma_rd_split_len),
    .step_pos       (dma_rd_split_xfer_q),
    .step_last      (dma_rd_split_chunk_end),
    .split_active   (dma_rd_split_active_q),
    .split_seg1     (dma_rd_split_seg1_q),
    .split_left     (dma_rd_split_left_q),
    .split_rem1     (dma_rd_split_rem1_q),
    .split_seg1_addr(dma_rd_split_seg1_addr_q)
);
