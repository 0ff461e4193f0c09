// ============================================================================
// csh_apb_chk.sv
// APB slave port protocol checker
// ============================================================================

module csh_apb_chk #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [DATA_W-1:0] pwdata,
    input logic              pready,
    input logic [DATA_W-1:0] prdata,
    input logic              pslverr
);

  logic access;

  assign access = psel && penable;

  // ----------------------------------------------------------------------------
  // Phase sequence
  // ----------------------------------------------------------------------------
  a_psel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, penable}))
  else $error("csh_apb_chk: PSEL or PENABLE is X or Z");

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("csh_apb_chk: PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> access)
  else $error("csh_apb_chk: setup phase not followed by an access phase");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(psel && !penable))
  else $error("csh_apb_chk: access phase without a setup phase");

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable)
  else $error("csh_apb_chk: PENABLE held after a completed transfer");

  a_wait_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   access && !pready |=> access && $stable({pwrite, paddr, pwdata}))
  else $error("csh_apb_chk: request changed during wait states");

  a_setup_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && !penable |=> $stable({pwrite, paddr, pwdata}))
  else $error("csh_apb_chk: request changed between setup and access");

  // ----------------------------------------------------------------------------
  // Completer outputs
  // ----------------------------------------------------------------------------
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> !$isunknown(pready))
  else $error("csh_apb_chk: PREADY is X or Z in the access phase");

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   access && pready && !pwrite |-> !$isunknown({prdata, pslverr}))
  else $error("csh_apb_chk: PRDATA or PSLVERR is X or Z on a completed read");

  a_slverr_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |-> !$isunknown(pslverr))
  else $error("csh_apb_chk: PSLVERR is X or Z on a completed transfer");

  a_no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(access && pready))
  else $error("csh_apb_chk: transfer completed while in reset");

endmodule
