// ============================================================================
// irq.f
// Sources for the interrupt unit testbench
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
-f rtl/irq/csh_irq.f
dv/chk/csh_vr_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_irq_chk.sv
dv/chk/csh_irq_agg_chk.sv
dv/chk/csh_irq_binds.sv
dv/unit/irq/tb_csh_irq.sv
