// ============================================================================
// csh_cmd_freelist_formal_binds.sv
// Proof properties bound into the context free list
// ============================================================================

bind csh_cmd_freelist csh_cmd_freelist_props #(
    .NUM_CTX (NUM_CTX),
    .CTX_W   (CSH_CTX_W),
    .CTX_AW  (CTX_AW),
    .COUNT_W (COUNT_W),
    .PF_DEPTH(CSH_CMD_PREFETCH_DEPTH),
    .PF_CNT_W(PF_CNT_W),
    .PF_PTR_W($clog2(CSH_CMD_PREFETCH_DEPTH))
) u_csh_cmd_freelist_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .free_valid (cmd_free_valid_s0),
    .free_ctx   (cmd_free_ctx_s0),
    .pop        (cmd_pop_s0),
    .head_valid (cmd_head_valid_s0),
    .head_ctx   (cmd_head_ctx_s0),
    .init_busy  (cmd_init_busy_q),
    .init_index (cmd_init_index_q),
    .init_done  (cmd_init_done_q),
    .rd_ptr     (cmd_rd_ptr_q),
    .wr_ptr     (cmd_wr_ptr_q),
    .ram_count  (cmd_ram_count_q),
    .land       (cmd_land_s1),
    .ram_ce     (cmd_ram_ce),
    .ram_we     (cmd_ram_we),
    .ram_addr   (cmd_ram_addr),
    .ram_wdata  (cmd_ram_wdata),
    .ram_rdata  (cmd_ram_rdata_s1),
    .pf_push    (cmd_pf_in_valid && cmd_pf_in_ready),
    .pf_data    (cmd_pf_in_data),
    .pf_count   (cmd_pf_count),
    .pf_rd_ptr  (u_prefetch.fifo_rd_ptr),
    .pf_wr_ptr  (u_prefetch.fifo_wr_ptr),
    .pf_full    (u_prefetch.fifo_full_q),
    .pf_nonempty(u_prefetch.fifo_nonempty_q),
    .free_count (cmd_free_count)
);
