// ============================================================================
// csh_formal_ram_1r1w.v
// One-read one-write RAM kept in flops for proofs
// ============================================================================

// Replaces csh_ram_1r1w in proofs where RAM contents steer control. The rows
// are one flat vector, so properties can name a field of any row. Contents
// start from any value, as in the macros.
module csh_ram_1r1w (
  clk,
  ram_ren,
  ram_raddr,
  ram_rdata,
  ram_wen,
  ram_waddr,
  ram_wdata,
  ram_wmask
);

  parameter DEPTH = 32;
  parameter WIDTH = 32;
  parameter SHAPE = 0;

`include "csh_clog2.vh"

  localparam ADDR_W = csh_clog2(DEPTH);

  input  wire              clk;
  input  wire              ram_ren;
  input  wire [ADDR_W-1:0] ram_raddr;
  output wire [WIDTH-1:0]  ram_rdata;
  input  wire              ram_wen;
  input  wire [ADDR_W-1:0] ram_waddr;
  input  wire [WIDTH-1:0]  ram_wdata;
  input  wire [WIDTH-1:0]  ram_wmask;

  reg [DEPTH*WIDTH-1:0] mem_q;
  reg [WIDTH-1:0]       rdata_q;
  integer               row;

  // Masked write
  always @(posedge clk) begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (ram_wen && (ram_waddr == row[ADDR_W-1:0])) begin
        mem_q[row*WIDTH +: WIDTH] <= (mem_q[row*WIDTH +: WIDTH] & ~ram_wmask) | (ram_wdata & ram_wmask);
      end
    end
  end

  // Old row on a read of the row being written; data holds while ram_ren is low
  always @(posedge clk) begin
    if (ram_ren) begin
      rdata_q <= mem_q[ram_raddr*WIDTH +: WIDTH];
    end
  end

  assign ram_rdata = rdata_q;

endmodule
