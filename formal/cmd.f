// ============================================================================
// cmd.f
// Sources of the cmd proof, as copied by sby
// ============================================================================
csh_ffs.v
csh_fifo.v
csh_rr_arb.v
csh_ram_1r1w.v
csh_ram_1r1w_macro.v
fakeregfile_64x64.v
csh_cmd_freelist.v
csh_cmd_parse.v
csh_cmd_update.v
csh_cmd_outbuf.v
csh_cmd_track.v
csh_cmd_stamp.v
csh_cmd.v
csh_formal_ram_sp_exact.v
csh_cmd_props.sv
csh_cmd_formal_binds.sv
csh_cmd_formal.sv
