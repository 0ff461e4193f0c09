// ============================================================================
// csh_prp_props_bind.sv
// Property bind for csh_prp_lookup
// ============================================================================

bind csh_prp_lookup csh_prp_props u_csh_prp_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .chunk_valid (prp_chunk_valid),
    .chunk_skip  (prp_chunk_skip),
    .chunk_nbytes(prp_chunk_nbytes),
    .seg0_addr   (prp_chunk_seg0_addr),
    .seg0_len    (prp_chunk_seg0_len),
    .seg1_addr   (prp_chunk_seg1_addr)
);
