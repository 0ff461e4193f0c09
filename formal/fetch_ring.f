// ============================================================================
// fetch_ring.f
// Sources of the staging ring proof, as copied by sby
// ============================================================================
csh_fetch_ring.v
csh_formal_ram_sp.v
csh_formal_ram_1r1w.v
csh_fetch_ring_props.sv
csh_fetch_formal_binds.sv
csh_fetch_ring_formal.sv
