// ============================================================================
// csh_formal_ram_sp.v
// Single-port RAM with free read data
// ============================================================================

// Replaces csh_ram_sp in proofs where RAM contents never steer control. Read
// data is a fresh unconstrained value every cycle, which covers every content.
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

  assign ram_rdata = free_rdata;

endmodule
