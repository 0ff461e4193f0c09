// ============================================================================
// csh_cmd_outbuf.v
// Tracker output buffers and their reservations
// ============================================================================

module csh_cmd_outbuf (
  clk,
  rst_n,
  cmd_take_chunk_s0,
  cmd_take_bechunk_s0,
  cmd_take_dmaret_s0,
  cmd_take_cpl_s0,
  cmd_drop_chunk_s2,
  cmd_drop_bechunk_s2,
  cmd_drop_dmaret_s2,
  cmd_drop_cpl_s2,
  cmd_push_chunk_s2,
  cmd_chunk_data_s2,
  cmd_push_bechunk_s2,
  cmd_bechunk_data_s2,
  cmd_push_dmaret_s2,
  cmd_dmaret_data_s2,
  cmd_push_cpl_s2,
  cmd_cpl_data_s2,
  cmd_chunk_room_s0,
  cmd_bechunk_room_s0,
  cmd_dmaret_room_s0,
  cmd_cpl_room_s0,
  cmd_chunk_valid,
  cmd_chunk_ready,
  cmd_chunk_ctx,
  cmd_chunk_chunk,
  cmd_chunk_dir,
  cmd_chunk_buf_addr,
  cmd_chunk_nbytes,
  cmd_chunk_total_len,
  cmd_chunk_skip,
  cmd_chunk_fw,
  cmd_bechunk_valid,
  cmd_bechunk_ready,
  be_tchunk_taken,
  cmd_bechunk_ctx,
  cmd_bechunk_chunk,
  cmd_bechunk_addr,
  cmd_bechunk_err,
  cmd_dmaret_valid,
  cmd_dmaret_ready,
  cmd_dmaret_ctx,
  cmd_dmaret_chunk,
  cmd_dmaret_status,
  cmd_cpl_valid,
  cmd_cpl_ready,
  cmd_cpl_ctx,
  cmd_cpl_sqid,
  cmd_cpl_cid,
  cmd_cpl_status,
  cmd_cpl_dw0,
  cmd_cpl_dw1,
  cmd_cpl_slot,
  cmd_cpl_seq,
  cmd_chk_overflow_s2,
  cmd_chk_short_s2
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_cmd_defs.vh"
  `include "csh_clog2.vh"

  localparam RES_W = CSH_CMD_RES_W;
  localparam CHUNK_DATA_W = CSH_CTX_W + CSH_CHUNK_W + 1 + CSH_BUF_AW + CSH_CHUNK_LEN_W + CSH_XFER_W + 2;
  localparam BECH_DATA_W = CSH_CTX_W + CSH_CHUNK_W + CSH_BUF_AW + 1;
  localparam DRET_DATA_W = CSH_CTX_W + CSH_CHUNK_W + CSH_STATUS_W;
  localparam CPL_DATA_W = CSH_CTX_W + CSH_QID_W + CSH_CID_W + CSH_STATUS_W + 2 * CSH_DW_W + CSH_QPTR_W + CSH_SEQ_W;

  localparam integer OUT_DEPTH_INT = CSH_CMD_OUT_DEPTH;
  localparam [RES_W-1:0] RES_FULL = OUT_DEPTH_INT[RES_W-1:0];

  // Returns in flight to the port sit in this buffer and the back-end skid
  localparam OUT_PTR_W = csh_clog2(CSH_CMD_OUT_DEPTH);
  localparam WAIT_W = RES_W + 1;

  input wire clk;
  input wire rst_n;
  input wire cmd_take_chunk_s0;
  input wire cmd_take_bechunk_s0;
  input wire cmd_take_dmaret_s0;
  input wire cmd_take_cpl_s0;
  input wire cmd_drop_chunk_s2;
  input wire cmd_drop_bechunk_s2;
  input wire cmd_drop_dmaret_s2;
  input wire cmd_drop_cpl_s2;
  input wire cmd_push_chunk_s2;
  input wire [CHUNK_DATA_W-1:0] cmd_chunk_data_s2;
  input wire cmd_push_bechunk_s2;
  input wire [BECH_DATA_W-1:0] cmd_bechunk_data_s2;
  input wire cmd_push_dmaret_s2;
  input wire [DRET_DATA_W-1:0] cmd_dmaret_data_s2;
  input wire cmd_push_cpl_s2;
  input wire [CPL_DATA_W-1:0] cmd_cpl_data_s2;
  output wire cmd_chunk_room_s0;
  output wire cmd_bechunk_room_s0;
  output wire cmd_dmaret_room_s0;
  output wire cmd_cpl_room_s0;
  output wire cmd_chunk_valid;
  input wire cmd_chunk_ready;
  output wire [CSH_CTX_W-1:0] cmd_chunk_ctx;
  output wire [CSH_CHUNK_W-1:0] cmd_chunk_chunk;
  output wire cmd_chunk_dir;
  output wire [CSH_BUF_AW-1:0] cmd_chunk_buf_addr;
  output wire [CSH_CHUNK_LEN_W-1:0] cmd_chunk_nbytes;
  output wire [CSH_XFER_W-1:0] cmd_chunk_total_len;
  output wire cmd_chunk_skip;
  output wire cmd_chunk_fw;
  output wire cmd_bechunk_valid;
  input wire cmd_bechunk_ready;
  input wire be_tchunk_taken;
  output wire [CSH_CTX_W-1:0] cmd_bechunk_ctx;
  output wire [CSH_CHUNK_W-1:0] cmd_bechunk_chunk;
  output wire [CSH_BUF_AW-1:0] cmd_bechunk_addr;
  output wire cmd_bechunk_err;
  output wire cmd_dmaret_valid;
  input wire cmd_dmaret_ready;
  output wire [CSH_CTX_W-1:0] cmd_dmaret_ctx;
  output wire [CSH_CHUNK_W-1:0] cmd_dmaret_chunk;
  output wire [CSH_STATUS_W-1:0] cmd_dmaret_status;
  output wire cmd_cpl_valid;
  input wire cmd_cpl_ready;
  output wire [CSH_CTX_W-1:0] cmd_cpl_ctx;
  output wire [CSH_QID_W-1:0] cmd_cpl_sqid;
  output wire [CSH_CID_W-1:0] cmd_cpl_cid;
  output wire [CSH_STATUS_W-1:0] cmd_cpl_status;
  output wire [CSH_DW_W-1:0] cmd_cpl_dw0;
  output wire [CSH_DW_W-1:0] cmd_cpl_dw1;
  output wire [CSH_QPTR_W-1:0] cmd_cpl_slot;
  output wire [CSH_SEQ_W-1:0] cmd_cpl_seq;
  output wire cmd_chk_overflow_s2;
  output wire cmd_chk_short_s2;

  reg [RES_W-1:0] cmd_res_chunk_q;
  reg [RES_W-1:0] cmd_res_bechunk_q;
  reg [RES_W-1:0] cmd_res_dmaret_q;
  reg [RES_W-1:0] cmd_res_cpl_q;

  // ----------------------------------------------------------------------------
  // Reservation counts
  // ----------------------------------------------------------------------------
  assign cmd_chunk_room_s0   = (cmd_res_chunk_q != RES_FULL);
  assign cmd_bechunk_room_s0 = (cmd_res_bechunk_q != RES_FULL);
  assign cmd_dmaret_room_s0  = (cmd_res_dmaret_q != RES_FULL);
  assign cmd_cpl_room_s0     = (cmd_res_cpl_q != RES_FULL);

  wire cmd_pop_chunk = cmd_chunk_valid && cmd_chunk_ready;
  wire cmd_pop_bechunk = cmd_bechunk_valid && cmd_bechunk_ready;
  wire cmd_pop_dmaret = cmd_dmaret_valid && cmd_dmaret_ready;
  wire cmd_pop_cpl = cmd_cpl_valid && cmd_cpl_ready;
  wire cmd_cpl_head_valid;
  wire cmd_cpl_release;

  function [RES_W-1:0] res_next;
    input [RES_W-1:0] count;
    input take;
    input drop;
    input pop;
    begin
      res_next = count + {{(RES_W - 1) {1'b0}}, take} - {{(RES_W - 1) {1'b0}}, drop} - {{(RES_W - 1) {1'b0}}, pop};
    end
  endfunction

  wire [RES_W-1:0] cmd_res_chunk_next = res_next(cmd_res_chunk_q, cmd_take_chunk_s0, cmd_drop_chunk_s2, cmd_pop_chunk);
  wire [RES_W-1:0] cmd_res_bechunk_next = res_next(
      cmd_res_bechunk_q, cmd_take_bechunk_s0, cmd_drop_bechunk_s2, cmd_pop_bechunk
  );
  wire [RES_W-1:0] cmd_res_dmaret_next = res_next(
      cmd_res_dmaret_q, cmd_take_dmaret_s0, cmd_drop_dmaret_s2, cmd_pop_dmaret
  );
  wire [RES_W-1:0] cmd_res_cpl_next = res_next(cmd_res_cpl_q, cmd_take_cpl_s0, cmd_drop_cpl_s2, cmd_pop_cpl);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_res_chunk_q   <= {RES_W{1'b0}};
      cmd_res_bechunk_q <= {RES_W{1'b0}};
      cmd_res_dmaret_q  <= {RES_W{1'b0}};
      cmd_res_cpl_q     <= {RES_W{1'b0}};
    end else begin
      cmd_res_chunk_q   <= cmd_res_chunk_next;
      cmd_res_bechunk_q <= cmd_res_bechunk_next;
      cmd_res_dmaret_q  <= cmd_res_dmaret_next;
      cmd_res_cpl_q     <= cmd_res_cpl_next;
    end
  end

  // ----------------------------------------------------------------------------
  // Output buffers
  // ----------------------------------------------------------------------------
  wire                    cmd_chunk_in_ready;
  wire                    cmd_bechunk_in_ready;
  wire                    cmd_dmaret_in_ready;
  wire                    cmd_cpl_in_ready;

  wire [CHUNK_DATA_W-1:0] cmd_chunk_out;
  wire [ BECH_DATA_W-1:0] cmd_bechunk_out;
  wire [ DRET_DATA_W-1:0] cmd_dmaret_out;
  wire [  CPL_DATA_W-1:0] cmd_cpl_out;

  wire [       RES_W-1:0] cmd_chunk_count;
  wire [       RES_W-1:0] cmd_bechunk_count;
  wire [       RES_W-1:0] cmd_dmaret_count;
  wire [       RES_W-1:0] cmd_cpl_count;

  csh_fifo #(
    .WIDTH(CHUNK_DATA_W),
    .DEPTH(CSH_CMD_OUT_DEPTH)
  ) u_chunk_out (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (cmd_push_chunk_s2),
    .in_ready  (cmd_chunk_in_ready),
    .in_data   (cmd_chunk_data_s2),
    .out_valid (cmd_chunk_valid),
    .out_ready (cmd_chunk_ready),
    .out_data  (cmd_chunk_out),
    .fifo_count(cmd_chunk_count)
  );

  csh_fifo #(
    .WIDTH(BECH_DATA_W),
    .DEPTH(CSH_CMD_OUT_DEPTH)
  ) u_bechunk_out (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (cmd_push_bechunk_s2),
    .in_ready  (cmd_bechunk_in_ready),
    .in_data   (cmd_bechunk_data_s2),
    .out_valid (cmd_bechunk_valid),
    .out_ready (cmd_bechunk_ready),
    .out_data  (cmd_bechunk_out),
    .fifo_count(cmd_bechunk_count)
  );

  csh_fifo #(
    .WIDTH(DRET_DATA_W),
    .DEPTH(CSH_CMD_OUT_DEPTH)
  ) u_dmaret_out (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (cmd_push_dmaret_s2),
    .in_ready  (cmd_dmaret_in_ready),
    .in_data   (cmd_dmaret_data_s2),
    .out_valid (cmd_dmaret_valid),
    .out_ready (cmd_dmaret_ready),
    .out_data  (cmd_dmaret_out),
    .fifo_count(cmd_dmaret_count)
  );

  csh_fifo #(
    .WIDTH(CPL_DATA_W),
    .DEPTH(CSH_CMD_OUT_DEPTH)
  ) u_cpl_out (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (cmd_push_cpl_s2),
    .in_ready  (cmd_cpl_in_ready),
    .in_data   (cmd_cpl_data_s2),
    .out_valid (cmd_cpl_head_valid),
    .out_ready (cmd_cpl_ready && cmd_cpl_release),
    .out_data  (cmd_cpl_out),
    .fifo_count(cmd_cpl_count)
  );

  assign {cmd_chunk_ctx,
          cmd_chunk_chunk,
          cmd_chunk_dir,
          cmd_chunk_buf_addr,
          cmd_chunk_nbytes,
          cmd_chunk_total_len,
          cmd_chunk_skip,
          cmd_chunk_fw} = cmd_chunk_out;

  assign {cmd_bechunk_ctx, cmd_bechunk_chunk, cmd_bechunk_addr, cmd_bechunk_err} = cmd_bechunk_out;

  assign {cmd_dmaret_ctx, cmd_dmaret_chunk, cmd_dmaret_status} = cmd_dmaret_out;

  assign {cmd_cpl_ctx,
          cmd_cpl_sqid,
          cmd_cpl_cid,
          cmd_cpl_status,
          cmd_cpl_dw0,
          cmd_cpl_dw1,
          cmd_cpl_slot,
          cmd_cpl_seq} = cmd_cpl_out;

  // ----------------------------------------------------------------------------
  // Completion hold for chunk returns
  // ----------------------------------------------------------------------------
  // A return is pushed here when the tracker counts it, but the back end may
  // take it many cycles later. Each completion record therefore keeps the
  // number of returns still ahead of it and leaves only once the back end has
  // taken them all.
  reg [WAIT_W-1:0] cmd_chunk_ahead_q;
  reg [WAIT_W-1:0] cmd_cpl_wait_q[0:CSH_CMD_OUT_DEPTH-1];
  reg [OUT_PTR_W-1:0] cmd_cpl_wr_ptr_q;
  reg [OUT_PTR_W-1:0] cmd_cpl_rd_ptr_q;

  wire cmd_push_cpl_take = cmd_push_cpl_s2 && cmd_cpl_in_ready;

  wire [WAIT_W-1:0] cmd_chunk_ahead_next = cmd_chunk_ahead_q +
                                           {{(WAIT_W - 1) {1'b0}}, cmd_push_bechunk_s2} -
                                           {{(WAIT_W - 1) {1'b0}}, be_tchunk_taken};

  assign cmd_cpl_release = (cmd_cpl_wait_q[cmd_cpl_rd_ptr_q] == {WAIT_W{1'b0}});
  assign cmd_cpl_valid   = cmd_cpl_head_valid && cmd_cpl_release;

  generate
    if ((1 << OUT_PTR_W) != CSH_CMD_OUT_DEPTH) begin : g_out_depth_not_power_of_two
      csh_cmd_out_depth_not_power_of_two u_error ();
    end
  endgenerate

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_chunk_ahead_q <= {WAIT_W{1'b0}};
      cmd_cpl_wr_ptr_q  <= {OUT_PTR_W{1'b0}};
      cmd_cpl_rd_ptr_q  <= {OUT_PTR_W{1'b0}};
      for (entry = 0; entry < CSH_CMD_OUT_DEPTH; entry = entry + 1) begin
        cmd_cpl_wait_q[entry] <= {WAIT_W{1'b0}};
      end
    end else begin
      cmd_chunk_ahead_q <= cmd_chunk_ahead_next;

      for (entry = 0; entry < CSH_CMD_OUT_DEPTH; entry = entry + 1) begin
        if (cmd_push_cpl_take && (cmd_cpl_wr_ptr_q == entry[OUT_PTR_W-1:0])) begin
          cmd_cpl_wait_q[entry] <= cmd_chunk_ahead_next;
        end else if (be_tchunk_taken && (cmd_cpl_wait_q[entry] != {WAIT_W{1'b0}})) begin
          cmd_cpl_wait_q[entry] <= cmd_cpl_wait_q[entry] - 1'b1;
        end
      end

      if (cmd_push_cpl_take) begin
        cmd_cpl_wr_ptr_q <= cmd_cpl_wr_ptr_q + 1'b1;
      end

      if (cmd_pop_cpl) begin
        cmd_cpl_rd_ptr_q <= cmd_cpl_rd_ptr_q + 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Checker status
  // ----------------------------------------------------------------------------
  assign cmd_chk_overflow_s2 = (cmd_push_chunk_s2 && !cmd_chunk_in_ready) ||
                               (cmd_push_bechunk_s2 && !cmd_bechunk_in_ready) ||
                               (cmd_push_dmaret_s2 && !cmd_dmaret_in_ready) ||
                               (cmd_push_cpl_s2 && !cmd_cpl_in_ready);

  assign cmd_chk_short_s2 = (cmd_res_chunk_q < cmd_chunk_count) ||
                            (cmd_res_bechunk_q < cmd_bechunk_count) ||
                            (cmd_res_dmaret_q < cmd_dmaret_count) ||
                            (cmd_res_cpl_q < cmd_cpl_count);

endmodule
