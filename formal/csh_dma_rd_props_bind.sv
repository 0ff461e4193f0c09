// ============================================================================
// csh_dma_rd_props_bind.sv
// Property bind for csh_dma_rd_tag
// ============================================================================

bind csh_dma_rd_tag csh_dma_rd_props #(
    .NUM_TAGS (CSH_NUM_TAGS),
    .DATA_TAGS(CSH_DATA_TAGS),
    .TAG_W    (CSH_DMA_RD_TAG_W)
) u_csh_dma_rd_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .arvalid   (m_axi_host_arvalid),
    .arready   (m_axi_host_arready),
    .arid      (m_axi_host_arid),
    .free_valid(dma_rd_land_free_valid),
    .free_tag  (dma_rd_land_free_tag),
    .tag_busy  (dma_rd_tag_busy_vec),
    .tag_data  (dma_rd_tag_data_vec)
);
