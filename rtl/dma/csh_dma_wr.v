// ============================================================================
// csh_dma_wr.v
// Host write mover and write queue
// ============================================================================

module csh_dma_wr (
  clk,
  rst_n,
  cmd_ctx_err,
  m_axi_host_awvalid,
  m_axi_host_awready,
  m_axi_host_awid,
  m_axi_host_awaddr,
  m_axi_host_awlen,
  m_axi_host_awsize,
  m_axi_host_awburst,
  m_axi_host_wvalid,
  m_axi_host_wready,
  m_axi_host_wdata,
  m_axi_host_wstrb,
  m_axi_host_wlast,
  m_axi_host_bvalid,
  m_axi_host_bready,
  m_axi_host_bid,
  m_axi_host_bresp,
  m_axi_buf_arvalid,
  m_axi_buf_arready,
  m_axi_buf_araddr,
  m_axi_buf_arlen,
  m_axi_buf_arsize,
  m_axi_buf_arburst,
  m_axi_buf_rvalid,
  m_axi_buf_rready,
  m_axi_buf_rdata,
  m_axi_buf_rresp,
  m_axi_buf_rlast,
  dma_wr_chunk_valid,
  dma_wr_chunk_ready,
  dma_wr_chunk_ctx,
  dma_wr_chunk_chunk,
  dma_wr_chunk_buf_addr,
  dma_wr_chunk_nbytes,
  dma_wr_chunk_fw,
  dma_wr_chunk_skip,
  dma_wr_chunk_status,
  dma_wr_chunk_seg0_addr,
  dma_wr_chunk_seg0_len,
  dma_wr_chunk_seg1_addr,
  dma_wr_ret_valid,
  dma_wr_ret_ready,
  dma_wr_ret_ctx,
  dma_wr_ret_chunk,
  dma_wr_ret_buf_addr,
  dma_wr_ret_fw,
  dma_wr_ret_status,
  dma_wr_err_valid,
  dma_wr_err_ready,
  dma_wr_err_kind,
  dma_wr_err_addr,
  dma_wr_err_ctx,
  dma_wr_err_resp,
  cpl_cqe_valid,
  cpl_cqe_ready,
  cpl_cqe_addr,
  cpl_cqe_data,
  irq_token_valid,
  irq_token_ready,
  irq_token_vector,
  dma_lookup_valid,
  dma_lookup_vector,
  irq_lookup_valid,
  irq_lookup_send,
  irq_lookup_addr,
  irq_lookup_data,
  dma_msix_issued,
  dma_msix_done,
  dma_fatal,
  dma_wr_idle
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_dma_wr_defs.vh"
  `include "csh_clog2.vh"

  parameter NUM_CTX = 256;

  localparam NUM = CSH_DMA_WR_CHUNKS;
  localparam EW = CSH_DMA_WR_ENTRY_W;
  localparam CTX_AW = csh_clog2(NUM_CTX);
  localparam OW = CSH_DMA_WR_OFS_W;
  localparam AR_TAG_W = EW + CSH_DMA_WR_LANE_W;
  localparam AW_TAG_W = 2 * OW + EW + 1;
  localparam AR_SEG_W = CSH_DMA_WR_BEAT_AW + CSH_DMA_WR_SEG_BEATS_W + CSH_DMA_WR_LEN_W + AR_TAG_W;
  localparam AW_SEG_W = CSH_HADDR_W + CSH_CHUNK_LEN_W + CSH_DMA_WR_LEN_W + AW_TAG_W;
  localparam REALIGN_SEG_W = EW + 1 + CSH_DMA_WR_SHIFT_W + 1 + 2 * CSH_DMA_WR_SEG_BEATS_W +
                        CSH_DMA_WR_HOST_START_W + CSH_DMA_WR_LANE_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CTX-1:0] cmd_ctx_err;

  output wire m_axi_host_awvalid;
  input wire m_axi_host_awready;
  output wire [CSH_HID_W-1:0] m_axi_host_awid;
  output wire [CSH_HADDR_W-1:0] m_axi_host_awaddr;
  output wire [CSH_AXLEN_W-1:0] m_axi_host_awlen;
  output wire [CSH_AXSIZE_W-1:0] m_axi_host_awsize;
  output wire [CSH_AXBURST_W-1:0] m_axi_host_awburst;
  output wire m_axi_host_wvalid;
  input wire m_axi_host_wready;
  output wire [CSH_HDATA_W-1:0] m_axi_host_wdata;
  output wire [CSH_HSTRB_W-1:0] m_axi_host_wstrb;
  output wire m_axi_host_wlast;
  input wire m_axi_host_bvalid;
  output wire m_axi_host_bready;
  input wire [CSH_HID_W-1:0] m_axi_host_bid;
  input wire [CSH_RESP_W-1:0] m_axi_host_bresp;

  output wire m_axi_buf_arvalid;
  input wire m_axi_buf_arready;
  output wire [CSH_BUF_AW-1:0] m_axi_buf_araddr;
  output wire [CSH_AXLEN_W-1:0] m_axi_buf_arlen;
  output wire [CSH_AXSIZE_W-1:0] m_axi_buf_arsize;
  output wire [CSH_AXBURST_W-1:0] m_axi_buf_arburst;
  input wire m_axi_buf_rvalid;
  output wire m_axi_buf_rready;
  input wire [CSH_HDATA_W-1:0] m_axi_buf_rdata;
  input wire [CSH_RESP_W-1:0] m_axi_buf_rresp;
  input wire m_axi_buf_rlast;

  input wire dma_wr_chunk_valid;
  output wire dma_wr_chunk_ready;
  input wire [CSH_CTX_W-1:0] dma_wr_chunk_ctx;
  input wire [CSH_CHUNK_W-1:0] dma_wr_chunk_chunk;
  input wire [CSH_BUF_AW-1:0] dma_wr_chunk_buf_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] dma_wr_chunk_nbytes;
  input wire dma_wr_chunk_fw;
  input wire dma_wr_chunk_skip;
  input wire [CSH_STATUS_W-1:0] dma_wr_chunk_status;
  input wire [CSH_HADDR_W-1:0] dma_wr_chunk_seg0_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] dma_wr_chunk_seg0_len;
  input wire [CSH_HADDR_W-1:0] dma_wr_chunk_seg1_addr;

  output wire dma_wr_ret_valid;
  input wire dma_wr_ret_ready;
  output wire [CSH_CTX_W-1:0] dma_wr_ret_ctx;
  output wire [CSH_CHUNK_W-1:0] dma_wr_ret_chunk;
  output wire [CSH_BUF_AW-1:0] dma_wr_ret_buf_addr;
  output wire dma_wr_ret_fw;
  output wire [CSH_STATUS_W-1:0] dma_wr_ret_status;

  output wire dma_wr_err_valid;
  input wire dma_wr_err_ready;
  output wire [CSH_ERRK_W-1:0] dma_wr_err_kind;
  output wire [CSH_HADDR_W-1:0] dma_wr_err_addr;
  output wire [CSH_CTX_W-1:0] dma_wr_err_ctx;
  output wire [CSH_RESP_W-1:0] dma_wr_err_resp;

  input wire cpl_cqe_valid;
  output wire cpl_cqe_ready;
  input wire [CSH_HADDR_W-1:0] cpl_cqe_addr;
  input wire [CSH_CQE_W-1:0] cpl_cqe_data;
  input wire irq_token_valid;
  output wire irq_token_ready;
  input wire [CSH_IV_W-1:0] irq_token_vector;

  output wire dma_lookup_valid;
  output wire [CSH_IV_W-1:0] dma_lookup_vector;
  input wire irq_lookup_valid;
  input wire irq_lookup_send;
  input wire [CSH_HADDR_W-1:0] irq_lookup_addr;
  input wire [CSH_DW_W-1:0] irq_lookup_data;

  output wire [CSH_MSIX_CNT_W-1:0] dma_msix_issued;
  output wire [CSH_MSIX_CNT_W-1:0] dma_msix_done;
  output wire dma_fatal;
  output wire dma_wr_idle;

  // ----------------------------------------------------------------------------
  // Run enable
  // ----------------------------------------------------------------------------
  // Input readies are gated with this flop so that no port accepts a transfer
  // while rst_n is low.
  reg dma_wr_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_wr_run_q <= 1'b0;
    end else begin
      dma_wr_run_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Chunk table
  // ----------------------------------------------------------------------------
  reg  [             NUM-1:0] chunk_busy_q;
  reg  [             NUM-1:0] chunk_done_q;
  reg  [             NUM-1:0] chunk_host_err_q;
  reg  [             NUM-1:0] chunk_buf_err_q;
  reg  [             NUM-1:0] chunk_fw_q;
  reg  [             NUM-1:0] chunk_drop_q;
  reg  [             NUM-1:0] chunk_aw_end_q;
  reg  [             NUM-1:0] chunk_w_end_q;
  reg  [CSH_DMA_WR_OUT_W-1:0] chunk_out_q       [0:NUM-1];
  reg  [       CSH_CTX_W-1:0] chunk_ctx_q       [0:NUM-1];
  reg  [     CSH_CHUNK_W-1:0] chunk_idx_q       [0:NUM-1];
  reg  [      CSH_BUF_AW-1:0] chunk_buf_q       [0:NUM-1];

  wire                        chunk_free_any;
  wire [             NUM-1:0] chunk_free_onehot;
  wire [              EW-1:0] chunk_free_entry;
  wire                        chunk_done_any;
  wire [             NUM-1:0] chunk_done_onehot;
  wire [              EW-1:0] chunk_done_entry;

  csh_ffs #(
    .WIDTH(NUM)
  ) u_free_ffs (
    .ffs_in    (~chunk_busy_q),
    .ffs_found (chunk_free_any),
    .ffs_onehot(chunk_free_onehot),
    .ffs_index (chunk_free_entry)
  );

  csh_ffs #(
    .WIDTH(NUM)
  ) u_done_ffs (
    .ffs_in    (chunk_done_q),
    .ffs_found (chunk_done_any),
    .ffs_onehot(chunk_done_onehot),
    .ffs_index (chunk_done_entry)
  );

  // ----------------------------------------------------------------------------
  // Chunk intake
  // ----------------------------------------------------------------------------
  // Skip chunks and empty chunks bypass the table through one holding
  // register and are returned with the status they came with.
  reg                     skip_valid_q;
  reg  [   CSH_CTX_W-1:0] skip_ctx_q;
  reg  [ CSH_CHUNK_W-1:0] skip_chunk_q;
  reg  [  CSH_BUF_AW-1:0] skip_buf_q;
  reg                     skip_fw_q;
  reg  [CSH_STATUS_W-1:0] skip_status_q;

  wire                    intake_valid;
  wire                    intake_empty = (dma_wr_chunk_nbytes == {CSH_CHUNK_LEN_W{1'b0}});
  wire                    intake_bypass = dma_wr_chunk_skip || intake_empty;
  wire                    intake_ready_new = !intake_valid && chunk_free_any;
  wire                    intake_take = dma_wr_chunk_valid && dma_wr_chunk_ready && !intake_bypass;
  wire                    skip_take = dma_wr_chunk_valid && dma_wr_chunk_ready && intake_bypass;
  wire                    skip_release;

  assign dma_wr_chunk_ready = dma_wr_run_q && (intake_bypass ? !skip_valid_q : intake_ready_new);

  // ----------------------------------------------------------------------------
  // Segments
  // ----------------------------------------------------------------------------
  wire                     ar_seg_valid;
  wire                     ar_seg_ready;
  wire [     AR_SEG_W-1:0] ar_seg_out;
  wire                     aw_seg_valid;
  wire                     aw_seg_ready;
  wire [     AW_SEG_W-1:0] aw_seg_out;
  wire                     realign_seg_valid;
  wire                     realign_seg_ready;
  wire [REALIGN_SEG_W-1:0] realign_seg_out;
  wire                     intake_drop;
  wire [           EW-1:0] intake_drop_entry;
  wire [          NUM-1:0] chunk_drop = chunk_busy_q & chunk_drop_q;

  csh_dma_wr_seg u_seg (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .intake_take           (intake_take),
    .intake_entry          (chunk_free_entry),
    .dma_wr_chunk_buf_addr (dma_wr_chunk_buf_addr),
    .dma_wr_chunk_nbytes   (dma_wr_chunk_nbytes),
    .dma_wr_chunk_seg0_addr(dma_wr_chunk_seg0_addr),
    .dma_wr_chunk_seg0_len (dma_wr_chunk_seg0_len),
    .dma_wr_chunk_seg1_addr(dma_wr_chunk_seg1_addr),
    .intake_valid          (intake_valid),
    .chunk_drop            (chunk_drop),
    .intake_drop           (intake_drop),
    .intake_drop_entry     (intake_drop_entry),
    .ar_seg_valid          (ar_seg_valid),
    .ar_seg_ready          (ar_seg_ready),
    .ar_seg_out            (ar_seg_out),
    .aw_seg_valid          (aw_seg_valid),
    .aw_seg_ready          (aw_seg_ready),
    .aw_seg_out            (aw_seg_out),
    .realign_seg_valid     (realign_seg_valid),
    .realign_seg_ready     (realign_seg_ready),
    .realign_seg_out       (realign_seg_out)
  );

  // ----------------------------------------------------------------------------
  // Buffer read bursts
  // ----------------------------------------------------------------------------
  wire [    CSH_DMA_WR_BEAT_AW-1:0] ar_seg_beat;
  wire [CSH_DMA_WR_SEG_BEATS_W-1:0] ar_seg_beats_m1;
  wire [      CSH_DMA_WR_LEN_W-1:0] ar_seg_end;
  wire                              ar_cand_valid;
  wire                              ar_cand_ready;
  wire [    CSH_DMA_WR_BEAT_AW-1:0] ar_cand_beat;
  wire [      CSH_DMA_WR_LEN_W-1:0] ar_cand_len;
  wire                              ar_cand_last;
  wire                              ar_cand_first;
  wire [              AR_TAG_W-1:0] ar_seg_tag;
  wire [                    EW-1:0] ar_cand_entry;
  wire [     CSH_DMA_WR_LANE_W-1:0] ar_cand_lane;
  wire                              rd_track_room;

  assign {ar_seg_beat, ar_seg_beats_m1, ar_seg_end, ar_seg_tag} = ar_seg_out;

  csh_dma_wr_burst #(
    .ADDR_W  (CSH_DMA_WR_BEAT_AW),
    .CNT_W   (CSH_DMA_WR_SEG_BEATS_W),
    .BLOCK_W (CSH_DMA_WR_BUF_BLOCK_W),
    .UNIT_LSB(0),
    .PAGE_W  (CSH_DMA_WR_BEAT_AW),
    .TAG_W   (AR_TAG_W)
  ) u_ar_burst (
    .clk       (clk),
    .rst_n     (rst_n),
    .seg_valid (ar_seg_valid),
    .seg_ready (ar_seg_ready),
    .seg_addr  (ar_seg_beat),
    .seg_cnt_m1(ar_seg_beats_m1),
    .seg_end   (ar_seg_end),
    .seg_tag   (ar_seg_tag),
    .cand_valid(ar_cand_valid),
    .cand_ready(ar_cand_ready),
    .cand_addr (ar_cand_beat),
    .cand_len  (ar_cand_len),
    .cand_last (ar_cand_last),
    .cand_first(ar_cand_first),
    .cand_tag  ({ar_cand_entry, ar_cand_lane})
  );

  reg                           ar_valid_q;
  reg  [CSH_DMA_WR_BEAT_AW-1:0] ar_beat_q;
  reg  [  CSH_DMA_WR_LEN_W-1:0] ar_len_q;

  wire                          ar_free = !ar_valid_q || m_axi_buf_arready;

  // A burst of a chunk whose context has an error recorded is taken from the
  // splitter without an AR and goes to the realigner as an empty burst. The
  // stop is held by the gate, so later bursts of the chunk are skipped too.
  wire [               NUM-1:0] gate_stop;
  wire                          ar_cand_drop = chunk_drop[ar_cand_entry] || gate_stop[ar_cand_entry];
  wire                          ar_take = ar_cand_valid && ar_cand_ready;

  // Chunk offset of the burst start. Only the first burst of a segment can
  // start inside a beat.
  wire [ CSH_DMA_WR_LANE_W-1:0] ar_take_lane = ar_cand_first ? ar_cand_lane : {CSH_DMA_WR_LANE_W{1'b0}};
  wire [                OW-1:0] ar_take_ofs = {ar_cand_beat[OW-CSH_BEAT_SHIFT-1:0], ar_take_lane};

  assign ar_cand_ready = ar_free && rd_track_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_cand_valid && rd_track_room && !ar_cand_drop;
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      ar_beat_q <= ar_cand_beat;
      ar_len_q  <= ar_cand_len;
    end
  end

  assign m_axi_buf_arvalid = ar_valid_q;
  assign m_axi_buf_araddr  = {ar_beat_q, {CSH_BEAT_SHIFT{1'b0}}};
  assign m_axi_buf_arlen   = {{(CSH_AXLEN_W - CSH_DMA_WR_LEN_W) {1'b0}}, ar_len_q};
  assign m_axi_buf_arsize  = CSH_DMA_WR_AXSIZE_BEAT;
  assign m_axi_buf_arburst = CSH_DMA_WR_AXBURST_INCR;

  // ----------------------------------------------------------------------------
  // Host data bursts
  // ----------------------------------------------------------------------------
  wire [     CSH_HADDR_W-1:0] aw_seg_host;
  wire [ CSH_CHUNK_LEN_W-1:0] aw_seg_len_m1;
  wire [CSH_DMA_WR_LEN_W-1:0] aw_seg_end;
  wire [        AW_TAG_W-1:0] aw_seg_tag;
  wire                        aw_cand_valid;
  wire                        aw_cand_ready;
  wire [     CSH_HADDR_W-1:0] aw_cand_addr;
  wire [CSH_DMA_WR_LEN_W-1:0] aw_cand_len;
  wire                        aw_cand_last;
  wire                        aw_cand_first;
  wire [              OW-1:0] aw_cand_base;
  wire [              OW-1:0] aw_cand_key;
  wire [              EW-1:0] aw_cand_entry;
  wire                        aw_cand_seg_last;

  assign {aw_seg_host, aw_seg_len_m1, aw_seg_end, aw_seg_tag} = aw_seg_out;

  csh_dma_wr_burst #(
    .ADDR_W  (CSH_HADDR_W),
    .CNT_W   (CSH_CHUNK_LEN_W),
    .BLOCK_W (CSH_DMA_WR_HOST_BLOCK_W),
    .UNIT_LSB(CSH_BEAT_SHIFT),
    .PAGE_W  (CSH_DMA_WR_HOST_PAGE_W),
    .TAG_W   (AW_TAG_W)
  ) u_aw_burst (
    .clk       (clk),
    .rst_n     (rst_n),
    .seg_valid (aw_seg_valid),
    .seg_ready (aw_seg_ready),
    .seg_addr  (aw_seg_host),
    .seg_cnt_m1(aw_seg_len_m1),
    .seg_end   (aw_seg_end),
    .seg_tag   (aw_seg_tag),
    .cand_valid(aw_cand_valid),
    .cand_ready(aw_cand_ready),
    .cand_addr (aw_cand_addr),
    .cand_len  (aw_cand_len),
    .cand_last (aw_cand_last),
    .cand_first(aw_cand_first),
    .cand_tag  ({aw_cand_base, aw_cand_key, aw_cand_entry, aw_cand_seg_last})
  );

  // ----------------------------------------------------------------------------
  // Host burst gate
  // ----------------------------------------------------------------------------
  wire                        data_aw_valid;
  wire                        data_aw_ready;
  wire [     CSH_HADDR_W-1:0] data_aw_addr;
  wire [CSH_DMA_WR_LEN_W-1:0] data_aw_len;
  wire [              EW-1:0] data_aw_entry;
  wire                        gate_end_valid;
  wire [              EW-1:0] gate_end_entry;
  wire                        keep_valid;
  wire                        keep_ready;
  wire                        keep_go;
  wire                        gate_idle;

  csh_dma_wr_gate u_gate (
    .clk             (clk),
    .rst_n           (rst_n),
    .gate_alloc      (intake_take),
    .gate_alloc_entry(chunk_free_entry),
    .ar_take         (ar_take),
    .ar_take_entry   (ar_cand_entry),
    .ar_take_ofs     (ar_take_ofs),
    .ar_take_skip    (ar_cand_drop),
    .gate_stop       (gate_stop),
    .cand_valid      (aw_cand_valid),
    .cand_ready      (aw_cand_ready),
    .cand_addr       (aw_cand_addr),
    .cand_len        (aw_cand_len),
    .cand_last       (aw_cand_last && aw_cand_seg_last),
    .cand_entry      (aw_cand_entry),
    .cand_base       (aw_cand_base),
    .cand_key        (aw_cand_key),
    .data_aw_valid   (data_aw_valid),
    .data_aw_ready   (data_aw_ready),
    .data_aw_addr    (data_aw_addr),
    .data_aw_len     (data_aw_len),
    .data_aw_entry   (data_aw_entry),
    .gate_end_valid  (gate_end_valid),
    .gate_end_entry  (gate_end_entry),
    .keep_valid      (keep_valid),
    .keep_ready      (keep_ready),
    .keep_go         (keep_go),
    .gate_idle       (gate_idle)
  );

  // ----------------------------------------------------------------------------
  // Realigner
  // ----------------------------------------------------------------------------
  wire [                     EW-1:0] realign_entry;
  wire                               realign_last;
  wire [     CSH_DMA_WR_SHIFT_W-1:0] realign_shift;
  wire                               realign_prime;
  wire [ CSH_DMA_WR_SEG_BEATS_W-1:0] realign_host_beats_m1;
  wire [ CSH_DMA_WR_SEG_BEATS_W-1:0] realign_buf_beats_m1;
  wire [CSH_DMA_WR_HOST_START_W-1:0] realign_host_start;
  wire [      CSH_DMA_WR_LANE_W-1:0] realign_host_end;
  wire                               data_w_valid;
  wire                               data_w_ready;
  wire [            CSH_HDATA_W-1:0] data_w_data;
  wire [            CSH_HSTRB_W-1:0] data_w_strb;
  wire                               data_w_last;
  wire                               buf_err_valid;
  wire [                     EW-1:0] buf_err_entry;
  wire                               rd_err_valid;
  wire                               rd_err_room;
  wire [                     EW-1:0] rd_err_entry;
  wire [             CSH_BUF_AW-1:0] rd_err_addr;
  wire [             CSH_RESP_W-1:0] rd_err_resp;
  wire                               align_idle;

  assign {realign_entry,
          realign_last,
          realign_shift,
          realign_prime,
          realign_host_beats_m1,
          realign_buf_beats_m1,
          realign_host_start,
          realign_host_end} = realign_seg_out;

  csh_dma_wr_align u_align (
    .clk                (clk),
    .rst_n              (rst_n),
    .align_run          (dma_wr_run_q),
    .m_axi_buf_rvalid   (m_axi_buf_rvalid),
    .m_axi_buf_rready   (m_axi_buf_rready),
    .m_axi_buf_rdata    (m_axi_buf_rdata),
    .m_axi_buf_rresp    (m_axi_buf_rresp),
    .m_axi_buf_rlast    (m_axi_buf_rlast),
    .rd_track_push_valid(ar_take),
    .rd_track_push_addr ({ar_cand_beat, {CSH_BEAT_SHIFT{1'b0}}}),
    .rd_track_push_skip (ar_cand_drop),
    .rd_track_push_len  (ar_cand_len),
    .rd_track_room      (rd_track_room),
    .seg_valid          (realign_seg_valid),
    .seg_ready          (realign_seg_ready),
    .seg_entry          (realign_entry),
    .seg_last           (realign_last),
    .seg_shift          (realign_shift),
    .seg_prime          (realign_prime),
    .seg_host_beats_m1  (realign_host_beats_m1),
    .seg_buf_beats_m1   (realign_buf_beats_m1),
    .seg_host_start     (realign_host_start),
    .seg_host_end       (realign_host_end),
    .keep_valid         (keep_valid),
    .keep_ready         (keep_ready),
    .keep_go            (keep_go),
    .beat_valid         (data_w_valid),
    .beat_ready         (data_w_ready),
    .beat_data          (data_w_data),
    .beat_strb          (data_w_strb),
    .beat_last          (data_w_last),
    .buf_err_valid      (buf_err_valid),
    .buf_err_entry      (buf_err_entry),
    .rd_err_valid       (rd_err_valid),
    .rd_err_room        (rd_err_room),
    .rd_err_entry       (rd_err_entry),
    .rd_err_addr        (rd_err_addr),
    .rd_err_resp        (rd_err_resp),
    .align_idle         (align_idle)
  );

  // ----------------------------------------------------------------------------
  // Host write queue
  // ----------------------------------------------------------------------------
  wire                         wresp_valid;
  wire                         wresp_room;
  wire [CSH_DMA_WR_KIND_W-1:0] wresp_kind;
  wire [               EW-1:0] wresp_entry;
  wire [      CSH_HADDR_W-1:0] wresp_addr;
  wire [       CSH_RESP_W-1:0] wresp_resp;
  wire                         queue_idle;

  csh_dma_wr_hwq u_queue (
    .clk               (clk),
    .rst_n             (rst_n),
    .queue_run         (dma_wr_run_q),
    .m_axi_host_awvalid(m_axi_host_awvalid),
    .m_axi_host_awready(m_axi_host_awready),
    .m_axi_host_awid   (m_axi_host_awid),
    .m_axi_host_awaddr (m_axi_host_awaddr),
    .m_axi_host_awlen  (m_axi_host_awlen),
    .m_axi_host_awsize (m_axi_host_awsize),
    .m_axi_host_awburst(m_axi_host_awburst),
    .m_axi_host_wvalid (m_axi_host_wvalid),
    .m_axi_host_wready (m_axi_host_wready),
    .m_axi_host_wdata  (m_axi_host_wdata),
    .m_axi_host_wstrb  (m_axi_host_wstrb),
    .m_axi_host_wlast  (m_axi_host_wlast),
    .m_axi_host_bvalid (m_axi_host_bvalid),
    .m_axi_host_bready (m_axi_host_bready),
    .m_axi_host_bresp  (m_axi_host_bresp),
    .data_aw_valid     (data_aw_valid),
    .data_aw_ready     (data_aw_ready),
    .data_aw_addr      (data_aw_addr),
    .data_aw_len       (data_aw_len),
    .data_aw_entry     (data_aw_entry),
    .data_w_valid      (data_w_valid),
    .data_w_ready      (data_w_ready),
    .data_w_data       (data_w_data),
    .data_w_strb       (data_w_strb),
    .data_w_last       (data_w_last),
    .cpl_cqe_valid     (cpl_cqe_valid),
    .cpl_cqe_ready     (cpl_cqe_ready),
    .cpl_cqe_addr      (cpl_cqe_addr),
    .cpl_cqe_data      (cpl_cqe_data),
    .irq_token_valid   (irq_token_valid),
    .irq_token_ready   (irq_token_ready),
    .irq_token_vector  (irq_token_vector),
    .dma_lookup_valid  (dma_lookup_valid),
    .dma_lookup_vector (dma_lookup_vector),
    .irq_lookup_valid  (irq_lookup_valid),
    .irq_lookup_send   (irq_lookup_send),
    .irq_lookup_addr   (irq_lookup_addr),
    .irq_lookup_data   (irq_lookup_data),
    .dma_msix_issued   (dma_msix_issued),
    .dma_msix_done     (dma_msix_done),
    .dma_fatal         (dma_fatal),
    .wresp_valid       (wresp_valid),
    .wresp_room        (wresp_room),
    .wresp_kind        (wresp_kind),
    .wresp_entry       (wresp_entry),
    .wresp_addr        (wresp_addr),
    .wresp_resp        (wresp_resp),
    .queue_idle        (queue_idle)
  );

  // ----------------------------------------------------------------------------
  // Chunk table updates
  // ----------------------------------------------------------------------------
  reg                     ret_valid_q;
  reg  [   CSH_CTX_W-1:0] ret_ctx_q;
  reg  [ CSH_CHUNK_W-1:0] ret_chunk_q;
  reg  [  CSH_BUF_AW-1:0] ret_buf_q;
  reg                     ret_fw_q;
  reg  [CSH_STATUS_W-1:0] ret_status_q;

  wire                    ret_free = !ret_valid_q || dma_wr_ret_ready;
  wire                    ret_table = ret_free && chunk_done_any;
  wire                    wresp_data = wresp_valid && (wresp_kind == CSH_DMA_WR_KIND_DATA);
  wire                    wresp_err = wresp_resp[CSH_DMA_WR_RESP_ERR_BIT];

  assign skip_release = ret_free && !chunk_done_any && skip_valid_q;

  wire intake_ctx_err = cmd_ctx_err[dma_wr_chunk_ctx[CTX_AW-1:0]];

  genvar e;

  generate
    for (e = 0; e < NUM; e = e + 1) begin : g_entry
      localparam [EW-1:0] ENTRY = e;

      wire entry_alloc = intake_take && chunk_free_onehot[e];
      wire entry_ret = ret_table && chunk_done_onehot[e];
      wire entry_host_err = wresp_data && wresp_err && (wresp_entry == ENTRY);
      wire entry_buf_err = buf_err_valid && (buf_err_entry == ENTRY);
      wire entry_drop = intake_drop && (intake_drop_entry == ENTRY);
      wire entry_issue = data_aw_valid && data_aw_ready && (data_aw_entry == ENTRY);
      wire entry_answer = wresp_data && (wresp_entry == ENTRY);
      wire entry_aw_end = gate_end_valid && (gate_end_entry == ENTRY);
      wire entry_w_end = realign_seg_valid && realign_seg_ready && realign_last && (realign_entry == ENTRY);

      // The chunk ends once every host burst has been issued or dropped, the
      // realigner has walked all of its segments and every issued burst has
      // its write response
      wire entry_end = chunk_aw_end_q[e] && chunk_w_end_q[e] && (chunk_out_q[e] == {CSH_DMA_WR_OUT_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chunk_busy_q[e]     <= 1'b0;
          chunk_done_q[e]     <= 1'b0;
          chunk_host_err_q[e] <= 1'b0;
          chunk_buf_err_q[e]  <= 1'b0;
          chunk_fw_q[e]       <= 1'b0;
        end else if (entry_alloc) begin
          chunk_busy_q[e]     <= 1'b1;
          chunk_done_q[e]     <= 1'b0;
          chunk_host_err_q[e] <= 1'b0;
          chunk_buf_err_q[e]  <= 1'b0;
          chunk_fw_q[e]       <= dma_wr_chunk_fw;
        end else begin
          if (entry_ret) begin
            chunk_busy_q[e] <= 1'b0;
            chunk_done_q[e] <= 1'b0;
          end else if (entry_end || entry_drop) begin
            chunk_done_q[e] <= 1'b1;
          end
          if (entry_host_err) begin
            chunk_host_err_q[e] <= 1'b1;
          end
          if (entry_buf_err) begin
            chunk_buf_err_q[e] <= 1'b1;
          end
        end
      end

      // Last host burst and last segment passed
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chunk_aw_end_q[e] <= 1'b0;
          chunk_w_end_q[e]  <= 1'b0;
        end else if (entry_alloc || entry_ret) begin
          chunk_aw_end_q[e] <= 1'b0;
          chunk_w_end_q[e]  <= 1'b0;
        end else begin
          if (entry_aw_end) begin
            chunk_aw_end_q[e] <= 1'b1;
          end
          if (entry_w_end) begin
            chunk_w_end_q[e] <= 1'b1;
          end
        end
      end

      // Host bursts awaiting their write response
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chunk_out_q[e] <= {CSH_DMA_WR_OUT_W{1'b0}};
        end else if (entry_issue && !entry_answer) begin
          chunk_out_q[e] <= chunk_out_q[e] + 1'b1;
        end else if (entry_answer && !entry_issue) begin
          chunk_out_q[e] <= chunk_out_q[e] - 1'b1;
        end
      end

      // Recorded-error flag, sampled every cycle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chunk_drop_q[e] <= 1'b0;
        end else begin
          chunk_drop_q[e] <= entry_alloc ? intake_ctx_err : cmd_ctx_err[chunk_ctx_q[e][CTX_AW-1:0]];
        end
      end

      always @(posedge clk) begin
        if (entry_alloc) begin
          chunk_ctx_q[e] <= dma_wr_chunk_ctx;
          chunk_idx_q[e] <= dma_wr_chunk_chunk;
          chunk_buf_q[e] <= dma_wr_chunk_buf_addr;
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Chunk returns
  // ----------------------------------------------------------------------------
  // A buffer error outranks a host error, because it is the earlier one.
  wire ret_buf_err = chunk_buf_err_q[chunk_done_entry];
  wire ret_host_err = chunk_host_err_q[chunk_done_entry];
  wire [CSH_STATUS_W-1:0] ret_table_status = ret_buf_err ? CSH_STS_INTERNAL_ERROR :
                                             ret_host_err ? CSH_STS_DATA_XFER_ERROR :
                                             CSH_STS_SUCCESS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_valid_q <= 1'b0;
    end else if (skip_take) begin
      skip_valid_q <= 1'b1;
    end else if (skip_release) begin
      skip_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (skip_take) begin
      skip_ctx_q    <= dma_wr_chunk_ctx;
      skip_chunk_q  <= dma_wr_chunk_chunk;
      skip_buf_q    <= dma_wr_chunk_buf_addr;
      skip_fw_q     <= dma_wr_chunk_fw;
      skip_status_q <= dma_wr_chunk_status;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
    end else if (ret_free) begin
      ret_valid_q <= chunk_done_any || skip_valid_q;
    end
  end

  always @(posedge clk) begin
    if (ret_table) begin
      ret_ctx_q    <= chunk_ctx_q[chunk_done_entry];
      ret_chunk_q  <= chunk_idx_q[chunk_done_entry];
      ret_buf_q    <= chunk_buf_q[chunk_done_entry];
      ret_fw_q     <= chunk_fw_q[chunk_done_entry];
      ret_status_q <= ret_table_status;
    end else if (skip_release) begin
      ret_ctx_q    <= skip_ctx_q;
      ret_chunk_q  <= skip_chunk_q;
      ret_buf_q    <= skip_buf_q;
      ret_fw_q     <= skip_fw_q;
      ret_status_q <= skip_status_q;
    end
  end

  assign dma_wr_ret_valid    = ret_valid_q;
  assign dma_wr_ret_ctx      = ret_ctx_q;
  assign dma_wr_ret_chunk    = ret_chunk_q;
  assign dma_wr_ret_buf_addr = ret_buf_q;
  assign dma_wr_ret_fw       = ret_fw_q;
  assign dma_wr_ret_status   = ret_status_q;

  // ----------------------------------------------------------------------------
  // Error events
  // ----------------------------------------------------------------------------
  wire                 err_idle;
  wire [CSH_CTX_W-1:0] wresp_ctx = wresp_data ? chunk_ctx_q[wresp_entry] : {CSH_CTX_W{1'b0}};
  wire [CSH_CTX_W-1:0] rd_err_ctx = chunk_ctx_q[rd_err_entry];

  csh_dma_wr_err u_err (
    .clk             (clk),
    .rst_n           (rst_n),
    .wresp_valid     (wresp_valid),
    .wresp_err       (wresp_err),
    .wresp_kind      (wresp_kind),
    .wresp_addr      (wresp_addr),
    .wresp_resp      (wresp_resp),
    .host_err_ctx    (wresp_ctx),
    .wresp_room      (wresp_room),
    .rd_err_valid    (rd_err_valid),
    .rd_err_addr     (rd_err_addr),
    .rd_err_ctx      (rd_err_ctx),
    .rd_err_resp     (rd_err_resp),
    .rd_err_room     (rd_err_room),
    .dma_wr_err_valid(dma_wr_err_valid),
    .dma_wr_err_ready(dma_wr_err_ready),
    .dma_wr_err_kind (dma_wr_err_kind),
    .dma_wr_err_addr (dma_wr_err_addr),
    .dma_wr_err_ctx  (dma_wr_err_ctx),
    .dma_wr_err_resp (dma_wr_err_resp),
    .err_idle        (err_idle)
  );

  // ----------------------------------------------------------------------------
  // Idle
  // ----------------------------------------------------------------------------
  assign dma_wr_idle = !(|chunk_busy_q) && !intake_valid && !skip_valid_q && !ret_valid_q &&
                       queue_idle && align_idle && gate_idle && !ar_valid_q &&
                       err_idle;

endmodule
