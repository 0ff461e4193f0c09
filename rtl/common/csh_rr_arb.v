// ============================================================================
// csh_rr_arb.v
// Round-robin arbiter with thermometer priority mask
// ============================================================================

module csh_rr_arb (
  clk,
  rst_n,
  arb_req,
  arb_grant,
  arb_accept
);

  parameter NUM = 4;

  input wire clk;
  input wire rst_n;
  input wire [NUM-1:0] arb_req;
  output wire [NUM-1:0] arb_grant;
  input wire arb_accept;

  // Bit i is the OR of value[i-1:0], built in log2(NUM) levels
  function [NUM-1:0] lower_or;
    input [NUM-1:0] value;
    integer           span;
    reg     [NUM-1:0] acc;
    begin
      acc = value << 1;
      for (span = 1; span < NUM; span = span * 2) begin
        acc = acc | (acc << span);
      end
      lower_or = acc;
    end
  endfunction

  // Requesters above the last accepted grant
  reg  [NUM-1:0] arb_mask_q;

  wire [NUM-1:0] arb_masked_req = arb_req & arb_mask_q;
  wire           arb_masked_any = |arb_masked_req;

  // ----------------------------------------------------------------------------
  // Grant
  // ----------------------------------------------------------------------------
  wire [NUM-1:0] arb_masked_first = arb_masked_req & ~lower_or(arb_masked_req);
  wire [NUM-1:0] arb_all_first = arb_req & ~lower_or(arb_req);

  assign arb_grant = arb_masked_any ? arb_masked_first : arb_all_first;

  wire [NUM-1:0] arb_mask_next = lower_or(arb_grant);

  // ----------------------------------------------------------------------------
  // Priority pointer
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask_q <= {NUM{1'b1}};
    end else if (arb_accept && (|arb_req)) begin
      arb_mask_q <= arb_mask_next;
    end
  end

endmodule
