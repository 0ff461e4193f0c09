// ============================================================================
// dma_rd.f
// Sources for the read mover testbench
// ============================================================================
+incdir+rtl/include
rtl/common/csh_ffs.v
rtl/common/csh_fifo.v
rtl/common/csh_skid.v
rtl/common/csh_rr_arb.v
rtl/common/csh_ram_sp.v
rtl/common/csh_ram_sp_macro.v
rtl/common/csh_ram_1r1w.v
rtl/common/csh_ram_1r1w_macro.v
-f rtl/csh_macros_sim.f
rtl/dma/csh_dma_rd_chunk.v
rtl/dma/csh_dma_rd_tag.v
rtl/dma/csh_dma_rd_land.v
rtl/dma/csh_dma_rd.v
dv/chk/csh_vr_chk.sv
dv/chk/csh_fifo_chk.sv
dv/chk/csh_skid_chk.sv
dv/chk/csh_rr_arb_chk.sv
dv/chk/csh_ram_chk.sv
dv/chk/csh_common_binds.sv
dv/chk/csh_dma_rd_chk.sv
dv/chk/csh_dma_rd_binds.sv
formal/csh_dma_rd_props.sv
formal/csh_dma_rd_split_props.sv
dv/chk/csh_dma_rd_formal_binds.sv
dv/unit/dma_rd/tb_csh_dma_rd.sv
