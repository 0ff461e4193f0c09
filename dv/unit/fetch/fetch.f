// ============================================================================
// fetch.f
// Sources for the submission fetch testbench
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
-f rtl/fetch/csh_fetch.f
dv/chk/csh_vr_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_fetch_chk.sv
dv/chk/csh_fetch_binds.sv
formal/csh_fetch_props.sv
formal/csh_fetch_ring_props.sv
dv/chk/csh_fetch_formal_binds.sv
dv/unit/fetch/tb_csh_fetch.sv
