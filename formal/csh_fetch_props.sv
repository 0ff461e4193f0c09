// ============================================================================
// csh_fetch_props.sv
// Fetch pointer, slot and count row properties
// ============================================================================

module csh_fetch_props #(
    parameter int NUM_QUEUES = 33,
    parameter int NUM_CTX    = 256,
    parameter int ROW_AW     = 6,
    parameter int QID_W      = 6,
    parameter int QPTR_W     = 12,
    parameter int CNT_W      = 9,
    parameter int ROW_W      = 23,
    parameter int ISSUED_LSB = 14,
    parameter int PEND_W     = 4,
    parameter int SLOTS      = 32,
    parameter int SEQ_W      = 16,
    parameter int SQE_W      = 512
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_QUEUES-1:0] row_ready,
    input logic                  create,
    input logic [QID_W-1:0]      create_qid,

    // Pick and its reads
    input logic                  pick,
    input logic [QID_W-1:0]      pick_qid,
    input logic                  pick_rd,
    input logic [QPTR_W-1:0]     tail_rd,
    input logic                  row_pick,
    input logic [QID_W-1:0]      row_qid,
    input logic [QPTR_W-1:0]     row_size,
    input logic                  c2_valid,
    input logic [QID_W-1:0]      c2_qid,
    input logic [QPTR_W-1:0]     c2_ptr,
    input logic [CNT_W-1:0]      c2_issued,
    input logic [PEND_W-1:0]     pend,

    // Pick row RAM
    input logic                  row_ren,
    input logic [ROW_AW-1:0]     row_raddr,
    input logic [ROW_W-1:0]      row_rdata,
    input logic                  row_wen,
    input logic [ROW_AW-1:0]     row_waddr,
    input logic [ROW_W-1:0]      row_wdata,
    input logic [ROW_W-1:0]      row_wmask,

    // Retired count RAM
    input logic                  retired_ren,
    input logic [ROW_AW-1:0]     retired_raddr,
    input logic [CNT_W-1:0]      retired_rdata,
    input logic                  retired_wen,
    input logic [ROW_AW-1:0]     retired_waddr,
    input logic [CNT_W-1:0]      retired_wdata,

    // Issued count copy RAM
    input logic                  issued_ren,
    input logic [ROW_AW-1:0]     issued_raddr,
    input logic [CNT_W-1:0]      issued_rdata,
    input logic                  issued_wen,
    input logic [ROW_AW-1:0]     issued_waddr,
    input logic [CNT_W-1:0]      issued_wdata,

    // Retire stage R1
    input logic                  r1_valid,
    input logic [QID_W-1:0]      r1_qid,
    input logic [CNT_W-1:0]      r1_retired,
    input logic [CNT_W-1:0]      r1_issued,

    // Counts and flags
    input logic [CNT_W-1:0]      credits,
    input logic [NUM_QUEUES-1:0] owed,
    input logic [NUM_QUEUES-1:0] sq_idle,

    // Staging ring and output
    input logic [SLOTS-1:0]       ring_rsv,
    input logic [SLOTS*QID_W-1:0] ring_sqid_flat,
    input logic                   pop,
    input logic [QID_W-1:0]       pop_sqid,
    input logic                   leave,
    input logic [QPTR_W-1:0]      leave_slot,
    input logic                   cmd_valid,
    input logic                   cmd_ready,
    input logic [QID_W-1:0]       cmd_sqid,
    input logic [QPTR_W-1:0]      cmd_slot,
    input logic [SEQ_W-1:0]       cmd_seq,
    input logic [SQE_W-1:0]       cmd_sqe
);

  localparam int PTR_LSB = 0;

  // Entries from b forward to a in a queue of size_field + 1 entries
  function automatic logic [QPTR_W:0] span(input logic [QPTR_W-1:0] a, input logic [QPTR_W-1:0] b,
                                           input logic [QPTR_W-1:0] size_field);
    span = (a >= b) ? ({1'b0, a} - {1'b0, b}) : ({1'b0, a} + {1'b0, size_field} + 1'b1 - {1'b0, b});
  endfunction

  // ----------------------------------------------------------------------------
  // Queue size seen on row reads
  // ----------------------------------------------------------------------------
  // The unit keeps no size of its own, so the checker learns it from the first
  // row read after creation and checks the queue from then on.
  logic [NUM_QUEUES*QPTR_W-1:0] size_q;
  logic [NUM_QUEUES-1:0]        known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q  <= '0;
      known_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (create && (create_qid == QID_W'(q))) begin
          known_q[q] <= 1'b0;
        end else if (row_pick && (row_qid == QID_W'(q))) begin
          known_q[q]               <= 1'b1;
          size_q[q*QPTR_W+:QPTR_W] <= row_size;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Consumed head and last tail read
  // ----------------------------------------------------------------------------
  // An entry is consumed when it leaves the staging ring or is dropped there.
  // The tail of a pick is read in the pick cycle and lands a cycle later.
  logic [NUM_QUEUES*QPTR_W-1:0] head_q;
  logic [NUM_QUEUES*QPTR_W-1:0] tail_seen_q;
  logic [QID_W-1:0]             pick_qid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_qid_q <= '0;
    end else if (pick) begin
      pick_qid_q <= pick_qid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= '0;
      tail_seen_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (create && (create_qid == QID_W'(q))) begin
          head_q[q*QPTR_W+:QPTR_W]      <= '0;
          tail_seen_q[q*QPTR_W+:QPTR_W] <= '0;
        end else begin
          if (pop && (pop_sqid == QID_W'(q))) begin
            head_q[q*QPTR_W+:QPTR_W] <= (head_q[q*QPTR_W+:QPTR_W] == size_q[q*QPTR_W+:QPTR_W]) ? '0 :
                                        head_q[q*QPTR_W+:QPTR_W] + 1'b1;
          end
          if (pick_rd && (pick_qid_q == QID_W'(q))) begin
            tail_seen_q[q*QPTR_W+:QPTR_W] <= tail_rd;
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Reference rows
  // ----------------------------------------------------------------------------
  // Each RAM row as last written, to check the rows read back and the copies
  // kept in other rows. The RAMs have no reset, so a row counts only once
  // written.
  logic [NUM_QUEUES*ROW_W-1:0] ref_row_q;
  logic [NUM_QUEUES*CNT_W-1:0] ref_retired_q;
  logic [NUM_QUEUES*CNT_W-1:0] ref_issued_q;
  logic [NUM_QUEUES-1:0]       row_written_q;
  logic [NUM_QUEUES-1:0]       retired_written_q;
  logic [NUM_QUEUES-1:0]       issued_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_written_q     <= '0;
      retired_written_q <= '0;
      issued_written_q  <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (row_wen && (row_waddr == ROW_AW'(q)) && (&row_wmask)) begin
          row_written_q[q] <= 1'b1;
        end
        if (retired_wen && (retired_waddr == ROW_AW'(q))) begin
          retired_written_q[q] <= 1'b1;
        end
        if (issued_wen && (issued_waddr == ROW_AW'(q))) begin
          issued_written_q[q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (row_wen && (row_waddr == ROW_AW'(q))) begin
        ref_row_q[q*ROW_W+:ROW_W] <= (ref_row_q[q*ROW_W+:ROW_W] & ~row_wmask) | (row_wdata & row_wmask);
      end
      if (retired_wen && (retired_waddr == ROW_AW'(q))) begin
        ref_retired_q[q*CNT_W+:CNT_W] <= retired_wdata;
      end
      if (issued_wen && (issued_waddr == ROW_AW'(q))) begin
        ref_issued_q[q*CNT_W+:CNT_W] <= issued_wdata;
      end
    end
  end

  // Reads return the row before any write in the read cycle
  logic             row_check_q;
  logic [ROW_W-1:0] row_expect_q;
  logic             retired_check_q;
  logic [CNT_W-1:0] retired_expect_q;
  logic             issued_check_q;
  logic [CNT_W-1:0] issued_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_check_q     <= 1'b0;
      retired_check_q <= 1'b0;
      issued_check_q  <= 1'b0;
    end else begin
      row_check_q     <= row_ren && row_written_q[row_raddr];
      retired_check_q <= retired_ren && retired_written_q[retired_raddr];
      issued_check_q  <= issued_ren && issued_written_q[issued_raddr];
    end
  end

  always_ff @(posedge clk) begin
    if (row_ren) begin
      row_expect_q <= ref_row_q[row_raddr*ROW_W+:ROW_W];
    end
    if (retired_ren) begin
      retired_expect_q <= ref_retired_q[retired_raddr*CNT_W+:CNT_W];
    end
    if (issued_ren) begin
      issued_expect_q <= ref_issued_q[issued_raddr*CNT_W+:CNT_W];
    end
  end

  a_row_read :
  assert property (@(posedge clk) !rst_n || !row_check_q || (row_rdata == row_expect_q));

  a_retired_read :
  assert property (@(posedge clk) !rst_n || !retired_check_q || (retired_rdata == retired_expect_q));

  a_issued_read :
  assert property (@(posedge clk) !rst_n || !issued_check_q || (issued_rdata == issued_expect_q));

  // ----------------------------------------------------------------------------
  // Row read-modify-write
  // ----------------------------------------------------------------------------
  // A pick reads its row and writes it back at C2, and a retirement reads its
  // counts at R0 and writes at R1. The values used at the write must be the
  // rows as they are now, whatever was written in between.
  wire [ROW_W-1:0] c2_row = ref_row_q[c2_qid[ROW_AW-1:0]*ROW_W+:ROW_W];

  a_c2_row_fresh :
  assert property (@(posedge clk) !rst_n || !c2_valid ||
      ((c2_ptr == c2_row[PTR_LSB+:QPTR_W]) && (c2_issued == c2_row[ISSUED_LSB+:CNT_W])));

  a_r1_retired_fresh :
  assert property (@(posedge clk) !rst_n || !r1_valid ||
      (r1_retired == ref_retired_q[r1_qid[ROW_AW-1:0]*CNT_W+:CNT_W]));

  a_r1_issued_fresh :
  assert property (@(posedge clk) !rst_n || !r1_valid ||
      (r1_issued == ref_issued_q[r1_qid[ROW_AW-1:0]*CNT_W+:CNT_W]));

  a_credit_pend :
  assert property (@(posedge clk) !rst_n || (32'(credits) >= 32'(pend)));

  // ----------------------------------------------------------------------------
  // Counts kept in rows
  // ----------------------------------------------------------------------------
  // In-flight entries of an SQ are its issued count less its retired count. A
  // retirement in R1 has already returned its credit.
  logic [31:0] inflight_sum;

  always_comb begin
    inflight_sum = 32'(credits) - 32'(r1_valid);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (row_ready[q]) begin
        inflight_sum = inflight_sum + 32'(CNT_W'(ref_issued_q[q*CNT_W+:CNT_W] - ref_retired_q[q*CNT_W+:CNT_W]));
      end
    end
  end

  a_credit_sum :
  assert property (@(posedge clk) !rst_n || (inflight_sum == 32'(NUM_CTX)));

  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q++) begin : g_queue
      wire [QPTR_W-1:0] size      = size_q[q*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] tail      = tail_seen_q[q*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] ptr       = ref_row_q[q*ROW_W+PTR_LSB+:QPTR_W];
      wire [CNT_W-1:0]  issued    = ref_row_q[q*ROW_W+ISSUED_LSB+:CNT_W];
      wire [CNT_W-1:0]  copy      = ref_issued_q[q*CNT_W+:CNT_W];
      wire [CNT_W-1:0]  retired   = ref_retired_q[q*CNT_W+:CNT_W];
      wire [QPTR_W-1:0] head      = head_q[q*QPTR_W+:QPTR_W];
      wire              ready     = row_ready[q];
      wire              known     = ready && known_q[q] && (tail <= size);
      wire [CNT_W-1:0]  inflight  = copy - retired;

      // ------------------------------------------------------------------------
      // Count rows
      // ------------------------------------------------------------------------
      a_ready_written :
      assert property (@(posedge clk) !rst_n || !ready ||
          (row_written_q[q] && retired_written_q[q] && issued_written_q[q]));

      a_issued_copy :
      assert property (@(posedge clk) !rst_n || !ready || (copy == issued));

      a_owed_exact :
      assert property (@(posedge clk) !rst_n || !ready || (owed[q] == (copy != retired)));

      a_inflight_max :
      assert property (@(posedge clk) !rst_n || !ready || (32'(inflight) <= NUM_CTX));

      // ------------------------------------------------------------------------
      // Head, fetch pointer and tail order
      // ------------------------------------------------------------------------
      a_ptr_range :
      assert property (@(posedge clk) !rst_n || !known || ((ptr <= size) && (head <= size)));

      a_head_ptr_tail :
      assert property (@(posedge clk) !rst_n || !known || (span(ptr, head, size) <= span(tail, head, size)));

      // Entries leave the ring with the slot at the consumed head of their SQ
      a_slot_head :
      assert property (@(posedge clk) !rst_n || !leave || (pop_sqid != QID_W'(q)) ||
          (known_q[q] && (leave_slot == head)));

      // ------------------------------------------------------------------------
      // Idle only with nothing in flight
      // ------------------------------------------------------------------------
      logic in_ring;
      always_comb begin
        in_ring = 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          if (ring_rsv[s] && (ring_sqid_flat[s*QID_W+:QID_W] == QID_W'(q))) begin
            in_ring = 1'b1;
          end
        end
      end

      a_idle_ring :
      assert property (@(posedge clk) !rst_n || !(sq_idle[q] && in_ring));

      a_idle_cmd :
      assert property (@(posedge clk) !rst_n || !(sq_idle[q] && cmd_valid && (cmd_sqid == QID_W'(q))));
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Command handshake
  // ----------------------------------------------------------------------------
  logic             stall_q;
  logic [QID_W-1:0] stall_sqid_q;
  logic [QPTR_W-1:0] stall_slot_q;
  logic [SEQ_W-1:0] stall_seq_q;
  logic [SQE_W-1:0] stall_sqe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= cmd_valid && !cmd_ready;
    end
  end

  always_ff @(posedge clk) begin
    stall_sqid_q <= cmd_sqid;
    stall_slot_q <= cmd_slot;
    stall_seq_q  <= cmd_seq;
    stall_sqe_q  <= cmd_sqe;
  end

  a_cmd_hold :
  assert property (@(posedge clk) !rst_n || !stall_q ||
      (cmd_valid && (cmd_sqid == stall_sqid_q) && (cmd_slot == stall_slot_q) && (cmd_seq == stall_seq_q) &&
       (cmd_sqe == stall_sqe_q)));

  // The SQ ID names a queue even while no entry is offered
  a_cmd_sqid :
  assert property (@(posedge clk) !rst_n || (32'(cmd_sqid) < NUM_QUEUES));

endmodule
