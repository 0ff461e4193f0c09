// ============================================================================
// csh_formal_ram_sp_exact.v
// Single-port RAM held in flops
// ============================================================================

// Replaces csh_ram_sp in proofs that depend on RAM contents. Timing follows
// the wrapper, and the read data of a write cycle is a free value.
module csh_ram_sp (
  clk,
  ram_ce,
  ram_we,
  ram_addr,
  ram_wdata,
  ram_rdata
);

  parameter DEPTH = 64;
  parameter WIDTH = 32;
  parameter SHAPE = 0;

`include "csh_clog2.vh"

  localparam ADDR_W = csh_clog2(DEPTH);

  input  wire              clk;
  input  wire              ram_ce;
  input  wire              ram_we;
  input  wire [ADDR_W-1:0] ram_addr;
  input  wire [WIDTH-1:0]  ram_wdata;
  output wire [WIDTH-1:0]  ram_rdata;

  (* anyseq *) wire [WIDTH-1:0] free_rdata;

  reg [WIDTH-1:0] mem [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (ram_ce && ram_we) begin
      mem[ram_addr] <= ram_wdata;
      rdata_q       <= free_rdata;
    end else if (ram_ce) begin
      rdata_q <= mem[ram_addr];
    end
  end

  assign ram_rdata = rdata_q;

endmodule
