// ============================================================================
// tb.f
// Top-level testbench file list
// ============================================================================
--top-module csh_tb_top
-Wno-fatal
-Wno-WIDTHEXPAND
-Wno-WIDTHTRUNC
-Wno-TIMESCALEMOD
-f rtl/csh_nvme.f
-f rtl/csh_macros_sim.f
+incdir+rtl/include
dv/chk/csh_vr_chk.sv
dv/chk/csh_axi_chk.sv
dv/chk/csh_axil_chk.sv
dv/chk/csh_apb_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_common_binds.sv
-f dv/chk/csh_units.f
-f dv/tb/bench.f
dv/tb/csh_tb_portlog.sv
