// ============================================================================
// csh_units.f
// Unit checkers and their binds
// ============================================================================
dv/chk/csh_regs_chk.sv
dv/chk/csh_regs_binds.sv
dv/chk/csh_qctx_chk.sv
dv/chk/csh_qctx_binds.sv
dv/chk/csh_fetch_chk.sv
dv/chk/csh_fetch_binds.sv
formal/csh_fetch_props.sv
formal/csh_fetch_ring_props.sv
dv/chk/csh_fetch_formal_binds.sv
dv/chk/csh_cmd_chk.sv
dv/chk/csh_cmd_binds.sv
formal/csh_cmd_props.sv
dv/chk/csh_cmd_formal_binds.sv
formal/csh_cmd_freelist_props.sv
dv/chk/csh_cmd_freelist_formal_binds.sv
formal/csh_cmd_stamp_props.sv
dv/chk/csh_cmd_stamp_formal_binds.sv
dv/chk/csh_prp_chk.sv
dv/chk/csh_prp_binds.sv
formal/csh_prp_props.sv
dv/chk/csh_prp_formal_binds.sv
dv/chk/csh_be_chk.sv
dv/chk/csh_be_binds.sv
dv/chk/csh_dma_rd_chk.sv
dv/chk/csh_dma_rd_binds.sv
formal/csh_dma_rd_props.sv
formal/csh_dma_rd_split_props.sv
dv/chk/csh_dma_rd_formal_binds.sv
dv/chk/csh_dma_wr_chk.sv
dv/chk/csh_dma_wr_binds.sv
dv/chk/csh_dma_ret_chk.sv
dv/chk/csh_dma_ret_binds.sv
dv/chk/csh_cpl_chk.sv
dv/chk/csh_cpl_binds.sv
formal/csh_cpl_props.sv
dv/chk/csh_cpl_formal_binds.sv
dv/chk/csh_irq_agg_chk.sv
dv/chk/csh_irq_chk.sv
dv/chk/csh_irq_binds.sv
dv/chk/csh_fw_chk.sv
dv/chk/csh_fw_binds.sv
