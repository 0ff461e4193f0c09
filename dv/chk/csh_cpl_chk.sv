// ============================================================================
// csh_cpl_chk.sv
// Checker bound into csh_cpl
// ============================================================================

module csh_cpl_chk #(
    parameter int NUM_QUEUES = 33,
    parameter int NUM_CTX    = 256
) (
    input logic                       clk,
    input logic                       rst_n,

    // Records in
    input logic                       cmd_cpl_valid,
    input logic                       cmd_cpl_ready,
    input logic [7:0]                 cmd_cpl_ctx,
    input logic [5:0]                 cmd_cpl_sqid,
    input logic [15:0]                cmd_cpl_cid,
    input logic [14:0]                cmd_cpl_status,
    input logic [31:0]                cmd_cpl_dw0,
    input logic [31:0]                cmd_cpl_dw1,

    // Entries, frees and notifications out
    input logic                       cpl_cqe_valid,
    input logic                       cpl_cqe_ready,
    input logic [63:0]                cpl_cqe_addr,
    input logic [127:0]               cpl_cqe_data,
    input logic                       cpl_irq_valid,
    input logic                       cpl_irq_ready,
    input logic [5:0]                 cpl_irq_cqid,
    input logic                       cpl_qrd_valid,
    input logic                       cpl_qrd_ready,
    input logic [5:0]                 cpl_qrd_qid,
    input logic                       cpl_free_valid,
    input logic [7:0]                 cpl_free_ctx,
    input logic [5:0]                 cpl_free_sqid,
    input logic                       cpl_idle,

    // Queue state
    input logic [NUM_QUEUES*12-1:0]   cpl_cq_tail_flat,
    input logic [NUM_QUEUES*12-1:0]   regs_cq_head_flat,
    input logic                       qctx_evt_valid,
    input logic [2:0]                 qctx_evt_op,
    input logic [5:0]                 qctx_evt_qid,

    // Internal
    input logic [NUM_QUEUES-1:0]      cpl_cq_phase_q,
    input logic [NUM_QUEUES-1:0]      cpl_cq_busy_q,
    input logic [NUM_QUEUES-1:0]      cpl_cq_parked_q,
    input logic [NUM_QUEUES-1:0]      cpl_cq_recheck_q,
    input logic [NUM_QUEUES-1:0]      cpl_sq_busy_q,
    input logic [NUM_QUEUES-1:0]      cpl_grant,
    input logic                       cpl_pick_fire,
    input logic                       cpl_pick_want,
    input logic                       cpl_ap_take,
    input logic                       cpl_ap_join,
    input logic                       cpl_valid_s3,
    input logic                       cpl_impl_s3,
    input logic                       cpl_done_s3,
    input logic                       cpl_post_s3,
    input logic [5:0]                 cpl_cq_s3,
    input logic [7:0]                 cpl_ctx_s3,
    input logic [11:0]                cpl_next_tail_s3,
    input logic                       cpl_wrap_s3,
    input logic                       cpl_retry_s2,
    input logic                       cpl_park_s2,
    input logic                       cpl_irq_push,
    input logic                       cpl_irq_in_ready
);

  localparam logic [2:0] OP_CREATE_CQ = 3'd1;

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(8 + 6 + 16 + 15 + 32 + 32)
  ) u_cmd_cpl_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_cpl_valid),
      .ready(cmd_cpl_ready),
      .data ({cmd_cpl_ctx, cmd_cpl_sqid, cmd_cpl_cid, cmd_cpl_status, cmd_cpl_dw0, cmd_cpl_dw1})
  );

  csh_vr_chk #(
      .WIDTH(64 + 128)
  ) u_cqe_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cpl_cqe_valid),
      .ready(cpl_cqe_ready),
      .data ({cpl_cqe_addr, cpl_cqe_data})
  );

  csh_vr_chk #(
      .WIDTH(6)
  ) u_irq_vr (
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
      .valid(cpl_qrd_valid),
      .ready(cpl_qrd_ready),
      .data (cpl_qrd_qid)
  );

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_cpl_ready && !cpl_free_valid)
  else $error("csh_cpl_chk: ready or free active in reset");

  // ----------------------------------------------------------------------------
  // Record ownership shadow
  // ----------------------------------------------------------------------------
  wire cmd_take = cmd_cpl_valid && cmd_cpl_ready;
  wire cqe_take = cpl_cqe_valid && cpl_cqe_ready;

  logic [NUM_CTX-1:0] held_q;
  logic [5:0]         shadow_sqid [NUM_CTX];
  logic [15:0]        shadow_cid  [NUM_CTX];
  logic [14:0]        shadow_sts  [NUM_CTX];
  logic [63:0]        shadow_dw   [NUM_CTX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (cpl_free_valid) held_q[cpl_free_ctx] <= 1'b0;
      if (cmd_take) begin
        held_q[cmd_cpl_ctx]      <= 1'b1;
        shadow_sqid[cmd_cpl_ctx] <= cmd_cpl_sqid;
        shadow_cid[cmd_cpl_ctx]  <= cmd_cpl_cid;
        shadow_sts[cmd_cpl_ctx]  <= cmd_cpl_status;
        shadow_dw[cmd_cpl_ctx]   <= {cmd_cpl_dw1, cmd_cpl_dw0};
      end
    end
  end

  a_no_double_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_take |-> !held_q[cmd_cpl_ctx] ||
                                (cpl_free_valid && cpl_free_ctx == cmd_cpl_ctx))
  else $error("csh_cpl_chk: record for a context that is already held");

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_free_valid |-> held_q[cpl_free_ctx])
  else $error("csh_cpl_chk: context freed that is not held");

  a_free_sqid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_free_valid |-> shadow_sqid[cpl_free_ctx] == cpl_free_sqid)
  else $error("csh_cpl_chk: free carries the wrong SQ");

  a_entry_matches_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_take |-> held_q[cpl_ctx_s3] &&
                                cpl_cqe_data[111:96] == shadow_cid[cpl_ctx_s3] &&
                                cpl_cqe_data[95:80] == {10'd0, shadow_sqid[cpl_ctx_s3]} &&
                                cpl_cqe_data[127:113] == shadow_sts[cpl_ctx_s3] &&
                                cpl_cqe_data[63:0] == shadow_dw[cpl_ctx_s3])
  else $error("csh_cpl_chk: CQ entry does not match its record");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_idle |-> held_q == '0)
  else $error("csh_cpl_chk: idle while a record is held");

  // ----------------------------------------------------------------------------
  // Claim pipeline
  // ----------------------------------------------------------------------------
  a_not_full_at_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_take |-> cpl_next_tail_s3 != regs_cq_head_flat[cpl_cq_s3*12+:12])
  else $error("csh_cpl_chk: CQ slot claimed while the CQ is full");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cpl_grant))
  else $error("csh_cpl_chk: more than one SQ granted");

  a_busy_parked_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_cq_busy_q & cpl_cq_parked_q) == '0)
  else $error("csh_cpl_chk: CQ busy and parked");

  a_no_append_in_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_ap_take |-> !cpl_sq_busy_q[cmd_cpl_sqid])
  else $error("csh_cpl_chk: record linked onto a list in the claim pipeline");

  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(cpl_ap_take && cpl_pick_fire))
  else $error("csh_cpl_chk: append and pick in one cycle");

  a_notify_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_irq_push |-> cpl_irq_in_ready)
  else $error("csh_cpl_chk: notification pushed into a full FIFO");

  a_implicit_silent :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid_s3 && cpl_impl_s3 |-> !cpl_cqe_valid)
  else $error("csh_cpl_chk: implicit completion posted");

  a_free_follows_done :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_done_s3 |=> cpl_free_valid)
  else $error("csh_cpl_chk: claim without a free");

  // ----------------------------------------------------------------------------
  // Tail and phase per CQ
  // ----------------------------------------------------------------------------
  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q++) begin : g_cq
      wire        create = qctx_evt_valid && qctx_evt_op == OP_CREATE_CQ && qctx_evt_qid == q;
      wire        post   = cpl_post_s3 && cpl_cq_s3 == q;
      wire [11:0] tail   = cpl_cq_tail_flat[q*12+:12];

      // previous-cycle copies, registered here rather than sampled with $past
      logic        post_q;
      logic        create_q;
      logic        wrap_q;
      logic [11:0] tail_q;
      logic [11:0] next_q;
      logic        phase_q;

      always_ff @(posedge clk) begin
        post_q   <= post;
        create_q <= create;
        wrap_q   <= cpl_wrap_s3;
        tail_q   <= tail;
        next_q   <= cpl_next_tail_s3;
        phase_q  <= cpl_cq_phase_q[q];
      end

      a_tail_moves_on_post :
      assert property (@(posedge clk) disable iff (!rst_n)
                       tail != tail_q |-> post_q || create_q)
      else $error("csh_cpl_chk: CQ %0d tail moved without a CQ entry handshake", q);

      a_tail_next :
      assert property (@(posedge clk) disable iff (!rst_n)
                       post_q && !create_q |-> tail == next_q)
      else $error("csh_cpl_chk: CQ %0d tail advanced to the wrong slot", q);

      a_phase_at_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
                       cpl_cq_phase_q[q] != phase_q |-> (post_q && wrap_q) || create_q)
      else $error("csh_cpl_chk: CQ %0d phase changed away from a wrap", q);

      a_phase_flips :
      assert property (@(posedge clk) disable iff (!rst_n)
                       post_q && wrap_q && !create_q |-> cpl_cq_phase_q[q] != phase_q)
      else $error("csh_cpl_chk: CQ %0d phase did not flip at the wrap", q);

      a_wrap_to_zero :
      assert property (@(posedge clk) disable iff (!rst_n) post && cpl_wrap_s3 |-> cpl_next_tail_s3 == 0)
      else $error("csh_cpl_chk: CQ %0d wrapped to a nonzero slot", q);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Coverage
  // ----------------------------------------------------------------------------
  c_park        : cover property (@(posedge clk) disable iff (!rst_n) cpl_park_s2);
  c_retry       : cover property (@(posedge clk) disable iff (!rst_n) cpl_retry_s2);
  c_implicit    : cover property (@(posedge clk) disable iff (!rst_n) cpl_done_s3 && cpl_impl_s3);
  c_wrap        : cover property (@(posedge clk) disable iff (!rst_n) cpl_post_s3 && cpl_wrap_s3);
  c_join        : cover property (@(posedge clk) disable iff (!rst_n) cpl_ap_take && cpl_ap_join);
  c_pick_waits  : cover property (@(posedge clk) disable iff (!rst_n) cpl_pick_want && cpl_ap_take);
  c_recheck_set : cover property (@(posedge clk) disable iff (!rst_n) (cpl_cq_recheck_q & cpl_cq_busy_q) != '0);
  c_cqe_stall   : cover property (@(posedge clk) disable iff (!rst_n) cpl_cqe_valid && !cpl_cqe_ready);
  c_irq_stall   : cover property (@(posedge clk) disable iff (!rst_n) cpl_irq_valid && !cpl_irq_ready);

endmodule
