// ============================================================================
// csh_ram_chk.sv
// Checker bound into the RAM wrappers
// ============================================================================

module csh_ram_chk #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  // The wrappers have no reset, so these hold from the first clock edge

  // ----------------------------------------------------------------------------
  // Known enables
  // ----------------------------------------------------------------------------
  a_rd_en_known :
  assert property (@(posedge clk) !$isunknown(rd_en))
  else $error("csh_ram_chk: read enable is X or Z");

  a_wr_en_known :
  assert property (@(posedge clk) !$isunknown(wr_en))
  else $error("csh_ram_chk: write enable is X or Z");

  // ----------------------------------------------------------------------------
  // Addresses known and in range
  // ----------------------------------------------------------------------------
  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("csh_ram_chk: read address is X or Z");

  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("csh_ram_chk: write address is X or Z");

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("csh_ram_chk: read address %0d beyond depth %0d", rd_addr, DEPTH);

  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("csh_ram_chk: write address %0d beyond depth %0d", wr_addr, DEPTH);

endmodule
