// ============================================================================
// csh_fetch_chk.sv
// Submission fetch assertions
// ============================================================================

module csh_fetch_chk #(
    parameter int NUM_QUEUES = 33,
    parameter int NUM_CTX    = 256,
    parameter int IO_LIMIT   = 248,
    parameter int QID_W      = 6,
    parameter int QPTR_W     = 12,
    parameter int CNT_W      = 9,
    parameter int N_W        = 4,
    parameter int PEND_W     = 4,
    parameter int CREDIT_W   = 10,
    parameter int RING_W     = 6
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        fetch_hrd_valid,
    input logic                        fetch_hrd_ready,
    input logic [63:0]                 fetch_hrd_addr,
    input logic [4:0]                  fetch_hrd_beats,
    input logic [9:0]                  fetch_hrd_cookie,
    input logic                        fetch_cmd_valid,
    input logic                        fetch_cmd_ready,
    input logic [QID_W-1:0]            fetch_cmd_sqid,
    input logic [15:0]                 fetch_cmd_seq,
    input logic                        fetch_qrd_valid,
    input logic                        fetch_qrd_ready,
    input logic [QID_W-1:0]            fetch_qrd_qid,
    input logic                        c2_issue,
    input logic [N_W-1:0]              c2_n,
    input logic                        hrdq_in_ready,
    input logic [CNT_W-1:0]            credits,
    input logic [CNT_W-1:0]            io_count,
    input logic [NUM_QUEUES-1:0]       busy,
    input logic                        pick,
    input logic [QID_W-1:0]            pick_qid,
    input logic [NUM_QUEUES-1:0]       row_ready,
    input logic                        create,
    input logic [QID_W-1:0]            create_qid,
    input logic [QID_W-1:0]            c2_qid,
    input logic [QPTR_W-1:0]           c2_ptr,
    input logic [QPTR_W-1:0]           c2_ptr_new,
    input logic [QPTR_W-1:0]           c2_size,
    input logic                        c2_pick,
    input logic                        sqt_rd_valid,
    input logic [QPTR_W-1:0]           sqt_rd_data,
    input logic                        row_pick,
    input logic                        pickd_in_ready,
    input logic                        pickd_out_valid,
    input logic                        free_valid,
    input logic [QID_W-1:0]            free_sqid,
    input logic                        drop_valid,
    input logic [QID_W-1:0]            drop_sqid,
    input logic                        r1_valid,
    input logic [QID_W-1:0]            r1_qid,
    input logic [CNT_W-1:0]            r1_issued,
    input logic [CNT_W-1:0]            r1_retired_new,
    input logic [NUM_QUEUES-1:0]       sq_idle,
    input logic                        fetch_idle,
    input logic                        ring_leave,
    input logic [QID_W-1:0]            ring_head_sqid,
    input logic [QPTR_W-1:0]           fetch_cmd_slot,
    input logic                        wrr,
    input logic [PEND_W-1:0]           pend,
    input logic [RING_W-1:0]           ring_free,
    input logic [CNT_W-1:0]            ring_held,
    input logic [CNT_W-1:0]            io_left,
    input logic [N_W-1:0]              c2_queue_n,
    input logic                        c2_allowed,
    input logic [NUM_QUEUES-1:0]       active,
    input logic [NUM_QUEUES-1:0]       cls_urgent,
    input logic [NUM_QUEUES-1:0]       cls_high,
    input logic [NUM_QUEUES-1:0]       cls_medium,
    input logic [NUM_QUEUES-1:0]       cls_low,
    input logic [CREDIT_W-1:0]         high_credit,
    input logic [CREDIT_W-1:0]         medium_credit,
    input logic [CREDIT_W-1:0]         low_credit
);

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(.WIDTH(64 + 5 + 10)) u_hrd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_hrd_valid),
      .ready(fetch_hrd_ready),
      .data ({fetch_hrd_addr, fetch_hrd_beats, fetch_hrd_cookie})
  );

  csh_vr_chk #(.WIDTH(QID_W + 16)) u_cmd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_cmd_valid),
      .ready(fetch_cmd_ready),
      .data ({fetch_cmd_sqid, fetch_cmd_seq})
  );

  csh_vr_chk #(.WIDTH(QID_W)) u_qrd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_qrd_valid),
      .ready(fetch_qrd_ready),
      .data (fetch_qrd_qid)
  );

  // ----------------------------------------------------------------------------
  // Read shape
  // ----------------------------------------------------------------------------
  a_hrd_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_hrd_valid |-> (fetch_hrd_beats >= 5'd2) && (fetch_hrd_beats <= 5'd16) && !fetch_hrd_beats[0])
  else $error("csh_fetch_chk: SQ read of %0d beats", fetch_hrd_beats);

  a_hrd_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_hrd_valid |-> ({1'b0, fetch_hrd_addr[11:0]} + {3'd0, fetch_hrd_beats, 5'd0}) <= 13'h1000)
  else $error("csh_fetch_chk: SQ read crosses 4 KiB");

  a_hrd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_hrd_valid |-> (fetch_hrd_addr[5:0] == 6'd0))
  else $error("csh_fetch_chk: SQ read not entry aligned");

  // ----------------------------------------------------------------------------
  // Reservation invariants
  // ----------------------------------------------------------------------------
  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) c2_issue |-> hrdq_in_ready)
  else $error("csh_fetch_chk: issue with the read FIFO full");

  a_issue_n :
  assert property (@(posedge clk) disable iff (!rst_n) c2_issue |-> (c2_n >= 1) && (c2_n <= 8))
  else $error("csh_fetch_chk: issue of %0d entries", c2_n);

  a_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credits) <= NUM_CTX)
  else $error("csh_fetch_chk: %0d credits above the context count", credits);

  a_io_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(io_count) <= IO_LIMIT)
  else $error("csh_fetch_chk: %0d I/O commands in flight above the limit", io_count);

  a_pick_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> !busy[pick_qid])
  else $error("csh_fetch_chk: SQ %0d picked while busy", pick_qid);

  // ----------------------------------------------------------------------------
  // In-flight counts
  // ----------------------------------------------------------------------------
  // Counted here from issues, frees and drops as they happen, and compared
  // with the issued and retired rows when a retirement reads them
  logic [CNT_W-1:0] count_q[NUM_QUEUES];
  logic [31:0]      count_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) count_q[q] <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        count_q[q] <= count_q[q] + ((c2_issue && (c2_qid == QID_W'(q))) ? CNT_W'(c2_n) : '0) -
                      CNT_W'(free_valid && (free_sqid == QID_W'(q))) -
                      CNT_W'(drop_valid && (drop_sqid == QID_W'(q)));
      end
    end
  end

  always_comb begin
    count_sum = 32'(credits);
    for (int q = 0; q < NUM_QUEUES; q++) count_sum += 32'(count_q[q]);
  end

  a_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n) count_sum == NUM_CTX)
  else $error("csh_fetch_chk: credits and in-flight counts add up to %0d", count_sum);

  a_free_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> (count_q[free_sqid] != '0))
  else $error("csh_fetch_chk: free for SQ %0d with nothing in flight", free_sqid);

  a_drop_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> (count_q[drop_sqid] != '0))
  else $error("csh_fetch_chk: drop for SQ %0d with nothing in flight", drop_sqid);

  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> !free_valid)
  else $error("csh_fetch_chk: drop and free in one cycle");

  a_retire_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      r1_valid |-> (CNT_W'(r1_issued - r1_retired_new) == count_q[r1_qid]))
  else $error("csh_fetch_chk: SQ %0d rows give %0d in flight, counted %0d", r1_qid,
              CNT_W'(r1_issued - r1_retired_new), count_q[r1_qid]);

  a_issue_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n) c2_issue |-> row_ready[c2_qid])
  else $error("csh_fetch_chk: issue to SQ %0d before its rows are cleared", c2_qid);

  a_free_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> row_ready[free_sqid])
  else $error("csh_fetch_chk: free for SQ %0d before its rows are cleared", free_sqid);

  genvar queue_index;
  generate
    for (queue_index = 0; queue_index < NUM_QUEUES; queue_index++) begin : g_queue
      a_inflight_bound :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q[queue_index]) <= NUM_CTX)
      else $error("csh_fetch_chk: SQ %0d in-flight count out of range", queue_index);

      a_idle_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          sq_idle[queue_index] |-> (count_q[queue_index] == '0))
      else $error("csh_fetch_chk: SQ %0d idle with %0d in flight", queue_index, count_q[queue_index]);
    end
  endgenerate

  // An entry counts for the drain from its issue until the parser takes it,
  // when its context takes over, so no idle cycle falls in between
  int unsigned staged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= 0;
    end else begin
      staged_q <= staged_q + (c2_issue ? 32'(c2_n) : 0) - ((ring_leave || drop_valid) ? 1 : 0);
    end
  end

  a_idle_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_idle |-> (staged_q == 0) && !fetch_cmd_valid)
  else $error("csh_fetch_chk: idle with %0d entries in the ring and entry offered %0b", staged_q, fetch_cmd_valid);

  // ----------------------------------------------------------------------------
  // Fetch pointer order and slot indices
  // ----------------------------------------------------------------------------
  // Each issue starts where the last one of its SQ ended, and the entries leave
  // the ring with the slots they were read from, in reservation order
  logic [QPTR_W-1:0]     next_ptr_q[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] next_known_q;
  logic [QPTR_W-1:0]     tail_fifo[$];
  logic                  tail_wait_q;
  logic [QPTR_W-1:0]     tail_read;
  logic [QID_W+QPTR_W-1:0] slot_fifo[$];
  logic                  slot_check_q;
  logic [QID_W+QPTR_W-1:0] slot_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_known_q <= '0;
      slot_check_q <= 1'b0;
      slot_fifo.delete();
    end else begin
      if (c2_issue) begin
        next_ptr_q[c2_qid]   <= c2_ptr_new;
        next_known_q[c2_qid] <= 1'b1;
        for (int k = 0; k < 32'(c2_n); k++) slot_fifo.push_back({c2_qid, c2_ptr + QPTR_W'(k)});
      end
      if (create) next_known_q[create_qid] <= 1'b0;
      slot_check_q <= 1'b0;
      if (ring_leave || drop_valid) begin
        if (slot_fifo.size() == 0) begin
          $error("csh_fetch_chk: entry leaves the ring with no issue behind it");
        end else begin
          slot_expect_q <= slot_fifo.pop_front();
          slot_check_q  <= ring_leave;
        end
      end
    end
  end

  // Tails as read on the regs port, one per pick, in pick order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_wait_q <= 1'b0;
      tail_fifo.delete();
    end else begin
      tail_wait_q <= sqt_rd_valid;
      if (c2_pick) void'(tail_fifo.pop_front());
      if (tail_wait_q) tail_fifo.push_back(sqt_rd_data);
    end
  end

  assign tail_read = (tail_fifo.size() != 0) ? tail_fifo[0] : '0;

  a_tail_known :
  assert property (@(posedge clk) disable iff (!rst_n) c2_pick |-> (tail_fifo.size() != 0))
  else $error("csh_fetch_chk: pick reaches C2 without a tail read");

  a_pickd_room :
  assert property (@(posedge clk) disable iff (!rst_n) tail_wait_q |-> pickd_in_ready)
  else $error("csh_fetch_chk: pick data FIFO full");

  a_pickd_ready :
  assert property (@(posedge clk) disable iff (!rst_n) row_pick |-> pickd_out_valid)
  else $error("csh_fetch_chk: pick row returned before its RAM data");

  a_ptr_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      c2_issue && next_known_q[c2_qid] |-> (c2_ptr == next_ptr_q[c2_qid]))
  else $error("csh_fetch_chk: SQ %0d issue at slot %0d, last issue ended at %0d", c2_qid, c2_ptr,
              next_ptr_q[c2_qid]);

  a_ptr_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n) c2_issue |-> (c2_ptr <= c2_size) && (c2_ptr_new <= c2_size))
  else $error("csh_fetch_chk: SQ %0d pointer outside its queue", c2_qid);

  // Entries from the pointer to the tail as read, in a queue of c2_size + 1
  logic [QPTR_W:0] tail_span;
  assign tail_span = (tail_read >= c2_ptr) ? ({1'b0, tail_read} - {1'b0, c2_ptr}) :
                     ({1'b0, tail_read} + {1'b0, c2_size} + 1'b1 - {1'b0, c2_ptr});

  a_read_tail :
  assert property (@(posedge clk) disable iff (!rst_n) c2_issue |-> ((QPTR_W + 1)'(c2_n) <= tail_span))
  else $error("csh_fetch_chk: SQ %0d read of %0d entries past the tail", c2_qid, c2_n);

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_check_q |-> ({fetch_cmd_sqid, fetch_cmd_slot} == slot_expect_q))
  else $error("csh_fetch_chk: entry of SQ %0d at slot %0d, expected SQ %0d slot %0d", fetch_cmd_sqid,
              fetch_cmd_slot, slot_expect_q[QPTR_W+:QID_W], slot_expect_q[QPTR_W-1:0]);

  // ----------------------------------------------------------------------------
  // Arbitration
  // ----------------------------------------------------------------------------
  logic [NUM_QUEUES-1:0] io_mask;
  logic                  urgent_waiting;
  logic                  pick_weighted;

  assign io_mask        = {{(NUM_QUEUES - 1) {1'b1}}, 1'b0};
  assign urgent_waiting = |(active & cls_urgent & io_mask);
  assign pick_weighted  = pick && wrr && (pick_qid != '0) && !cls_urgent[pick_qid];

  a_pend_contexts :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credits) >= 32'(pend))
  else $error("csh_fetch_chk: %0d picks in flight hold %0d contexts", pend, credits);

  // Picks in flight hold ring slots for a burst each, so the ring never cuts a read
  a_ring_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ring_free) >= 32'(ring_held))
  else $error("csh_fetch_chk: picks in flight hold %0d ring slots with %0d free", ring_held, ring_free);

  a_ring_fits :
  assert property (@(posedge clk) disable iff (!rst_n) c2_pick |-> 32'(c2_n) <= 32'(ring_free))
  else $error("csh_fetch_chk: read of %0d entries with %0d ring slots free", c2_n, ring_free);

  // Only an admin pick taking the last I/O credit leaves a pick empty
  a_pick_fetches :
  assert property (@(posedge clk) disable iff (!rst_n)
      c2_pick && c2_allowed && (c2_queue_n != '0) &&
      ((c2_qid == '0) || (32'(io_left) >= 32'(pend) + 32'(pick)))
      |-> (c2_n != '0))
  else $error("csh_fetch_chk: pick of SQ %0d with entries reaches C2 and fetches none", c2_qid);

  a_pick_not_created :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick && create && (pick_qid == create_qid)))
  else $error("csh_fetch_chk: SQ %0d picked in the cycle of its Create SQ", pick_qid);

  a_admin_first :
  assert property (@(posedge clk) disable iff (!rst_n) pick && wrr && (pick_qid != '0) |-> !active[0])
  else $error("csh_fetch_chk: SQ %0d picked while the admin SQ holds entries", pick_qid);

  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n) pick_weighted |-> !urgent_waiting)
  else $error("csh_fetch_chk: weighted SQ %0d picked while an urgent SQ holds entries", pick_qid);

  a_class_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_weighted |-> (cls_high[pick_qid] && !high_credit[CREDIT_W-1] && (high_credit != '0)) ||
                        (cls_medium[pick_qid] && !medium_credit[CREDIT_W-1] && (medium_credit != '0)) ||
                        (cls_low[pick_qid] && !low_credit[CREDIT_W-1] && (low_credit != '0)))
  else $error("csh_fetch_chk: SQ %0d picked with its class out of credit", pick_qid);

  // Overdraw is bounded by the picks in flight, eight entries each
  a_credit_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      ($signed(high_credit) >= -64) && ($signed(medium_credit) >= -64) && ($signed(low_credit) >= -64))
  else $error("csh_fetch_chk: class credit below its bound");

  // ----------------------------------------------------------------------------
  // Coverage
  // ----------------------------------------------------------------------------
  c_full_burst : cover property (@(posedge clk) c2_issue && (c2_n == 8));
  c_io_limit   : cover property (@(posedge clk) 32'(io_count) == IO_LIMIT);
  c_issue_meets_retire : cover property (@(posedge clk) c2_issue && r1_valid && (r1_qid == c2_qid));
  c_retire_pair        : cover property (@(posedge clk) r1_valid && free_valid && (free_sqid == r1_qid));
  c_urgent_held        : cover property (@(posedge clk) wrr && urgent_waiting && !pick &&
                                                        (|(active & ~cls_urgent & io_mask)));
  c_class_overdraw     : cover property (@(posedge clk) high_credit[CREDIT_W-1] || medium_credit[CREDIT_W-1] ||
                                                        low_credit[CREDIT_W-1]);

endmodule
