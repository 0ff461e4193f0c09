// ============================================================================
// csh_prp_formal_binds.sv
// Proof properties bound into the PRP lookup
// ============================================================================

bind csh_prp_lookup csh_prp_props u_csh_prp_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .look_take   (prp_look_take),
    .look_open   (prp_look_open),
    .look_nbytes (prp_look_nbytes),
    .valid_s1    (prp_valid_s1),
    .valid_s2    (prp_valid_s2),
    .valid_s3    (prp_valid_s3),
    .valid_s4    (prp_valid_s4),
    .valid_s5    (prp_valid_s5),
    .nbytes_s1   (prp_nbytes_s1),
    .nbytes_s2   (prp_nbytes_s2),
    .nbytes_s3   (prp_nbytes_s3),
    .nbytes_s4   (prp_nbytes_s4),
    .nbytes_s5   (prp_nbytes_s5),
    .ofs_s3      (prp_ofs_s3),
    .need_hi_s3  (prp_need_hi_s3),
    .first_len_s3(prp_first_len_s3),
    .ofs_s4      (prp_ofs_s4),
    .seg1_s4     (prp_seg1_s4),
    .len0_s4     (prp_len0_s4),
    .ofs_s5      (prp_ofs_s5),
    .seg1_s5     (prp_seg1_s5),
    .len0_s5     (prp_len0_s5),
    .chunk_valid (prp_chunk_valid),
    .chunk_skip  (prp_chunk_skip),
    .chunk_nbytes(prp_chunk_nbytes),
    .seg0_addr   (prp_chunk_seg0_addr),
    .seg0_len    (prp_chunk_seg0_len),
    .seg1_addr   (prp_chunk_seg1_addr)
);
