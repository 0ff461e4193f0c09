// ============================================================================
// csh_dma.f
// Host DMA engine sources in compile order
// ============================================================================
rtl/dma/csh_dma_rd_chunk.v
rtl/dma/csh_dma_rd_tag.v
rtl/dma/csh_dma_rd_land.v
rtl/dma/csh_dma_rd.v
rtl/dma/csh_dma_wr_seg.v
rtl/dma/csh_dma_wr_err.v
rtl/dma/csh_dma_wr.v
rtl/dma/csh_dma_wr_align.v
rtl/dma/csh_dma_wr_burst.v
rtl/dma/csh_dma_wr_gate.v
rtl/dma/csh_dma_wr_hwq.v
rtl/dma/csh_dma_ret.v
rtl/dma/csh_dma.v
