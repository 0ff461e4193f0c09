// ============================================================================
// bench.f
// Testbench models and tests, shared by the RTL and netlist builds
// ============================================================================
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
dv/tb/csh_path_tests.sv
dv/tb/csh_stop_tests.sv
dv/tb/csh_release_tests.sv
dv/tb/csh_abort_tests.sv
dv/tb/csh_tb_top.sv
dv/tb/csh_tb_binds.sv
dv/tb/csh_tb_dpi.cpp
