// ============================================================================
// csh_irq_binds.sv
// Checker binds for the interrupt unit
// ============================================================================

bind csh_irq csh_irq_chk #(
    .NUM_VEC(NUM_VEC)
) u_csh_irq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_msix_valid   (regs_msix_valid),
    .regs_msix_ready   (regs_msix_ready),
    .regs_msix_write   (regs_msix_write),
    .regs_msix_addr    (regs_msix_addr),
    .regs_msix_wdata   (regs_msix_wdata),
    .regs_msix_wstrb   (regs_msix_wstrb),
    .irq_msix_rsp_valid(irq_msix_rsp_valid),
    .fw_msixrd_ready   (fw_msixrd_ready),
    .irq_msixrd_valid  (irq_msixrd_valid),
    .irq_token_valid   (irq_token_valid),
    .irq_token_ready   (irq_token_ready),
    .irq_token_vector  (irq_token_vector),
    .dma_lookup_valid  (dma_lookup_valid),
    .dma_lookup_vector (dma_lookup_vector),
    .irq_lookup_valid  (irq_lookup_valid),
    .irq_lookup_send   (irq_lookup_send),
    .msix_enable       (msix_enable),
    .msix_fn_mask      (msix_fn_mask),
    .irq_mask_q        (irq_mask_q),
    .irq_pba_q         (irq_pba_q),
    .irq_lk_valid_s1   (irq_lk_valid_s1),
    .irq_lk_vec_s1     (irq_lk_vec_s1),
    .irq_lk_send_s1    (irq_lk_send_s1),
    .irq_lk_hold_s1    (irq_lk_hold_s1),
    .irq_resend_take   (irq_resend_take),
    .irq_resend_vector (irq_resend_vector)
);

bind csh_irq_agg csh_irq_agg_chk #(
    .NUM_QUEUES (NUM_QUEUES),
    .TOKEN_DEPTH(CSH_IRQ_TOKEN_DEPTH)
) u_csh_irq_agg_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cpl_irq_valid     (cpl_irq_valid),
    .cpl_irq_ready     (cpl_irq_ready),
    .cpl_irq_cqid      (cpl_irq_cqid),
    .irq_qrd_valid     (irq_qrd_valid),
    .irq_qrd_ready     (irq_qrd_ready),
    .irq_qrd_qid       (irq_qrd_qid),
    .qctx_irq_rd_valid (qctx_irq_rd_valid),
    .irq_token_push    (irq_token_push),
    .irq_token_in_ready(irq_token_in_ready),
    .irq_token_count   (irq_token_count),
    .irq_reserved_q    (irq_reserved_q),
    .irq_rq_fire       (irq_rq_fire),
    .irq_rq_load       (irq_rq_load),
    .irq_pend_in_ready (irq_pend_in_ready),
    .irq_pend_valid    (irq_pend_valid),
    .irq_valid_s1      (irq_valid_s1),
    .irq_send_s1       (irq_send_s1),
    .irq_inc_s1        (irq_inc_s1),
    .irq_fire_s1       (irq_fire_s1),
    .irq_tick_q        (irq_tick_q),
    .irq_due_q         (irq_due_q),
    .irq_due_busy_q    (irq_due_busy_q),
    .irq_armed_q       (irq_armed_q),
    .irq_sweep_ren     (irq_sweep_ren),
    .irq_sweep_qid_q   (irq_sweep_qid_q),
    .irq_sweep_valid_s1(irq_sweep_valid_s1),
    .irq_sweep_hit_s1  (irq_sweep_hit_s1),
    .irq_expire_s1     (irq_expire_s1),
    .irq_fwd_hit_s1    (irq_fwd_hit_s1),
    .irq_arm_s1        (irq_arm_s1)
);
