// ============================================================================
// csh_fifo.v
// Flop-based synchronous FIFO
// ============================================================================

// A full FIFO accepts a push in the cycle it is popped, so in_ready follows
// out_ready combinationally when full.

module csh_fifo (
  clk,
  rst_n,
  in_valid,
  in_ready,
  in_data,
  out_valid,
  out_ready,
  out_data,
  fifo_count
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;

  `include "csh_clog2.vh"

  localparam PTR_W = csh_clog2(DEPTH);
  localparam CNT_W = csh_clog2(DEPTH + 1);

  localparam integer LAST_INT = DEPTH - 1;
  localparam integer FULL_INT = DEPTH;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INT[PTR_W-1:0];
  localparam [CNT_W-1:0] CNT_FULL = FULL_INT[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [CNT_W-1:0] fifo_count;

  reg [WIDTH-1:0] fifo_mem        [0:DEPTH-1];
  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;
  reg [CNT_W-1:0] fifo_count_q;
  reg             fifo_full_q;
  reg             fifo_nonempty_q;

  generate
    if (DEPTH < 2) begin : g_depth_too_small
      csh_fifo_depth_below_two u_error ();
    end

    // The flow maps no flop array above this size
    if (WIDTH * DEPTH > 4096) begin : g_too_large
      csh_fifo_flop_array_too_large u_error ();
    end
  endgenerate

  wire fifo_push = in_valid && in_ready;
  wire fifo_pop = fifo_nonempty_q && out_ready;

  // ----------------------------------------------------------------------------
  // Handshake outputs
  // ----------------------------------------------------------------------------
  assign in_ready   = !fifo_full_q || out_ready;
  assign out_valid  = fifo_nonempty_q;
  assign out_data   = fifo_mem[fifo_rd_ptr];
  assign fifo_count = fifo_count_q;

  // ----------------------------------------------------------------------------
  // Storage
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= in_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Pointers and occupancy
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr     <= {PTR_W{1'b0}};
      fifo_rd_ptr     <= {PTR_W{1'b0}};
      fifo_count_q    <= {CNT_W{1'b0}};
      fifo_full_q     <= 1'b0;
      fifo_nonempty_q <= 1'b0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end

      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end

      if (fifo_push && !fifo_pop) begin
        fifo_count_q    <= fifo_count_q + 1'b1;
        fifo_full_q     <= (fifo_count_q == CNT_FULL - 1'b1);
        fifo_nonempty_q <= 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_q    <= fifo_count_q - 1'b1;
        fifo_full_q     <= 1'b0;
        fifo_nonempty_q <= (fifo_count_q != {{(CNT_W - 1) {1'b0}}, 1'b1});
      end
    end
  end

endmodule
