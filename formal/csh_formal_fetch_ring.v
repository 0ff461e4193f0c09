// ============================================================================
// csh_formal_fetch_ring.v
// Reference staging ring for the fetch pointer proof
// ============================================================================

// Replaces csh_fetch_ring in fetch_ptr. The ring keeps only the number of
// entries of each SQ, and an entry of any SQ with entries may leave or be
// dropped in any cycle. This allows every order and timing of the real ring,
// which leaves in reservation order. An offered entry carries a free SQ slot
// and no data. The signals named by the fetch binds keep their names, and
// the slot view shows SQ q in slot q while it has entries.
module csh_fetch_ring (
  clk,
  rst_n,
  ring_rsv_valid,
  ring_rsv_n,
  ring_rsv_sqid,
  ring_rsv_ptr,
  ring_rsv_slot,
  ring_free,
  ring_empty,
  dma_fetch_rsp_valid,
  dma_rsp_cookie,
  dma_rsp_beat,
  dma_rsp_data,
  dma_rsp_err,
  fetch_cmd_valid,
  fetch_cmd_ready,
  fetch_cmd_sqe,
  fetch_cmd_sqid,
  fetch_cmd_seq,
  fetch_cmd_slot,
  fetch_seq_next,
  ring_drop_ready,
  ring_drop_valid,
  ring_drop_sqid
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_fetch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ring_rsv_valid;
  input wire [CSH_FETCH_N_W-1:0] ring_rsv_n;
  input wire [CSH_QID_W-1:0] ring_rsv_sqid;
  input wire [CSH_QPTR_W-1:0] ring_rsv_ptr;
  output wire [CSH_SQE_SLOT_W-1:0] ring_rsv_slot;
  output wire [CSH_FETCH_RING_PTR_W-1:0] ring_free;
  output wire ring_empty;
  input wire dma_fetch_rsp_valid;
  input wire [CSH_COOKIE_W-1:0] dma_rsp_cookie;
  input wire [CSH_BEAT_IDX_W-1:0] dma_rsp_beat;
  input wire [CSH_HDATA_W-1:0] dma_rsp_data;
  input wire dma_rsp_err;
  output wire fetch_cmd_valid;
  input wire fetch_cmd_ready;
  output wire [CSH_SQE_W-1:0] fetch_cmd_sqe;
  output wire [CSH_QID_W-1:0] fetch_cmd_sqid;
  output wire [CSH_SEQ_W-1:0] fetch_cmd_seq;
  output wire [CSH_QPTR_W-1:0] fetch_cmd_slot;
  output wire [CSH_SEQ_W-1:0] fetch_seq_next;
  input wire ring_drop_ready;
  output wire ring_drop_valid;
  output wire [CSH_QID_W-1:0] ring_drop_sqid;

  localparam NQ = 4;
  localparam CNT_W = CSH_FETCH_RING_PTR_W;

  // ----------------------------------------------------------------------------
  // Entries per SQ
  // ----------------------------------------------------------------------------
  reg  [            NQ*CNT_W-1:0] ring_count_q;
  reg  [CSH_FETCH_RING_PTR_W-1:0] ring_head_q;
  reg  [CSH_FETCH_RING_PTR_W-1:0] ring_tail_q;
  wire [CSH_FETCH_RING_PTR_W-1:0] ring_used = ring_tail_q - ring_head_q;

  assign ring_rsv_slot = ring_tail_q[CSH_SQE_SLOT_W-1:0];
  assign ring_free     = CSH_SQE_SLOTS[CSH_FETCH_RING_PTR_W-1:0] - ring_used;
  assign ring_empty    = (ring_used == {CSH_FETCH_RING_PTR_W{1'b0}});

  reg [CSH_SQE_SLOTS-1:0] ring_rsv_q;
  reg [CSH_SQE_SLOTS*CSH_QID_W-1:0] ring_sqid_q;
  integer view_index;

  always @(*) begin
    ring_rsv_q  = {CSH_SQE_SLOTS{1'b0}};
    ring_sqid_q = {(CSH_SQE_SLOTS * CSH_QID_W) {1'b0}};
    for (view_index = 0; view_index < NQ; view_index = view_index + 1) begin
      ring_rsv_q[view_index] = (ring_count_q[view_index*CNT_W+:CNT_W] != {CNT_W{1'b0}});
      ring_sqid_q[view_index*CSH_QID_W+:CSH_QID_W] = view_index[CSH_QID_W-1:0];
    end
  end

  // ----------------------------------------------------------------------------
  // Consumption at any time
  // ----------------------------------------------------------------------------
  (* anyseq *) wire ring_want_leave;
  (* anyseq *) wire ring_want_drop;
  (* anyseq *) wire [1:0] ring_want_sqid;
  (* anyseq *) wire [CSH_QPTR_W-1:0] ring_table_rdata;
  reg ring_out_valid_q;

  wire [CSH_QID_W-1:0] ring_head_sqid = {{(CSH_QID_W - 2) {1'b0}}, ring_want_sqid};
  wire [CSH_FETCH_DIST_W-1:0] ring_head_dist = {CSH_FETCH_DIST_W{1'b0}};
  wire ring_has = (ring_count_q[ring_want_sqid*CNT_W+:CNT_W] != {CNT_W{1'b0}});

  wire ring_leave = ring_want_leave && ring_has && !ring_out_valid_q;
  wire ring_drop = ring_want_drop && !ring_want_leave && ring_has && ring_drop_ready;
  wire ring_pop = ring_drop || ring_leave;

  // ----------------------------------------------------------------------------
  // Output register
  // ----------------------------------------------------------------------------
  reg [CSH_QID_W-1:0] ring_out_sqid_q;
  reg [CSH_QPTR_W-1:0] ring_out_slot_q;
  reg [CSH_SEQ_W-1:0] ring_out_seq_q;
  reg [CSH_SEQ_W-1:0] ring_seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_out_valid_q <= 1'b0;
      ring_out_sqid_q  <= {CSH_QID_W{1'b0}};
      ring_out_slot_q  <= {CSH_QPTR_W{1'b0}};
      ring_out_seq_q   <= {CSH_SEQ_W{1'b0}};
      ring_seq_q       <= {CSH_SEQ_W{1'b0}};
    end else begin
      if (ring_leave) begin
        ring_out_valid_q <= 1'b1;
        ring_out_sqid_q  <= ring_head_sqid;
        ring_out_slot_q  <= ring_table_rdata;
        ring_out_seq_q   <= ring_seq_q;
        ring_seq_q       <= ring_seq_q + 1'b1;
      end else if (fetch_cmd_ready) begin
        ring_out_valid_q <= 1'b0;
      end
    end
  end

  assign fetch_cmd_valid = ring_out_valid_q;
  assign fetch_cmd_sqe   = {CSH_SQE_W{1'b0}};
  assign fetch_cmd_sqid  = ring_out_sqid_q;
  assign fetch_cmd_seq   = ring_out_seq_q;
  assign fetch_cmd_slot  = ring_out_slot_q;
  assign fetch_seq_next  = ring_seq_q;

  assign ring_drop_valid = ring_drop;
  assign ring_drop_sqid  = ring_head_sqid;

  // ----------------------------------------------------------------------------
  // Reservation and release
  // ----------------------------------------------------------------------------
  integer queue_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_count_q <= {(NQ * CNT_W) {1'b0}};
      ring_head_q  <= {CSH_FETCH_RING_PTR_W{1'b0}};
      ring_tail_q  <= {CSH_FETCH_RING_PTR_W{1'b0}};
    end else begin
      for (queue_index = 0; queue_index < NQ; queue_index = queue_index + 1) begin
        ring_count_q[queue_index*CNT_W+:CNT_W] <= ring_count_q[queue_index*CNT_W+:CNT_W] +
            ((ring_rsv_valid && (ring_rsv_sqid == queue_index[CSH_QID_W-1:0])) ?
             {{(CNT_W - CSH_FETCH_N_W) {1'b0}}, ring_rsv_n} : {CNT_W{1'b0}}) -
            {{(CNT_W - 1) {1'b0}}, (ring_pop && (ring_want_sqid == queue_index[1:0]))};
      end
      if (ring_pop) begin
        ring_head_q <= ring_head_q + 1'b1;
      end
      if (ring_rsv_valid) begin
        ring_tail_q <= ring_tail_q + {{(CSH_FETCH_RING_PTR_W - CSH_FETCH_N_W) {1'b0}}, ring_rsv_n};
      end
    end
  end

endmodule
