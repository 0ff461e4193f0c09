// ============================================================================
// csh_fetch_props.sv
// Fetch pointer order and in-flight count properties
// ============================================================================

module csh_fetch_props #(
    parameter int NUM_QUEUES = 33,
    parameter int QID_W      = 6,
    parameter int QPTR_W     = 12,
    parameter int SLOTS      = 32
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [NUM_QUEUES-1:0]        row_ready,
    input logic                         create,
    input logic [QID_W-1:0]             create_qid,
    input logic                         row_pick,
    input logic [QID_W-1:0]             row_qid,
    input logic [QPTR_W-1:0]            row_size,
    input logic [NUM_QUEUES*QPTR_W-1:0] tail_flat,
    input logic [NUM_QUEUES*QPTR_W-1:0] ptr_flat,
    input logic [NUM_QUEUES*QPTR_W-1:0] head_flat,
    input logic [NUM_QUEUES-1:0]        sq_idle,
    input logic [SLOTS-1:0]             ring_rsv,
    input logic [SLOTS*QID_W-1:0]       ring_sqid_flat,
    input logic                         cmd_valid,
    input logic [QID_W-1:0]             cmd_sqid,
    input logic                         leave,
    input logic [QID_W-1:0]             leave_sqid,
    input logic [QPTR_W-1:0]            leave_slot
);

  // ----------------------------------------------------------------------------
  // Queue size seen on row reads
  // ----------------------------------------------------------------------------
  // The unit keeps no size of its own, so the checker learns it from the first
  // row read after creation and checks the queue from then on.
  logic [NUM_QUEUES*QPTR_W-1:0] size_q;
  logic [NUM_QUEUES-1:0]        size_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q       <= '0;
      size_known_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (create && (create_qid == QID_W'(q))) begin
          size_known_q[q] <= 1'b0;
        end else if (row_pick && (row_qid == QID_W'(q))) begin
          size_known_q[q]           <= 1'b1;
          size_q[q*QPTR_W+:QPTR_W] <= row_size;
        end
      end
    end
  end

  // Entries from b forward to a in a queue of size_field + 1 entries
  function automatic logic [QPTR_W:0] span(input logic [QPTR_W-1:0] a, input logic [QPTR_W-1:0] b,
                                           input logic [QPTR_W-1:0] size_field);
    span = (a >= b) ? ({1'b0, a} - {1'b0, b}) : ({1'b0, a} + {1'b0, size_field} + 1'b1 - {1'b0, b});
  endfunction

  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q++) begin : g_queue
      wire [QPTR_W-1:0] size = size_q[q*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] tail = tail_flat[q*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] ptr  = ptr_flat[q*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] head = head_flat[q*QPTR_W+:QPTR_W];
      wire              known = row_ready[q] && size_known_q[q] && (tail <= size);

      // ------------------------------------------------------------------------
      // Head, fetch pointer and tail order
      // ------------------------------------------------------------------------
      a_ptr_range :
      assert property (@(posedge clk) !rst_n || !known || ((ptr <= size) && (head <= size)));

      a_head_ptr_tail :
      assert property (@(posedge clk) !rst_n || !known || (span(ptr, head, size) <= span(tail, head, size)));

      // Entries leave the ring with the slot at the consumed head of their SQ
      a_slot_head :
      assert property (@(posedge clk) !rst_n || !known || !leave || (leave_sqid != QID_W'(q)) ||
          (leave_slot == head));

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

endmodule
