// ============================================================================
// regs_tb.f
// Sources for the register file testbench
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
-f rtl/regs/csh_regs.f
-f rtl/qctx/csh_qctx.f
rtl/fw/csh_fw_evt.v
dv/chk/csh_vr_chk.sv
dv/chk/csh_axil_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_regs_chk.sv
dv/chk/csh_regs_binds.sv
dv/chk/csh_qctx_chk.sv
dv/chk/csh_qctx_binds.sv
dv/unit/regs/csh_regs_tb.sv
