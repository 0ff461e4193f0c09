// ============================================================================
// csh_ffs.v
// Lowest set bit as one-hot and index
// ============================================================================

module csh_ffs (
  ffs_in,
  ffs_found,
  ffs_onehot,
  ffs_index
);

  parameter WIDTH = 8;

  `include "csh_clog2.vh"

  localparam INDEX_W = csh_clog2(WIDTH);

  input wire [WIDTH-1:0] ffs_in;
  output wire ffs_found;
  output wire [WIDTH-1:0] ffs_onehot;
  output reg [INDEX_W-1:0] ffs_index;

  // Bit i is the OR of value[i-1:0], built in log2(WIDTH) levels
  function [WIDTH-1:0] lower_or;
    input [WIDTH-1:0] value;
    integer             span;
    reg     [WIDTH-1:0] acc;
    begin
      acc = value << 1;
      for (span = 1; span < WIDTH; span = span * 2) begin
        acc = acc | (acc << span);
      end
      lower_or = acc;
    end
  endfunction

  assign ffs_found  = |ffs_in;
  assign ffs_onehot = ffs_in & ~lower_or(ffs_in);

  // ----------------------------------------------------------------------------
  // One-hot to index
  // ----------------------------------------------------------------------------
  integer bit_pos;
  always @(*) begin
    ffs_index = {INDEX_W{1'b0}};
    for (bit_pos = 0; bit_pos < WIDTH; bit_pos = bit_pos + 1) begin
      if (ffs_onehot[bit_pos]) begin
        ffs_index = ffs_index | bit_pos[INDEX_W-1:0];
      end
    end
  end

endmodule
