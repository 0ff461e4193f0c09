// ============================================================================
// csh_prp_formal_binds.sv
// Proof properties bound into the PRP lookup
// ============================================================================

bind csh_prp_lookup csh_prp_props u_csh_prp_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .look_take   (prp_look_take),
    .eng_idle    (prp_eng_idle),
    .eng_nbytes  (prp_eng_nbytes),
    .eng_skip    (prp_eng_skip),
    .step_pointer(prp_step_pointer),
    .step_arith  (prp_step_arith),
    .step_locate (prp_step_locate),
    .step_select (prp_step_select),
    .step_decide (prp_step_decide),
    .ofs_s2      (prp_ofs_s2),
    .need_hi_s3  (prp_need_hi_s3),
    .first_len_s3(prp_first_len_s3),
    .seg1_s4     (prp_seg1_s4),
    .len0_s4     (prp_len0_s4),
    .chunk_valid (prp_chunk_valid),
    .chunk_skip  (prp_chunk_skip),
    .chunk_nbytes(prp_chunk_nbytes),
    .seg0_addr   (prp_chunk_seg0_addr),
    .seg0_len    (prp_chunk_seg0_len),
    .seg1_addr   (prp_chunk_seg1_addr)
);
