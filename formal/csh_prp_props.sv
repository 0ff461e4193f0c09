// ============================================================================
// csh_prp_props.sv
// Chunk segment shape properties
// ============================================================================

module csh_prp_props (
    input logic        clk,
    input logic        rst_n,
    input logic        look_take,
    input logic        eng_idle,
    input logic [12:0] eng_nbytes,
    input logic        eng_skip,
    input logic        step_pointer,
    input logic        step_arith,
    input logic        step_locate,
    input logic        step_select,
    input logic        step_decide,
    input logic [11:0] ofs_s2,
    input logic        need_hi_s3,
    input logic [12:0] first_len_s3,
    input logic        seg1_s4,
    input logic [12:0] len0_s4,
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
  // Chunk held by the pending store
  // ----------------------------------------------------------------------------
  // The pending store holds the chunk under lookup, and the tracker never
  // makes a chunk longer than one buffer slot. The engine fields switch to
  // the taken entry one cycle after the take, so they are sampled in the
  // pointer step.
  wire after_pointer = step_arith || step_locate || step_select || step_decide;

  logic [12:0] nbytes_q;
  logic        skip_q;

  always_ff @(posedge clk) begin
    if (step_pointer) begin
      nbytes_q <= eng_nbytes;
      skip_q   <= eng_skip;
    end
  end

  // These are assumed in the lookup proof and asserted in the proof of the
  // whole walker, which contains the pending store.
`ifdef CSH_PRP_WHOLE
  m_nbytes_max :
  assert property (@(posedge clk) !rst_n || !step_pointer || (eng_nbytes <= 13'd4096));

  m_take_idle :
  assert property (@(posedge clk) !rst_n || !look_take || eng_idle);

  m_chunk_held :
  assert property (@(posedge clk) !rst_n || !after_pointer || ((eng_nbytes == nbytes_q) && (eng_skip == skip_q)));
`else
  m_nbytes_max :
  assume property (@(posedge clk) !rst_n || !step_pointer || (eng_nbytes <= 13'd4096));

  m_take_idle :
  assume property (@(posedge clk) !rst_n || !look_take || eng_idle);

  m_chunk_held :
  assume property (@(posedge clk) !rst_n || !after_pointer || ((eng_nbytes == nbytes_q) && (eng_skip == skip_q)));
`endif

  // ----------------------------------------------------------------------------
  // Step lemmas
  // ----------------------------------------------------------------------------
  // Values formed in earlier steps still match the held chunk, so the proof
  // closes by induction while the engine waits.
  wire [13:0] hi_sum       = {2'b00, ofs_s2} + {1'b0, nbytes_q};
  wire        after_arith  = step_locate || step_select || step_decide;
  wire        after_locate = step_select || step_decide;

  a_lemma_held :
  assert property (@(posedge clk) !rst_n || !after_pointer || (nbytes_q <= 13'd4096));

  a_lemma_arith :
  assert property (@(posedge clk) !rst_n || !after_arith ||
      ((need_hi_s3 == (hi_sum > 14'd4096)) && (first_len_s3 == 13'd4096 - {1'b0, ofs_s2})));

  a_lemma_locate :
  assert property (@(posedge clk) !rst_n || !after_locate ||
      ((seg1_s4 == need_hi_s3) && (len0_s4 == (need_hi_s3 ? first_len_s3 : nbytes_q))));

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
