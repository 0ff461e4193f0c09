// ============================================================================
// csh_cmd_stamp_formal_binds.sv
// Proof properties bound into the SQ head stamp
// ============================================================================

bind csh_cmd_stamp csh_cmd_stamp_props #(
    .NUM_QUEUES(NUM_QUEUES),
    .QID_W     (CSH_QID_W),
    .QPTR_W    (CSH_QPTR_W),
    .DATA_W    (DATA_W)
) u_csh_cmd_stamp_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (cmd_alloc_valid),
    .alloc_sqid   (cmd_alloc_sqid),
    .alloc_slot   (cmd_alloc_slot),
    .rec_valid    (cmd_rec_valid),
    .rec_ready    (cmd_rec_ready),
    .rec_sqid     (cmd_rec_sqid),
    .rec_data     (cmd_rec_data),
    .cpl_valid    (cmd_cpl_valid),
    .cpl_ready    (cmd_cpl_ready),
    .cpl_sqid     (cmd_cpl_sqid),
    .cpl_data     (cmd_cpl_data),
    .cpl_head_slot(cmd_cpl_head_slot)
);
