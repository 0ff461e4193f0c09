// ============================================================================
// csh_fetch_ring_props.sv
// Staging ring order and entry ID properties
// ============================================================================

module csh_fetch_ring_props #(
    parameter int SLOTS  = 32,
    parameter int SLOT_W = 5,
    parameter int PTR_W  = 6,
    parameter int N_W    = 4,
    parameter int N_MAX  = 8,
    parameter int QID_W  = 6,
    parameter int QPTR_W = 12,
    parameter int SEQ_W  = 16,
    parameter int SQE_W  = 512
) (
    input logic              clk,
    input logic              rst_n,

    // Reservations from C2
    input logic              rsv_valid,
    input logic [N_W-1:0]    rsv_n,
    input logic [QID_W-1:0]  rsv_sqid,
    input logic [QPTR_W-1:0] rsv_ptr,
    input logic [PTR_W-1:0]  free,

    // Ring state
    input logic [SLOTS-1:0]  rsv,
    input logic [PTR_W-1:0]  head,
    input logic [PTR_W-1:0]  tail,

    // Consumption
    input logic              leave,
    input logic              drop,
    input logic [QID_W-1:0]  drop_sqid,
    input logic              drop_ready,

    // Offered entry
    input logic              cmd_valid,
    input logic              cmd_ready,
    input logic [QID_W-1:0]  cmd_sqid,
    input logic [QPTR_W-1:0] cmd_slot,
    input logic [SEQ_W-1:0]  cmd_seq,
    input logic [SEQ_W-1:0]  seq_next,
    input logic [SQE_W-1:0]  cmd_sqe
);

  // ----------------------------------------------------------------------------
  // Reservation rule
  // ----------------------------------------------------------------------------
  m_rsv_count :
  assume property (@(posedge clk) !rst_n || !rsv_valid ||
      ((rsv_n != '0) && (32'(rsv_n) <= N_MAX) && (32'(rsv_n) <= 32'(free))));

  // ----------------------------------------------------------------------------
  // Expected SQ ID and slot of every reserved entry
  // ----------------------------------------------------------------------------
  logic [SLOTS*QID_W-1:0]  expect_sqid_q;
  logic [SLOTS*QPTR_W-1:0] expect_slot_q;
  logic [SEQ_W-1:0]        expect_seq_q;
  wire  [SLOT_W-1:0]       head_slot = head[SLOT_W-1:0];
  wire  [SLOT_W-1:0]       tail_slot = tail[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (rsv_valid && (32'(SLOT_W'(SLOT_W'(s) - tail_slot)) < 32'(rsv_n))) begin
        expect_sqid_q[s*QID_W+:QID_W]   <= rsv_sqid;
        expect_slot_q[s*QPTR_W+:QPTR_W] <= rsv_ptr + QPTR_W'(SLOT_W'(SLOT_W'(s) - tail_slot));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_seq_q <= '0;
    end else if (leave) begin
      expect_seq_q <= expect_seq_q + 1'b1;
    end
  end

  wire [QID_W-1:0]  head_sqid = expect_sqid_q[head_slot*QID_W+:QID_W];
  wire [QPTR_W-1:0] head_slot_expect = expect_slot_q[head_slot*QPTR_W+:QPTR_W];

  // ----------------------------------------------------------------------------
  // Pops in ring order
  // ----------------------------------------------------------------------------
  wire [PTR_W-1:0] used = tail - head;

  a_used_max :
  assert property (@(posedge clk) !rst_n || (32'(used) <= SLOTS));

  a_free_used :
  assert property (@(posedge clk) !rst_n || (32'(free) + 32'(used) == SLOTS));

  a_pop_reserved :
  assert property (@(posedge clk) !rst_n || !(leave || drop) || (rsv[head_slot] && (used != '0)));

  a_pop_one :
  assert property (@(posedge clk) !rst_n || !(leave && drop));

  a_leave_empty :
  assert property (@(posedge clk) !rst_n || !leave || !cmd_valid);

  a_drop_ready :
  assert property (@(posedge clk) !rst_n || !drop || drop_ready);

  a_drop_sqid :
  assert property (@(posedge clk) !rst_n || !drop || (drop_sqid == head_sqid));

  // ----------------------------------------------------------------------------
  // Offered entry
  // ----------------------------------------------------------------------------
  logic              offer_q;
  logic [QID_W-1:0]  offer_sqid_q;
  logic [QPTR_W-1:0] offer_slot_q;
  logic [SEQ_W-1:0]  offer_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= leave;
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      offer_sqid_q <= head_sqid;
      offer_slot_q <= head_slot_expect;
      offer_seq_q  <= expect_seq_q;
    end
  end

  // The entry leaving the ring is offered with the SQ ID and slot of its own
  // reservation and the next sequence number
  a_offer_ids :
  assert property (@(posedge clk) !rst_n || !offer_q ||
      (cmd_valid && (cmd_sqid == offer_sqid_q) && (cmd_slot == offer_slot_q) && (cmd_seq == offer_seq_q)));

  a_seq_next :
  assert property (@(posedge clk) !rst_n || (seq_next == expect_seq_q));

  logic              stall_q;
  logic [QID_W-1:0]  stall_sqid_q;
  logic [QPTR_W-1:0] stall_slot_q;
  logic [SEQ_W-1:0]  stall_seq_q;
  logic [SQE_W-1:0]  stall_sqe_q;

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

  a_out_hold :
  assert property (@(posedge clk) !rst_n || !stall_q ||
      (cmd_valid && (cmd_sqid == stall_sqid_q) && (cmd_slot == stall_slot_q) && (cmd_seq == stall_seq_q) &&
       (cmd_sqe == stall_sqe_q)));

endmodule
