// ============================================================================
// csh_cmd_stamp_props.sv
// SQ head stamp row properties
// ============================================================================

module csh_cmd_stamp_props #(
    parameter int NUM_QUEUES = 33,
    parameter int QID_W      = 6,
    parameter int QPTR_W     = 12,
    parameter int DATA_W     = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              alloc_valid,
    input logic [QID_W-1:0]  alloc_sqid,
    input logic [QPTR_W-1:0] alloc_slot,
    input logic              rec_valid,
    input logic              rec_ready,
    input logic [QID_W-1:0]  rec_sqid,
    input logic [DATA_W-1:0] rec_data,
    input logic              cpl_valid,
    input logic              cpl_ready,
    input logic [QID_W-1:0]  cpl_sqid,
    input logic [DATA_W-1:0] cpl_data,
    input logic [QPTR_W-1:0] cpl_head_slot
);

  localparam int QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  // ----------------------------------------------------------------------------
  // Reference rows
  // ----------------------------------------------------------------------------
  // Newest slot accepted on each SQ, valid once an entry of it was accepted
  logic [NUM_QUEUES-1:0]        newest_valid_q;
  logic [NUM_QUEUES*QPTR_W-1:0] newest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_valid_q <= '0;
    end else if (alloc_valid) begin
      newest_valid_q[alloc_sqid[QIDX_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      newest_q[alloc_sqid[QIDX_W-1:0]*QPTR_W+:QPTR_W] <= alloc_slot;
    end
  end

  // ----------------------------------------------------------------------------
  // Inputs from the parser and the tracker
  // ----------------------------------------------------------------------------
  // Assumed by the stamp proof. Accepted entries and records name an SQ
  // inside the configured size, and a record belongs to an SQ with an
  // accepted entry, possibly the one accepted in the same cycle.
  wire load     = rec_valid && rec_ready;
  wire load_hit = alloc_valid && (alloc_sqid == rec_sqid);

  m_alloc_sqid :
  assume property (@(posedge clk) !rst_n || !alloc_valid || (32'(alloc_sqid) < NUM_QUEUES));

  m_rec_accepted :
  assume property (@(posedge clk) !rst_n || !rec_valid ||
      ((32'(rec_sqid) < NUM_QUEUES) && (newest_valid_q[rec_sqid[QIDX_W-1:0]] || load_hit)));

  // ----------------------------------------------------------------------------
  // Stamp and record
  // ----------------------------------------------------------------------------
  // The stamp is the newest slot of the record's SQ when the record loads,
  // the one accepted in the same cycle included. Record, SQ and stamp hold
  // until taken.
  logic              out_q;
  logic [QID_W-1:0]  sqid_ref_q;
  logic [DATA_W-1:0] data_ref_q;
  logic [QPTR_W-1:0] head_ref_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= 1'b0;
    end else if (load) begin
      out_q <= 1'b1;
    end else if (cpl_ready) begin
      out_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      sqid_ref_q <= rec_sqid;
      data_ref_q <= rec_data;
      head_ref_q <= load_hit ? alloc_slot : newest_q[rec_sqid[QIDX_W-1:0]*QPTR_W+:QPTR_W];
    end
  end

  a_stamp_valid :
  assert property (@(posedge clk) !rst_n || (cpl_valid == out_q));

  a_stamp_record :
  assert property (@(posedge clk) !rst_n || !cpl_valid || ((cpl_sqid == sqid_ref_q) && (cpl_data == data_ref_q)));

  a_stamp_head :
  assert property (@(posedge clk) !rst_n || !cpl_valid || (cpl_head_slot == head_ref_q));

  c_stamp_hit :
  cover property (@(posedge clk) rst_n && load && load_hit);

  c_stamp_back :
  cover property (@(posedge clk) rst_n && cpl_valid && cpl_ready && load);

  // The row of a waiting record is written again before the record leaves
  c_stamp_overwrite :
  cover property (@(posedge clk) rst_n && cpl_valid && !cpl_ready && alloc_valid && (alloc_sqid == cpl_sqid));

endmodule
