// ============================================================================
// csh_mut_bar_irq.v
// BAR0 port and interrupt unit joined for eqy
// ============================================================================

module csh_mut_bar_irq (
  clk,
  rst_n,
  s_axil_awvalid,
  s_axil_awready,
  s_axil_awaddr,
  s_axil_wvalid,
  s_axil_wready,
  s_axil_wdata,
  s_axil_wstrb,
  s_axil_bvalid,
  s_axil_bready,
  s_axil_bresp,
  s_axil_arvalid,
  s_axil_arready,
  s_axil_araddr,
  s_axil_rvalid,
  s_axil_rready,
  s_axil_rdata,
  s_axil_rresp,
  dma_msix_issued,
  dma_msix_done,
  regs_wr_reg,
  regs_wr_word,
  regs_wr_data,
  regs_rd_word,
  regs_rd_value,
  regs_db_start,
  regs_db_is_sq,
  regs_db_index,
  regs_db_value,
  regs_db_done,
  msix_enable,
  msix_fn_mask,
  fw_msixrd_ready,
  irq_msixrd_valid,
  irq_msixrd_rdata,
  irq_qrd_valid,
  irq_qrd_qid,
  cpl_irq_ready,
  irq_token_valid,
  irq_token_vector,
  irq_lookup_valid,
  irq_lookup_send,
  irq_lookup_addr,
  irq_lookup_data,
  fw_msixrd_valid,
  fw_msixrd_addr,
  irq_qrd_ready,
  qctx_irq_rd_valid,
  qctx_rd_row,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  cpl_irq_valid,
  cpl_irq_cqid,
  cpl_cqe_valid,
  cpl_cqe_ready,
  irq_token_ready,
  dma_lookup_valid,
  dma_lookup_vector,
  fw_agg_tick
);

  parameter NUM_QUEUES = 33;
  parameter NUM_CTX    = 256;

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_bar0_map.vh"
  `include "csh_regs_defs.vh"

  localparam WORD_W = CSH_BAR0_AW - CSH_REGS_WORD_LSB;

  input wire clk;
  input wire rst_n;

  // ----------------------------------------------------------------------------
  // BAR0 side
  // ----------------------------------------------------------------------------
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [CSH_BAR0_AW-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [CSH_REG_W-1:0] s_axil_wdata;
  input wire [CSH_REG_W/8-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [CSH_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [CSH_BAR0_AW-1:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [CSH_REG_W-1:0] s_axil_rdata;
  output wire [CSH_RESP_W-1:0] s_axil_rresp;
  input wire [CSH_MSIX_CNT_W-1:0] dma_msix_issued;
  input wire [CSH_MSIX_CNT_W-1:0] dma_msix_done;
  output wire regs_wr_reg;
  output wire [WORD_W-1:0] regs_wr_word;
  output wire [CSH_REG_W-1:0] regs_wr_data;
  output wire [WORD_W-1:0] regs_rd_word;
  input wire [CSH_REG_W-1:0] regs_rd_value;
  output wire regs_db_start;
  output wire regs_db_is_sq;
  output wire [CSH_QID_W-1:0] regs_db_index;
  output wire [CSH_REG_W-1:0] regs_db_value;
  input wire regs_db_done;

  // ----------------------------------------------------------------------------
  // Interrupt side
  // ----------------------------------------------------------------------------
  input wire msix_enable;
  input wire msix_fn_mask;
  output wire fw_msixrd_ready;
  output wire irq_msixrd_valid;
  output wire [CSH_DW_W-1:0] irq_msixrd_rdata;
  output wire irq_qrd_valid;
  output wire [CSH_QID_W-1:0] irq_qrd_qid;
  output wire cpl_irq_ready;
  output wire irq_token_valid;
  output wire [CSH_IV_W-1:0] irq_token_vector;
  output wire irq_lookup_valid;
  output wire irq_lookup_send;
  output wire [CSH_HADDR_W-1:0] irq_lookup_addr;
  output wire [CSH_DW_W-1:0] irq_lookup_data;
  input wire fw_msixrd_valid;
  input wire [CSH_MSIX_AW-1:0] fw_msixrd_addr;
  input wire irq_qrd_ready;
  input wire qctx_irq_rd_valid;
  input wire [CSH_QROW_W-1:0] qctx_rd_row;
  input wire qctx_evt_valid;
  input wire [CSH_QOP_W-1:0] qctx_evt_op;
  input wire [CSH_QID_W-1:0] qctx_evt_qid;
  input wire cpl_irq_valid;
  input wire [CSH_QID_W-1:0] cpl_irq_cqid;
  input wire cpl_cqe_valid;
  input wire cpl_cqe_ready;
  input wire irq_token_ready;
  input wire dma_lookup_valid;
  input wire [CSH_IV_W-1:0] dma_lookup_vector;
  input wire [CSH_TICK_W-1:0] fw_agg_tick;

  // ----------------------------------------------------------------------------
  // MSI-X access path
  // ----------------------------------------------------------------------------
  wire                     regs_msix_valid;
  wire                     regs_msix_ready;
  wire                     regs_msix_write;
  wire [  CSH_MSIX_AW-1:0] regs_msix_addr;
  wire [     CSH_DW_W-1:0] regs_msix_wdata;
  wire [  CSH_REG_W/8-1:0] regs_msix_wstrb;
  wire                     irq_msix_rsp_valid;
  wire [     CSH_DW_W-1:0] irq_msix_rsp_rdata;

  csh_regs_bar #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_bar (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .regs_msix_valid   (regs_msix_valid),
    .regs_msix_ready   (regs_msix_ready),
    .regs_msix_write   (regs_msix_write),
    .regs_msix_addr    (regs_msix_addr),
    .regs_msix_wdata   (regs_msix_wdata),
    .regs_msix_wstrb   (regs_msix_wstrb),
    .irq_msix_rsp_valid(irq_msix_rsp_valid),
    .irq_msix_rsp_rdata(irq_msix_rsp_rdata),
    .dma_msix_issued   (dma_msix_issued),
    .dma_msix_done     (dma_msix_done),
    .regs_wr_reg       (regs_wr_reg),
    .regs_wr_word      (regs_wr_word),
    .regs_wr_data      (regs_wr_data),
    .regs_rd_word      (regs_rd_word),
    .regs_rd_value     (regs_rd_value),
    .regs_db_start     (regs_db_start),
    .regs_db_is_sq     (regs_db_is_sq),
    .regs_db_index     (regs_db_index),
    .regs_db_value     (regs_db_value),
    .regs_db_done      (regs_db_done)
  );

  csh_irq #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_irq (
    .clk               (clk),
    .rst_n             (rst_n),
    .msix_enable       (msix_enable),
    .msix_fn_mask      (msix_fn_mask),
    .regs_msix_ready   (regs_msix_ready),
    .irq_msix_rsp_valid(irq_msix_rsp_valid),
    .irq_msix_rsp_rdata(irq_msix_rsp_rdata),
    .fw_msixrd_ready   (fw_msixrd_ready),
    .irq_msixrd_valid  (irq_msixrd_valid),
    .irq_msixrd_rdata  (irq_msixrd_rdata),
    .irq_qrd_valid     (irq_qrd_valid),
    .irq_qrd_qid       (irq_qrd_qid),
    .cpl_irq_ready     (cpl_irq_ready),
    .irq_token_valid   (irq_token_valid),
    .irq_token_vector  (irq_token_vector),
    .irq_lookup_valid  (irq_lookup_valid),
    .irq_lookup_send   (irq_lookup_send),
    .irq_lookup_addr   (irq_lookup_addr),
    .irq_lookup_data   (irq_lookup_data),
    .regs_msix_valid   (regs_msix_valid),
    .regs_msix_write   (regs_msix_write),
    .regs_msix_addr    (regs_msix_addr),
    .regs_msix_wdata   (regs_msix_wdata),
    .regs_msix_wstrb   (regs_msix_wstrb),
    .fw_msixrd_valid   (fw_msixrd_valid),
    .fw_msixrd_addr    (fw_msixrd_addr),
    .irq_qrd_ready     (irq_qrd_ready),
    .qctx_irq_rd_valid (qctx_irq_rd_valid),
    .qctx_rd_row       (qctx_rd_row),
    .qctx_evt_valid    (qctx_evt_valid),
    .qctx_evt_op       (qctx_evt_op),
    .qctx_evt_qid      (qctx_evt_qid),
    .cpl_irq_valid     (cpl_irq_valid),
    .cpl_irq_cqid      (cpl_irq_cqid),
    .cpl_cqe_valid     (cpl_cqe_valid),
    .cpl_cqe_ready     (cpl_cqe_ready),
    .irq_token_ready   (irq_token_ready),
    .dma_lookup_valid  (dma_lookup_valid),
    .dma_lookup_vector (dma_lookup_vector),
    .fw_agg_tick       (fw_agg_tick)
  );

endmodule
