// ============================================================================
// csh_cmd_stamp_formal.sv
// SQ head stamp proof wrapper
// ============================================================================

module csh_cmd_stamp_formal (
    clk,
    alloc_valid,
    alloc_sqid,
    alloc_slot,
    rec_valid,
    rec_sqid,
    rec_data,
    cpl_ready
);

  localparam NQ     = 4;
  localparam DATA_W = 4;
  localparam QIDX_W = $clog2(NQ);

`include "csh_params.vh"

  input wire                  clk;
  input wire                  alloc_valid;
  input wire [CSH_QID_W-1:0]  alloc_sqid;
  input wire [CSH_QPTR_W-1:0] alloc_slot;
  input wire                  rec_valid;
  input wire [CSH_QID_W-1:0]  rec_sqid;
  input wire [DATA_W-1:0]     rec_data;
  input wire                  cpl_ready;

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  // ----------------------------------------------------------------------------
  // Unit under proof
  // ----------------------------------------------------------------------------
  wire                  rec_ready;
  wire                  cpl_valid;
  wire [CSH_QID_W-1:0]  cpl_sqid;
  wire [DATA_W-1:0]     cpl_data;
  wire [CSH_QPTR_W-1:0] cpl_head_slot;

  csh_cmd_stamp #(
      .NUM_QUEUES(NQ),
      .DATA_W    (DATA_W)
  ) u_stamp (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_alloc_valid  (alloc_valid),
      .cmd_alloc_sqid   (alloc_sqid),
      .cmd_alloc_slot   (alloc_slot),
      .cmd_rec_valid    (rec_valid),
      .cmd_rec_ready    (rec_ready),
      .cmd_rec_sqid     (rec_sqid),
      .cmd_rec_data     (rec_data),
      .cmd_cpl_valid    (cpl_valid),
      .cmd_cpl_ready    (cpl_ready),
      .cmd_cpl_sqid     (cpl_sqid),
      .cmd_cpl_data     (cpl_data),
      .cmd_cpl_head_slot(cpl_head_slot)
  );

  // ----------------------------------------------------------------------------
  // Stamp rows against the reference
  // ----------------------------------------------------------------------------
  // An acceptance reaches its row one cycle later, through the write
  // register. The register holds the newest slot of its SQ, and every other
  // row of an SQ with an accepted entry holds its newest slot. A row whose
  // write still waits in the register may hold an older slot. The lemmas
  // name the flops of the proof RAM model, so they stay here.
  wire                  wr_valid = u_stamp.cmd_wr_valid_q;
  wire [CSH_QID_W-1:0]  wr_sqid  = u_stamp.cmd_wr_sqid_q;
  wire [CSH_QPTR_W-1:0] wr_slot  = u_stamp.cmd_wr_slot_q;

  logic rows_ok;

  always_comb begin
    rows_ok = 1'b1;
    for (int q = 0; q < NQ; q++) begin
      if (u_stamp.u_csh_cmd_stamp_props.newest_valid_q[q] && !(wr_valid && (32'(wr_sqid) == q)) &&
          (u_stamp.u_head.mem_q[q*CSH_QPTR_W+:CSH_QPTR_W] !=
           u_stamp.u_csh_cmd_stamp_props.newest_q[q*CSH_QPTR_W+:CSH_QPTR_W])) begin
        rows_ok = 1'b0;
      end
    end
  end

  a_lemma_rows :
  assert property (@(posedge clk) !rst_n || rows_ok);

  a_lemma_write :
  assert property (@(posedge clk) !rst_n || !wr_valid ||
      ((32'(wr_sqid) < NQ) && u_stamp.u_csh_cmd_stamp_props.newest_valid_q[wr_sqid[QIDX_W-1:0]] &&
       (wr_slot == u_stamp.u_csh_cmd_stamp_props.newest_q[wr_sqid[QIDX_W-1:0]*CSH_QPTR_W+:CSH_QPTR_W])));

  // The read data register holds the row read by the record in the output
  // stage until the stamp is copied into the holding flop
  a_lemma_read :
  assert property (@(posedge clk) !rst_n || !u_stamp.cmd_head_from_ram_q ||
      (u_stamp.u_head.rdata_q == u_stamp.u_csh_cmd_stamp_props.head_ref_q));

  // A record loads in the cycle of the registered write of its SQ, with no
  // acceptance of that SQ beside it, and with one, which is the newer
  wire load     = rst_n && rec_valid && rec_ready;
  wire wr_hit   = wr_valid && (wr_sqid == rec_sqid);
  wire acc_hit  = alloc_valid && (alloc_sqid == rec_sqid);

  c_stamp_wr_hit :
  cover property (@(posedge clk) load && wr_hit && !acc_hit);

  c_stamp_both_hit :
  cover property (@(posedge clk) load && wr_hit && acc_hit && (alloc_slot != wr_slot));

endmodule
