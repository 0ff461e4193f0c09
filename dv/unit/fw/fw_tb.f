// ============================================================================
// fw_tb.f
// Sources for the firmware unit testbench
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
-f rtl/fw/csh_fw.f
dv/chk/csh_vr_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_apb_chk.sv
dv/chk/csh_fw_chk.sv
dv/chk/csh_fw_binds.sv
dv/unit/fw/csh_fw_tb.sv
