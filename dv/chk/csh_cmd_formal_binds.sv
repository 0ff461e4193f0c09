// ============================================================================
// csh_cmd_formal_binds.sv
// Proof properties bound into the command unit
// ============================================================================

bind csh_cmd csh_cmd_props #(
    .NUM_CTX (NUM_CTX),
    .CTX_W   (CSH_CTX_W),
    .XFER_W  (CSH_XFER_W),
    .CHUNK_W (CSH_CHUNK_W)
) u_csh_cmd_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .pop          (cmd_pop_s0),
    .pop_fw       (cmd_pop_fw_s0),
    .pop_ctx      (cmd_head_ctx_s0),
    .disp_valid   (cmd_disp_valid),
    .disp_ready   (cmd_disp_ready),
    .disp_ctx     (cmd_disp_ctx),
    .disp_fw      (cmd_disp_fw),
    .cpl_valid    (cmd_cpl_valid),
    .cpl_ready    (cmd_cpl_ready),
    .cpl_ctx      (cmd_cpl_ctx),
    .free_valid   (cpl_free_valid),
    .free_ctx     (cpl_free_ctx),
    .fwcpl_ok     (u_track.cmd_op_valid_s2 && (u_track.cmd_op_s2 == CSH_CMD_OP_FWCPL) && u_track.u_update.cmd_op_ok_s2),
    .fwcpl_ctx    (u_track.cmd_ctx_s2),
    .disp_len     (cmd_disp_len),
    .chunk_valid  (cmd_chunk_valid),
    .chunk_ctx    (cmd_chunk_ctx),
    .chunk_index  (cmd_chunk_chunk),
    .chunk_nbytes (cmd_chunk_nbytes),
    .chunk_total  (cmd_chunk_total_len),
    .chunk_skip   (cmd_chunk_skip),
    .chunk_fw     (cmd_chunk_fw)
);
