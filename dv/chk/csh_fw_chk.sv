// ============================================================================
// csh_fw_chk.sv
// Checker bound into csh_fw
// ============================================================================

module csh_fw_chk #(
    parameter int SLOTS = 4,
    parameter int QID_W = 6,
    parameter int SEQ_W = 16,
    parameter int CTX_W = 8,
    parameter int DEPTH = 16,
    parameter int CNT_W = 5
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic        apb_pready,
    input logic [31:0] apb_prdata,
    input logic        apb_pslverr,

    // Queue primitive
    input logic         fw_qctx_valid,
    input logic         fw_qctx_ready,
    input logic [104:0] fw_qctx_payload,
    input logic         qctx_fw_done_valid,

    // Mailbox
    input logic             prp_mbox_valid,
    input logic             prp_mbox_ready,
    input logic [    541:0] prp_mbox_payload,
    input logic [CNT_W-1:0] mbox_count,

    // Firmware completion and DMA
    input logic             fw_cpl_valid,
    input logic             fw_cpl_ready,
    input logic [     93:0] fw_cpl_payload,
    input logic             fw_dma_valid,
    input logic             fw_dma_ready,
    input logic [     78:0] fw_dma_payload,
    input logic             cmd_dmaret_valid,
    input logic             cmd_dmaret_ready,
    input logic [     28:0] cmd_dmaret_payload,
    input logic [CNT_W-1:0] dma_outstanding,
    input logic [CNT_W-1:0] ret_count,

    // Aborts
    input logic [      SLOTS-1:0] fw_abort_armed,
    input logic [SLOTS*QID_W-1:0] fw_abort_sqid_flat,
    input logic [   SLOTS*16-1:0] fw_abort_cid_flat,
    input logic [SLOTS*SEQ_W-1:0] fw_abort_seq_flat,
    input logic [    SLOTS*3-1:0] abort_state,
    input logic                   cmd_fw_abort_valid,
    input logic [      SLOTS-1:0] cmd_fw_abort_mask,
    input logic                   cmd_fw_abort_result,
    input logic                   fw_beabort_valid,
    input logic                   fw_beabort_ready,
    input logic [            1:0] fw_beabort_kind,
    input logic [      QID_W-1:0] fw_beabort_sqid,
    input logic [           15:0] fw_beabort_cid,
    input logic [      SEQ_W-1:0] fw_beabort_seq,
    input logic                   fw_befence_pend,
    input logic [      SEQ_W-1:0] fetch_seq_next,
    input logic                   abort_all_pend,
    input logic                   abort_fence_pend,
    input logic                   abort_sq_pend,
    input logic [      SLOTS-1:0] abort_slot_pend,

    // Shutdown acknowledge
    input logic        bus_wr,
    input logic [11:2] bus_addr,
    input logic [31:0] bus_wdata,
    input logic [ 2:0] hwstat,
    input logic        shn_normal,
    input logic        mbox_held,
    input logic        mbox_nonempty,
    input logic        shn_normal_evt,

    // Misc outputs
    input logic fw_shutdown_ack,
    input logic fw_msixrd_valid,
    input logic fw_irq
);

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(105)
  ) u_qctx_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fw_qctx_valid),
      .ready(fw_qctx_ready),
      .data (fw_qctx_payload)
  );

  csh_vr_chk #(
      .WIDTH(542)
  ) u_mbox_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(prp_mbox_valid),
      .ready(prp_mbox_ready),
      .data (prp_mbox_payload)
  );

  csh_vr_chk #(
      .WIDTH(94)
  ) u_cpl_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fw_cpl_valid),
      .ready(fw_cpl_ready),
      .data (fw_cpl_payload)
  );

  csh_vr_chk #(
      .WIDTH(79)
  ) u_dma_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fw_dma_valid),
      .ready(fw_dma_ready),
      .data (fw_dma_payload)
  );

  csh_vr_chk #(
      .WIDTH(29)
  ) u_dmaret_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_dmaret_valid),
      .ready(cmd_dmaret_ready),
      .data (cmd_dmaret_payload)
  );

  csh_vr_chk #(
      .WIDTH(2 + QID_W + 16 + SEQ_W)
  ) u_beabort_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fw_beabort_valid),
      .ready(fw_beabort_ready),
      .data ({fw_beabort_kind, fw_beabort_sqid, fw_beabort_cid, fw_beabort_seq})
  );

  // ----------------------------------------------------------------------------
  // APB completer
  // ----------------------------------------------------------------------------
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable)
  else $error("csh_fw_chk: PREADY outside the access phase");

  a_prdata_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(apb_pready && !apb_pwrite) |-> apb_prdata == 32'h0)
  else $error("csh_fw_chk: PRDATA driven outside a completed read");

  a_no_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pslverr)
  else $error("csh_fw_chk: PSLVERR asserted");

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("csh_fw_chk: PREADY asserted in reset");

  // ----------------------------------------------------------------------------
  // One queue primitive at a time
  // ----------------------------------------------------------------------------
  logic qop_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qop_open_q <= 1'b0;
    end else if (fw_qctx_valid && fw_qctx_ready) begin
      qop_open_q <= 1'b1;
    end else if (qctx_fw_done_valid) begin
      qop_open_q <= 1'b0;
    end
  end

  a_qop_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) qop_open_q |-> !fw_qctx_valid)
  else $error("csh_fw_chk: new primitive offered before the previous one finished");

  a_qop_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_fw_done_valid |-> qop_open_q)
  else $error("csh_fw_chk: primitive done without a primitive in progress");

  // ----------------------------------------------------------------------------
  // Mailbox occupancy
  // ----------------------------------------------------------------------------
  a_mbox_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(mbox_count) <= DEPTH)
  else $error("csh_fw_chk: mailbox count %0d above %0d", mbox_count, DEPTH);

  a_mbox_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_mbox_valid && prp_mbox_ready |-> 32'(mbox_count) < DEPTH)
  else $error("csh_fw_chk: mailbox entry taken while full");

  a_mbox_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (mbox_count == $past(
      mbox_count
  )) || (mbox_count == $past(
      mbox_count
  ) + 1'b1 && $past(
      prp_mbox_valid && prp_mbox_ready
  )) || (mbox_count == $past(
      mbox_count
  ) - 1'b1))
  else $error("csh_fw_chk: mailbox count moved by more than one");

  // ----------------------------------------------------------------------------
  // Firmware DMA accounting
  // ----------------------------------------------------------------------------
  a_dma_outstanding_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dma_outstanding) <= DEPTH)
  else $error("csh_fw_chk: %0d firmware DMA requests outstanding", dma_outstanding);

  a_dma_not_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fw_dma_valid && fw_dma_ready |-> 32'(dma_outstanding) < DEPTH)
  else $error("csh_fw_chk: firmware DMA request taken with 16 outstanding");

  a_ret_within_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ret_count <= dma_outstanding)
  else $error("csh_fw_chk: %0d returns held for %0d requests", ret_count, dma_outstanding);

  a_ret_never_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_dmaret_valid |-> cmd_dmaret_ready)
  else $error("csh_fw_chk: DMA return stalled, more returns than requests");

  // ----------------------------------------------------------------------------
  // Abort slots and requests
  // ----------------------------------------------------------------------------
  a_fence_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fw_beabort_valid && fw_beabort_kind == 2'd3 |->
                   fw_beabort_sqid == '0 && fw_beabort_cid == '0 && fw_beabort_seq == '0)
  else $error("csh_fw_chk: fence names a queue, command or number");

  a_abort_all_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fw_beabort_valid && fw_beabort_kind == 2'd2 |->
                   fw_beabort_sqid == '0 && fw_beabort_cid == '0)
  else $error("csh_fw_chk: abort of kind ALL names a queue or command");

  // ----------------------------------------------------------------------------
  // Fence window model
  // ----------------------------------------------------------------------------
  // A request is seen on fw_beabort the cycle after it entered the register, so
  // the model runs one cycle behind the design.
  localparam logic [SEQ_W-1:0] EXPIRY = SEQ_W'(16384);
  localparam logic [SEQ_W-1:0] FENCE_DIST = SEQ_W'(8192);

  logic [SLOTS-1:0] slot_old_q;
  logic [SLOTS-1:0] slot_young;
  logic             held;
  logic             held_q;
  logic             held_stop_q;
  logic             fence_int_q;
  logic [SEQ_W-1:0] seq_next_q;
  logic [SEQ_W-1:0] seq_next_q2;
  logic             beabort_valid_q;
  logic             beabort_taken_q;
  logic             beabort_new;
  logic             fence_new;
  logic             fence_out_q;
  logic             fence_pend_q;
  logic             win_open;
  logic [SEQ_W-1:0] win_ref;
  logic             win_fence;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_young[s] = abort_slot_pend[s] && !slot_old_q[s] &&
                      (SEQ_W'(fetch_seq_next - fw_abort_seq_flat[s*SEQ_W+:SEQ_W]) <= EXPIRY);
    end
  end

  assign held        = abort_all_pend || abort_sq_pend || (|slot_young);
  assign beabort_new = fw_beabort_valid && (!beabort_valid_q || beabort_taken_q);
  assign fence_new   = beabort_new && (fw_beabort_kind == 2'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_old_q      <= '0;
      held_q          <= 1'b0;
      held_stop_q     <= 1'b0;
      fence_int_q     <= 1'b0;
      seq_next_q      <= '0;
      seq_next_q2     <= '0;
      beabort_valid_q <= 1'b0;
      beabort_taken_q <= 1'b0;
      fence_out_q     <= 1'b0;
      fence_pend_q    <= 1'b0;
      win_open        <= 1'b0;
      win_ref         <= '0;
      win_fence       <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_old_q[s] <= SEQ_W'(fetch_seq_next - fw_abort_seq_flat[s*SEQ_W+:SEQ_W]) > EXPIRY;
      end
      held_q          <= held;
      held_stop_q     <= abort_all_pend || abort_sq_pend;
      fence_int_q     <= abort_fence_pend;
      seq_next_q      <= fetch_seq_next;
      seq_next_q2     <= seq_next_q;
      beabort_valid_q <= fw_beabort_valid;
      beabort_taken_q <= fw_beabort_valid && fw_beabort_ready;
      fence_out_q     <= fw_beabort_valid && (fw_beabort_kind == 2'd3);
      fence_pend_q    <= fw_befence_pend;

      if (fence_new) begin
        win_open <= 1'b0;
      end else if (!win_open && held_q) begin
        win_open <= 1'b1;
        win_ref  <= seq_next_q;
      end

      if (fence_new) begin
        win_fence <= 1'b0;
      end else if (win_open && (SEQ_W'(seq_next_q - win_ref) >= FENCE_DIST)) begin
        win_fence <= 1'b1;
      end
    end
  end

  a_fence_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) fence_new |-> win_open && win_fence && !held_stop_q)
  else $error("csh_fw_chk: fence sent outside a window or ahead of a held request of kind 1 or 2");

  a_slot_behind_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beabort_new && (fw_beabort_kind == 2'd0) |-> !fence_int_q)
  else $error("csh_fw_chk: slot abort sent ahead of a requested fence");

  a_fence_request :
  assert property (@(posedge clk) disable iff (!rst_n) fence_pend_q == (win_fence || fence_out_q))
  else $error("csh_fw_chk: fence request %0d, the window model expects %0d", fence_pend_q,
              win_fence || fence_out_q);

  a_kind0_young :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beabort_new && (fw_beabort_kind == 2'd0) |->
                   (SEQ_W'(seq_next_q - fw_beabort_seq) <= EXPIRY) &&
                   (SEQ_W'(seq_next_q2 - fw_beabort_seq) <= EXPIRY))
  else $error("csh_fw_chk: abort of kind 0 for number %h sent more than 16384 behind", fw_beabort_seq);

  c_fence_sent : cover property (@(posedge clk) disable iff (!rst_n) fence_new);
  c_fence_stalled : cover property (@(posedge clk) disable iff (!rst_n) fw_befence_pend && held);
  localparam logic [11:2] ABT_CTRL_WORD = 10'h102;

  c_report_several_slots :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_fw_abort_valid && $countones(cmd_fw_abort_mask & fw_abort_armed) >= 2);

  generate
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      a_armed_matches_state :
      assert property (@(posedge clk) disable iff (!rst_n)
                       fw_abort_armed[s] == (abort_state[s*3+:3] == 3'd1))
      else $error("csh_fw_chk: slot %0d armed output disagrees with its state", s);

      a_state_legal :
      assert property (@(posedge clk) disable iff (!rst_n) abort_state[s*3+:3] <= 3'd4)
      else $error("csh_fw_chk: slot %0d in an unknown state", s);

      a_armed_fields_stable :
      assert property (@(posedge clk) disable iff (!rst_n) fw_abort_armed[s] && $past(
          fw_abort_armed[s]
      ) |-> $stable(
          {
            fw_abort_sqid_flat[s*QID_W+:QID_W],
            fw_abort_cid_flat[s*16+:16],
            fw_abort_seq_flat[s*SEQ_W+:SEQ_W]
          }
      ))
      else $error("csh_fw_chk: slot %0d target changed while armed", s);

      a_report_leaves_armed :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          fw_abort_armed[s]
      ) |-> abort_state[s*3+:3] != 3'd1)
      else $error("csh_fw_chk: slot %0d left ARMED without a new state", s);

      // A report moves every armed slot of its mask, unless firmware disarms
      // the slot in that cycle, and no other slot
      wire disarm = bus_wr && (bus_addr == ABT_CTRL_WORD + 10'(4 * s)) && bus_wdata[1];
      wire report = cmd_fw_abort_valid && cmd_fw_abort_mask[s];

      a_report_moves_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
                       report && fw_abort_armed[s] && !disarm |=>
                       abort_state[s*3+:3] == ($past(cmd_fw_abort_result) ? 3'd2 : 3'd3))
      else $error("csh_fw_chk: slot %0d in the report mask did not move to its result", s);

      a_only_reported_slot_moves :
      assert property (@(posedge clk) disable iff (!rst_n)
                       fw_abort_armed[s] && !report |=>
                       abort_state[s*3+:3] != 3'd2 && abort_state[s*3+:3] != 3'd3)
      else $error("csh_fw_chk: slot %0d moved to a result without a report", s);

      c_slot_aborted :
      cover property (@(posedge clk) disable iff (!rst_n) $past(
          abort_state[s*3+:3] == 3'd1
      ) && abort_state[s*3+:3] == 3'd2);

      c_slot_completed :
      cover property (@(posedge clk) disable iff (!rst_n) $past(
          abort_state[s*3+:3] == 3'd1
      ) && abort_state[s*3+:3] == 3'd3);

      c_slot_expired :
      cover property (@(posedge clk) disable iff (!rst_n) $past(
          abort_state[s*3+:3] == 3'd1
      ) && abort_state[s*3+:3] == 3'd4);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Shutdown acknowledge against the mailbox
  // ----------------------------------------------------------------------------
  localparam logic [11:2] SHN_ACK_WORD = 10'h006;
  localparam logic [2:0] STATE_SHN_NORMAL = 3'd3;

  // The normal shutdown is the one csh_regs takes acknowledges in, which
  // starts two cycles before HWSTAT shows it
  wire ack_write = bus_wr && (bus_addr == SHN_ACK_WORD) && bus_wdata[0];
  wire ack_refused = ack_write && mbox_held && shn_normal;

  a_mbox_held_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) mbox_nonempty |-> mbox_held)
  else $error("csh_fw_chk: mailbox holds an entry but is not marked held");

  a_mbox_held_taking :
  assert property (@(posedge clk) disable iff (!rst_n) prp_mbox_valid && prp_mbox_ready |-> mbox_held)
  else $error("csh_fw_chk: mailbox takes an entry but is not marked held");

  a_ack_refused :
  assert property (@(posedge clk) disable iff (!rst_n) ack_refused |=> !fw_shutdown_ack)
  else $error("csh_fw_chk: acknowledge passed on with the mailbox held in SHN_NORMAL");

  a_no_ack_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_write && shn_normal && ((mbox_count != '0) || (prp_mbox_valid && prp_mbox_ready)) |=>
                   !fw_shutdown_ack)
  else $error("csh_fw_chk: acknowledge passed on while the mailbox holds or takes an entry");

  a_ack_refused_event :
  assert property (@(posedge clk) disable iff (!rst_n) ack_refused |=> shn_normal_evt)
  else $error("csh_fw_chk: refused acknowledge did not raise SHN_NORMAL");

  a_ack_passed :
  assert property (@(posedge clk) disable iff (!rst_n) ack_write && !ack_refused |=> fw_shutdown_ack)
  else $error("csh_fw_chk: acknowledge write not passed on");

  a_ack_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) fw_shutdown_ack |-> $past(
      ack_write && !ack_refused
  ))
  else $error("csh_fw_chk: shutdown acknowledge without an accepted SHN_ACK write");

  c_ack_refused_entry :
  cover property (@(posedge clk) disable iff (!rst_n) ack_refused && mbox_nonempty);

  c_ack_refused_writing :
  cover property (@(posedge clk) disable iff (!rst_n) ack_refused && !mbox_nonempty);

  c_ack_held_outside_normal :
  cover property (@(posedge clk) disable iff (!rst_n) ack_write && mbox_held && !shn_normal);

  c_ack_refused_before_hwstat :
  cover property (@(posedge clk) disable iff (!rst_n) ack_refused && (hwstat != STATE_SHN_NORMAL));

  c_ack_held_after_disable :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ack_write && mbox_held && !shn_normal && (hwstat == STATE_SHN_NORMAL));

  // ----------------------------------------------------------------------------
  // Pulses and tie-offs
  // ----------------------------------------------------------------------------
  a_shutdown_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fw_shutdown_ack |=> !fw_shutdown_ack)
  else $error("csh_fw_chk: shutdown acknowledge longer than one cycle");

  a_no_msix_window :
  assert property (@(posedge clk) !fw_msixrd_valid)
  else $error("csh_fw_chk: MSI-X read issued without a firmware window");

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !fw_irq)
  else $error("csh_fw_chk: fw_irq asserted in reset");

  // ----------------------------------------------------------------------------
  // Coverage
  // ----------------------------------------------------------------------------
  c_mbox_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(mbox_count) == DEPTH);

  c_mbox_waits_full :
  cover property (@(posedge clk) disable iff (!rst_n) prp_mbox_valid && 32'(mbox_count) == DEPTH);

  c_apb_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n)
                  apb_psel && apb_penable && !apb_pready ##1 apb_psel && apb_penable && !apb_pready);

  c_dma_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(dma_outstanding) == DEPTH);

  c_cpl_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) fw_cpl_valid && !fw_cpl_ready);

  c_abort_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) fw_beabort_valid && !fw_beabort_ready);

  c_abort_kind_cid :
  cover property (@(posedge clk) disable iff (!rst_n)
                  fw_beabort_valid && fw_beabort_ready && fw_beabort_kind == 2'd0);

  c_abort_kind_sq :
  cover property (@(posedge clk) disable iff (!rst_n)
                  fw_beabort_valid && fw_beabort_ready && fw_beabort_kind == 2'd1);

  c_abort_kind_all :
  cover property (@(posedge clk) disable iff (!rst_n)
                  fw_beabort_valid && fw_beabort_ready && fw_beabort_kind == 2'd2);

  c_irq_rises :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(fw_irq));

endmodule
