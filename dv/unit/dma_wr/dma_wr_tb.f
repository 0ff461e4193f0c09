// ============================================================================
// dma_wr_tb.f
// Sources for the write mover testbench
// ============================================================================
+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/csh_macros_sim.f
rtl/dma/csh_dma_wr_burst.v
rtl/dma/csh_dma_wr_gate.v
rtl/dma/csh_dma_wr_align.v
rtl/dma/csh_dma_wr_hwq.v
rtl/dma/csh_dma_wr_seg.v
rtl/dma/csh_dma_wr_err.v
rtl/dma/csh_dma_wr.v
dv/chk/csh_vr_chk.sv
dv/chk/csh_axi_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_dma_wr_chk.sv
dv/chk/csh_dma_wr_binds.sv
dv/unit/dma_wr/tb_csh_dma_wr.sv
