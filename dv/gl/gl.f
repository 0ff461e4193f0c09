// ============================================================================
// gl.f
// Top-level testbench on the synthesized netlist
// ============================================================================
--top-module csh_tb_top
-Wno-fatal
-Wno-WIDTHEXPAND
-Wno-WIDTHTRUNC
-Wno-TIMESCALEMOD
+incdir+rtl/include

// Cells and macros. The netlist itself is added by make gl-test.
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
dv/gl/csh_gl_cells.v
-f rtl/csh_macros_sim.f

// Port checkers only, as the unit checkers bind into RTL hierarchy
dv/chk/csh_vr_chk.sv
dv/chk/csh_axi_chk.sv
dv/chk/csh_axil_chk.sv
dv/chk/csh_apb_chk.sv

// Testbench
-f dv/tb/bench.f
dv/tb/csh_tb_portlog.sv
