// ============================================================================
// cmd_stamp.f
// Sources of the SQ head stamp proof, as copied by sby
// ============================================================================
csh_formal_ram_1r1w.v
csh_cmd_stamp.v
csh_cmd_stamp_props.sv
csh_cmd_stamp_formal_binds.sv
csh_cmd_stamp_formal.sv
