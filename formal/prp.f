// ============================================================================
// prp.f
// Sources of the prp proof, as copied by sby
// ============================================================================
csh_prp_lookup.v
csh_prp_props.sv
csh_prp_formal_binds.sv
csh_prp_formal.sv
