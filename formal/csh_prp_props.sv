// ============================================================================
// csh_prp_props.sv
// Chunk segment shape properties
// ============================================================================

module csh_prp_props (
    input logic        clk,
    input logic        rst_n,
    input logic        look_take,
    input logic        look_open,
    input logic [12:0] look_nbytes,
    input logic        valid_s1,
    input logic        valid_s2,
    input logic        valid_s3,
    input logic        valid_s4,
    input logic        valid_s5,
    input logic [12:0] nbytes_s1,
    input logic [12:0] nbytes_s2,
    input logic [12:0] nbytes_s3,
    input logic [12:0] nbytes_s4,
    input logic [12:0] nbytes_s5,
    input logic [11:0] ofs_s3,
    input logic        need_hi_s3,
    input logic [12:0] first_len_s3,
    input logic [11:0] ofs_s4,
    input logic        seg1_s4,
    input logic [12:0] len0_s4,
    input logic [11:0] ofs_s5,
    input logic        seg1_s5,
    input logic [12:0] len0_s5,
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
  // Chunk taken from the pending store
  // ----------------------------------------------------------------------------
  // The tracker never makes a chunk longer than one buffer slot, and a chunk
  // is taken only while S2 moves. These are assumed in the lookup proof and
  // asserted in the proof of the whole walker, which contains the pending
  // store.
`ifdef CSH_PRP_WHOLE
  m_nbytes_max :
  assert property (@(posedge clk) !rst_n || !look_take || (look_nbytes <= 13'd4096));

  m_take_open :
  assert property (@(posedge clk) !rst_n || !look_take || look_open);
`else
  m_nbytes_max :
  assume property (@(posedge clk) !rst_n || !look_take || (look_nbytes <= 13'd4096));

  m_take_open :
  assume property (@(posedge clk) !rst_n || !look_take || look_open);
`endif

  // ----------------------------------------------------------------------------
  // Stage lemmas
  // ----------------------------------------------------------------------------
  // Every stage carries its own chunk length, and the values formed from it
  // still match it, so the proof closes by induction while stages hold.
  wire [13:0] hi_sum_s3 = {2'b00, ofs_s3} + {1'b0, nbytes_s3};
  wire [13:0] hi_sum_s4 = {2'b00, ofs_s4} + {1'b0, nbytes_s4};
  wire [13:0] hi_sum_s5 = {2'b00, ofs_s5} + {1'b0, nbytes_s5};

  a_lemma_s1 :
  assert property (@(posedge clk) !rst_n || !valid_s1 || (nbytes_s1 <= 13'd4096));

  a_lemma_s2 :
  assert property (@(posedge clk) !rst_n || !valid_s2 || (nbytes_s2 <= 13'd4096));

  a_lemma_s3 :
  assert property (@(posedge clk) !rst_n || !valid_s3 ||
      ((nbytes_s3 <= 13'd4096) && (need_hi_s3 == (hi_sum_s3 > 14'd4096)) &&
       (first_len_s3 == 13'd4096 - {1'b0, ofs_s3})));

  a_lemma_s4 :
  assert property (@(posedge clk) !rst_n || !valid_s4 ||
      ((nbytes_s4 <= 13'd4096) && (seg1_s4 == (hi_sum_s4 > 14'd4096)) &&
       (len0_s4 == (seg1_s4 ? 13'd4096 - {1'b0, ofs_s4} : nbytes_s4))));

  a_lemma_s5 :
  assert property (@(posedge clk) !rst_n || !valid_s5 ||
      ((nbytes_s5 <= 13'd4096) && (seg1_s5 == (hi_sum_s5 > 14'd4096)) &&
       (len0_s5 == (seg1_s5 ? 13'd4096 - {1'b0, ofs_s5} : nbytes_s5))));

  // ----------------------------------------------------------------------------
  // Segments of a resolved chunk
  // ----------------------------------------------------------------------------
  a_nbytes_max :
  assert property (@(posedge clk) !rst_n || !chunk_valid || (chunk_nbytes <= 13'd4096));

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
