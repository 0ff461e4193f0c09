// ============================================================================
// csh_irq_chk.sv
// Checker bound into csh_irq
// ============================================================================

module csh_irq_chk #(
    parameter int NUM_VEC = 33
) (
    input logic               clk,
    input logic               rst_n,

    // BAR0 window
    input logic               regs_msix_valid,
    input logic               regs_msix_ready,
    input logic               regs_msix_write,
    input logic [12:0]        regs_msix_addr,
    input logic [31:0]        regs_msix_wdata,
    input logic [3:0]         regs_msix_wstrb,
    input logic               irq_msix_rsp_valid,
    input logic               fw_msixrd_ready,
    input logic               irq_msixrd_valid,

    // Tokens and lookups
    input logic               irq_token_valid,
    input logic               irq_token_ready,
    input logic [5:0]         irq_token_vector,
    input logic               dma_lookup_valid,
    input logic [5:0]         dma_lookup_vector,
    input logic               irq_lookup_valid,
    input logic               irq_lookup_send,
    input logic               msix_enable,
    input logic               msix_fn_mask,

    // Internal
    input logic [NUM_VEC-1:0] irq_mask_q,
    input logic [NUM_VEC-1:0] irq_pba_q,
    input logic               irq_lk_valid_s1,
    input logic [5:0]         irq_lk_vec_s1,
    input logic               irq_lk_send_s1,
    input logic               irq_lk_hold_s1,
    input logic               irq_resend_take,
    input logic [5:0]         irq_resend_vector
);

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(1 + 13 + 32 + 4)
  ) u_msix_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_msix_valid),
      .ready(regs_msix_ready),
      .data ({regs_msix_write, regs_msix_addr, regs_msix_wdata, regs_msix_wstrb})
  );

  csh_vr_chk #(
      .WIDTH(6)
  ) u_token_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(irq_token_valid),
      .ready(irq_token_ready),
      .data (irq_token_vector)
  );

  // ----------------------------------------------------------------------------
  // Reset values
  // ----------------------------------------------------------------------------
  a_mask_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> (irq_mask_q == {NUM_VEC{1'b1}}))
  else $error("csh_irq_chk: a vector is unmasked in the first cycle after reset");

  a_pba_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> (irq_pba_q == {NUM_VEC{1'b0}}))
  else $error("csh_irq_chk: a pending bit is set in the first cycle after reset");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !regs_msix_ready && !irq_msix_rsp_valid &&
                                             !irq_lookup_valid && !irq_token_valid)
  else $error("csh_irq_chk: an output is active in reset");

  // ----------------------------------------------------------------------------
  // One answer per request
  // ----------------------------------------------------------------------------
  a_rsp_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_msix_valid && regs_msix_ready |-> ##2 irq_msix_rsp_valid)
  else $error("csh_irq_chk: BAR0 request without a response two cycles later");

  a_rsp_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_msix_rsp_valid |-> $past(regs_msix_valid && regs_msix_ready, 2))
  else $error("csh_irq_chk: BAR0 response without a request");

  a_lookup_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_lookup_valid |-> ##2 irq_lookup_valid)
  else $error("csh_irq_chk: lookup without an answer two cycles later");

  a_lookup_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_lookup_valid |-> $past(dma_lookup_valid, 2))
  else $error("csh_irq_chk: lookup answer without a request");

  a_lookup_wins_port :
  assert property (@(posedge clk) disable iff (!rst_n) dma_lookup_valid |-> !regs_msix_ready)
  else $error("csh_irq_chk: BAR0 access accepted in a lookup cycle");

  // ----------------------------------------------------------------------------
  // Lookup outcome
  // ----------------------------------------------------------------------------
  a_send_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_lookup_valid && irq_lookup_send |-> $past(msix_enable && !msix_fn_mask))
  else $error("csh_irq_chk: message sent while disabled or function masked");

  a_send_needs_unmask :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_lk_send_s1 |-> !irq_mask_q[irq_lk_vec_s1])
  else $error("csh_irq_chk: message sent for a masked vector");

  a_hold_sets_pba :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_lk_hold_s1 |=> irq_pba_q[$past(irq_lk_vec_s1)])
  else $error("csh_irq_chk: masked lookup did not set the pending bit");

  a_send_clears_pba :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_lk_send_s1 |=> !irq_pba_q[$past(irq_lk_vec_s1)])
  else $error("csh_irq_chk: sent lookup left the pending bit set");

  a_pba_rises_on_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (irq_pba_q & ~$past(irq_pba_q)) != '0 |-> $past(irq_lk_hold_s1))
  else $error("csh_irq_chk: pending bit set without a masked lookup");

  a_resend_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_resend_take |-> irq_pba_q[irq_resend_vector])
  else $error("csh_irq_chk: resend of a vector without a pending bit");

  a_fw_window_closed :
  assert property (@(posedge clk) !fw_msixrd_ready && !irq_msixrd_valid)
  else $error("csh_irq_chk: firmware window active");

  // ----------------------------------------------------------------------------
  // Coverage
  // ----------------------------------------------------------------------------
  c_lookup_send  : cover property (@(posedge clk) disable iff (!rst_n) irq_lk_send_s1);
  c_lookup_hold  : cover property (@(posedge clk) disable iff (!rst_n) irq_lk_hold_s1);
  c_lookup_off   : cover property (@(posedge clk) disable iff (!rst_n)
                                   irq_lk_valid_s1 && !msix_enable);
  c_resend       : cover property (@(posedge clk) disable iff (!rst_n) irq_resend_take);
  c_token_stall  : cover property (@(posedge clk) disable iff (!rst_n)
                                   irq_token_valid && !irq_token_ready);
  c_bar0_in_lookup : cover property (@(posedge clk) disable iff (!rst_n)
                                     regs_msix_valid && dma_lookup_valid);

endmodule
