// ============================================================================
// cpl.f
// Sources for the completion engine testbench
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
-f rtl/cpl/csh_cpl.f
dv/chk/csh_vr_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_cpl_chk.sv
dv/chk/csh_cpl_binds.sv
formal/csh_cpl_props.sv
dv/chk/csh_cpl_formal_binds.sv
dv/unit/cpl/tb_csh_cpl.sv
