// ============================================================================
// csh_formal_ram_sp_watch.v
// Single-port RAM holding one watched row
// ============================================================================

// Replaces csh_ram_sp in proofs about one row. The watched address keeps its
// initial value, and every other row reads back a fresh free value, which
// covers every content those rows can have.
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

  reg [ADDR_W-1:0] watch_addr;
  reg [WIDTH-1:0]  watch_row;
  reg [WIDTH-1:0]  rdata_q;

  wire here = (ram_addr == watch_addr);

  always @(posedge clk) begin
    watch_addr <= watch_addr;
    if (ram_ce && ram_we && here) begin
      watch_row <= ram_wdata;
    end
    if (ram_ce && ram_we) begin
      rdata_q <= free_rdata;
    end else if (ram_ce) begin
      rdata_q <= here ? watch_row : free_rdata;
    end
  end

  assign ram_rdata = rdata_q;

endmodule
