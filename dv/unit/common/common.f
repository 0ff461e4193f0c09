// ============================================================================
// common.f
// Sources for the common block testbenches
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
dv/chk/csh_vr_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/unit/common/tb_csh_fifo.sv
dv/unit/common/tb_csh_skid.sv
dv/unit/common/tb_csh_rr_arb.sv
dv/unit/common/tb_csh_ram_sp.sv
dv/unit/common/tb_csh_ram_1r1w.sv
