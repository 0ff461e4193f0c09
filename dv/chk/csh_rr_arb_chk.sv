// ============================================================================
// csh_rr_arb_chk.sv
// Checker bound into csh_rr_arb
// ============================================================================

module csh_rr_arb_chk #(
    parameter int NUM = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic [NUM-1:0] arb_req,
    input logic [NUM-1:0] arb_grant,
    input logic           arb_accept
);

  // Accepted grants to others while a request waits
  int unsigned wait_count[NUM];

  // ----------------------------------------------------------------------------
  // Grant shape
  // ----------------------------------------------------------------------------
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_grant))
  else $error("csh_rr_arb_chk: grant %b not one-hot", arb_grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_grant & ~arb_req) == '0)
  else $error("csh_rr_arb_chk: grant %b without request %b", arb_grant, arb_req);

  a_grant_when_req :
  assert property (@(posedge clk) disable iff (!rst_n) (|arb_req) |-> (|arb_grant))
  else $error("csh_rr_arb_chk: requests %b and no grant", arb_req);

  a_accept_granted :
  assert property (@(posedge clk) disable iff (!rst_n) arb_accept |-> (|arb_grant))
  else $error("csh_rr_arb_chk: accept with no grant");

  a_accept_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(arb_accept))
  else $error("csh_rr_arb_chk: accept is X or Z");

  // ----------------------------------------------------------------------------
  // Fairness bound
  // ----------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM; i++) begin
        wait_count[i] <= 0;
      end
    end else begin
      for (int i = 0; i < NUM; i++) begin
        if (!arb_req[i] || (arb_grant[i] && arb_accept)) begin
          wait_count[i] <= 0;
        end else if (arb_accept) begin
          wait_count[i] <= wait_count[i] + 1;
          a_fair :
          assert (wait_count[i] + 1 < NUM)
          else $error("csh_rr_arb_chk: requester %0d passed over %0d times", i, wait_count[i] + 1);
        end
      end
    end
  end

endmodule
