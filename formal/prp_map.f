// ============================================================================
// prp_map.f
// Sources of the prp_map proof, as copied by sby
// ============================================================================
csh_formal_ram_sp_watch.v
csh_rr_arb.v
csh_prp_pending.v
csh_prp_lookup.v
csh_prp.v
csh_prp_props.sv
csh_prp_formal_binds.sv
csh_prp_map_formal.sv
