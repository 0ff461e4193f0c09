// ============================================================================
// prp.f
// Sources for the PRP walker testbench
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
-f rtl/prp/csh_prp.f
dv/chk/csh_vr_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_prp_chk.sv
dv/chk/csh_prp_binds.sv
formal/csh_prp_props.sv
dv/chk/csh_prp_formal_binds.sv
dv/unit/prp/tb_csh_prp.sv
