// ============================================================================
// csh_dma.v
// Host DMA engine, read and write movers
// ============================================================================

module csh_dma #(
  parameter NUM_QUEUES = 33,
  parameter NUM_CTX    = 256
) (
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
  dma_msix_issued,
  dma_msix_done,
  dma_idle,
  dma_fatal,
  fetch_hrd_ready,
  prp_hrd_ready,
  dma_fetch_rsp_valid,
  dma_prp_rsp_valid,
  dma_rsp_cookie,
  dma_rsp_beat,
  dma_rsp_data,
  dma_rsp_err,
  dma_rsp_last,
  prp_chunk_ready,
  dma_ret_valid,
  dma_ret_ctx,
  dma_ret_chunk,
  dma_ret_dir,
  dma_ret_buf_addr,
  dma_ret_fw,
  dma_ret_status,
  cpl_cqe_ready,
  irq_token_ready,
  dma_lookup_valid,
  dma_lookup_vector,
  dma_err_valid,
  dma_err_kind,
  dma_err_addr,
  dma_err_ctx,
  dma_err_resp,
  fetch_hrd_valid,
  fetch_hrd_addr,
  fetch_hrd_beats,
  fetch_hrd_cookie,
  prp_hrd_valid,
  prp_hrd_addr,
  prp_hrd_beats,
  prp_hrd_cookie,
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
  dma_ret_ready,
  cpl_cqe_valid,
  cpl_cqe_addr,
  cpl_cqe_data,
  irq_token_valid,
  irq_token_vector,
  irq_lookup_valid,
  irq_lookup_send,
  irq_lookup_addr,
  irq_lookup_data
);

  `include "csh_params.vh"
  `include "csh_msg.vh"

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

  output wire [CSH_MSIX_CNT_W-1:0] dma_msix_issued;
  output wire [CSH_MSIX_CNT_W-1:0] dma_msix_done;
  output wire dma_idle;
  output wire dma_fatal;
  output wire fetch_hrd_ready;
  output wire prp_hrd_ready;
  output wire dma_fetch_rsp_valid;
  output wire dma_prp_rsp_valid;
  output wire [CSH_COOKIE_W-1:0] dma_rsp_cookie;
  output wire [CSH_BEAT_IDX_W-1:0] dma_rsp_beat;
  output wire [CSH_HDATA_W-1:0] dma_rsp_data;
  output wire dma_rsp_err;
  output wire dma_rsp_last;
  output wire prp_chunk_ready;
  output wire dma_ret_valid;
  output wire [CSH_CTX_W-1:0] dma_ret_ctx;
  output wire [CSH_CHUNK_W-1:0] dma_ret_chunk;
  output wire dma_ret_dir;
  output wire [CSH_BUF_AW-1:0] dma_ret_buf_addr;
  output wire dma_ret_fw;
  output wire [CSH_STATUS_W-1:0] dma_ret_status;
  output wire cpl_cqe_ready;
  output wire irq_token_ready;
  output wire dma_lookup_valid;
  output wire [CSH_IV_W-1:0] dma_lookup_vector;
  output wire dma_err_valid;
  output wire [CSH_ERRK_W-1:0] dma_err_kind;
  output wire [CSH_HADDR_W-1:0] dma_err_addr;
  output wire [CSH_CTX_W-1:0] dma_err_ctx;
  output wire [CSH_RESP_W-1:0] dma_err_resp;

  input wire fetch_hrd_valid;
  input wire [CSH_HADDR_W-1:0] fetch_hrd_addr;
  input wire [CSH_RD_BEATS_W-1:0] fetch_hrd_beats;
  input wire [CSH_COOKIE_W-1:0] fetch_hrd_cookie;
  input wire prp_hrd_valid;
  input wire [CSH_HADDR_W-1:0] prp_hrd_addr;
  input wire [CSH_RD_BEATS_W-1:0] prp_hrd_beats;
  input wire [CSH_COOKIE_W-1:0] prp_hrd_cookie;
  input wire prp_chunk_valid;
  input wire [CSH_CTX_W-1:0] prp_chunk_ctx;
  input wire [CSH_CHUNK_W-1:0] prp_chunk_chunk;
  input wire prp_chunk_dir;
  input wire [CSH_BUF_AW-1:0] prp_chunk_buf_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] prp_chunk_nbytes;
  input wire prp_chunk_fw;
  input wire prp_chunk_skip;
  input wire [CSH_STATUS_W-1:0] prp_chunk_status;
  input wire [CSH_HADDR_W-1:0] prp_chunk_seg0_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] prp_chunk_seg0_len;
  input wire [CSH_HADDR_W-1:0] prp_chunk_seg1_addr;
  input wire dma_ret_ready;
  input wire cpl_cqe_valid;
  input wire [CSH_HADDR_W-1:0] cpl_cqe_addr;
  input wire [CSH_CQE_W-1:0] cpl_cqe_data;
  input wire irq_token_valid;
  input wire [CSH_IV_W-1:0] irq_token_vector;
  input wire irq_lookup_valid;
  input wire irq_lookup_send;
  input wire [CSH_HADDR_W-1:0] irq_lookup_addr;
  input wire [CSH_DW_W-1:0] irq_lookup_data;

  // ----------------------------------------------------------------------------
  // Chunk handshakes by direction
  // ----------------------------------------------------------------------------
  wire                    dma_rd_chunk_valid;
  wire                    dma_rd_chunk_ready;
  wire                    dma_wr_chunk_valid;
  wire                    dma_wr_chunk_ready;

  // ----------------------------------------------------------------------------
  // Read mover: host reads into the buffer
  // ----------------------------------------------------------------------------
  wire                    dma_rd_ret_valid;
  wire                    dma_rd_ret_ready;
  wire [   CSH_CTX_W-1:0] dma_rd_ret_ctx;
  wire [ CSH_CHUNK_W-1:0] dma_rd_ret_chunk;
  wire [  CSH_BUF_AW-1:0] dma_rd_ret_buf_addr;
  wire                    dma_rd_ret_fw;
  wire [CSH_STATUS_W-1:0] dma_rd_ret_status;
  wire                    dma_rd_err_valid;
  wire                    dma_rd_err_ready;
  wire [  CSH_ERRK_W-1:0] dma_rd_err_kind;
  wire [ CSH_HADDR_W-1:0] dma_rd_err_addr;
  wire [   CSH_CTX_W-1:0] dma_rd_err_ctx;
  wire [  CSH_RESP_W-1:0] dma_rd_err_resp;
  wire                    dma_rd_idle;

  csh_dma_rd u_rd (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cmd_ctx_err           (cmd_ctx_err),
    .m_axi_host_arvalid    (m_axi_host_arvalid),
    .m_axi_host_arready    (m_axi_host_arready),
    .m_axi_host_arid       (m_axi_host_arid),
    .m_axi_host_araddr     (m_axi_host_araddr),
    .m_axi_host_arlen      (m_axi_host_arlen),
    .m_axi_host_arsize     (m_axi_host_arsize),
    .m_axi_host_arburst    (m_axi_host_arburst),
    .m_axi_host_rvalid     (m_axi_host_rvalid),
    .m_axi_host_rready     (m_axi_host_rready),
    .m_axi_host_rid        (m_axi_host_rid),
    .m_axi_host_rdata      (m_axi_host_rdata),
    .m_axi_host_rresp      (m_axi_host_rresp),
    .m_axi_host_rlast      (m_axi_host_rlast),
    .m_axi_buf_awvalid     (m_axi_buf_awvalid),
    .m_axi_buf_awready     (m_axi_buf_awready),
    .m_axi_buf_awaddr      (m_axi_buf_awaddr),
    .m_axi_buf_awlen       (m_axi_buf_awlen),
    .m_axi_buf_awsize      (m_axi_buf_awsize),
    .m_axi_buf_awburst     (m_axi_buf_awburst),
    .m_axi_buf_wvalid      (m_axi_buf_wvalid),
    .m_axi_buf_wready      (m_axi_buf_wready),
    .m_axi_buf_wdata       (m_axi_buf_wdata),
    .m_axi_buf_wstrb       (m_axi_buf_wstrb),
    .m_axi_buf_wlast       (m_axi_buf_wlast),
    .m_axi_buf_bvalid      (m_axi_buf_bvalid),
    .m_axi_buf_bready      (m_axi_buf_bready),
    .m_axi_buf_bresp       (m_axi_buf_bresp),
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
    .dma_fetch_rsp_valid   (dma_fetch_rsp_valid),
    .dma_prp_rsp_valid     (dma_prp_rsp_valid),
    .dma_rsp_cookie        (dma_rsp_cookie),
    .dma_rsp_beat          (dma_rsp_beat),
    .dma_rsp_data          (dma_rsp_data),
    .dma_rsp_err           (dma_rsp_err),
    .dma_rsp_last          (dma_rsp_last),
    .dma_rd_chunk_valid    (dma_rd_chunk_valid),
    .dma_rd_chunk_ready    (dma_rd_chunk_ready),
    .dma_rd_chunk_ctx      (prp_chunk_ctx),
    .dma_rd_chunk_chunk    (prp_chunk_chunk),
    .dma_rd_chunk_buf_addr (prp_chunk_buf_addr),
    .dma_rd_chunk_nbytes   (prp_chunk_nbytes),
    .dma_rd_chunk_fw       (prp_chunk_fw),
    .dma_rd_chunk_skip     (prp_chunk_skip),
    .dma_rd_chunk_status   (prp_chunk_status),
    .dma_rd_chunk_seg0_addr(prp_chunk_seg0_addr),
    .dma_rd_chunk_seg0_len (prp_chunk_seg0_len),
    .dma_rd_chunk_seg1_addr(prp_chunk_seg1_addr),
    .dma_rd_ret_valid      (dma_rd_ret_valid),
    .dma_rd_ret_ready      (dma_rd_ret_ready),
    .dma_rd_ret_ctx        (dma_rd_ret_ctx),
    .dma_rd_ret_chunk      (dma_rd_ret_chunk),
    .dma_rd_ret_buf_addr   (dma_rd_ret_buf_addr),
    .dma_rd_ret_fw         (dma_rd_ret_fw),
    .dma_rd_ret_status     (dma_rd_ret_status),
    .dma_rd_err_valid      (dma_rd_err_valid),
    .dma_rd_err_ready      (dma_rd_err_ready),
    .dma_rd_err_kind       (dma_rd_err_kind),
    .dma_rd_err_addr       (dma_rd_err_addr),
    .dma_rd_err_ctx        (dma_rd_err_ctx),
    .dma_rd_err_resp       (dma_rd_err_resp),
    .dma_rd_idle           (dma_rd_idle)
  );

  // ----------------------------------------------------------------------------
  // Write mover: buffer to host writes, CQ entries and MSI-X
  // ----------------------------------------------------------------------------
  wire                    dma_wr_ret_valid;
  wire                    dma_wr_ret_ready;
  wire [   CSH_CTX_W-1:0] dma_wr_ret_ctx;
  wire [ CSH_CHUNK_W-1:0] dma_wr_ret_chunk;
  wire [  CSH_BUF_AW-1:0] dma_wr_ret_buf_addr;
  wire                    dma_wr_ret_fw;
  wire [CSH_STATUS_W-1:0] dma_wr_ret_status;
  wire                    dma_wr_err_valid;
  wire                    dma_wr_err_ready;
  wire [  CSH_ERRK_W-1:0] dma_wr_err_kind;
  wire [ CSH_HADDR_W-1:0] dma_wr_err_addr;
  wire [   CSH_CTX_W-1:0] dma_wr_err_ctx;
  wire [  CSH_RESP_W-1:0] dma_wr_err_resp;
  wire                    dma_wr_idle;

  csh_dma_wr u_wr (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cmd_ctx_err           (cmd_ctx_err),
    .m_axi_host_awvalid    (m_axi_host_awvalid),
    .m_axi_host_awready    (m_axi_host_awready),
    .m_axi_host_awid       (m_axi_host_awid),
    .m_axi_host_awaddr     (m_axi_host_awaddr),
    .m_axi_host_awlen      (m_axi_host_awlen),
    .m_axi_host_awsize     (m_axi_host_awsize),
    .m_axi_host_awburst    (m_axi_host_awburst),
    .m_axi_host_wvalid     (m_axi_host_wvalid),
    .m_axi_host_wready     (m_axi_host_wready),
    .m_axi_host_wdata      (m_axi_host_wdata),
    .m_axi_host_wstrb      (m_axi_host_wstrb),
    .m_axi_host_wlast      (m_axi_host_wlast),
    .m_axi_host_bvalid     (m_axi_host_bvalid),
    .m_axi_host_bready     (m_axi_host_bready),
    .m_axi_host_bid        (m_axi_host_bid),
    .m_axi_host_bresp      (m_axi_host_bresp),
    .m_axi_buf_arvalid     (m_axi_buf_arvalid),
    .m_axi_buf_arready     (m_axi_buf_arready),
    .m_axi_buf_araddr      (m_axi_buf_araddr),
    .m_axi_buf_arlen       (m_axi_buf_arlen),
    .m_axi_buf_arsize      (m_axi_buf_arsize),
    .m_axi_buf_arburst     (m_axi_buf_arburst),
    .m_axi_buf_rvalid      (m_axi_buf_rvalid),
    .m_axi_buf_rready      (m_axi_buf_rready),
    .m_axi_buf_rdata       (m_axi_buf_rdata),
    .m_axi_buf_rresp       (m_axi_buf_rresp),
    .m_axi_buf_rlast       (m_axi_buf_rlast),
    .dma_wr_chunk_valid    (dma_wr_chunk_valid),
    .dma_wr_chunk_ready    (dma_wr_chunk_ready),
    .dma_wr_chunk_ctx      (prp_chunk_ctx),
    .dma_wr_chunk_chunk    (prp_chunk_chunk),
    .dma_wr_chunk_buf_addr (prp_chunk_buf_addr),
    .dma_wr_chunk_nbytes   (prp_chunk_nbytes),
    .dma_wr_chunk_fw       (prp_chunk_fw),
    .dma_wr_chunk_skip     (prp_chunk_skip),
    .dma_wr_chunk_status   (prp_chunk_status),
    .dma_wr_chunk_seg0_addr(prp_chunk_seg0_addr),
    .dma_wr_chunk_seg0_len (prp_chunk_seg0_len),
    .dma_wr_chunk_seg1_addr(prp_chunk_seg1_addr),
    .dma_wr_ret_valid      (dma_wr_ret_valid),
    .dma_wr_ret_ready      (dma_wr_ret_ready),
    .dma_wr_ret_ctx        (dma_wr_ret_ctx),
    .dma_wr_ret_chunk      (dma_wr_ret_chunk),
    .dma_wr_ret_buf_addr   (dma_wr_ret_buf_addr),
    .dma_wr_ret_fw         (dma_wr_ret_fw),
    .dma_wr_ret_status     (dma_wr_ret_status),
    .dma_wr_err_valid      (dma_wr_err_valid),
    .dma_wr_err_ready      (dma_wr_err_ready),
    .dma_wr_err_kind       (dma_wr_err_kind),
    .dma_wr_err_addr       (dma_wr_err_addr),
    .dma_wr_err_ctx        (dma_wr_err_ctx),
    .dma_wr_err_resp       (dma_wr_err_resp),
    .cpl_cqe_valid         (cpl_cqe_valid),
    .cpl_cqe_ready         (cpl_cqe_ready),
    .cpl_cqe_addr          (cpl_cqe_addr),
    .cpl_cqe_data          (cpl_cqe_data),
    .irq_token_valid       (irq_token_valid),
    .irq_token_ready       (irq_token_ready),
    .irq_token_vector      (irq_token_vector),
    .dma_lookup_valid      (dma_lookup_valid),
    .dma_lookup_vector     (dma_lookup_vector),
    .irq_lookup_valid      (irq_lookup_valid),
    .irq_lookup_send       (irq_lookup_send),
    .irq_lookup_addr       (irq_lookup_addr),
    .irq_lookup_data       (irq_lookup_data),
    .dma_msix_issued       (dma_msix_issued),
    .dma_msix_done         (dma_msix_done),
    .dma_fatal             (dma_fatal),
    .dma_wr_idle           (dma_wr_idle)
  );

  // ----------------------------------------------------------------------------
  // Chunk steering, return and error merge
  // ----------------------------------------------------------------------------
  csh_dma_ret u_ret (
    .clk                (clk),
    .rst_n              (rst_n),
    .prp_chunk_valid    (prp_chunk_valid),
    .prp_chunk_ready    (prp_chunk_ready),
    .prp_chunk_dir      (prp_chunk_dir),
    .dma_rd_chunk_valid (dma_rd_chunk_valid),
    .dma_rd_chunk_ready (dma_rd_chunk_ready),
    .dma_wr_chunk_valid (dma_wr_chunk_valid),
    .dma_wr_chunk_ready (dma_wr_chunk_ready),
    .dma_rd_ret_valid   (dma_rd_ret_valid),
    .dma_rd_ret_ready   (dma_rd_ret_ready),
    .dma_rd_ret_ctx     (dma_rd_ret_ctx),
    .dma_rd_ret_chunk   (dma_rd_ret_chunk),
    .dma_rd_ret_buf_addr(dma_rd_ret_buf_addr),
    .dma_rd_ret_fw      (dma_rd_ret_fw),
    .dma_rd_ret_status  (dma_rd_ret_status),
    .dma_wr_ret_valid   (dma_wr_ret_valid),
    .dma_wr_ret_ready   (dma_wr_ret_ready),
    .dma_wr_ret_ctx     (dma_wr_ret_ctx),
    .dma_wr_ret_chunk   (dma_wr_ret_chunk),
    .dma_wr_ret_buf_addr(dma_wr_ret_buf_addr),
    .dma_wr_ret_fw      (dma_wr_ret_fw),
    .dma_wr_ret_status  (dma_wr_ret_status),
    .dma_rd_err_valid   (dma_rd_err_valid),
    .dma_rd_err_ready   (dma_rd_err_ready),
    .dma_rd_err_kind    (dma_rd_err_kind),
    .dma_rd_err_addr    (dma_rd_err_addr),
    .dma_rd_err_ctx     (dma_rd_err_ctx),
    .dma_rd_err_resp    (dma_rd_err_resp),
    .dma_wr_err_valid   (dma_wr_err_valid),
    .dma_wr_err_ready   (dma_wr_err_ready),
    .dma_wr_err_kind    (dma_wr_err_kind),
    .dma_wr_err_addr    (dma_wr_err_addr),
    .dma_wr_err_ctx     (dma_wr_err_ctx),
    .dma_wr_err_resp    (dma_wr_err_resp),
    .dma_rd_idle        (dma_rd_idle),
    .dma_wr_idle        (dma_wr_idle),
    .dma_ret_valid      (dma_ret_valid),
    .dma_ret_ready      (dma_ret_ready),
    .dma_ret_ctx        (dma_ret_ctx),
    .dma_ret_chunk      (dma_ret_chunk),
    .dma_ret_dir        (dma_ret_dir),
    .dma_ret_buf_addr   (dma_ret_buf_addr),
    .dma_ret_fw         (dma_ret_fw),
    .dma_ret_status     (dma_ret_status),
    .dma_err_valid      (dma_err_valid),
    .dma_err_kind       (dma_err_kind),
    .dma_err_addr       (dma_err_addr),
    .dma_err_ctx        (dma_err_ctx),
    .dma_err_resp       (dma_err_resp),
    .dma_idle           (dma_idle)
  );

endmodule
