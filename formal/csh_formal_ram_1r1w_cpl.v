// ============================================================================
// csh_formal_ram_1r1w_cpl.v
// One-read one-write RAM held in flops
// ============================================================================

// Replaces csh_ram_1r1w in the completion proofs. Every shape maps to one flop
// array with the wrapper timing: read data one cycle after the read, held
// while no read is made, and the old row for a read of the row being written.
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

  reg [WIDTH-1:0] mem [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (ram_wen) begin
      mem[ram_waddr] <= (mem[ram_waddr] & ~ram_wmask) | (ram_wdata & ram_wmask);
    end
    if (ram_ren) begin
      rdata_q <= mem[ram_raddr];
    end
  end

  assign ram_rdata = rdata_q;

endmodule
