// ============================================================================
// csh_vr_chk.sv
// Valid/ready handshake protocol checker
// ============================================================================

module csh_vr_chk #(
    parameter int WIDTH       = 1,
    // Set to 0 where the source of valid is not reset by rst_n
    parameter bit CHECK_RESET = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // ----------------------------------------------------------------------------
  // Known control
  // ----------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("csh_vr_chk: valid is X or Z");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(ready))
  else $error("csh_vr_chk: ready is X or Z while valid");

  // ----------------------------------------------------------------------------
  // Valid held and data stable until taken
  // ----------------------------------------------------------------------------
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("csh_vr_chk: valid dropped before ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("csh_vr_chk: data changed while valid and not ready");

  // ----------------------------------------------------------------------------
  // Nothing offered in reset
  // ----------------------------------------------------------------------------
  generate
    if (CHECK_RESET) begin : g_reset
      a_idle_in_reset :
      assert property (@(posedge clk) !rst_n |-> !valid)
      else $error("csh_vr_chk: valid asserted while in reset");
    end
  endgenerate

endmodule
