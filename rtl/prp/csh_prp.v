// ============================================================================
// csh_prp.v
// PRP walker
// ============================================================================

module csh_prp #(
  parameter NUM_QUEUES = 33,
  parameter NUM_CTX    = 256
) (
  clk,
  rst_n,
  prp_hrd_valid,
  prp_hrd_addr,
  prp_hrd_beats,
  prp_hrd_cookie,
  cmd_disp_ready,
  prp_bedesc_valid,
  prp_bedesc_ctx,
  prp_bedesc_opcode,
  prp_bedesc_nsid,
  prp_bedesc_slba,
  prp_bedesc_nlb,
  prp_bedesc_fua,
  prp_bedesc_chunks,
  prp_bedesc_sqid,
  prp_bedesc_cid,
  prp_bedesc_seq,
  prp_mbox_valid,
  prp_mbox_ctx,
  prp_mbox_sqid,
  prp_mbox_seq,
  prp_mbox_sqe,
  cmd_chunk_ready,
  prp_chunk_valid,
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
  prp_chunk_seg1_addr,
  prp_hrd_ready,
  dma_prp_rsp_valid,
  dma_rsp_cookie,
  dma_rsp_beat,
  dma_rsp_data,
  dma_rsp_err,
  dma_rsp_last,
  cmd_disp_valid,
  cmd_disp_ctx,
  cmd_disp_sqid,
  cmd_disp_seq,
  cmd_disp_fw,
  cmd_disp_len,
  cmd_disp_chunks,
  cmd_disp_sqe,
  prp_bedesc_ready,
  prp_mbox_ready,
  cmd_chunk_valid,
  cmd_chunk_ctx,
  cmd_chunk_chunk,
  cmd_chunk_dir,
  cmd_chunk_buf_addr,
  cmd_chunk_nbytes,
  cmd_chunk_total_len,
  cmd_chunk_skip,
  cmd_chunk_fw,
  cmd_ctx_err,
  prp_chunk_ready
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_prp_defs.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_clog2.vh"

  input wire clk;
  input wire rst_n;

  output wire prp_hrd_valid;
  output wire [CSH_HADDR_W-1:0] prp_hrd_addr;
  output wire [CSH_RD_BEATS_W-1:0] prp_hrd_beats;
  output wire [CSH_COOKIE_W-1:0] prp_hrd_cookie;
  output wire cmd_disp_ready;
  output wire prp_bedesc_valid;
  output wire [CSH_CTX_W-1:0] prp_bedesc_ctx;
  output wire [CSH_OPC_W-1:0] prp_bedesc_opcode;
  output wire [CSH_NSID_W-1:0] prp_bedesc_nsid;
  output wire [CSH_LBA_W-1:0] prp_bedesc_slba;
  output wire [CSH_NLB_W-1:0] prp_bedesc_nlb;
  output wire prp_bedesc_fua;
  output wire [CSH_SLOTCNT_W-1:0] prp_bedesc_chunks;
  output wire [CSH_QID_W-1:0] prp_bedesc_sqid;
  output wire [CSH_CID_W-1:0] prp_bedesc_cid;
  output wire [CSH_SEQ_W-1:0] prp_bedesc_seq;
  output wire prp_mbox_valid;
  output wire [CSH_CTX_W-1:0] prp_mbox_ctx;
  output wire [CSH_QID_W-1:0] prp_mbox_sqid;
  output wire [CSH_SEQ_W-1:0] prp_mbox_seq;
  output wire [CSH_SQE_W-1:0] prp_mbox_sqe;
  output wire cmd_chunk_ready;
  output wire prp_chunk_valid;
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

  input wire prp_hrd_ready;
  input wire dma_prp_rsp_valid;
  input wire [CSH_COOKIE_W-1:0] dma_rsp_cookie;
  input wire [CSH_BEAT_IDX_W-1:0] dma_rsp_beat;
  input wire [CSH_HDATA_W-1:0] dma_rsp_data;
  input wire dma_rsp_err;
  input wire dma_rsp_last;
  input wire cmd_disp_valid;
  input wire [CSH_CTX_W-1:0] cmd_disp_ctx;
  input wire [CSH_QID_W-1:0] cmd_disp_sqid;
  input wire [CSH_SEQ_W-1:0] cmd_disp_seq;
  input wire cmd_disp_fw;
  input wire [CSH_XFER_W-1:0] cmd_disp_len;
  input wire [CSH_SLOTCNT_W-1:0] cmd_disp_chunks;
  input wire [CSH_SQE_W-1:0] cmd_disp_sqe;
  input wire prp_bedesc_ready;
  input wire prp_mbox_ready;
  input wire cmd_chunk_valid;
  input wire [CSH_CTX_W-1:0] cmd_chunk_ctx;
  input wire [CSH_CHUNK_W-1:0] cmd_chunk_chunk;
  input wire cmd_chunk_dir;
  input wire [CSH_BUF_AW-1:0] cmd_chunk_buf_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] cmd_chunk_nbytes;
  input wire [CSH_XFER_W-1:0] cmd_chunk_total_len;
  input wire cmd_chunk_skip;
  input wire cmd_chunk_fw;
  input wire [NUM_CTX-1:0] cmd_ctx_err;
  input wire prp_chunk_ready;

  // ----------------------------------------------------------------------------
  // Sizes
  // ----------------------------------------------------------------------------
  localparam IW = CSH_PRP_PEND_W;
  localparam CTX_AW = csh_clog2(NUM_CTX);

  localparam PTR_SHAPE = (NUM_CTX * CSH_PRP_PTR_W > CSH_FLOP_RAM_MAX_BITS) ? CSH_SHAPE_RAM_256X128 : CSH_SHAPE_FLOP;
  localparam NEXT_SHAPE = (NUM_CTX * CSH_PRP_NEXT_W > CSH_FLOP_RAM_MAX_BITS) ? CSH_SHAPE_RAM_256X64 : CSH_SHAPE_FLOP;
  localparam BANK_SHAPE = (NUM_CTX * CSH_PRP_BANK_W > CSH_FLOP_RAM_MAX_BITS) ? CSH_SHAPE_RAM7_256X256 : CSH_SHAPE_FLOP;

  // ----------------------------------------------------------------------------
  // Internal nets
  // ----------------------------------------------------------------------------
  wire                                      prp_look_valid;
  wire                                      prp_look_take;
  wire                                      prp_look_open;
  wire [                            IW-1:0] prp_look_index;
  wire [                     CSH_CTX_W-1:0] prp_look_ctx;
  wire [                   CSH_CHUNK_W-1:0] prp_look_chunk;
  wire [               CSH_CHUNK_LEN_W-1:0] prp_look_nbytes;
  wire [                    CSH_XFER_W-1:0] prp_look_total_len;
  wire                                      prp_look_skip;
  wire                                      prp_look_host_err;
  wire                                      prp_rep_s1;
  wire                                      prp_rep_s4;
  wire [                CSH_PRP_STAGES-1:0] prp_pipe_valid;
  wire [             CSH_PRP_STAGES*IW-1:0] prp_pipe_index;

  wire [                            IW-1:0] prp_eng_index;
  wire [                   CSH_CHUNK_W-1:0] prp_eng_chunk;
  wire                                      prp_eng_dir;
  wire [                    CSH_BUF_AW-1:0] prp_eng_buf_addr;
  wire                                      prp_eng_fw;
  wire                                      prp_eng_blocked;
  wire                                      prp_eng_out;
  wire                                      prp_eng_fill;
  wire                                      prp_eng_wait;
  wire [                 CSH_PRP_TAG_W-1:0] prp_eng_fill_tag;
  wire                                      prp_hrd_drop;
  wire [                            IW-1:0] prp_hrd_drop_index;

  wire [                     CSH_CTX_W-1:0] prp_land_ctx_s1;
  wire [                 CSH_PRP_TAG_W-1:0] prp_land_tag_s1;

  wire [CSH_PRP_PEND_NUM*CSH_PRP_PST_W-1:0] prp_pend_state_flat;
  wire [    CSH_PRP_PEND_NUM*CSH_CTX_W-1:0] prp_pend_ctx_flat;
  wire [              CSH_PRP_PEND_NUM-1:0] prp_pend_owner_flat;

  wire                                      prp_win_read_s3;
  wire [                     CSH_CTX_W-1:0] prp_win_ctx_s3;
  wire [                 CSH_PRP_PTR_W-1:0] prp_ptr_rdata;
  wire [                CSH_PRP_BANK_W-1:0] prp_bank0_rdata;
  wire [                CSH_PRP_BANK_W-1:0] prp_bank1_rdata;
  wire [                CSH_PRP_NEXT_W-1:0] prp_next_rdata;

  // ----------------------------------------------------------------------------
  // List read landing
  // ----------------------------------------------------------------------------
  reg                                       prp_land_valid_s1;
  reg  [                            IW-1:0] prp_land_index_s1;
  reg  [                CSH_BEAT_IDX_W-1:0] prp_land_beat_s1;
  reg                                       prp_land_err_s1;
  reg                                       prp_land_last_s1;
  reg  [   CSH_PRP_LANES*CSH_PRP_ENT_W-1:0] prp_land_ents_s1;

  wire [   CSH_PRP_LANES*CSH_PRP_ENT_W-1:0] prp_rsp_ents;

  genvar lane;
  generate
    for (lane = 0; lane < CSH_PRP_LANES; lane = lane + 1) begin : g_lane
      wire [CSH_PRP_QWORD_W-1:0] qword = dma_rsp_data[lane*CSH_PRP_QWORD_W+:CSH_PRP_QWORD_W];

      assign prp_rsp_ents[lane*CSH_PRP_ENT_W+:CSH_PRP_ENT_W] = {
        |qword[CSH_PAGE_OFS_W-1:0], qword[CSH_PRP_QWORD_W-1:CSH_PAGE_OFS_W]
      };
    end
  endgenerate

  generate
    if (CSH_COOKIE_W != CSH_CTX_W + IW) begin : g_cookie_not_context_and_index
      csh_prp_cookie_not_context_and_index u_error ();
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_land_valid_s1 <= 1'b0;
    end else begin
      prp_land_valid_s1 <= dma_prp_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (dma_prp_rsp_valid) begin
      prp_land_index_s1 <= dma_rsp_cookie[CSH_CTX_W+:IW];
      prp_land_beat_s1  <= dma_rsp_beat;
      prp_land_err_s1   <= dma_rsp_err;
      prp_land_last_s1  <= dma_rsp_last;
      prp_land_ents_s1  <= prp_rsp_ents;
    end
  end

  // Beat line, bank and chain pointer
  wire [CSH_PRP_LINE_W-1:0] prp_land_line = prp_land_tag_s1[CSH_PRP_LINE_W-1:0] +
                                            {{(CSH_PRP_LINE_W - CSH_BEAT_IDX_W) {1'b0}}, prp_land_beat_s1};
  wire prp_land_list = prp_land_tag_s1[CSH_PRP_TAG_LIST_BIT];
  wire prp_land_busy = prp_land_valid_s1;
  wire prp_land_bank1 = prp_land_line[0];
  wire prp_land_chain = prp_land_valid_s1 && !prp_land_list && (prp_land_line == CSH_PRP_LAST_LINE);

  // An errored beat still writes its line, tagged and marked failed, so a
  // chunk that waited on it fails without reading the line again. Its data
  // is never used as an entry.
  wire [CSH_PRP_BANK_W-1:0] prp_land_row = {prp_land_err_s1, 1'b1, prp_land_list, prp_land_line, prp_land_ents_s1};
  wire [CSH_PRP_ENT_W-1:0] prp_land_chain_ent = prp_land_ents_s1[CSH_PRP_CHAIN_LANE*CSH_PRP_ENT_W+:CSH_PRP_ENT_W];
  wire [CSH_PRP_NEXT_W-1:0] prp_land_next_row = {prp_land_err_s1, 1'b1, prp_land_chain_ent};

  // ----------------------------------------------------------------------------
  // Dispatch
  // ----------------------------------------------------------------------------
  // The row is written before the entry is offered, so a slot that the back
  // end returns at once already resolves against this command's pointers.
  // The outgoing fields are the dispatch payload itself, which the parser
  // holds until the handshake, and ready passes straight back to it.
  reg prp_disp_be_q;
  reg prp_disp_mbox_q;

  wire prp_disp_offered = prp_disp_be_q || prp_disp_mbox_q;
  wire prp_disp_want = cmd_disp_valid && !prp_disp_offered;
  wire prp_disp_write = prp_disp_want && !prp_land_busy && !prp_win_read_s3;

  assign cmd_disp_ready = (prp_disp_be_q && prp_bedesc_ready) || (prp_disp_mbox_q && prp_mbox_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_disp_be_q   <= 1'b0;
      prp_disp_mbox_q <= 1'b0;
    end else if (prp_disp_write) begin
      prp_disp_be_q   <= !cmd_disp_fw;
      prp_disp_mbox_q <= cmd_disp_fw;
    end else if (cmd_disp_ready) begin
      prp_disp_be_q   <= 1'b0;
      prp_disp_mbox_q <= 1'b0;
    end
  end

  // A Flush carries no LBA range, and the entry's dwords 10 to 12 are not
  // defined for it, so SLBA and NLB go out as zero.
  wire prp_disp_flush = (cmd_disp_sqe[CSH_SQE_OPC_LSB+:CSH_SQE_OPC_W] == CSH_OPC_NVM_FLUSH);

  assign prp_bedesc_valid  = prp_disp_be_q;
  assign prp_bedesc_ctx    = cmd_disp_ctx;
  assign prp_bedesc_opcode = cmd_disp_sqe[CSH_SQE_OPC_LSB+:CSH_SQE_OPC_W];
  assign prp_bedesc_nsid   = cmd_disp_sqe[CSH_SQE_NSID_LSB+:CSH_SQE_NSID_W];
  assign prp_bedesc_slba   = prp_disp_flush ? {CSH_LBA_W{1'b0}} : cmd_disp_sqe[CSH_SQE_SLBA_LSB+:CSH_SQE_SLBA_W];
  assign prp_bedesc_nlb    = prp_disp_flush ? {CSH_NLB_W{1'b0}} : cmd_disp_sqe[CSH_SQE_NLB_LSB+:CSH_SQE_NLB_W];
  assign prp_bedesc_fua    = cmd_disp_sqe[CSH_SQE_FUA_LSB];
  assign prp_bedesc_chunks = cmd_disp_chunks;
  assign prp_bedesc_sqid   = cmd_disp_sqid;
  assign prp_bedesc_cid    = cmd_disp_sqe[CSH_SQE_CID_LSB+:CSH_SQE_CID_W];
  assign prp_bedesc_seq    = cmd_disp_seq;

  assign prp_mbox_valid    = prp_disp_mbox_q;
  assign prp_mbox_ctx      = cmd_disp_ctx;
  assign prp_mbox_sqid     = cmd_disp_sqid;
  assign prp_mbox_seq      = cmd_disp_seq;
  assign prp_mbox_sqe      = cmd_disp_sqe;

  // ----------------------------------------------------------------------------
  // RAM port selection
  // ----------------------------------------------------------------------------
  // Landing beats cannot wait, so they own the window banks in their cycle.
  // The window read of S3 comes next and a dispatch after it. A dispatch whose
  // row is not yet written stops new lookups, so S3 drains within three cycles
  // and the dispatch never waits on the chunk output. Once the row is written
  // the dispatch holds no port, and lookups go on while the mailbox or the
  // back end keeps it waiting.
  //
  // No chunk is taken in the cycle before a landing beat. The beat stops the
  // window read of S3, and a chunk in S1 behind a full S2 would be sent back,
  // so a host that times its beats against one entry could starve it.
  assign prp_look_take     = prp_look_valid && prp_look_open && !prp_disp_want && !dma_prp_rsp_valid;

  wire [CTX_AW-1:0] prp_disp_addr = cmd_disp_ctx[CTX_AW-1:0];
  wire [CTX_AW-1:0] prp_look_addr = prp_look_ctx[CTX_AW-1:0];
  wire [CTX_AW-1:0] prp_land_addr = prp_land_ctx_s1[CTX_AW-1:0];
  wire [CTX_AW-1:0] prp_look_win_addr = prp_win_ctx_s3[CTX_AW-1:0];

  wire [CTX_AW-1:0] prp_win_addr = prp_disp_write ? prp_disp_addr : prp_land_busy ? prp_land_addr : prp_look_win_addr;

  wire prp_ptr_ce = prp_disp_write || prp_look_take;
  wire prp_ptr_we = prp_disp_write;
  wire [CTX_AW-1:0] prp_ptr_addr = prp_disp_write ? prp_disp_addr : prp_look_addr;
  wire [CSH_PRP_PTR_W-1:0] prp_ptr_wdata = {
    cmd_disp_sqe[CSH_SQE_PRP2_LSB+:CSH_SQE_PRP2_W], cmd_disp_sqe[CSH_SQE_PRP1_LSB+:CSH_SQE_PRP1_W]
  };

  wire prp_bank0_land = prp_land_valid_s1 && !prp_land_bank1;
  wire prp_bank1_land = prp_land_valid_s1 && prp_land_bank1;

  wire prp_bank0_ce = prp_disp_write || prp_win_read_s3 || prp_bank0_land;
  wire prp_bank0_we = prp_disp_write || prp_bank0_land;
  wire prp_bank1_ce = prp_disp_write || prp_win_read_s3 || prp_bank1_land;
  wire prp_bank1_we = prp_disp_write || prp_bank1_land;
  wire [CSH_PRP_BANK_W-1:0] prp_bank_wdata = prp_disp_write ? {CSH_PRP_BANK_W{1'b0}} : prp_land_row;

  wire prp_next_ce = prp_disp_write || prp_win_read_s3 || prp_land_chain;
  wire prp_next_we = prp_disp_write || prp_land_chain;
  wire [CSH_PRP_NEXT_W-1:0] prp_next_wdata = prp_disp_write ? {CSH_PRP_NEXT_W{1'b0}} : prp_land_next_row;

  // ----------------------------------------------------------------------------
  // PRP RAMs
  // ----------------------------------------------------------------------------
  csh_ram_sp #(
    .DEPTH(NUM_CTX),
    .WIDTH(CSH_PRP_PTR_W),
    .SHAPE(PTR_SHAPE)
  ) u_ptr_ram (
    .clk      (clk),
    .ram_ce   (prp_ptr_ce),
    .ram_we   (prp_ptr_we),
    .ram_addr (prp_ptr_addr),
    .ram_wdata(prp_ptr_wdata),
    .ram_rdata(prp_ptr_rdata)
  );

  csh_ram_sp #(
    .DEPTH(NUM_CTX),
    .WIDTH(CSH_PRP_NEXT_W),
    .SHAPE(NEXT_SHAPE)
  ) u_next_ram (
    .clk      (clk),
    .ram_ce   (prp_next_ce),
    .ram_we   (prp_next_we),
    .ram_addr (prp_win_addr),
    .ram_wdata(prp_next_wdata),
    .ram_rdata(prp_next_rdata)
  );

  csh_ram_sp #(
    .DEPTH(NUM_CTX),
    .WIDTH(CSH_PRP_BANK_W),
    .SHAPE(BANK_SHAPE)
  ) u_bank0_ram (
    .clk      (clk),
    .ram_ce   (prp_bank0_ce),
    .ram_we   (prp_bank0_we),
    .ram_addr (prp_win_addr),
    .ram_wdata(prp_bank_wdata),
    .ram_rdata(prp_bank0_rdata)
  );

  csh_ram_sp #(
    .DEPTH(NUM_CTX),
    .WIDTH(CSH_PRP_BANK_W),
    .SHAPE(BANK_SHAPE)
  ) u_bank1_ram (
    .clk      (clk),
    .ram_ce   (prp_bank1_ce),
    .ram_we   (prp_bank1_we),
    .ram_addr (prp_win_addr),
    .ram_wdata(prp_bank_wdata),
    .ram_rdata(prp_bank1_rdata)
  );

  // ----------------------------------------------------------------------------
  // Pending chunk table
  // ----------------------------------------------------------------------------
  csh_prp_pending u_pending (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_chunk_valid    (cmd_chunk_valid),
    .cmd_chunk_ready    (cmd_chunk_ready),
    .cmd_chunk_ctx      (cmd_chunk_ctx),
    .cmd_chunk_chunk    (cmd_chunk_chunk),
    .cmd_chunk_dir      (cmd_chunk_dir),
    .cmd_chunk_buf_addr (cmd_chunk_buf_addr),
    .cmd_chunk_nbytes   (cmd_chunk_nbytes),
    .cmd_chunk_total_len(cmd_chunk_total_len),
    .cmd_chunk_skip     (cmd_chunk_skip),
    .cmd_chunk_fw       (cmd_chunk_fw),
    .prp_look_valid     (prp_look_valid),
    .prp_look_take      (prp_look_take),
    .prp_look_index     (prp_look_index),
    .prp_look_ctx       (prp_look_ctx),
    .prp_look_chunk     (prp_look_chunk),
    .prp_look_nbytes    (prp_look_nbytes),
    .prp_look_total_len (prp_look_total_len),
    .prp_look_skip      (prp_look_skip),
    .prp_look_host_err  (prp_look_host_err),
    .prp_rep_s1         (prp_rep_s1),
    .prp_rep_s4         (prp_rep_s4),
    .prp_rep_index_s1   (prp_pipe_index[CSH_PRP_STAGE_S1*IW+:IW]),
    .prp_rep_index_s4   (prp_pipe_index[CSH_PRP_STAGE_S4*IW+:IW]),
    .prp_eng_index      (prp_eng_index),
    .prp_eng_chunk      (prp_eng_chunk),
    .prp_eng_dir        (prp_eng_dir),
    .prp_eng_buf_addr   (prp_eng_buf_addr),
    .prp_eng_fw         (prp_eng_fw),
    .prp_eng_blocked    (prp_eng_blocked),
    .prp_eng_out        (prp_eng_out),
    .prp_eng_fill       (prp_eng_fill),
    .prp_eng_wait       (prp_eng_wait),
    .prp_eng_fill_tag   (prp_eng_fill_tag),
    .prp_hrd_drop       (prp_hrd_drop),
    .prp_hrd_drop_index (prp_hrd_drop_index),
    .prp_land_valid_s1  (prp_land_valid_s1),
    .prp_land_index_s1  (prp_land_index_s1),
    .prp_land_err_s1    (prp_land_err_s1),
    .prp_land_last_s1   (prp_land_last_s1),
    .prp_land_ctx_s1    (prp_land_ctx_s1),
    .prp_land_tag_s1    (prp_land_tag_s1),
    .prp_pend_state_flat(prp_pend_state_flat),
    .prp_pend_ctx_flat  (prp_pend_ctx_flat),
    .prp_pend_owner_flat(prp_pend_owner_flat)
  );

  // ----------------------------------------------------------------------------
  // Lookup pipeline
  // ----------------------------------------------------------------------------
  csh_prp_lookup #(
    .NUM_CTX(NUM_CTX)
  ) u_lookup (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_ctx_err        (cmd_ctx_err),
    .prp_look_take      (prp_look_take),
    .prp_look_index     (prp_look_index),
    .prp_look_ctx       (prp_look_ctx),
    .prp_look_chunk     (prp_look_chunk),
    .prp_look_nbytes    (prp_look_nbytes),
    .prp_look_total_len (prp_look_total_len),
    .prp_look_skip      (prp_look_skip),
    .prp_look_host_err  (prp_look_host_err),
    .prp_look_open      (prp_look_open),
    .prp_rep_s1         (prp_rep_s1),
    .prp_rep_s4         (prp_rep_s4),
    .prp_pipe_valid     (prp_pipe_valid),
    .prp_pipe_index     (prp_pipe_index),
    .prp_ptr_rdata      (prp_ptr_rdata),
    .prp_land_busy      (prp_land_busy),
    .prp_win_read_s3    (prp_win_read_s3),
    .prp_win_ctx_s3     (prp_win_ctx_s3),
    .prp_bank0_rdata    (prp_bank0_rdata),
    .prp_bank1_rdata    (prp_bank1_rdata),
    .prp_next_rdata     (prp_next_rdata),
    .prp_eng_index      (prp_eng_index),
    .prp_eng_chunk      (prp_eng_chunk),
    .prp_eng_dir        (prp_eng_dir),
    .prp_eng_buf_addr   (prp_eng_buf_addr),
    .prp_eng_fw         (prp_eng_fw),
    .prp_eng_blocked    (prp_eng_blocked),
    .prp_eng_out        (prp_eng_out),
    .prp_eng_fill       (prp_eng_fill),
    .prp_eng_wait       (prp_eng_wait),
    .prp_eng_fill_tag   (prp_eng_fill_tag),
    .prp_hrd_valid      (prp_hrd_valid),
    .prp_hrd_ready      (prp_hrd_ready),
    .prp_hrd_addr       (prp_hrd_addr),
    .prp_hrd_beats      (prp_hrd_beats),
    .prp_hrd_cookie     (prp_hrd_cookie),
    .prp_hrd_drop       (prp_hrd_drop),
    .prp_hrd_drop_index (prp_hrd_drop_index),
    .prp_chunk_valid    (prp_chunk_valid),
    .prp_chunk_ready    (prp_chunk_ready),
    .prp_chunk_ctx      (prp_chunk_ctx),
    .prp_chunk_chunk    (prp_chunk_chunk),
    .prp_chunk_dir      (prp_chunk_dir),
    .prp_chunk_buf_addr (prp_chunk_buf_addr),
    .prp_chunk_nbytes   (prp_chunk_nbytes),
    .prp_chunk_fw       (prp_chunk_fw),
    .prp_chunk_skip     (prp_chunk_skip),
    .prp_chunk_status   (prp_chunk_status),
    .prp_chunk_seg0_addr(prp_chunk_seg0_addr),
    .prp_chunk_seg0_len (prp_chunk_seg0_len),
    .prp_chunk_seg1_addr(prp_chunk_seg1_addr)
  );

endmodule
