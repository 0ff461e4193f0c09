// ============================================================================
// csh_cmd_stamp.v
// SQ head stamp on completion records
// ============================================================================

module csh_cmd_stamp #(
  parameter NUM_QUEUES = 33,
  parameter DATA_W     = 8
) (
  clk,
  rst_n,
  cmd_alloc_valid,
  cmd_alloc_sqid,
  cmd_alloc_slot,
  cmd_rec_valid,
  cmd_rec_ready,
  cmd_rec_sqid,
  cmd_rec_data,
  cmd_cpl_valid,
  cmd_cpl_ready,
  cmd_cpl_sqid,
  cmd_cpl_data,
  cmd_cpl_head_slot
);

  `include "csh_params.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_clog2.vh"

  localparam HEAD_AW = csh_clog2(NUM_QUEUES);

  input wire clk;
  input wire rst_n;
  input wire cmd_alloc_valid;
  input wire [CSH_QID_W-1:0] cmd_alloc_sqid;
  input wire [CSH_QPTR_W-1:0] cmd_alloc_slot;
  input wire cmd_rec_valid;
  output wire cmd_rec_ready;
  input wire [CSH_QID_W-1:0] cmd_rec_sqid;
  input wire [DATA_W-1:0] cmd_rec_data;
  output wire cmd_cpl_valid;
  input wire cmd_cpl_ready;
  output wire [CSH_QID_W-1:0] cmd_cpl_sqid;
  output wire [DATA_W-1:0] cmd_cpl_data;
  output wire [CSH_QPTR_W-1:0] cmd_cpl_head_slot;

  reg                   cmd_out_valid_q;
  reg  [ CSH_QID_W-1:0] cmd_out_sqid_q;
  reg  [    DATA_W-1:0] cmd_out_data_q;
  reg                   cmd_head_from_ram_q;
  reg  [CSH_QPTR_W-1:0] cmd_head_q;
  reg                   cmd_wr_valid_q;
  reg  [ CSH_QID_W-1:0] cmd_wr_sqid_q;
  reg  [CSH_QPTR_W-1:0] cmd_wr_slot_q;

  // ----------------------------------------------------------------------------
  // Newest accepted slot per SQ
  // ----------------------------------------------------------------------------
  // Rows are neither cleared at reset nor on Create SQ. A record of an SQ can
  // only exist after an entry of that SQ was accepted, and that acceptance has
  // already written the row or waits in the write register. The write is
  // registered before the RAM because the SQID comes straight from the
  // csh_fetch port, and a path from a port to a macro address misses hold.
  wire                  cmd_load = cmd_rec_valid && cmd_rec_ready;
  wire [CSH_QPTR_W-1:0] cmd_head_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wr_valid_q <= 1'b0;
      cmd_wr_sqid_q  <= {CSH_QID_W{1'b0}};
      cmd_wr_slot_q  <= {CSH_QPTR_W{1'b0}};
    end else begin
      cmd_wr_valid_q <= cmd_alloc_valid;
      if (cmd_alloc_valid) begin
        cmd_wr_sqid_q <= cmd_alloc_sqid;
        cmd_wr_slot_q <= cmd_alloc_slot;
      end
    end
  end

  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_QPTR_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_head (
    .clk      (clk),
    .ram_ren  (cmd_load),
    .ram_raddr(cmd_rec_sqid[HEAD_AW-1:0]),
    .ram_rdata(cmd_head_rdata),
    .ram_wen  (cmd_wr_valid_q),
    .ram_waddr(cmd_wr_sqid_q[HEAD_AW-1:0]),
    .ram_wdata(cmd_wr_slot_q),
    .ram_wmask({CSH_QPTR_W{1'b1}})
  );

  // ----------------------------------------------------------------------------
  // Output stage
  // ----------------------------------------------------------------------------
  // A read in the cycle its row is written returns the old slot, and an
  // acceptance in the read cycle has not reached the RAM, so both cases take
  // the slot from outside the RAM, the newer one first. The stamp is then
  // held with the record until cmd_cpl_ready, as the handshake requires.
  wire cmd_alloc_hit = cmd_alloc_valid && (cmd_alloc_sqid == cmd_rec_sqid);
  wire cmd_wr_hit    = cmd_wr_valid_q && (cmd_wr_sqid_q == cmd_rec_sqid);
  wire cmd_load_hit  = cmd_alloc_hit || cmd_wr_hit;

  wire [CSH_QPTR_W-1:0] cmd_hit_slot = cmd_alloc_hit ? cmd_alloc_slot : cmd_wr_slot_q;

  assign cmd_rec_ready     = !cmd_out_valid_q || cmd_cpl_ready;
  assign cmd_cpl_head_slot = cmd_head_from_ram_q ? cmd_head_rdata : cmd_head_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_out_valid_q     <= 1'b0;
      cmd_out_sqid_q      <= {CSH_QID_W{1'b0}};
      cmd_head_from_ram_q <= 1'b0;
      cmd_head_q          <= {CSH_QPTR_W{1'b0}};
    end else if (cmd_load) begin
      cmd_out_valid_q     <= 1'b1;
      cmd_out_sqid_q      <= cmd_rec_sqid;
      cmd_head_from_ram_q <= !cmd_load_hit;
      cmd_head_q          <= cmd_load_hit ? cmd_hit_slot : cmd_head_q;
    end else begin
      cmd_out_valid_q     <= cmd_out_valid_q && !cmd_cpl_ready;
      cmd_head_from_ram_q <= 1'b0;
      cmd_head_q          <= cmd_cpl_head_slot;
    end
  end

  always @(posedge clk) begin
    if (cmd_load) begin
      cmd_out_data_q <= cmd_rec_data;
    end
  end

  assign cmd_cpl_valid = cmd_out_valid_q;
  assign cmd_cpl_sqid  = cmd_out_sqid_q;
  assign cmd_cpl_data  = cmd_out_data_q;

endmodule
