// ============================================================================
// csh_irq_agg_chk.sv
// Checker bound into csh_irq_agg
// ============================================================================

module csh_irq_agg_chk #(
    parameter int NUM_QUEUES  = 33,
    parameter int TOKEN_DEPTH = 4,
    parameter int SEQ_W       = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cpl_irq_valid,
    input logic                  cpl_irq_ready,
    input logic [5:0]            cpl_irq_cqid,
    input logic                  cpl_cqe_valid,
    input logic                  cpl_cqe_ready,
    input logic                  irq_token_valid,
    input logic                  irq_token_ready,
    input logic                  irq_token_timed,
    input logic [5:0]            irq_token_qid,
    input logic                  irq_qrd_valid,
    input logic                  irq_qrd_ready,
    input logic [5:0]            irq_qrd_qid,
    input logic                  qctx_irq_rd_valid,
    input logic                  qctx_evt_valid,
    input logic [2:0]            qctx_evt_op,
    input logic [5:0]            qctx_evt_qid,
    input logic                  irq_token_push,
    input logic                  irq_token_in_ready,
    input logic [2:0]            irq_token_count,
    input logic [2:0]            irq_reserved_q,
    input logic                  irq_rq_fire,
    input logic                  irq_rq_load,
    input logic                  irq_pend_in_ready,
    input logic                  irq_pend_valid,
    input logic                  irq_valid_s1,
    input logic                  irq_kind_s1,
    input logic [5:0]            irq_qid_s1,
    input logic                  irq_ien_s1,
    input logic                  irq_send_s1,
    input logic                  irq_inc_s1,
    input logic                  irq_fire_s1,
    input logic                  irq_tick_q,
    input logic [NUM_QUEUES-1:0] irq_due_q,
    input logic [NUM_QUEUES-1:0] irq_cover_q,
    input logic [NUM_QUEUES-1:0] irq_queued_q,
    input logic                  irq_due_busy_q,
    input logic [NUM_QUEUES-1:0] irq_armed_q,
    input logic                  irq_sweep_ren,
    input logic [5:0]            irq_sweep_qid_q,
    input logic                  irq_sweep_valid_s1,
    input logic                  irq_sweep_hit_s1,
    input logic                  irq_expire_s1,
    input logic                  irq_fwd_hit_s1,
    input logic                  irq_arm_s1
);

  `include "csh_msg.vh"

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(6)
  ) u_cpl_irq_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cpl_irq_valid),
      .ready(cpl_irq_ready),
      .data (cpl_irq_cqid)
  );

  csh_vr_chk #(
      .WIDTH(6)
  ) u_qrd_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(irq_qrd_valid),
      .ready(irq_qrd_ready),
      .data (irq_qrd_qid)
  );

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cpl_irq_ready)
  else $error("csh_irq_agg_chk: notification ready in reset");

  // ----------------------------------------------------------------------------
  // FIFOs and credits
  // ----------------------------------------------------------------------------
  a_token_room :
  assert property (@(posedge clk) disable iff (!rst_n) irq_token_push |-> irq_token_in_ready)
  else $error("csh_irq_agg_chk: token pushed into a full FIFO");

  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) irq_rq_fire |-> irq_pend_in_ready)
  else $error("csh_irq_agg_chk: row request without tracking room");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_irq_rd_valid |-> irq_pend_valid)
  else $error("csh_irq_agg_chk: row answer without a request");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (int'(irq_reserved_q) + int'(irq_token_count)) <= TOKEN_DEPTH)
  else $error("csh_irq_agg_chk: reservations exceed the token FIFO");

  a_reserved_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) irq_valid_s1 |-> (irq_reserved_q != 0))
  else $error("csh_irq_agg_chk: answer without a reservation");

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0({irq_send_s1, irq_inc_s1, irq_fire_s1}))
  else $error("csh_irq_agg_chk: more than one outcome for one answer");

  a_due_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) irq_fire_s1 |-> irq_due_busy_q)
  else $error("csh_irq_agg_chk: timed message without a due request");

  // ----------------------------------------------------------------------------
  // Armed bits and the sweep
  // ----------------------------------------------------------------------------
  a_admin_never_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_armed_q[0])
  else $error("csh_irq_agg_chk: admin CQ armed");

  a_armed_not_due :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_armed_q & irq_due_q) == '0)
  else $error("csh_irq_agg_chk: CQ both armed and due");

  a_cover_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ((irq_armed_q | irq_due_q) & irq_cover_q) == '0)
  else $error("csh_irq_agg_chk: CQ covered by a timed message while armed or due");

  a_queued_covers :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_queued_q & ~irq_cover_q) == '0)
  else $error("csh_irq_agg_chk: queued mark without a cover");

  a_sweep_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(irq_sweep_qid_q) < NUM_QUEUES)
  else $error("csh_irq_agg_chk: sweep pointer out of range");

  a_expire_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) irq_expire_s1 |-> irq_sweep_valid_s1)
  else $error("csh_irq_agg_chk: expiry without a deadline read");

  // Cycles each armed CQ has waited for its deadline read
  int unsigned sweep_wait[NUM_QUEUES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) sweep_wait[q] <= 0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!irq_armed_q[q] || (irq_sweep_ren && int'(irq_sweep_qid_q) == q)) begin
          sweep_wait[q] <= 0;
        end else begin
          sweep_wait[q] <= sweep_wait[q] + 1;
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_sweep
    a_sweep_period :
    assert property (@(posedge clk) disable iff (!rst_n)
                     irq_armed_q[q] |-> (sweep_wait[q] < NUM_QUEUES))
    else $error("csh_irq_agg_chk: armed CQ %0d not swept within %0d cycles", q, NUM_QUEUES);
  end

  // ----------------------------------------------------------------------------
  // Entries ahead of a timed message
  // ----------------------------------------------------------------------------
  // Entries and answers are counted here without wrapping. Each timed token
  // records the entries queued ahead of it, and an answer of its CQ is covered
  // exactly when its entry is one of those, or the token has not been queued.
  logic                            answer;
  logic                            entry_take;
  logic                            token_take;
  logic            [NUM_QUEUES-1:0] clear;
  longint unsigned                 entries;
  longint unsigned                 answers;
  bit              [NUM_QUEUES-1:0] timed_open;
  bit              [NUM_QUEUES-1:0] placed;
  longint unsigned                 ahead      [NUM_QUEUES];

  assign answer     = irq_valid_s1 && (irq_kind_s1 == 1'b0);
  assign entry_take = cpl_cqe_valid && cpl_cqe_ready;
  assign token_take = irq_token_valid && irq_token_ready;

  always_comb begin
    clear = '0;
    if (qctx_evt_valid && qctx_evt_op == CSH_QOP_INVALIDATE) begin
      clear = '1;
    end else if (qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_CQ || qctx_evt_op == CSH_QOP_DELETE_CQ) &&
                 int'(qctx_evt_qid) < NUM_QUEUES) begin
      clear[qctx_evt_qid] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries    <= 0;
      answers    <= 0;
      timed_open <= '0;
      placed     <= '0;
    end else begin
      if (entry_take) entries <= entries + 1;
      if (answer) answers <= answers + 1;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (clear[q]) begin
          timed_open[q] <= 1'b0;
          placed[q]     <= 1'b0;
        end else if (irq_fire_s1 && int'(irq_qid_s1) == q) begin
          timed_open[q] <= 1'b1;
          placed[q]     <= 1'b0;
        end else if (token_take && irq_token_timed && int'(irq_token_qid) == q && timed_open[q]) begin
          placed[q] <= 1'b1;
          ahead[q]  <= entries;
        end
      end
    end
  end

  // Covered by an answered timed message of the same CQ
  logic signalled;
  assign signalled = timed_open[irq_qid_s1] && (!placed[irq_qid_s1] || answers < ahead[irq_qid_s1]);

  a_answer_after_entry :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> (answers < entries))
  else $error("csh_irq_agg_chk: notification answered before its CQ entry was queued");

  a_flight_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) (entries - answers) < (64'd1 << SEQ_W))
  else $error("csh_irq_agg_chk: more entries in flight than the sequence width holds");

  a_one_queue_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_take && token_take))
  else $error("csh_irq_agg_chk: CQ entry and token queued in one cycle");

  a_covered_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   answer && irq_ien_s1 && !irq_due_q[irq_qid_s1] |->
                   (signalled == !(irq_send_s1 || irq_inc_s1)))
  else $error("csh_irq_agg_chk: CQ %0d entry %0d decided against its timed message", irq_qid_s1, answers);

  a_cover_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
                   answer |-> (irq_cover_q[irq_qid_s1] == signalled))
  else $error("csh_irq_agg_chk: cover bit of CQ %0d disagrees with the queued entries", irq_qid_s1);

  // ----------------------------------------------------------------------------
  // Coverage
  // ----------------------------------------------------------------------------
  c_threshold : cover property (@(posedge clk) disable iff (!rst_n) irq_send_s1);
  c_count     : cover property (@(posedge clk) disable iff (!rst_n) irq_inc_s1);
  c_timer     : cover property (@(posedge clk) disable iff (!rst_n) irq_fire_s1);
  c_due_many  : cover property (@(posedge clk) disable iff (!rst_n) $countones(irq_due_q) > 1);
  c_tick      : cover property (@(posedge clk) disable iff (!rst_n) irq_tick_q);
  c_expire    : cover property (@(posedge clk) disable iff (!rst_n) irq_expire_s1);
  c_forward   : cover property (@(posedge clk) disable iff (!rst_n) irq_fwd_hit_s1 && irq_inc_s1);
  c_arm       : cover property (@(posedge clk) disable iff (!rst_n) irq_arm_s1);
  c_sweep_meets_notify : cover property (@(posedge clk) disable iff (!rst_n)
                                         irq_sweep_valid_s1 && irq_sweep_hit_s1);
  c_cover_waiting : cover property (@(posedge clk) disable iff (!rst_n)
                                    answer && irq_ien_s1 && signalled && !placed[irq_qid_s1]);
  c_cover_queued : cover property (@(posedge clk) disable iff (!rst_n)
                                   answer && irq_ien_s1 && signalled && placed[irq_qid_s1]);
  c_credit_out : cover property (@(posedge clk) disable iff (!rst_n)
                                 (int'(irq_reserved_q) + int'(irq_token_count)) == TOKEN_DEPTH);

endmodule
