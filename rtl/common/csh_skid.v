// ============================================================================
// csh_skid.v
// Two-entry skid buffer with registered ready
// ============================================================================

module csh_skid (
  clk,
  rst_n,
  in_valid,
  in_ready,
  in_data,
  out_valid,
  out_ready,
  out_data
);

  parameter WIDTH = 8;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;

  reg              skid_out_valid_q;
  reg  [WIDTH-1:0] skid_out_data_q;
  reg              skid_hold_valid_q;
  reg  [WIDTH-1:0] skid_hold_data_q;

  wire             skid_out_free = out_ready || !skid_out_valid_q;
  wire             skid_push = in_valid && !skid_hold_valid_q;

  assign in_ready  = !skid_hold_valid_q;
  assign out_valid = skid_out_valid_q;
  assign out_data  = skid_out_data_q;

  // ----------------------------------------------------------------------------
  // Valid flags
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_out_valid_q  <= 1'b0;
      skid_hold_valid_q <= 1'b0;
    end else if (skid_out_free) begin
      skid_out_valid_q  <= skid_hold_valid_q || in_valid;
      skid_hold_valid_q <= 1'b0;
    end else if (skid_push) begin
      skid_hold_valid_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Data registers
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (skid_out_free) begin
      if (skid_hold_valid_q) begin
        skid_out_data_q <= skid_hold_data_q;
      end else if (in_valid) begin
        skid_out_data_q <= in_data;
      end
    end else if (skid_push) begin
      skid_hold_data_q <= in_data;
    end
  end

endmodule
