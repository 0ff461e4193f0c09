// ============================================================================
// csh_prp_props.sv
// Chunk segment shape properties
// ============================================================================

module csh_prp_props (
    input logic        clk,
    input logic        rst_n,
    input logic        chunk_valid,
    input logic        chunk_skip,
    input logic [12:0] chunk_nbytes,
    input logic [63:0] seg0_addr,
    input logic [12:0] seg0_len,
    input logic [63:0] seg1_addr
);

  wire        check    = rst_n && chunk_valid && !chunk_skip;
  wire [13:0] seg0_end = {2'b00, seg0_addr[11:0]} + {1'b0, seg0_len};
  wire        has_seg1 = (seg0_len < chunk_nbytes);
  wire [12:0] seg1_len = chunk_nbytes - seg0_len;

  // ----------------------------------------------------------------------------
  // Segments of a resolved chunk
  // ----------------------------------------------------------------------------
  a_seg_sum :
  assert property (@(posedge clk) !check || (seg0_len <= chunk_nbytes));

  a_seg0_nonempty :
  assert property (@(posedge clk) !check || (chunk_nbytes == 13'd0) || (seg0_len != 13'd0));

  a_seg0_in_page :
  assert property (@(posedge clk) !check || (seg0_end <= 14'd4096));

  a_seg0_to_boundary :
  assert property (@(posedge clk) !check || !has_seg1 || (seg0_end == 14'd4096));

  a_seg1_in_page :
  assert property (@(posedge clk) !check || !has_seg1 ||
      ((seg1_addr[11:0] == 12'h000) && (seg1_len <= 13'd4096)));

endmodule
