// ============================================================================
// qctx_tb.f
// Sources for the queue context testbench
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
-f rtl/qctx/csh_qctx.f
dv/chk/csh_vr_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_qctx_chk.sv
dv/chk/csh_qctx_binds.sv
dv/unit/qctx/csh_qctx_tb.sv
