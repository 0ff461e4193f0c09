// ============================================================================
// csh_fetch_ring_formal.sv
// Staging ring proof wrapper and lemmas
// ============================================================================

module csh_fetch_ring_formal (
    input logic         clk,
    input logic         ring_rsv_valid,
    input logic [3:0]   ring_rsv_n,
    input logic [5:0]   ring_rsv_sqid,
    input logic [11:0]  ring_rsv_ptr,
    input logic         dma_fetch_rsp_valid,
    input logic [9:0]   dma_rsp_cookie,
    input logic [3:0]   dma_rsp_beat,
    input logic [255:0] dma_rsp_data,
    input logic         dma_rsp_err,
    input logic         fetch_cmd_ready,
    input logic         ring_drop_ready,
    input logic [4:0]   watch_slot
);

  localparam int SLOTS = 32;

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  always_comb begin
    if (!rst_n) begin
      assume (!ring_rsv_valid);
      assume (!dma_fetch_rsp_valid);
    end
  end

  // ----------------------------------------------------------------------------
  // Ring under proof
  // ----------------------------------------------------------------------------
  wire [4:0]   ring_rsv_slot;
  wire [5:0]   ring_free;
  wire         ring_empty;
  wire         fetch_cmd_valid;
  wire [511:0] fetch_cmd_sqe;
  wire [5:0]   fetch_cmd_sqid;
  wire [15:0]  fetch_cmd_seq;
  wire [11:0]  fetch_cmd_slot;
  wire [15:0]  fetch_seq_next;
  wire         ring_drop_valid;
  wire [5:0]   ring_drop_sqid;

  csh_fetch_ring u_ring (
      .clk                (clk),
      .rst_n              (rst_n),
      .ring_rsv_valid     (ring_rsv_valid),
      .ring_rsv_n         (ring_rsv_n),
      .ring_rsv_sqid      (ring_rsv_sqid),
      .ring_rsv_ptr       (ring_rsv_ptr),
      .ring_rsv_slot      (ring_rsv_slot),
      .ring_free          (ring_free),
      .ring_empty         (ring_empty),
      .dma_fetch_rsp_valid(dma_fetch_rsp_valid),
      .dma_rsp_cookie     (dma_rsp_cookie),
      .dma_rsp_beat       (dma_rsp_beat),
      .dma_rsp_data       (dma_rsp_data),
      .dma_rsp_err        (dma_rsp_err),
      .fetch_cmd_valid    (fetch_cmd_valid),
      .fetch_cmd_ready    (fetch_cmd_ready),
      .fetch_cmd_sqe      (fetch_cmd_sqe),
      .fetch_cmd_sqid     (fetch_cmd_sqid),
      .fetch_cmd_seq      (fetch_cmd_seq),
      .fetch_cmd_slot     (fetch_cmd_slot),
      .fetch_seq_next     (fetch_seq_next),
      .ring_drop_ready    (ring_drop_ready),
      .ring_drop_valid    (ring_drop_valid),
      .ring_drop_sqid     (ring_drop_sqid)
  );

  // ============================================================================
  // Watched slot
  // ============================================================================
  // The IDs of one ring slot, chosen freely at reset, are followed from its
  // reservation to its offer or drop. A proof for a free slot holds for every
  // slot, so the wrapper asserts a_watch_offer and a_watch_drop in place of
  // a_offer_ids and a_drop_sqid of the property module. The slot is a free
  // input held equal to its own register, because Yosys removes a flop that
  // only reloads itself and the slot would then change every cycle.
  logic [4:0] watch_q;
  always_ff @(posedge clk) watch_q <= watch_slot;
  always_comb assume (watch_slot == watch_q);

  wire [5:0]          head       = u_ring.ring_head_q;
  wire [5:0]          tail       = u_ring.ring_tail_q;
  wire [5:0]          used       = tail - head;
  wire [SLOTS-1:0]    rsv        = u_ring.ring_rsv_q;
  wire [SLOTS*3-1:0]  distance   = u_ring.ring_dist_q;
  wire [SLOTS*12-1:0] table_rows = u_ring.u_slot_table.mem_q;
  wire [1:0]          state      = u_ring.ring_state_q;
  wire [4:0]          head_slot  = head[4:0];
  wire [4:0]          watch_rel  = watch_q - head_slot;
  wire [2:0]          watch_gap  = distance[watch_q*3+:3];
  wire [4:0]          watch_last = watch_q + 5'(watch_gap);
  wire [4:0]          fill_rel   = watch_q - ring_rsv_slot;

  logic [5:0]  watch_sqid_q;
  logic [11:0] watch_slot_q;

  always_ff @(posedge clk) begin
    if (ring_rsv_valid && (fill_rel < 5'(ring_rsv_n))) begin
      watch_sqid_q <= ring_rsv_sqid;
      watch_slot_q <= ring_rsv_ptr + 12'(fill_rel);
    end
  end

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  logic        offer_q;
  logic [5:0]  offer_sqid_q;
  logic [11:0] offer_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= u_ring.ring_leave && (head_slot == watch_q);
    end
  end

  always_ff @(posedge clk) begin
    offer_sqid_q <= watch_sqid_q;
    offer_slot_q <= watch_slot_q;
  end

  a_watch_offer :
  assert property (@(posedge clk) !rst_n || !offer_q ||
      (fetch_cmd_valid && (fetch_cmd_sqid == offer_sqid_q) && (fetch_cmd_slot == offer_slot_q)));

  a_watch_drop :
  assert property (@(posedge clk) !rst_n || !ring_drop_valid || (head_slot != watch_q) ||
      (ring_drop_sqid == watch_sqid_q));

  // ============================================================================
  // Lemmas
  // ============================================================================
  generate
    for (genvar gs = 0; gs < SLOTS; gs++) begin : g_slot
      wire [4:0] rel = 5'(gs) - head_slot;

      a_lemma_reserved :
      assert property (@(posedge clk) !rst_n || (rsv[gs] == ({1'b0, rel} < used)));
    end
  endgenerate

  // The watched entry keeps its SQ ID, and the slot table row of its read
  // names its SQ slot
  a_lemma_watch :
  assert property (@(posedge clk) !rst_n || !rsv[watch_q] ||
      ((u_ring.ring_sqid_q[watch_q*6+:6] == watch_sqid_q) && (6'(watch_rel) + 6'(watch_gap) < used) &&
       (12'(table_rows[watch_last*12+:12] - 12'(watch_gap)) == watch_slot_q)));

  // An entry being read out stays reserved, and the slot table row read for
  // it is still in the register of the RAM model
  a_lemma_busy :
  assert property (@(posedge clk) !rst_n || (state == 2'd0) ||
      (rsv[head_slot] && !fetch_cmd_valid &&
       ((head_slot != watch_q) || (12'(u_ring.u_slot_table.rdata_q - 12'(watch_gap)) == watch_slot_q))));

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  c_offer :
  cover property (@(posedge clk) rst_n && fetch_cmd_valid && fetch_cmd_ready);

  c_drop :
  cover property (@(posedge clk) rst_n && ring_drop_valid);

  c_ring_full :
  cover property (@(posedge clk) rst_n && (ring_free == 6'd0));

  // An entry that is not the last of its read takes its slot from the row
  // of the last one
  c_offer_inside :
  cover property (@(posedge clk) rst_n && u_ring.ring_leave && (distance[head_slot*3+:3] != 3'd0));
endmodule
