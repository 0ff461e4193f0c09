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
dv/tb/csh_tb_pkg.sv
dv/tb/csh_sparse_mem.sv
dv/tb/csh_reg_port.sv
dv/tb/csh_host_mem.sv
dv/tb/csh_buf_mem.sv
dv/tb/csh_be_model.sv
dv/tb/csh_axil_master.sv
dv/tb/csh_apb_master.sv
dv/tb/csh_ref_model.sv
dv/tb/csh_host_driver.sv
dv/tb/csh_fw_model.sv
dv/tb/csh_top_tests.sv
dv/tb/csh_read_tests.sv
dv/tb/csh_corner_tests.sv
dv/tb/csh_feature_tests.sv
dv/tb/csh_error_tests.sv
dv/tb/csh_random_tests.sv
dv/tb/csh_review_tests.sv
dv/tb/csh_tb_top.sv
dv/tb/csh_tb_binds.sv
dv/tb/csh_tb_dpi.cpp
