// ============================================================================
// csh_prp_formal.sv
// PRP lookup proof wrapper and environment rules
// ============================================================================

module csh_prp_formal (
    clk,
    prp_look_take,
    prp_look_index,
    prp_look_ctx,
    prp_look_chunk,
    prp_look_nbytes,
    prp_look_total_len,
    prp_look_skip,
    prp_look_host_err,
    prp_ptr_rdata,
    prp_land_busy,
    prp_bank0_rdata,
    prp_bank1_rdata,
    prp_next_rdata,
    prp_eng_chunk,
    prp_eng_dir,
    prp_eng_buf_addr,
    prp_eng_fw,
    prp_eng_blocked,
    prp_hrd_ready,
    prp_chunk_ready
);

`include "csh_params.vh"
`include "csh_msg.vh"
`include "csh_nvme_defs.vh"
`include "csh_prp_defs.vh"

  localparam IW = CSH_PRP_PEND_W;
  localparam NS = CSH_PRP_STAGES;

  input wire clk;
  input wire                       prp_look_take;
  input wire [IW-1:0]              prp_look_index;
  input wire [CSH_CTX_W-1:0]       prp_look_ctx;
  input wire [CSH_CHUNK_W-1:0]     prp_look_chunk;
  input wire [CSH_CHUNK_LEN_W-1:0] prp_look_nbytes;
  input wire [CSH_XFER_W-1:0]      prp_look_total_len;
  input wire                       prp_look_skip;
  input wire                       prp_look_host_err;
  input wire [CSH_PRP_PTR_W-1:0]   prp_ptr_rdata;
  input wire                       prp_land_busy;
  input wire [CSH_PRP_BANK_W-1:0]  prp_bank0_rdata;
  input wire [CSH_PRP_BANK_W-1:0]  prp_bank1_rdata;
  input wire [CSH_PRP_NEXT_W-1:0]  prp_next_rdata;
  input wire [CSH_CHUNK_W-1:0]     prp_eng_chunk;
  input wire                       prp_eng_dir;
  input wire [CSH_BUF_AW-1:0]      prp_eng_buf_addr;
  input wire                       prp_eng_fw;
  input wire                       prp_eng_blocked;
  input wire                       prp_hrd_ready;
  input wire                       prp_chunk_ready;

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  // ----------------------------------------------------------------------------
  // Unit under proof
  // ----------------------------------------------------------------------------
  wire                       prp_look_open;
  wire                       prp_rep_s1;
  wire                       prp_rep_s4;
  wire [NS-1:0]              prp_pipe_valid;
  wire [NS*IW-1:0]           prp_pipe_index;
  wire                       prp_win_read_s3;
  wire [CSH_CTX_W-1:0]       prp_win_ctx_s3;
  wire [IW-1:0]              prp_eng_index;
  wire                       prp_eng_out;
  wire                       prp_eng_fill;
  wire                       prp_eng_wait;
  wire [CSH_PRP_TAG_W-1:0]   prp_eng_fill_tag;
  wire                       prp_hrd_valid;
  wire [CSH_HADDR_W-1:0]     prp_hrd_addr;
  wire [CSH_RD_BEATS_W-1:0]  prp_hrd_beats;
  wire [CSH_COOKIE_W-1:0]    prp_hrd_cookie;
  wire                       prp_hrd_drop;
  wire [IW-1:0]              prp_hrd_drop_index;
  wire                       prp_chunk_valid;
  wire [CSH_CTX_W-1:0]       prp_chunk_ctx;
  wire [CSH_CHUNK_W-1:0]     prp_chunk_chunk;
  wire                       prp_chunk_dir;
  wire [CSH_BUF_AW-1:0]      prp_chunk_buf_addr;
  wire [CSH_CHUNK_LEN_W-1:0] prp_chunk_nbytes;
  wire                       prp_chunk_fw;
  wire                       prp_chunk_skip;
  wire [CSH_STATUS_W-1:0]    prp_chunk_status;
  wire [CSH_HADDR_W-1:0]     prp_chunk_seg0_addr;
  wire [CSH_CHUNK_LEN_W-1:0] prp_chunk_seg0_len;
  wire [CSH_HADDR_W-1:0]     prp_chunk_seg1_addr;

  csh_prp_lookup u_lookup (
      .clk  (clk),
      .rst_n(rst_n),
      .prp_look_open       (prp_look_open),
      .prp_rep_s1          (prp_rep_s1),
      .prp_rep_s4          (prp_rep_s4),
      .prp_pipe_valid      (prp_pipe_valid),
      .prp_pipe_index      (prp_pipe_index),
      .prp_win_read_s3     (prp_win_read_s3),
      .prp_win_ctx_s3      (prp_win_ctx_s3),
      .prp_eng_out         (prp_eng_out),
      .prp_eng_fill        (prp_eng_fill),
      .prp_eng_wait        (prp_eng_wait),
      .prp_eng_fill_tag    (prp_eng_fill_tag),
      .prp_hrd_valid       (prp_hrd_valid),
      .prp_hrd_addr        (prp_hrd_addr),
      .prp_hrd_beats       (prp_hrd_beats),
      .prp_hrd_cookie      (prp_hrd_cookie),
      .prp_hrd_drop        (prp_hrd_drop),
      .prp_hrd_drop_index  (prp_hrd_drop_index),
      .cmd_ctx_err         ({CSH_NUM_CTX{1'b0}}),
      .prp_chunk_valid     (prp_chunk_valid),
      .prp_chunk_ctx       (prp_chunk_ctx),
      .prp_chunk_chunk     (prp_chunk_chunk),
      .prp_chunk_dir       (prp_chunk_dir),
      .prp_chunk_buf_addr  (prp_chunk_buf_addr),
      .prp_chunk_nbytes    (prp_chunk_nbytes),
      .prp_chunk_fw        (prp_chunk_fw),
      .prp_chunk_skip      (prp_chunk_skip),
      .prp_chunk_status    (prp_chunk_status),
      .prp_chunk_seg0_addr (prp_chunk_seg0_addr),
      .prp_chunk_seg0_len  (prp_chunk_seg0_len),
      .prp_chunk_seg1_addr (prp_chunk_seg1_addr),
      .prp_look_take       (prp_look_take),
      .prp_look_index      (prp_look_index),
      .prp_look_ctx        (prp_look_ctx),
      .prp_look_chunk      (prp_look_chunk),
      .prp_look_nbytes     (prp_look_nbytes),
      .prp_look_total_len  (prp_look_total_len),
      .prp_look_skip       (prp_look_skip),
      .prp_look_host_err   (prp_look_host_err),
      .prp_ptr_rdata       (prp_ptr_rdata),
      .prp_land_busy       (prp_land_busy),
      .prp_bank0_rdata     (prp_bank0_rdata),
      .prp_bank1_rdata     (prp_bank1_rdata),
      .prp_next_rdata      (prp_next_rdata),
      .prp_eng_index       (prp_eng_index),
      .prp_eng_chunk       (prp_eng_chunk),
      .prp_eng_dir         (prp_eng_dir),
      .prp_eng_buf_addr    (prp_eng_buf_addr),
      .prp_eng_fw          (prp_eng_fw),
      .prp_eng_blocked     (prp_eng_blocked),
      .prp_hrd_ready       (prp_hrd_ready),
      .prp_chunk_ready     (prp_chunk_ready)
  );

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  c_two_segments :
  cover property (@(posedge clk) rst_n && prp_chunk_valid && !prp_chunk_skip &&
      (prp_chunk_seg0_len < prp_chunk_nbytes));

endmodule
