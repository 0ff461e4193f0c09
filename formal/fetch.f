// ============================================================================
// fetch.f
// Sources of the fetch proof, as copied by sby
// ============================================================================
csh_fifo.v
csh_ffs.v
csh_rr_arb.v
csh_fetch_arb.v
csh_fetch_ring.v
csh_fetch_row.v
csh_fetch.v
csh_formal_ram_sp.v
csh_formal_ram_1r1w.v
csh_fetch_props.sv
csh_fetch_ring_props.sv
csh_fetch_formal_binds.sv
csh_fetch_formal.sv
