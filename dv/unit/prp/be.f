// ============================================================================
// be.f
// Sources for the back-end interface testbench
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
-f rtl/be/csh_be.f
dv/chk/csh_vr_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_be_chk.sv
dv/chk/csh_be_binds.sv
dv/unit/prp/tb_csh_be.sv
