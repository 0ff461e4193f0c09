// ============================================================================
// csh_mut_ram_box.v
// Black-box RAM for equivalence proofs
// ============================================================================

// Gold and gate share this cell, so eqy proves its inputs equal and takes its
// outputs as common inputs. The contents are then never modelled.
(* blackbox *)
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

  input wire clk;
  input wire ram_ren;
  input wire [ADDR_W-1:0] ram_raddr;
  output wire [WIDTH-1:0] ram_rdata;
  input wire ram_wen;
  input wire [ADDR_W-1:0] ram_waddr;
  input wire [WIDTH-1:0] ram_wdata;
  input wire [WIDTH-1:0] ram_wmask;

endmodule
