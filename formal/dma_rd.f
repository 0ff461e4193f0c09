// ============================================================================
// dma_rd.f
// Sources of the dma_rd proof, as copied by sby
// ============================================================================
csh_ffs.v
csh_rr_arb.v
csh_fifo.v
csh_dma_rd_chunk.v
csh_dma_rd_tag.v
csh_dma_rd_props.sv
csh_dma_rd_split_props.sv
csh_dma_rd_formal_binds.sv
csh_dma_rd_formal.sv
