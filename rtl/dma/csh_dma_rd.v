// ============================================================================
// csh_dma_rd.v
// Host read mover and read tags
// ============================================================================

module csh_dma_rd (
  clk,
  rst_n,
  cmd_ctx_err,
  m_axi_host_arvalid,
  m_axi_host_arready,
  m_axi_host_arid,
  m_axi_host_araddr,
  m_axi_host_arlen,
  m_axi_host_arsize,
  m_axi_host_arburst,
  m_axi_host_rvalid,
  m_axi_host_rready,
  m_axi_host_rid,
  m_axi_host_rdata,
  m_axi_host_rresp,
  m_axi_host_rlast,
  m_axi_buf_awvalid,
  m_axi_buf_awready,
  m_axi_buf_awaddr,
  m_axi_buf_awlen,
  m_axi_buf_awsize,
  m_axi_buf_awburst,
  m_axi_buf_wvalid,
  m_axi_buf_wready,
  m_axi_buf_wdata,
  m_axi_buf_wstrb,
  m_axi_buf_wlast,
  m_axi_buf_bvalid,
  m_axi_buf_bready,
  m_axi_buf_bresp,
  fetch_hrd_valid,
  fetch_hrd_ready,
  fetch_hrd_addr,
  fetch_hrd_beats,
  fetch_hrd_cookie,
  prp_hrd_valid,
  prp_hrd_ready,
  prp_hrd_addr,
  prp_hrd_beats,
  prp_hrd_cookie,
  dma_fetch_rsp_valid,
  dma_prp_rsp_valid,
  dma_rsp_cookie,
  dma_rsp_beat,
  dma_rsp_data,
  dma_rsp_err,
  dma_rsp_last,
  dma_rd_chunk_valid,
  dma_rd_chunk_ready,
  dma_rd_chunk_ctx,
  dma_rd_chunk_chunk,
  dma_rd_chunk_buf_addr,
  dma_rd_chunk_nbytes,
  dma_rd_chunk_fw,
  dma_rd_chunk_skip,
  dma_rd_chunk_status,
  dma_rd_chunk_seg0_addr,
  dma_rd_chunk_seg0_len,
  dma_rd_chunk_seg1_addr,
  dma_rd_ret_valid,
  dma_rd_ret_ready,
  dma_rd_ret_ctx,
  dma_rd_ret_chunk,
  dma_rd_ret_buf_addr,
  dma_rd_ret_fw,
  dma_rd_ret_status,
  dma_rd_err_valid,
  dma_rd_err_ready,
  dma_rd_err_kind,
  dma_rd_err_addr,
  dma_rd_err_ctx,
  dma_rd_err_resp,
  dma_rd_idle
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_dma_rd_defs.vh"

  parameter NUM_CTX = 256;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CTX-1:0] cmd_ctx_err;

  output wire m_axi_host_arvalid;
  input wire m_axi_host_arready;
  output wire [CSH_HID_W-1:0] m_axi_host_arid;
  output wire [CSH_HADDR_W-1:0] m_axi_host_araddr;
  output wire [CSH_AXLEN_W-1:0] m_axi_host_arlen;
  output wire [CSH_AXSIZE_W-1:0] m_axi_host_arsize;
  output wire [CSH_AXBURST_W-1:0] m_axi_host_arburst;
  input wire m_axi_host_rvalid;
  output wire m_axi_host_rready;
  input wire [CSH_HID_W-1:0] m_axi_host_rid;
  input wire [CSH_HDATA_W-1:0] m_axi_host_rdata;
  input wire [CSH_RESP_W-1:0] m_axi_host_rresp;
  input wire m_axi_host_rlast;

  output wire m_axi_buf_awvalid;
  input wire m_axi_buf_awready;
  output wire [CSH_BUF_AW-1:0] m_axi_buf_awaddr;
  output wire [CSH_AXLEN_W-1:0] m_axi_buf_awlen;
  output wire [CSH_AXSIZE_W-1:0] m_axi_buf_awsize;
  output wire [CSH_AXBURST_W-1:0] m_axi_buf_awburst;
  output wire m_axi_buf_wvalid;
  input wire m_axi_buf_wready;
  output wire [CSH_HDATA_W-1:0] m_axi_buf_wdata;
  output wire [CSH_HSTRB_W-1:0] m_axi_buf_wstrb;
  output wire m_axi_buf_wlast;
  input wire m_axi_buf_bvalid;
  output wire m_axi_buf_bready;
  input wire [CSH_RESP_W-1:0] m_axi_buf_bresp;

  input wire fetch_hrd_valid;
  output wire fetch_hrd_ready;
  input wire [CSH_HADDR_W-1:0] fetch_hrd_addr;
  input wire [CSH_RD_BEATS_W-1:0] fetch_hrd_beats;
  input wire [CSH_COOKIE_W-1:0] fetch_hrd_cookie;
  input wire prp_hrd_valid;
  output wire prp_hrd_ready;
  input wire [CSH_HADDR_W-1:0] prp_hrd_addr;
  input wire [CSH_RD_BEATS_W-1:0] prp_hrd_beats;
  input wire [CSH_COOKIE_W-1:0] prp_hrd_cookie;

  output wire dma_fetch_rsp_valid;
  output wire dma_prp_rsp_valid;
  output wire [CSH_COOKIE_W-1:0] dma_rsp_cookie;
  output wire [CSH_BEAT_IDX_W-1:0] dma_rsp_beat;
  output wire [CSH_HDATA_W-1:0] dma_rsp_data;
  output wire dma_rsp_err;
  output wire dma_rsp_last;

  input wire dma_rd_chunk_valid;
  output wire dma_rd_chunk_ready;
  input wire [CSH_CTX_W-1:0] dma_rd_chunk_ctx;
  input wire [CSH_CHUNK_W-1:0] dma_rd_chunk_chunk;
  input wire [CSH_BUF_AW-1:0] dma_rd_chunk_buf_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] dma_rd_chunk_nbytes;
  input wire dma_rd_chunk_fw;
  input wire dma_rd_chunk_skip;
  input wire [CSH_STATUS_W-1:0] dma_rd_chunk_status;
  input wire [CSH_HADDR_W-1:0] dma_rd_chunk_seg0_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] dma_rd_chunk_seg0_len;
  input wire [CSH_HADDR_W-1:0] dma_rd_chunk_seg1_addr;

  output wire dma_rd_ret_valid;
  input wire dma_rd_ret_ready;
  output wire [CSH_CTX_W-1:0] dma_rd_ret_ctx;
  output wire [CSH_CHUNK_W-1:0] dma_rd_ret_chunk;
  output wire [CSH_BUF_AW-1:0] dma_rd_ret_buf_addr;
  output wire dma_rd_ret_fw;
  output wire [CSH_STATUS_W-1:0] dma_rd_ret_status;

  output wire dma_rd_err_valid;
  input wire dma_rd_err_ready;
  output wire [CSH_ERRK_W-1:0] dma_rd_err_kind;
  output wire [CSH_HADDR_W-1:0] dma_rd_err_addr;
  output wire [CSH_CTX_W-1:0] dma_rd_err_ctx;
  output wire [CSH_RESP_W-1:0] dma_rd_err_resp;

  output wire dma_rd_idle;

  // ----------------------------------------------------------------------------
  // Run flop
  // ----------------------------------------------------------------------------
  // Every ready of the mover is gated by this flop, so none is high while
  // rst_n is low or in the first cycle after it, when the FIFO levels and free
  // vectors behind the readies read as empty.
  reg dma_rd_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_run_q <= 1'b0;
    end else begin
      dma_rd_run_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Internal channels
  // ----------------------------------------------------------------------------
  wire                                              dma_rd_chunk_req_valid;
  wire                                              dma_rd_chunk_req_ready;
  wire [                      CSH_DMA_RD_REQ_W-1:0] dma_rd_chunk_req_data;
  wire                                              dma_rd_tag_grant_valid;
  wire [                    CSH_DMA_RD_ENTRY_W-1:0] dma_rd_tag_grant_entry;
  wire                                              dma_rd_tag_grant_last;
  wire                                              dma_rd_tag_row_wen;
  wire [                      CSH_DMA_RD_TAG_W-1:0] dma_rd_tag_row_waddr;
  wire [                      CSH_DMA_RD_ROW_W-1:0] dma_rd_tag_row_wdata;
  wire                                              dma_rd_row_ren;
  wire [                      CSH_DMA_RD_TAG_W-1:0] dma_rd_row_raddr;
  wire [                      CSH_DMA_RD_ROW_W-1:0] dma_rd_row_rdata;
  wire [      CSH_NUM_TAGS*CSH_DMA_RD_DW_IDX_W-1:0] dma_rd_tag_rot_flat;
  wire [        CSH_NUM_TAGS*CSH_DMA_RD_DEST_W-1:0] dma_rd_tag_dest_flat;
  wire [                          CSH_NUM_TAGS-1:0] dma_rd_tag_busy;
  wire [                  CSH_DMA_RD_TAG_CNT_W-1:0] dma_rd_tag_data_count;
  wire [CSH_DMA_RD_CHUNKS*CSH_DMA_RD_PAGE_HI_W-1:0] dma_rd_chunk_page_flat;
  wire [           CSH_DMA_RD_CHUNKS*CSH_CTX_W-1:0] dma_rd_chunk_ctx_flat;
  wire                                              dma_rd_chunk_busy_any;
  wire                                              dma_rd_land_free_valid;
  wire [                      CSH_DMA_RD_TAG_W-1:0] dma_rd_land_free_tag;
  wire                                              dma_rd_land_done_valid;
  wire [                    CSH_DMA_RD_ENTRY_W-1:0] dma_rd_land_done_entry;
  wire                                              dma_rd_land_beat_valid;
  wire [                    CSH_DMA_RD_ENTRY_W-1:0] dma_rd_land_beat_entry;
  wire                                              dma_rd_land_herr_valid;
  wire [                    CSH_DMA_RD_ENTRY_W-1:0] dma_rd_land_herr_entry;
  wire                                              dma_rd_land_bresp_valid;
  wire [                    CSH_DMA_RD_ENTRY_W-1:0] dma_rd_land_bresp_entry;
  wire [                        CSH_DMA_RD_RUN_W:0] dma_rd_land_bresp_beats;
  wire                                              dma_rd_land_bresp_err;
  wire                                              dma_rd_land_busy;

  // ----------------------------------------------------------------------------
  // Chunk tracker and splitter
  // ----------------------------------------------------------------------------
  csh_dma_rd_chunk #(
    .NUM_CTX(NUM_CTX)
  ) u_chunk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dma_rd_run             (dma_rd_run_q),
    .cmd_ctx_err            (cmd_ctx_err),
    .dma_rd_chunk_valid     (dma_rd_chunk_valid),
    .dma_rd_chunk_ready     (dma_rd_chunk_ready),
    .dma_rd_chunk_ctx       (dma_rd_chunk_ctx),
    .dma_rd_chunk_chunk     (dma_rd_chunk_chunk),
    .dma_rd_chunk_buf_addr  (dma_rd_chunk_buf_addr),
    .dma_rd_chunk_nbytes    (dma_rd_chunk_nbytes),
    .dma_rd_chunk_fw        (dma_rd_chunk_fw),
    .dma_rd_chunk_skip      (dma_rd_chunk_skip),
    .dma_rd_chunk_status    (dma_rd_chunk_status),
    .dma_rd_chunk_seg0_addr (dma_rd_chunk_seg0_addr),
    .dma_rd_chunk_seg0_len  (dma_rd_chunk_seg0_len),
    .dma_rd_chunk_seg1_addr (dma_rd_chunk_seg1_addr),
    .dma_rd_chunk_req_valid (dma_rd_chunk_req_valid),
    .dma_rd_chunk_req_ready (dma_rd_chunk_req_ready),
    .dma_rd_chunk_req_data  (dma_rd_chunk_req_data),
    .dma_rd_tag_grant_valid (dma_rd_tag_grant_valid),
    .dma_rd_tag_grant_entry (dma_rd_tag_grant_entry),
    .dma_rd_tag_grant_last  (dma_rd_tag_grant_last),
    .dma_rd_land_done_valid (dma_rd_land_done_valid),
    .dma_rd_land_done_entry (dma_rd_land_done_entry),
    .dma_rd_land_beat_valid (dma_rd_land_beat_valid),
    .dma_rd_land_beat_entry (dma_rd_land_beat_entry),
    .dma_rd_land_herr_valid (dma_rd_land_herr_valid),
    .dma_rd_land_herr_entry (dma_rd_land_herr_entry),
    .dma_rd_land_bresp_valid(dma_rd_land_bresp_valid),
    .dma_rd_land_bresp_entry(dma_rd_land_bresp_entry),
    .dma_rd_land_bresp_beats(dma_rd_land_bresp_beats),
    .dma_rd_land_bresp_err  (dma_rd_land_bresp_err),
    .dma_rd_chunk_page_flat (dma_rd_chunk_page_flat),
    .dma_rd_chunk_ctx_flat  (dma_rd_chunk_ctx_flat),
    .dma_rd_chunk_busy_any  (dma_rd_chunk_busy_any),
    .dma_rd_ret_valid       (dma_rd_ret_valid),
    .dma_rd_ret_ready       (dma_rd_ret_ready),
    .dma_rd_ret_ctx         (dma_rd_ret_ctx),
    .dma_rd_ret_chunk       (dma_rd_ret_chunk),
    .dma_rd_ret_buf_addr    (dma_rd_ret_buf_addr),
    .dma_rd_ret_fw          (dma_rd_ret_fw),
    .dma_rd_ret_status      (dma_rd_ret_status)
  );

  // ----------------------------------------------------------------------------
  // Tag allocation and AR
  // ----------------------------------------------------------------------------
  csh_dma_rd_tag u_tag (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .dma_rd_run            (dma_rd_run_q),
    .fetch_hrd_valid       (fetch_hrd_valid),
    .fetch_hrd_ready       (fetch_hrd_ready),
    .fetch_hrd_addr        (fetch_hrd_addr),
    .fetch_hrd_beats       (fetch_hrd_beats),
    .fetch_hrd_cookie      (fetch_hrd_cookie),
    .prp_hrd_valid         (prp_hrd_valid),
    .prp_hrd_ready         (prp_hrd_ready),
    .prp_hrd_addr          (prp_hrd_addr),
    .prp_hrd_beats         (prp_hrd_beats),
    .prp_hrd_cookie        (prp_hrd_cookie),
    .dma_rd_chunk_req_valid(dma_rd_chunk_req_valid),
    .dma_rd_chunk_req_ready(dma_rd_chunk_req_ready),
    .dma_rd_chunk_req_data (dma_rd_chunk_req_data),
    .dma_rd_tag_grant_valid(dma_rd_tag_grant_valid),
    .dma_rd_tag_grant_entry(dma_rd_tag_grant_entry),
    .dma_rd_tag_grant_last (dma_rd_tag_grant_last),
    .dma_rd_land_free_valid(dma_rd_land_free_valid),
    .dma_rd_land_free_tag  (dma_rd_land_free_tag),
    .dma_rd_tag_row_wen    (dma_rd_tag_row_wen),
    .dma_rd_tag_row_waddr  (dma_rd_tag_row_waddr),
    .dma_rd_tag_row_wdata  (dma_rd_tag_row_wdata),
    .dma_rd_tag_rot_flat   (dma_rd_tag_rot_flat),
    .dma_rd_tag_dest_flat  (dma_rd_tag_dest_flat),
    .dma_rd_tag_busy       (dma_rd_tag_busy),
    .dma_rd_tag_data_count (dma_rd_tag_data_count),
    .m_axi_host_arvalid    (m_axi_host_arvalid),
    .m_axi_host_arready    (m_axi_host_arready),
    .m_axi_host_arid       (m_axi_host_arid),
    .m_axi_host_araddr     (m_axi_host_araddr),
    .m_axi_host_arlen      (m_axi_host_arlen),
    .m_axi_host_arsize     (m_axi_host_arsize),
    .m_axi_host_arburst    (m_axi_host_arburst)
  );

  // ----------------------------------------------------------------------------
  // Tag rows
  // ----------------------------------------------------------------------------
  csh_ram_1r1w #(
    .DEPTH(CSH_NUM_TAGS),
    .WIDTH(CSH_DMA_RD_ROW_W),
    .SHAPE(CSH_SHAPE_RF_32X46)
  ) u_tag_ram (
    .clk      (clk),
    .ram_ren  (dma_rd_row_ren),
    .ram_raddr(dma_rd_row_raddr),
    .ram_rdata(dma_rd_row_rdata),
    .ram_wen  (dma_rd_tag_row_wen),
    .ram_waddr(dma_rd_tag_row_waddr),
    .ram_wdata(dma_rd_tag_row_wdata),
    .ram_wmask({CSH_DMA_RD_ROW_W{1'b1}})
  );

  // ----------------------------------------------------------------------------
  // Landing and buffer writes
  // ----------------------------------------------------------------------------
  csh_dma_rd_land u_land (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dma_rd_run             (dma_rd_run_q),
    .m_axi_host_rvalid      (m_axi_host_rvalid),
    .m_axi_host_rready      (m_axi_host_rready),
    .m_axi_host_rid         (m_axi_host_rid),
    .m_axi_host_rdata       (m_axi_host_rdata),
    .m_axi_host_rresp       (m_axi_host_rresp),
    .m_axi_host_rlast       (m_axi_host_rlast),
    .dma_rd_tag_rot_flat    (dma_rd_tag_rot_flat),
    .dma_rd_tag_dest_flat   (dma_rd_tag_dest_flat),
    .dma_rd_row_ren         (dma_rd_row_ren),
    .dma_rd_row_raddr       (dma_rd_row_raddr),
    .dma_rd_row_rdata       (dma_rd_row_rdata),
    .dma_rd_chunk_page_flat (dma_rd_chunk_page_flat),
    .dma_rd_chunk_ctx_flat  (dma_rd_chunk_ctx_flat),
    .dma_rd_land_free_valid (dma_rd_land_free_valid),
    .dma_rd_land_free_tag   (dma_rd_land_free_tag),
    .dma_rd_land_done_valid (dma_rd_land_done_valid),
    .dma_rd_land_done_entry (dma_rd_land_done_entry),
    .dma_rd_land_beat_valid (dma_rd_land_beat_valid),
    .dma_rd_land_beat_entry (dma_rd_land_beat_entry),
    .dma_rd_land_herr_valid (dma_rd_land_herr_valid),
    .dma_rd_land_herr_entry (dma_rd_land_herr_entry),
    .dma_rd_land_bresp_valid(dma_rd_land_bresp_valid),
    .dma_rd_land_bresp_entry(dma_rd_land_bresp_entry),
    .dma_rd_land_bresp_beats(dma_rd_land_bresp_beats),
    .dma_rd_land_bresp_err  (dma_rd_land_bresp_err),
    .dma_rd_land_busy       (dma_rd_land_busy),
    .dma_fetch_rsp_valid    (dma_fetch_rsp_valid),
    .dma_prp_rsp_valid      (dma_prp_rsp_valid),
    .dma_rsp_cookie         (dma_rsp_cookie),
    .dma_rsp_beat           (dma_rsp_beat),
    .dma_rsp_data           (dma_rsp_data),
    .dma_rsp_err            (dma_rsp_err),
    .dma_rsp_last           (dma_rsp_last),
    .m_axi_buf_awvalid      (m_axi_buf_awvalid),
    .m_axi_buf_awready      (m_axi_buf_awready),
    .m_axi_buf_awaddr       (m_axi_buf_awaddr),
    .m_axi_buf_awlen        (m_axi_buf_awlen),
    .m_axi_buf_awsize       (m_axi_buf_awsize),
    .m_axi_buf_awburst      (m_axi_buf_awburst),
    .m_axi_buf_wvalid       (m_axi_buf_wvalid),
    .m_axi_buf_wready       (m_axi_buf_wready),
    .m_axi_buf_wdata        (m_axi_buf_wdata),
    .m_axi_buf_wstrb        (m_axi_buf_wstrb),
    .m_axi_buf_wlast        (m_axi_buf_wlast),
    .m_axi_buf_bvalid       (m_axi_buf_bvalid),
    .m_axi_buf_bready       (m_axi_buf_bready),
    .m_axi_buf_bresp        (m_axi_buf_bresp),
    .dma_rd_err_valid       (dma_rd_err_valid),
    .dma_rd_err_ready       (dma_rd_err_ready),
    .dma_rd_err_kind        (dma_rd_err_kind),
    .dma_rd_err_addr        (dma_rd_err_addr),
    .dma_rd_err_ctx         (dma_rd_err_ctx),
    .dma_rd_err_resp        (dma_rd_err_resp)
  );

  // ----------------------------------------------------------------------------
  // Idle
  // ----------------------------------------------------------------------------
  assign dma_rd_idle = !(|dma_rd_tag_busy) && !dma_rd_chunk_busy_any && !dma_rd_land_busy && !dma_rd_ret_valid;

endmodule
