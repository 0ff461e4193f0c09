// ============================================================================
// csh_cpl_chk.sv
// Checker bound into csh_cpl
// ============================================================================

module csh_cpl_chk #(
    parameter int NUM_QUEUES = 33,
    parameter int NUM_CTX    = 256
) (
    input logic                  clk,
    input logic                  rst_n,

    // Records in
    input logic                  cmd_cpl_valid,
    input logic                  cmd_cpl_ready,
    input logic [7:0]            cmd_cpl_ctx,
    input logic [5:0]            cmd_cpl_sqid,
    input logic [15:0]           cmd_cpl_cid,
    input logic [14:0]           cmd_cpl_status,
    input logic [31:0]           cmd_cpl_dw0,
    input logic [31:0]           cmd_cpl_dw1,
    input logic [11:0]           cmd_cpl_slot,
    input logic [15:0]           cmd_cpl_seq,
    input logic [11:0]           cmd_cpl_head_slot,

    // Head doorbells
    input logic                  regs_cq_db_valid,
    input logic                  regs_cq_db_ready,
    input logic [5:0]            regs_cq_db_qid,
    input logic [11:0]           regs_cq_db_value,
    input logic                  cpl_cq_db_done_valid,
    input logic                  cpl_cq_db_done_ok,

    // Entries, frees and notifications out
    input logic                  cpl_cqe_valid,
    input logic                  cpl_cqe_ready,
    input logic [63:0]           cpl_cqe_addr,
    input logic [127:0]          cpl_cqe_data,
    input logic                  cpl_irq_valid,
    input logic                  cpl_irq_ready,
    input logic [5:0]            cpl_irq_cqid,
    input logic                  cpl_qrd_valid,
    input logic                  cpl_qrd_ready,
    input logic [5:0]            cpl_qrd_qid,
    input logic                  cpl_free_valid,
    input logic [7:0]            cpl_free_ctx,
    input logic [5:0]            cpl_free_sqid,
    input logic                  cpl_idle,

    // Queue events and set-up rows
    input logic [NUM_QUEUES-1:0] qctx_cq_valid,
    input logic                  qctx_evt_valid,
    input logic [2:0]            qctx_evt_op,
    input logic [5:0]            qctx_evt_qid,
    input logic                  cq_size_land,
    input logic [5:0]            cq_size_qid,
    input logic [11:0]           cq_size_value,
    input logic                  sq_size_land,
    input logic [5:0]            sq_size_qid,
    input logic [11:0]           sq_size_value,

    // Internal
    input logic [NUM_QUEUES-1:0] cpl_sq_busy_q,
    input logic [NUM_QUEUES-1:0] cpl_cq_parked_q,
    input logic [NUM_QUEUES-1:0] cpl_grant,
    input logic                  cpl_setup_fire,
    input logic                  cpl_db_fire,
    input logic                  cpl_link_fire,
    input logic                  cpl_pick_fire,
    input logic                  cpl_pick_want,
    input logic                  cpl_abort_s1,
    input logic                  cpl_park_s2,
    input logic                  cpl_out_push,
    input logic                  cpl_out_in_ready,
    input logic                  cpl_impl_s2,
    input logic [5:0]            cpl_cq_s2,
    input logic [5:0]            cpl_sq_s2,
    input logic [7:0]            cpl_ctx_s2,
    input logic [11:0]           cpl_tail_s2,
    input logic                  cpl_phase_s2,
    input logic [127:0]          cpl_entry_s2,
    input logic                  cpl_out_valid,
    input logic                  cpl_out_impl,
    input logic                  cpl_out_pop,
    input logic [7:0]            cpl_out_ctx,
    input logic                  cpl_irq_push,
    input logic                  cpl_irq_in_ready
);

  localparam logic [2:0] OP_CREATE_SQ = 3'd0;
  localparam logic [2:0] OP_CREATE_CQ = 3'd1;

  // Distance from a to b going forward on a ring of n entries
  function automatic int ring(int a, int b, int n);
    return (n == 0) ? 0 : (b - a + n) % n;
  endfunction

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(8 + 6 + 16 + 15 + 32 + 32 + 12 + 16 + 12)
  ) u_cmd_cpl_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_cpl_valid),
      .ready(cmd_cpl_ready),
      .data ({cmd_cpl_ctx, cmd_cpl_sqid, cmd_cpl_cid, cmd_cpl_status, cmd_cpl_dw0, cmd_cpl_dw1,
              cmd_cpl_slot, cmd_cpl_seq, cmd_cpl_head_slot})
  );

  csh_vr_chk #(
      .WIDTH(6 + 12)
  ) u_cq_db_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_cq_db_valid),
      .ready(regs_cq_db_ready),
      .data ({regs_cq_db_qid, regs_cq_db_value})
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
  assert property (@(posedge clk) !rst_n |-> !cmd_cpl_ready && !cpl_free_valid && !regs_cq_db_ready &&
                                            !cpl_cq_db_done_valid)
  else $error("csh_cpl_chk: ready, free or verdict active in reset");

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
  logic [11:0]        shadow_slot [NUM_CTX];
  logic [11:0]        shadow_stamp[NUM_CTX];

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
        shadow_slot[cmd_cpl_ctx] <= cmd_cpl_slot;
        shadow_stamp[cmd_cpl_ctx] <= cmd_cpl_head_slot;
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
                   cqe_take |-> held_q[cpl_out_ctx] &&
                                cpl_cqe_data[111:96] == shadow_cid[cpl_out_ctx] &&
                                cpl_cqe_data[95:80] == {10'd0, shadow_sqid[cpl_out_ctx]} &&
                                cpl_cqe_data[127:113] == shadow_sts[cpl_out_ctx] &&
                                cpl_cqe_data[63:0] == shadow_dw[cpl_out_ctx])
  else $error("csh_cpl_chk: CQ entry does not match its record");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_idle |-> held_q == '0)
  else $error("csh_cpl_chk: idle while a record is held");

  // ----------------------------------------------------------------------------
  // Row pipeline
  // ----------------------------------------------------------------------------
  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0({cpl_setup_fire, cpl_db_fire, cpl_link_fire, cpl_pick_fire}))
  else $error("csh_cpl_chk: two operations issued in one cycle");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cpl_grant))
  else $error("csh_cpl_chk: more than one SQ granted");

  a_no_link_on_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> !cpl_sq_busy_q[cmd_cpl_sqid])
  else $error("csh_cpl_chk: record linked onto a list in the row pipeline");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_out_push |-> cpl_out_in_ready)
  else $error("csh_cpl_chk: output queue pushed without a reserved place");

  a_notify_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_irq_push |-> cpl_irq_in_ready)
  else $error("csh_cpl_chk: notification pushed into a full FIFO");

  a_implicit_silent :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_out_valid && cpl_out_impl |-> !cpl_cqe_valid)
  else $error("csh_cpl_chk: implicit completion posted");

  a_free_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_out_pop |=> cpl_free_valid)
  else $error("csh_cpl_chk: entry left the output queue without a free");

  // ----------------------------------------------------------------------------
  // CQ shadow: size, tail, phase and head doorbell value
  // ----------------------------------------------------------------------------
  int          cq_n     [NUM_QUEUES];
  int          cq_tail  [NUM_QUEUES];
  bit          cq_phase [NUM_QUEUES];
  int          cq_head  [NUM_QUEUES];

  // doorbells between handshake and verdict
  int          db_qid   [$];
  int          db_value [$];
  bit          db_gone  [$];

  wire db_take  = regs_cq_db_valid && regs_cq_db_ready;
  wire post_cq  = cpl_out_push && !cpl_impl_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_qid.delete();
      db_value.delete();
      db_gone.delete();
      for (int q = 0; q < NUM_QUEUES; q++) begin
        cq_n[q]     <= 0;
        cq_tail[q]  <= 0;
        cq_phase[q] <= 1'b1;
        cq_head[q]  <= 0;
      end
    end else begin
      if (cpl_cq_db_done_valid && db_qid.size() > 0) begin
        if (cpl_cq_db_done_ok && !db_gone[0]) cq_head[db_qid[0]] <= db_value[0];
        void'(db_qid.pop_front());
        void'(db_value.pop_front());
        void'(db_gone.pop_front());
      end
      if (db_take) begin
        db_qid.push_back(int'(regs_cq_db_qid));
        db_value.push_back(int'(regs_cq_db_value));
        db_gone.push_back(!qctx_cq_valid[regs_cq_db_qid]);
      end
      if (post_cq) begin
        if (cq_tail[cpl_cq_s2] + 1 == cq_n[cpl_cq_s2]) begin
          cq_tail[cpl_cq_s2]  <= 0;
          cq_phase[cpl_cq_s2] <= !cq_phase[cpl_cq_s2];
        end else begin
          cq_tail[cpl_cq_s2] <= cq_tail[cpl_cq_s2] + 1;
        end
      end
      if (cq_size_land) cq_n[cq_size_qid] <= int'(cq_size_value) + 1;
      if (qctx_evt_valid && qctx_evt_op == OP_CREATE_CQ) begin
        cq_tail[qctx_evt_qid]  <= 0;
        cq_phase[qctx_evt_qid] <= 1'b1;
        cq_head[qctx_evt_qid]  <= 0;
      end
    end
  end

  a_no_post_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_cq |-> cq_n[cpl_cq_s2] > 0 &&
                               (cq_tail[cpl_cq_s2] + 1) % cq_n[cpl_cq_s2] != cq_head[cpl_cq_s2])
  else $error("csh_cpl_chk: CQ %0d entry claimed while (tail + 1) mod size equals the head", cpl_cq_s2);

  a_tail_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_cq |-> int'(cpl_tail_s2) == cq_tail[cpl_cq_s2] &&
                               cpl_phase_s2 == cq_phase[cpl_cq_s2])
  else $error("csh_cpl_chk: CQ %0d entry at the wrong tail or phase", cpl_cq_s2);

  a_verdict_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_cq_db_done_valid |-> db_qid.size() > 0)
  else $error("csh_cpl_chk: doorbell verdict without a doorbell");

  a_verdict_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_cq_db_done_valid && db_qid.size() > 0 |->
                   cpl_cq_db_done_ok == (db_gone[0] ||
                                         ring(cq_head[db_qid[0]], db_value[0], cq_n[db_qid[0]]) <=
                                         ring(cq_head[db_qid[0]], cq_tail[db_qid[0]], cq_n[db_qid[0]])))
  else $error("csh_cpl_chk: doorbell verdict disagrees with the posted entries");

  a_verdicts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) db_qid.size() <= 3)
  else $error("csh_cpl_chk: doorbell left without a verdict");

  // ----------------------------------------------------------------------------
  // SQ head copy shadow
  // ----------------------------------------------------------------------------
  int          sq_n      [NUM_QUEUES];
  int          sq_copy   [NUM_QUEUES];
  int          sq_shown  [NUM_QUEUES];
  longint      sq_moved  [NUM_QUEUES];
  longint      ctx_moved [NUM_CTX];
  int          ctx_ahead [NUM_CTX];

  wire        post_sq    = cpl_out_push && !cpl_impl_s2;
  wire [11:0] post_sqhd  = cpl_entry_s2[75:64];
  wire [11:0] post_slot  = shadow_slot[cpl_ctx_s2];
  wire [11:0] post_stamp = shadow_stamp[cpl_ctx_s2];
  wire        link_sq    = cmd_take && (sq_n[cmd_cpl_sqid] != 0);
  int         link_copy;
  int         link_step;
  longint     post_moved;

  always_comb begin
    link_copy  = (sq_n[cmd_cpl_sqid] == 0) ? 0 : (int'(cmd_cpl_head_slot) + 1) % sq_n[cmd_cpl_sqid];
    link_step  = ring(sq_copy[cmd_cpl_sqid], link_copy, sq_n[cmd_cpl_sqid]);
    post_moved = sq_moved[cpl_sq_s2] - ctx_moved[cpl_ctx_s2] + longint'(ctx_ahead[cpl_ctx_s2]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_QUEUES; s++) begin
        sq_n[s]     <= 0;
        sq_copy[s]  <= 0;
        sq_shown[s] <= 0;
        sq_moved[s] <= 0;
      end
    end else begin
      if (cmd_take) begin
        sq_copy[cmd_cpl_sqid]  <= link_copy;
        sq_moved[cmd_cpl_sqid] <= sq_moved[cmd_cpl_sqid] + longint'(link_step);
        ctx_moved[cmd_cpl_ctx] <= sq_moved[cmd_cpl_sqid] + longint'(link_step);
        ctx_ahead[cmd_cpl_ctx] <= ring(int'(cmd_cpl_slot), int'(cmd_cpl_head_slot), sq_n[cmd_cpl_sqid]);
      end
      if (post_sq) sq_shown[cpl_sq_s2] <= int'(post_sqhd);
      if (sq_size_land) sq_n[sq_size_qid] <= int'(sq_size_value) + 1;
      if (qctx_evt_valid && qctx_evt_op == OP_CREATE_SQ) begin
        sq_copy[qctx_evt_qid]  <= 0;
        sq_shown[qctx_evt_qid] <= 0;
      end
    end
  end

  a_sqhd_is_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_sq |-> int'(post_sqhd) == sq_copy[cpl_sq_s2])
  else $error("csh_cpl_chk: SQ %0d entry reports head %0d, newest stamp gives %0d", cpl_sq_s2, post_sqhd,
              sq_copy[cpl_sq_s2]);

  // Other records can report heads past this one's stamp while it waits, so
  // the host may refill its slot and the SQ may lap it. The head is followed
  // as a count of entries from the slot after the record's own, which must
  // land on the head reported.
  a_sqhd_past_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_sq && sq_n[cpl_sq_s2] != 0 |->
                     longint'(post_sqhd) == (longint'(post_slot) + 1 + post_moved) % longint'(sq_n[cpl_sq_s2]))
  else $error("csh_cpl_chk: SQ %0d entry of slot %0d, stamp %0d, reports head %0d", cpl_sq_s2, post_slot,
              post_stamp, post_sqhd);

  // Every copy lies ahead of the last reported head, so a link that moves the
  // copy closer to it has moved it backwards
  a_head_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_sq |-> ring(sq_shown[cmd_cpl_sqid], sq_copy[cmd_cpl_sqid], sq_n[cmd_cpl_sqid]) <=
                               ring(sq_shown[cmd_cpl_sqid], link_copy, sq_n[cmd_cpl_sqid]))
  else $error("csh_cpl_chk: SQ %0d head copy moved back from %0d to %0d", cmd_cpl_sqid,
              sq_copy[cmd_cpl_sqid], link_copy);

  // ----------------------------------------------------------------------------
  // Coverage
  // ----------------------------------------------------------------------------
  c_park        : cover property (@(posedge clk) disable iff (!rst_n) cpl_park_s2);
  c_abort       : cover property (@(posedge clk) disable iff (!rst_n) cpl_abort_s1);
  c_implicit    : cover property (@(posedge clk) disable iff (!rst_n) cpl_out_push && cpl_impl_s2);
  c_wrap        : cover property (@(posedge clk) disable iff (!rst_n) post_cq && !cpl_phase_s2);
  c_pick_waits  : cover property (@(posedge clk) disable iff (!rst_n) cpl_pick_want && cpl_link_fire);
  c_db_waits    : cover property (@(posedge clk) disable iff (!rst_n) regs_cq_db_valid && !regs_cq_db_ready);
  c_db_refused  : cover property (@(posedge clk) disable iff (!rst_n) cpl_cq_db_done_valid && !cpl_cq_db_done_ok);
  c_db_parked   : cover property (@(posedge clk) disable iff (!rst_n) db_take && cpl_cq_parked_q[regs_cq_db_qid]);
  c_stamp_ahead : cover property (@(posedge clk) disable iff (!rst_n) cmd_take && cmd_cpl_head_slot != cmd_cpl_slot);
  c_cqe_stall   : cover property (@(posedge clk) disable iff (!rst_n) cpl_cqe_valid && !cpl_cqe_ready);
  c_irq_stall   : cover property (@(posedge clk) disable iff (!rst_n) cpl_irq_valid && !cpl_irq_ready);

endmodule
