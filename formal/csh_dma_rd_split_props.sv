// ============================================================================
// csh_dma_rd_split_props.sv
// Read chunk split coverage properties
// ============================================================================

module csh_dma_rd_split_props (
    input logic        clk,
    input logic        rst_n,
    input logic        chunk_take,
    input logic        chunk_skip,
    input logic [12:0] chunk_nbytes,
    input logic [63:0] chunk_seg0_addr,
    input logic [12:0] chunk_seg0_len,
    input logic [63:0] chunk_seg1_addr,
    input logic        load,
    input logic        step,
    input logic [63:0] step_addr,
    input logic [9:0]  step_len,
    input logic [12:0] step_pos,
    input logic        step_last,
    input logic        split_active,
    input logic        split_seg1,
    input logic [12:0] split_left,
    input logic [12:0] split_rem1,
    input logic [63:0] split_seg1_addr
);

  // ----------------------------------------------------------------------------
  // Segments from the PRP walker
  // ----------------------------------------------------------------------------
  // Assumed by the split proof and asserted on prp_chunk_* by the segment
  // proof, which also gives segment 1 a page start. csh_dma passes those
  // ports through unchanged.
  wire        data_in   = rst_n && chunk_take && !chunk_skip && (chunk_nbytes != 13'd0);
  wire [13:0] in_end    = {2'b00, chunk_seg0_addr[11:0]} + {1'b0, chunk_seg0_len};
  wire        in_seg1   = (chunk_seg0_len < chunk_nbytes);
  wire [13:0] in_seg1_end = {2'b00, chunk_seg1_addr[11:0]} + {1'b0, chunk_nbytes - chunk_seg0_len};

  m_in_nbytes :
  assume property (@(posedge clk) !data_in || (chunk_nbytes <= 13'd4096));

  m_in_sum :
  assume property (@(posedge clk) !data_in || (chunk_seg0_len <= chunk_nbytes));

  m_in_seg0 :
  assume property (@(posedge clk) !data_in || (in_end <= 14'd4096));

  m_in_seg1 :
  assume property (@(posedge clk) !data_in || !in_seg1 ||
      ((in_end == 14'd4096) && (in_seg1_end <= 14'd4096)));

  // ----------------------------------------------------------------------------
  // Reference cursor
  // ----------------------------------------------------------------------------
  // Bytes of the chunk already requested, counted from its first byte
  logic        active_q;
  logic [12:0] pos_q;
  logic [12:0] nbytes_q;
  logic [12:0] seg0_len_q;
  logic [63:0] seg0_addr_q;
  logic [63:0] seg1_addr_q;

  wire [12:0] end_pos   = pos_q + {3'b000, step_len};
  wire        in_seg0   = (pos_q < seg0_len_q);
  wire [63:0] want_addr = in_seg0 ? (seg0_addr_q + {51'd0, pos_q}) :
                                    (seg1_addr_q + {51'd0, pos_q - seg0_len_q});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
    end else if (step && step_last) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      pos_q       <= 13'd0;
      nbytes_q    <= chunk_nbytes;
      seg0_len_q  <= chunk_seg0_len;
      seg0_addr_q <= chunk_seg0_addr;
      seg1_addr_q <= chunk_seg1_addr;
    end else if (step) begin
      pos_q <= end_pos;
    end
  end

  // ----------------------------------------------------------------------------
  // Requests of a chunk
  // ----------------------------------------------------------------------------
  // Requests run in order from byte 0, each starts where the previous one
  // ended, and the last ends at the chunk length, so they cover the chunk
  // exactly once.
  a_load_idle :
  assert property (@(posedge clk) !rst_n || !load || !active_q);

  a_step_active :
  assert property (@(posedge clk) !rst_n || !step || active_q);

  a_step_pos :
  assert property (@(posedge clk) !rst_n || !step || (step_pos == pos_q));

  a_step_addr :
  assert property (@(posedge clk) !rst_n || !step || (step_addr == want_addr));

  a_step_len :
  assert property (@(posedge clk) !rst_n || !step || ((step_len != 10'd0) && (step_len <= 10'd512)));

  a_step_page :
  assert property (@(posedge clk) !rst_n || !step ||
      (({1'b0, step_addr[11:0]} + {3'b000, step_len}) <= 13'd4096));

  a_step_seg :
  assert property (@(posedge clk) !rst_n || !step || !in_seg0 || (end_pos <= seg0_len_q));

  a_step_end :
  assert property (@(posedge clk) !rst_n || !step || (end_pos <= nbytes_q));

  a_step_last :
  assert property (@(posedge clk) !rst_n || !step || (step_last == (end_pos == nbytes_q)));

  // ----------------------------------------------------------------------------
  // Splitter state lemmas
  // ----------------------------------------------------------------------------
  a_lemma_active :
  assert property (@(posedge clk) !rst_n || (split_active == active_q));

  a_lemma_cursor :
  assert property (@(posedge clk) !rst_n || !active_q ||
      ((pos_q < nbytes_q) && (nbytes_q <= 13'd4096) && (seg0_len_q <= nbytes_q) &&
       (split_seg1 == !in_seg0) && (step_addr == want_addr) && (step_pos == pos_q) &&
       (split_left == (in_seg0 ? (seg0_len_q - pos_q) : (nbytes_q - pos_q))) &&
       (split_rem1 == (nbytes_q - seg0_len_q)) && (split_seg1_addr == seg1_addr_q)));

  a_lemma_pages :
  assert property (@(posedge clk) !rst_n || !active_q ||
      ((({1'b0, seg0_addr_q[11:0]} + seg0_len_q) <= 13'd4096) &&
       ((seg0_len_q == nbytes_q) ||
        (((({1'b0, seg0_addr_q[11:0]} + seg0_len_q) == 13'd4096) &&
          (({1'b0, seg1_addr_q[11:0]} + (nbytes_q - seg0_len_q)) <= 13'd4096))))));

endmodule
