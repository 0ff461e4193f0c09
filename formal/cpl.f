// ============================================================================
// cpl.f
// Sources of the cpl proof, as copied by sby
// ============================================================================
csh_ffs.v
csh_fifo.v
csh_rr_arb.v
csh_formal_ram_1r1w_cpl.v
csh_cpl_attr.v
csh_cpl.v
csh_cpl_props.sv
csh_cpl_formal_binds.sv
csh_cpl_formal.sv
