// ============================================================================
// csh_prp_lookup.v
// PRP walker chunk lookup pipeline
// ============================================================================

module csh_prp_lookup (
  clk,
  rst_n,
  cmd_ctx_err,
  prp_look_take,
  prp_look_index,
  prp_look_ctx,
  prp_look_chunk,
  prp_look_nbytes,
  prp_look_total_len,
  prp_look_skip,
  prp_look_host_err,
  prp_look_open,
  prp_rep_s1,
  prp_rep_s4,
  prp_pipe_valid,
  prp_pipe_index,
  prp_ptr_rdata,
  prp_land_busy,
  prp_win_read_s3,
  prp_win_ctx_s3,
  prp_bank0_rdata,
  prp_bank1_rdata,
  prp_next_rdata,
  prp_eng_index,
  prp_eng_chunk,
  prp_eng_dir,
  prp_eng_buf_addr,
  prp_eng_fw,
  prp_eng_blocked,
  prp_eng_out,
  prp_eng_fill,
  prp_eng_wait,
  prp_eng_fill_tag,
  prp_hrd_valid,
  prp_hrd_ready,
  prp_hrd_addr,
  prp_hrd_beats,
  prp_hrd_cookie,
  prp_hrd_drop,
  prp_hrd_drop_index,
  prp_chunk_valid,
  prp_chunk_ready,
  prp_chunk_ctx,
  prp_chunk_chunk,
  prp_chunk_dir,
  prp_chunk_buf_addr,
  prp_chunk_nbytes,
  prp_chunk_fw,
  prp_chunk_skip,
  prp_chunk_status,
  prp_chunk_seg0_addr,
  prp_chunk_seg0_len,
  prp_chunk_seg1_addr
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_prp_defs.vh"
  `include "csh_clog2.vh"

  parameter NUM_CTX = 256;

  localparam IW = CSH_PRP_PEND_W;
  localparam NS = CSH_PRP_STAGES;
  localparam CTX_AW = csh_clog2(NUM_CTX);

  input wire clk;
  input wire rst_n;
  input wire [NUM_CTX-1:0] cmd_ctx_err;

  input wire prp_look_take;
  input wire [IW-1:0] prp_look_index;
  input wire [CSH_CTX_W-1:0] prp_look_ctx;
  input wire [CSH_CHUNK_W-1:0] prp_look_chunk;
  input wire [CSH_CHUNK_LEN_W-1:0] prp_look_nbytes;
  input wire [CSH_XFER_W-1:0] prp_look_total_len;
  input wire prp_look_skip;
  input wire prp_look_host_err;
  output wire prp_look_open;
  output wire prp_rep_s1;
  output wire prp_rep_s4;
  output wire [NS-1:0] prp_pipe_valid;
  output wire [NS*IW-1:0] prp_pipe_index;

  input wire [CSH_PRP_PTR_W-1:0] prp_ptr_rdata;
  input wire prp_land_busy;
  output wire prp_win_read_s3;
  output wire [CSH_CTX_W-1:0] prp_win_ctx_s3;
  input wire [CSH_PRP_BANK_W-1:0] prp_bank0_rdata;
  input wire [CSH_PRP_BANK_W-1:0] prp_bank1_rdata;
  input wire [CSH_PRP_NEXT_W-1:0] prp_next_rdata;

  output wire [IW-1:0] prp_eng_index;
  input wire [CSH_CHUNK_W-1:0] prp_eng_chunk;
  input wire prp_eng_dir;
  input wire [CSH_BUF_AW-1:0] prp_eng_buf_addr;
  input wire prp_eng_fw;
  input wire prp_eng_blocked;
  output wire prp_eng_out;
  output wire prp_eng_fill;
  output wire prp_eng_wait;
  output wire [CSH_PRP_TAG_W-1:0] prp_eng_fill_tag;

  output wire prp_hrd_valid;
  input wire prp_hrd_ready;
  output wire [CSH_HADDR_W-1:0] prp_hrd_addr;
  output wire [CSH_RD_BEATS_W-1:0] prp_hrd_beats;
  output wire [CSH_COOKIE_W-1:0] prp_hrd_cookie;
  output wire prp_hrd_drop;
  output wire [IW-1:0] prp_hrd_drop_index;

  output wire prp_chunk_valid;
  input wire prp_chunk_ready;
  output wire [CSH_CTX_W-1:0] prp_chunk_ctx;
  output wire [CSH_CHUNK_W-1:0] prp_chunk_chunk;
  output wire prp_chunk_dir;
  output wire [CSH_BUF_AW-1:0] prp_chunk_buf_addr;
  output wire [CSH_CHUNK_LEN_W-1:0] prp_chunk_nbytes;
  output wire prp_chunk_fw;
  output wire prp_chunk_skip;
  output wire [CSH_STATUS_W-1:0] prp_chunk_status;
  output wire [CSH_HADDR_W-1:0] prp_chunk_seg0_addr;
  output wire [CSH_CHUNK_LEN_W-1:0] prp_chunk_seg0_len;
  output wire [CSH_HADDR_W-1:0] prp_chunk_seg1_addr;

  // ----------------------------------------------------------------------------
  // Stage valids and moves
  // ----------------------------------------------------------------------------
  reg  prp_valid_s1;
  reg  prp_valid_s2;
  reg  prp_valid_s3;
  reg  prp_valid_s4;
  reg  prp_valid_s5;

  wire prp_s5_done;
  wire prp_s5_stall = prp_valid_s5 && !prp_s5_done;

  // The window row is live in the macro output for one cycle only, so a chunk
  // that cannot leave S4 goes back to the pending table. S3 does not read
  // while S5 stalls, so this happens only when a stall starts.
  wire prp_s4_move = prp_valid_s4 && !prp_s5_stall;
  assign prp_rep_s4      = prp_valid_s4 && prp_s5_stall;

  // Landing beats own the window banks in their cycle
  assign prp_win_read_s3 = prp_valid_s3 && !prp_land_busy && !prp_s5_stall;
  wire prp_s3_hold = prp_valid_s3 && !prp_win_read_s3;

  wire prp_s2_move = prp_valid_s2 && !prp_s3_hold;
  wire prp_s2_hold = prp_valid_s2 && prp_s3_hold;

  // The pointer row is likewise live for one cycle, and a dispatch may
  // rewrite the RAM behind it, so S1 never waits and is sent back instead
  wire prp_s1_move = prp_valid_s1 && !prp_s2_hold;
  assign prp_rep_s1    = prp_valid_s1 && prp_s2_hold;

  assign prp_look_open = !prp_s2_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_valid_s1 <= 1'b0;
      prp_valid_s2 <= 1'b0;
      prp_valid_s3 <= 1'b0;
      prp_valid_s4 <= 1'b0;
      prp_valid_s5 <= 1'b0;
    end else begin
      prp_valid_s1 <= prp_look_take;
      prp_valid_s2 <= prp_s2_hold || prp_s1_move;
      prp_valid_s3 <= prp_s3_hold || prp_s2_move;
      prp_valid_s4 <= prp_win_read_s3;
      prp_valid_s5 <= prp_s5_stall || prp_s4_move;
    end
  end

  // ----------------------------------------------------------------------------
  // S1 taken chunk, pointer row read
  // ----------------------------------------------------------------------------
  reg [             IW-1:0] prp_index_s1;
  reg [      CSH_CTX_W-1:0] prp_ctx_s1;
  reg [    CSH_CHUNK_W-1:0] prp_chunk_s1;
  reg [CSH_CHUNK_LEN_W-1:0] prp_nbytes_s1;
  reg [     CSH_XFER_W-1:0] prp_total_s1;
  reg                       prp_skip_s1;
  reg                       prp_host_err_s1;

  always @(posedge clk) begin
    if (prp_look_take) begin
      prp_index_s1    <= prp_look_index;
      prp_ctx_s1      <= prp_look_ctx;
      prp_chunk_s1    <= prp_look_chunk;
      prp_nbytes_s1   <= prp_look_nbytes;
      prp_total_s1    <= prp_look_total_len;
      prp_skip_s1     <= prp_look_skip;
      prp_host_err_s1 <= prp_look_host_err;
    end
  end

  wire [    CSH_HADDR_W-1:0] prp_prp1 = prp_ptr_rdata[CSH_PRP_PTR_PRP1_LSB+:CSH_HADDR_W];
  wire [    CSH_HADDR_W-1:0] prp_prp2 = prp_ptr_rdata[CSH_PRP_PTR_PRP2_LSB+:CSH_HADDR_W];

  // ----------------------------------------------------------------------------
  // S2 pointer fields
  // ----------------------------------------------------------------------------
  reg  [             IW-1:0] prp_index_s2;
  reg  [      CSH_CTX_W-1:0] prp_ctx_s2;
  reg  [    CSH_CHUNK_W-1:0] prp_chunk_s2;
  reg  [CSH_CHUNK_LEN_W-1:0] prp_nbytes_s2;
  reg  [     CSH_XFER_W-1:0] prp_total_s2;
  reg                        prp_skip_s2;
  reg                        prp_host_err_s2;
  reg  [ CSH_PAGE_OFS_W-1:0] prp_ofs_s2;
  reg  [  CSH_PRP_POS_W-1:0] prp_pos0_s2;
  reg                        prp_p2_ofs_bad_s2;
  reg                        prp_p2_qword_bad_s2;
  reg  [ CSH_PRP_PAGE_W-1:0] prp_prp1_page_s2;
  reg  [ CSH_PRP_PAGE_W-1:0] prp_prp2_page_s2;

  always @(posedge clk) begin
    if (prp_s1_move) begin
      prp_index_s2        <= prp_index_s1;
      prp_ctx_s2          <= prp_ctx_s1;
      prp_chunk_s2        <= prp_chunk_s1;
      prp_nbytes_s2       <= prp_nbytes_s1;
      prp_total_s2        <= prp_total_s1;
      prp_skip_s2         <= prp_skip_s1;
      prp_host_err_s2     <= prp_host_err_s1;
      prp_ofs_s2          <= prp_prp1[CSH_PAGE_OFS_W-1:0];
      prp_pos0_s2         <= prp_prp2[CSH_PAGE_OFS_W-1:CSH_PRP_QWORD_SHIFT];
      prp_p2_ofs_bad_s2   <= |prp_prp2[CSH_PAGE_OFS_W-1:0];
      prp_p2_qword_bad_s2 <= |prp_prp2[CSH_PRP_QWORD_SHIFT-1:0];
      prp_prp1_page_s2    <= prp_prp1[CSH_HADDR_W-1:CSH_PAGE_OFS_W];
      prp_prp2_page_s2    <= prp_prp2[CSH_HADDR_W-1:CSH_PAGE_OFS_W];
    end
  end

  // ----------------------------------------------------------------------------
  // S3 page count and list positions
  // ----------------------------------------------------------------------------
  wire [CSH_PRP_SUM_W-1:0] prp_npages_sum = {{(CSH_PRP_SUM_W - CSH_PAGE_OFS_W) {1'b0}}, prp_ofs_s2} +
                                            {{(CSH_PRP_SUM_W - CSH_XFER_W) {1'b0}}, prp_total_s2} +
                                            {{(CSH_PRP_SUM_W - CSH_PAGE_OFS_W) {1'b0}}, CSH_PRP_PAGE_MASK};
  wire [CSH_CHUNK_LEN_W:0] prp_hi_sum = {2'b00, prp_ofs_s2} + {1'b0, prp_nbytes_s2};
  wire [CSH_PRP_POSX_W-1:0] prp_chunk_x = {{(CSH_PRP_POSX_W - CSH_CHUNK_W) {1'b0}}, prp_chunk_s2};
  wire [CSH_PRP_POSX_W-1:0] prp_pos0_x = {1'b0, prp_pos0_s2};

  reg [IW-1:0] prp_index_s3;
  reg [CSH_CTX_W-1:0] prp_ctx_s3;
  reg prp_chunk_zero_s3;
  reg [CSH_CHUNK_LEN_W-1:0] prp_nbytes_s3;
  reg prp_skip_s3;
  reg prp_host_err_s3;
  reg [CSH_PAGE_OFS_W-1:0] prp_ofs_s3;
  reg prp_p2_ofs_bad_s3;
  reg prp_p2_qword_bad_s3;
  reg [CSH_PRP_PAGE_W-1:0] prp_prp1_page_s3;
  reg [CSH_PRP_PAGE_W-1:0] prp_prp2_page_s3;
  reg [CSH_PRP_NPAGES_W-1:0] prp_npages_s3;
  reg prp_need_hi_s3;
  reg [CSH_CHUNK_LEN_W-1:0] prp_first_len_s3;
  reg [CSH_PRP_POSX_W-1:0] prp_pos0_s3;
  reg [CSH_PRP_POSX_W-1:0] prp_pos_a_s3;
  reg [CSH_PRP_POSX_W-1:0] prp_pos_b_s3;
  reg [CSH_PRP_POSX_W-1:0] prp_pos_c_s3;

  always @(posedge clk) begin
    if (prp_s2_move) begin
      prp_index_s3        <= prp_index_s2;
      prp_ctx_s3          <= prp_ctx_s2;
      prp_chunk_zero_s3   <= (prp_chunk_s2 == {CSH_CHUNK_W{1'b0}});
      prp_nbytes_s3       <= prp_nbytes_s2;
      prp_skip_s3         <= prp_skip_s2;
      prp_host_err_s3     <= prp_host_err_s2;
      prp_ofs_s3          <= prp_ofs_s2;
      prp_p2_ofs_bad_s3   <= prp_p2_ofs_bad_s2;
      prp_p2_qword_bad_s3 <= prp_p2_qword_bad_s2;
      prp_prp1_page_s3    <= prp_prp1_page_s2;
      prp_prp2_page_s3    <= prp_prp2_page_s2;
      prp_npages_s3       <= prp_npages_sum[CSH_PRP_SUM_W-1:CSH_PAGE_OFS_W];
      prp_need_hi_s3      <= (prp_hi_sum > {1'b0, CSH_PRP_PAGE_BYTES});
      prp_first_len_s3    <= CSH_PRP_PAGE_BYTES - {1'b0, prp_ofs_s2};
      prp_pos0_s3         <= prp_pos0_x;
      prp_pos_a_s3        <= prp_pos0_x + prp_chunk_x - 1'b1;
      prp_pos_b_s3        <= prp_pos0_x + prp_chunk_x;
      prp_pos_c_s3        <= prp_pos0_x + prp_chunk_x + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // S3 entry locations and window read
  // ----------------------------------------------------------------------------
  wire prp_pass = !prp_skip_s3 && !prp_host_err_s3;
  wire prp_list_mode = (prp_npages_s3 > CSH_PRP_TWO_PAGES);
  wire prp_direct_mode = (prp_npages_s3 == CSH_PRP_TWO_PAGES);
  wire prp_chained = ({2'b00, prp_npages_s3} + prp_pos0_s3) > CSH_PRP_CHAIN_SUM;

  // List entry chunk-1 holds the page where the chunk starts and entry chunk
  // the page after it. A chained first list page keeps the pointer in its last
  // position, so an entry at or past that position lives on the second page.
  wire prp_lo_second = prp_chained && (prp_pos_a_s3 >= CSH_PRP_CHAIN_POS);
  wire prp_hi_second = prp_chained && (prp_pos_b_s3 >= CSH_PRP_CHAIN_POS);

  assign prp_win_ctx_s3 = prp_ctx_s3;

  reg [             IW-1:0] prp_index_s4;
  reg [      CSH_CTX_W-1:0] prp_ctx_s4;
  reg                       prp_chunk_zero_s4;
  reg [CSH_CHUNK_LEN_W-1:0] prp_nbytes_s4;
  reg                       prp_skip_s4;
  reg                       prp_host_err_s4;
  reg [ CSH_PAGE_OFS_W-1:0] prp_ofs_s4;
  reg                       prp_p2_ofs_bad_s4;
  reg                       prp_p2_qword_bad_s4;
  reg [ CSH_PRP_PAGE_W-1:0] prp_prp1_page_s4;
  reg [ CSH_PRP_PAGE_W-1:0] prp_prp2_page_s4;
  reg                       prp_need_lo_s4;
  reg                       prp_need_hi_s4;
  reg                       prp_seg1_s4;
  reg                       prp_direct_s4;
  reg                       prp_use_direct_s4;
  reg                       prp_lo_second_s4;
  reg                       prp_hi_second_s4;
  reg [  CSH_PRP_POS_W-1:0] prp_lo_pos_s4;
  reg [  CSH_PRP_POS_W-1:0] prp_hi_pos_s4;
  reg [CSH_CHUNK_LEN_W-1:0] prp_len0_s4;

  always @(posedge clk) begin
    if (prp_win_read_s3) begin
      prp_index_s4        <= prp_index_s3;
      prp_ctx_s4          <= prp_ctx_s3;
      prp_chunk_zero_s4   <= prp_chunk_zero_s3;
      prp_nbytes_s4       <= prp_nbytes_s3;
      prp_skip_s4         <= prp_skip_s3;
      prp_host_err_s4     <= prp_host_err_s3;
      prp_ofs_s4          <= prp_ofs_s3;
      prp_p2_ofs_bad_s4   <= prp_p2_ofs_bad_s3;
      prp_p2_qword_bad_s4 <= prp_p2_qword_bad_s3;
      prp_prp1_page_s4    <= prp_prp1_page_s3;
      prp_prp2_page_s4    <= prp_prp2_page_s3;
      prp_need_lo_s4      <= prp_pass && !prp_chunk_zero_s3 && prp_list_mode;
      prp_need_hi_s4      <= prp_pass && prp_need_hi_s3 && prp_list_mode;
      prp_seg1_s4         <= prp_need_hi_s3;
      prp_direct_s4       <= prp_direct_mode;
      prp_use_direct_s4   <= prp_pass && prp_direct_mode && (!prp_chunk_zero_s3 || prp_need_hi_s3);
      prp_lo_second_s4    <= prp_lo_second;
      prp_hi_second_s4    <= prp_hi_second;
      prp_lo_pos_s4       <= prp_lo_second ? prp_pos_b_s3[CSH_PRP_POS_W-1:0] : prp_pos_a_s3[CSH_PRP_POS_W-1:0];
      prp_hi_pos_s4       <= prp_hi_second ? prp_pos_c_s3[CSH_PRP_POS_W-1:0] : prp_pos_b_s3[CSH_PRP_POS_W-1:0];
      prp_len0_s4         <= prp_need_hi_s3 ? prp_first_len_s3 : prp_nbytes_s3;
    end
  end

  // ----------------------------------------------------------------------------
  // S4 window bank select
  // ----------------------------------------------------------------------------
  wire [CSH_PRP_BANK_W-1:0] prp_lo_row = prp_lo_pos_s4[CSH_PRP_LANE_W] ? prp_bank1_rdata : prp_bank0_rdata;
  wire [CSH_PRP_BANK_W-1:0] prp_hi_row = prp_hi_pos_s4[CSH_PRP_LANE_W] ? prp_bank1_rdata : prp_bank0_rdata;

  wire [CSH_PRP_TAG_W-1:0] prp_lo_tag = {prp_lo_second_s4, prp_lo_pos_s4[CSH_PRP_POS_W-1:CSH_PRP_LANE_W]};
  wire [CSH_PRP_TAG_W-1:0] prp_hi_tag = {prp_hi_second_s4, prp_hi_pos_s4[CSH_PRP_POS_W-1:CSH_PRP_LANE_W]};

  wire prp_lo_hit = prp_lo_row[CSH_PRP_BANK_VALID_BIT] &&
                    (prp_lo_row[CSH_PRP_BANK_TAG_LSB+:CSH_PRP_TAG_W] == prp_lo_tag);
  wire prp_hi_hit = prp_hi_row[CSH_PRP_BANK_VALID_BIT] &&
                    (prp_hi_row[CSH_PRP_BANK_TAG_LSB+:CSH_PRP_TAG_W] == prp_hi_tag);

  wire [CSH_PRP_ENT_W-1:0] prp_lo_ent = prp_lo_row[prp_lo_pos_s4[CSH_PRP_LANE_W-1:0]*CSH_PRP_ENT_W+:CSH_PRP_ENT_W];
  wire [CSH_PRP_ENT_W-1:0] prp_hi_ent = prp_hi_row[prp_hi_pos_s4[CSH_PRP_LANE_W-1:0]*CSH_PRP_ENT_W+:CSH_PRP_ENT_W];

  wire prp_lo_miss_s4 = prp_need_lo_s4 && !prp_lo_hit;
  wire prp_fill_second_s4 = prp_lo_miss_s4 ? prp_lo_second_s4 : prp_hi_second_s4;
  wire prp_next_valid_s4 = prp_next_rdata[CSH_PRP_NEXT_VALID_BIT];

  wire [CSH_PRP_PAGE_W-1:0] prp_seg0_page_s4 = prp_chunk_zero_s4 ? prp_prp1_page_s4 :
                                               prp_direct_s4 ? prp_prp2_page_s4 :
                                               prp_lo_ent[CSH_PRP_PAGE_W-1:0];
  wire [CSH_PRP_PAGE_W-1:0] prp_seg1_page_s4 = prp_direct_s4 ? prp_prp2_page_s4 : prp_hi_ent[CSH_PRP_PAGE_W-1:0];
  wire [CSH_PRP_PAGE_W-1:0] prp_fill_page_s4 = (prp_fill_second_s4 && prp_next_valid_s4) ?
                                               prp_next_rdata[CSH_PRP_PAGE_W-1:0] : prp_prp2_page_s4;

  reg [IW-1:0] prp_index_s5;
  reg [CSH_CTX_W-1:0] prp_ctx_s5;
  reg [CSH_CHUNK_LEN_W-1:0] prp_nbytes_s5;
  reg prp_skip_s5;
  reg prp_host_err_s5;
  reg [CSH_PAGE_OFS_W-1:0] prp_ofs_s5;
  reg prp_p2_ofs_bad_s5;
  reg prp_p2_qword_bad_s5;
  reg prp_need_lo_s5;
  reg prp_need_hi_s5;
  reg prp_seg1_s5;
  reg prp_use_direct_s5;
  reg prp_lo_second_s5;
  reg prp_hi_second_s5;
  reg [CSH_PRP_LINE_W-1:0] prp_lo_line_s5;
  reg [CSH_PRP_LINE_W-1:0] prp_hi_line_s5;
  reg [CSH_CHUNK_LEN_W-1:0] prp_len0_s5;
  reg prp_lo_hit_s5;
  reg prp_hi_hit_s5;
  reg prp_lo_bad_s5;
  reg prp_hi_bad_s5;
  reg prp_lo_err_s5;
  reg prp_hi_err_s5;
  reg prp_next_valid_s5;
  reg prp_next_bad_s5;
  reg prp_next_err_s5;
  reg [CSH_PRP_PAGE_W-1:0] prp_seg0_page_s5;
  reg [CSH_PRP_PAGE_W-1:0] prp_seg1_page_s5;
  reg [CSH_PRP_PAGE_W-1:0] prp_fill_page_s5;

  always @(posedge clk) begin
    if (prp_s4_move) begin
      prp_index_s5        <= prp_index_s4;
      prp_ctx_s5          <= prp_ctx_s4;
      prp_nbytes_s5       <= prp_nbytes_s4;
      prp_skip_s5         <= prp_skip_s4;
      prp_host_err_s5     <= prp_host_err_s4;
      prp_ofs_s5          <= prp_ofs_s4;
      prp_p2_ofs_bad_s5   <= prp_p2_ofs_bad_s4;
      prp_p2_qword_bad_s5 <= prp_p2_qword_bad_s4;
      prp_need_lo_s5      <= prp_need_lo_s4;
      prp_need_hi_s5      <= prp_need_hi_s4;
      prp_seg1_s5         <= prp_seg1_s4;
      prp_use_direct_s5   <= prp_use_direct_s4;
      prp_lo_second_s5    <= prp_lo_second_s4;
      prp_hi_second_s5    <= prp_hi_second_s4;
      prp_lo_line_s5      <= prp_lo_pos_s4[CSH_PRP_POS_W-1:CSH_PRP_LANE_W];
      prp_hi_line_s5      <= prp_hi_pos_s4[CSH_PRP_POS_W-1:CSH_PRP_LANE_W];
      prp_len0_s5         <= prp_len0_s4;
      prp_lo_hit_s5       <= prp_lo_hit;
      prp_hi_hit_s5       <= prp_hi_hit;
      prp_lo_bad_s5       <= prp_lo_ent[CSH_PRP_ENT_BAD_BIT];
      prp_hi_bad_s5       <= prp_hi_ent[CSH_PRP_ENT_BAD_BIT];
      prp_lo_err_s5       <= prp_lo_row[CSH_PRP_BANK_ERR_BIT];
      prp_hi_err_s5       <= prp_hi_row[CSH_PRP_BANK_ERR_BIT];
      prp_next_valid_s5   <= prp_next_valid_s4;
      prp_next_bad_s5     <= prp_next_rdata[CSH_PRP_NEXT_BAD_BIT];
      prp_next_err_s5     <= prp_next_rdata[CSH_PRP_NEXT_ERR_BIT];
      prp_seg0_page_s5    <= prp_seg0_page_s4;
      prp_seg1_page_s5    <= prp_seg1_page_s4;
      prp_fill_page_s5    <= prp_fill_page_s4;
    end
  end

  // ----------------------------------------------------------------------------
  // S5 recorded-error flag
  // ----------------------------------------------------------------------------
  // Sampled from the chunk moving in, and again every cycle the chunk holds
  reg prp_drop_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_drop_s5 <= 1'b0;
    end else begin
      prp_drop_s5 <= prp_s4_move ? cmd_ctx_err[prp_ctx_s4[CTX_AW-1:0]] : cmd_ctx_err[prp_ctx_s5[CTX_AW-1:0]];
    end
  end

  // ----------------------------------------------------------------------------
  // S5 decision
  // ----------------------------------------------------------------------------
  wire prp_need_second = (prp_need_lo_s5 && prp_lo_second_s5) || (prp_need_hi_s5 && prp_hi_second_s5);

  wire prp_offset_bad = (prp_use_direct_s5 && prp_p2_ofs_bad_s5) ||
                        ((prp_need_lo_s5 || prp_need_hi_s5) && prp_p2_qword_bad_s5) ||
                        (prp_need_lo_s5 && prp_lo_hit_s5 && prp_lo_bad_s5) ||
                        (prp_need_hi_s5 && prp_hi_hit_s5 && prp_hi_bad_s5) ||
                        (prp_need_second && prp_next_valid_s5 && prp_next_bad_s5);

  // Failed list line or chain pointer
  wire prp_list_err = (prp_need_lo_s5 && prp_lo_hit_s5 && prp_lo_err_s5) ||
                      (prp_need_hi_s5 && prp_hi_hit_s5 && prp_hi_err_s5) ||
                      (prp_need_second && prp_next_valid_s5 && prp_next_err_s5);
  wire prp_host_fail = prp_host_err_s5 || prp_list_err;

  wire prp_lo_miss = prp_need_lo_s5 && !prp_lo_hit_s5;
  wire prp_hi_miss = prp_need_hi_s5 && !prp_hi_hit_s5;
  wire prp_miss = (prp_lo_miss || prp_hi_miss) && !prp_offset_bad && !prp_host_fail && !prp_drop_s5;

  reg prp_out_valid_q;
  reg prp_hrd_valid_q;
  wire prp_out_free = !prp_out_valid_q || prp_chunk_ready;
  wire prp_hrd_free = !prp_hrd_valid_q || prp_hrd_ready;

  assign prp_eng_out                             = prp_valid_s5 && !prp_miss && prp_out_free;
  assign prp_eng_fill                            = prp_valid_s5 && prp_miss && !prp_eng_blocked && prp_hrd_free;
  assign prp_eng_wait                            = prp_valid_s5 && prp_miss && prp_eng_blocked;
  assign prp_s5_done                             = prp_eng_out || prp_eng_fill || prp_eng_wait;

  assign prp_eng_index                           = prp_index_s5;

  // ----------------------------------------------------------------------------
  // Stage vectors
  // ----------------------------------------------------------------------------
  assign prp_pipe_valid[CSH_PRP_STAGE_S1]        = prp_valid_s1;
  assign prp_pipe_valid[CSH_PRP_STAGE_S2]        = prp_valid_s2;
  assign prp_pipe_valid[CSH_PRP_STAGE_S3]        = prp_valid_s3;
  assign prp_pipe_valid[CSH_PRP_STAGE_S4]        = prp_valid_s4;
  assign prp_pipe_valid[CSH_PRP_STAGE_S5]        = prp_valid_s5;

  assign prp_pipe_index[CSH_PRP_STAGE_S1*IW+:IW] = prp_index_s1;
  assign prp_pipe_index[CSH_PRP_STAGE_S2*IW+:IW] = prp_index_s2;
  assign prp_pipe_index[CSH_PRP_STAGE_S3*IW+:IW] = prp_index_s3;
  assign prp_pipe_index[CSH_PRP_STAGE_S4*IW+:IW] = prp_index_s4;
  assign prp_pipe_index[CSH_PRP_STAGE_S5*IW+:IW] = prp_index_s5;

  // ----------------------------------------------------------------------------
  // List fill request
  // ----------------------------------------------------------------------------
  // A needed entry on the second list page waits for the pointer in the last
  // line of the first page. When the low entry is already in its bank, only the
  // high entry's line is fetched, so the fill cannot evict its partner.
  wire                      prp_fill_second = prp_lo_miss ? prp_lo_second_s5 : prp_hi_second_s5;
  wire [CSH_PRP_LINE_W-1:0] prp_fill_pos_line = prp_lo_miss ? prp_lo_line_s5 : prp_hi_line_s5;
  wire                      prp_fill_chain = prp_fill_second && !prp_next_valid_s5;
  wire                      prp_fill_list = prp_fill_second && !prp_fill_chain;

  wire [CSH_PRP_LINE_W-1:0] prp_fill_line = prp_fill_chain ? CSH_PRP_LAST_LINE : prp_fill_pos_line;
  wire                      prp_fill_one = (prp_fill_line == CSH_PRP_LAST_LINE) || (!prp_lo_miss && prp_need_lo_s5);

  reg  [   CSH_HADDR_W-1:0] prp_hrd_addr_q;
  reg  [CSH_RD_BEATS_W-1:0] prp_hrd_beats_q;
  reg  [  CSH_COOKIE_W-1:0] prp_hrd_cookie_q;
  reg                       prp_hrd_flag_q;

  wire [     CSH_CTX_W-1:0] prp_hrd_ctx = prp_hrd_cookie_q[CSH_CTX_W-1:0];

  assign prp_eng_fill_tag   = {prp_fill_list, prp_fill_line};

  // A waiting read whose context has an error recorded is withdrawn without a
  // handshake, and its entry goes back to lookup, where S5 drops the chunk
  assign prp_hrd_drop       = prp_hrd_valid_q && prp_hrd_flag_q;
  assign prp_hrd_drop_index = prp_hrd_cookie_q[CSH_CTX_W+:IW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_hrd_valid_q <= 1'b0;
    end else if (prp_eng_fill) begin
      prp_hrd_valid_q <= 1'b1;
    end else if (prp_hrd_ready || prp_hrd_drop) begin
      prp_hrd_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_hrd_flag_q <= 1'b0;
    end else begin
      prp_hrd_flag_q <= prp_eng_fill ? cmd_ctx_err[prp_ctx_s5[CTX_AW-1:0]] : cmd_ctx_err[prp_hrd_ctx[CTX_AW-1:0]];
    end
  end

  always @(posedge clk) begin
    if (prp_eng_fill) begin
      prp_hrd_addr_q   <= {prp_fill_page_s5, prp_fill_line, {CSH_BEAT_SHIFT{1'b0}}};
      prp_hrd_beats_q  <= prp_fill_one ? CSH_PRP_ONE_BEAT : CSH_PRP_TWO_BEATS;
      prp_hrd_cookie_q <= {prp_index_s5, prp_ctx_s5};
    end
  end

  assign prp_hrd_valid  = prp_hrd_valid_q && !prp_hrd_flag_q;
  assign prp_hrd_addr   = prp_hrd_addr_q;
  assign prp_hrd_beats  = prp_hrd_beats_q;
  assign prp_hrd_cookie = prp_hrd_cookie_q;

  // ----------------------------------------------------------------------------
  // Resolved chunk
  // ----------------------------------------------------------------------------
  wire prp_fail = prp_host_fail || prp_offset_bad;
  wire prp_out_skip = prp_skip_s5 || prp_fail || prp_drop_s5;

  // A dropped chunk carries no status of its own, because the error already
  // recorded for the command outranks any error of the chunk
  wire [CSH_STATUS_W-1:0] prp_out_status = prp_drop_s5    ? CSH_STS_SUCCESS :
                                           prp_host_fail  ? CSH_STS_DATA_XFER_ERROR :
                                           prp_offset_bad ? CSH_STS_PRP_OFFSET : CSH_STS_SUCCESS;

  reg [CSH_CTX_W-1:0] prp_out_ctx_q;
  reg [CSH_CHUNK_W-1:0] prp_out_chunk_q;
  reg prp_out_dir_q;
  reg [CSH_BUF_AW-1:0] prp_out_buf_addr_q;
  reg [CSH_CHUNK_LEN_W-1:0] prp_out_nbytes_q;
  reg prp_out_fw_q;
  reg prp_out_skip_q;
  reg [CSH_STATUS_W-1:0] prp_out_status_q;
  reg [CSH_HADDR_W-1:0] prp_out_seg0_addr_q;
  reg [CSH_CHUNK_LEN_W-1:0] prp_out_seg0_len_q;
  reg [CSH_HADDR_W-1:0] prp_out_seg1_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_out_valid_q <= 1'b0;
    end else if (prp_eng_out) begin
      prp_out_valid_q <= 1'b1;
    end else if (prp_chunk_ready) begin
      prp_out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (prp_eng_out) begin
      prp_out_ctx_q <= prp_ctx_s5;
      prp_out_chunk_q <= prp_eng_chunk;
      prp_out_dir_q <= prp_eng_dir;
      prp_out_buf_addr_q <= prp_eng_buf_addr;
      prp_out_nbytes_q <= prp_nbytes_s5;
      prp_out_fw_q <= prp_eng_fw;
      prp_out_skip_q <= prp_out_skip;
      prp_out_status_q <= prp_out_status;
      prp_out_seg0_addr_q <= prp_out_skip ? {CSH_HADDR_W{1'b0}} : {prp_seg0_page_s5, prp_ofs_s5};
      prp_out_seg0_len_q <= prp_out_skip ? prp_nbytes_s5 : prp_len0_s5;
      prp_out_seg1_addr_q <= (prp_out_skip || !prp_seg1_s5) ? {CSH_HADDR_W{1'b0}} :
                             {prp_seg1_page_s5, {CSH_PAGE_OFS_W{1'b0}}};
    end
  end

  assign prp_chunk_valid     = prp_out_valid_q;
  assign prp_chunk_ctx       = prp_out_ctx_q;
  assign prp_chunk_chunk     = prp_out_chunk_q;
  assign prp_chunk_dir       = prp_out_dir_q;
  assign prp_chunk_buf_addr  = prp_out_buf_addr_q;
  assign prp_chunk_nbytes    = prp_out_nbytes_q;
  assign prp_chunk_fw        = prp_out_fw_q;
  assign prp_chunk_skip      = prp_out_skip_q;
  assign prp_chunk_status    = prp_out_status_q;
  assign prp_chunk_seg0_addr = prp_out_seg0_addr_q;
  assign prp_chunk_seg0_len  = prp_out_seg0_len_q;
  assign prp_chunk_seg1_addr = prp_out_seg1_addr_q;

endmodule
