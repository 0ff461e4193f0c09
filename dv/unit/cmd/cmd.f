// ============================================================================
// cmd.f
// Sources for the command unit testbench
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
-f rtl/cmd/csh_cmd.f
dv/chk/csh_vr_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_cmd_chk.sv
dv/chk/csh_cmd_binds.sv
formal/csh_cmd_props.sv
dv/chk/csh_cmd_formal_binds.sv
formal/csh_cmd_freelist_props.sv
dv/chk/csh_cmd_freelist_formal_binds.sv
formal/csh_cmd_stamp_props.sv
dv/chk/csh_cmd_stamp_formal_binds.sv
dv/unit/cmd/tb_csh_cmd.sv
