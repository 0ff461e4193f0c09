// ============================================================================
// cmd_freelist.f
// Sources of the free list proof, as copied by sby
// ============================================================================
csh_fifo.v
csh_cmd_freelist.v
csh_formal_ram_sp_exact.v
csh_cmd_freelist_props.sv
csh_cmd_freelist_formal_binds.sv
csh_cmd_freelist_formal.sv
