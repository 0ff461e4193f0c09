// ============================================================================
// csh_regs.v
// BAR0 registers and doorbells
// ============================================================================

module csh_regs #(
  parameter NUM_QUEUES = 33,
  parameter NUM_CTX    = 256
) (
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
  regs_msix_valid,
  regs_msix_write,
  regs_msix_addr,
  regs_msix_wdata,
  regs_msix_wstrb,
  regs_qctx_valid,
  regs_qctx_op,
  regs_qctx_qid,
  regs_qctx_base,
  regs_qctx_qsize,
  regs_qctx_cqid,
  regs_qctx_prio,
  regs_qctx_iv,
  regs_qctx_ien,
  regs_qctx_thr,
  regs_qctx_time,
  regs_qctx_cd,
  regs_qrd_valid,
  regs_qrd_qid,
  regs_sqt_rd_data,
  regs_sq_db_valid,
  regs_sq_db_qid,
  regs_cq_db_valid,
  regs_cq_db_qid,
  regs_cq_db_value,
  regs_fetch_enable,
  regs_arb_wrr,
  regs_ctrl_stop,
  regs_cc,
  regs_fw_evt_valid,
  regs_fw_evt_code,
  regs_fw_shn_normal,
  regs_fw_dberr_valid,
  regs_fw_dberr_sq,
  regs_fw_dberr_qid,
  regs_fw_dberr_value,
  regs_fw_dberr_reason,
  regs_msix_ready,
  irq_msix_rsp_valid,
  irq_msix_rsp_rdata,
  dma_msix_issued,
  dma_msix_done,
  regs_qctx_ready,
  qctx_regs_done_valid,
  qctx_regs_done_result,
  regs_qrd_ready,
  qctx_regs_rd_valid,
  qctx_rd_row,
  qctx_sq_valid,
  qctx_cq_valid,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  fetch_sqt_rd_valid,
  fetch_sqt_rd_qid,
  regs_cq_db_ready,
  cpl_cq_db_done_valid,
  cpl_cq_db_done_ok,
  fw_shutdown_ack,
  fetch_idle,
  cmd_idle,
  cmd_hw_idle,
  cmd_mbox_taken,
  dma_idle,
  cpl_idle,
  cmd_init_done,
  fetch_fatal,
  dma_fatal
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_bar0_map.vh"
  `include "csh_regs_defs.vh"

  input wire clk;
  input wire rst_n;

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

  output wire regs_msix_valid;
  output wire regs_msix_write;
  output wire [CSH_MSIX_AW-1:0] regs_msix_addr;
  output wire [CSH_DW_W-1:0] regs_msix_wdata;
  output wire [CSH_REG_W/8-1:0] regs_msix_wstrb;
  output wire regs_qctx_valid;
  output wire [CSH_QOP_W-1:0] regs_qctx_op;
  output wire [CSH_QID_W-1:0] regs_qctx_qid;
  output wire [CSH_HADDR_W-1:0] regs_qctx_base;
  output wire [CSH_QPTR_W-1:0] regs_qctx_qsize;
  output wire [CSH_QID_W-1:0] regs_qctx_cqid;
  output wire [CSH_PRIO_W-1:0] regs_qctx_prio;
  output wire [CSH_IV_W-1:0] regs_qctx_iv;
  output wire regs_qctx_ien;
  output wire [CSH_AGG_W-1:0] regs_qctx_thr;
  output wire [CSH_AGG_W-1:0] regs_qctx_time;
  output wire regs_qctx_cd;
  output wire regs_qrd_valid;
  output wire [CSH_QID_W-1:0] regs_qrd_qid;
  output wire [CSH_QPTR_W-1:0] regs_sqt_rd_data;
  output wire regs_sq_db_valid;
  output wire [CSH_QID_W-1:0] regs_sq_db_qid;
  output wire regs_cq_db_valid;
  output wire [CSH_QID_W-1:0] regs_cq_db_qid;
  output wire [CSH_QPTR_W-1:0] regs_cq_db_value;
  output wire regs_fetch_enable;
  output wire regs_arb_wrr;
  output wire regs_ctrl_stop;
  output wire [CSH_REG_W-1:0] regs_cc;
  output wire regs_fw_evt_valid;
  output wire [CSH_CEVT_W-1:0] regs_fw_evt_code;
  output wire regs_fw_shn_normal;
  output wire regs_fw_dberr_valid;
  output wire regs_fw_dberr_sq;
  output wire [CSH_QID_W-1:0] regs_fw_dberr_qid;
  output wire [CSH_REG_W-1:0] regs_fw_dberr_value;
  output wire [CSH_DBERR_W-1:0] regs_fw_dberr_reason;

  input wire regs_msix_ready;
  input wire irq_msix_rsp_valid;
  input wire [CSH_DW_W-1:0] irq_msix_rsp_rdata;
  input wire [CSH_MSIX_CNT_W-1:0] dma_msix_issued;
  input wire [CSH_MSIX_CNT_W-1:0] dma_msix_done;
  input wire regs_qctx_ready;
  input wire qctx_regs_done_valid;
  input wire [CSH_QRES_W-1:0] qctx_regs_done_result;
  input wire regs_qrd_ready;
  input wire qctx_regs_rd_valid;
  input wire [CSH_QROW_W-1:0] qctx_rd_row;
  input wire [NUM_QUEUES-1:0] qctx_sq_valid;
  input wire [NUM_QUEUES-1:0] qctx_cq_valid;
  input wire qctx_evt_valid;
  input wire [CSH_QOP_W-1:0] qctx_evt_op;
  input wire [CSH_QID_W-1:0] qctx_evt_qid;
  input wire fetch_sqt_rd_valid;
  input wire [CSH_QID_W-1:0] fetch_sqt_rd_qid;
  input wire regs_cq_db_ready;
  input wire cpl_cq_db_done_valid;
  input wire cpl_cq_db_done_ok;
  input wire fw_shutdown_ack;
  input wire fetch_idle;
  input wire cmd_idle;
  input wire cmd_hw_idle;
  input wire cmd_mbox_taken;
  input wire dma_idle;
  input wire cpl_idle;
  input wire cmd_init_done;
  input wire fetch_fatal;
  input wire dma_fatal;

  localparam WORD_W = CSH_BAR0_AW - CSH_REGS_WORD_LSB;

  // ----------------------------------------------------------------------------
  // Controller register fields
  // ----------------------------------------------------------------------------
  wire                            regs_cc_en;
  wire [   CSH_BAR0_CC_CSS_W-1:0] regs_cc_css;
  wire [   CSH_BAR0_CC_MPS_W-1:0] regs_cc_mps;
  wire [   CSH_BAR0_CC_AMS_W-1:0] regs_cc_ams;
  wire [   CSH_BAR0_CC_SHN_W-1:0] regs_cc_shn;
  wire [ CSH_BAR0_AQA_ASQS_W-1:0] regs_aqa_asqs;
  wire [ CSH_BAR0_AQA_ACQS_W-1:0] regs_aqa_acqs;
  wire [  CSH_BAR0_AQ_BASE_W-1:0] regs_asq_base;
  wire [  CSH_BAR0_AQ_BASE_W-1:0] regs_acq_base;

  wire                            regs_csts_rdy;
  wire                            regs_csts_cfs;
  wire [CSH_BAR0_CSTS_SHST_W-1:0] regs_csts_shst;
  wire                            regs_sq_db_ok;

  // ----------------------------------------------------------------------------
  // BAR0 port
  // ----------------------------------------------------------------------------
  wire                            regs_wr_reg;
  wire [              WORD_W-1:0] regs_wr_word;
  wire [           CSH_REG_W-1:0] regs_wr_data;
  wire [              WORD_W-1:0] regs_rd_word;
  wire [           CSH_REG_W-1:0] regs_rd_value;
  wire                            regs_db_start;
  wire                            regs_db_is_sq;
  wire [           CSH_QID_W-1:0] regs_db_index;
  wire [           CSH_REG_W-1:0] regs_db_value;
  wire                            regs_db_done;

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

  // ----------------------------------------------------------------------------
  // Controller registers
  // ----------------------------------------------------------------------------
  csh_regs_cfg u_cfg (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_wr_reg   (regs_wr_reg),
    .regs_wr_word  (regs_wr_word),
    .regs_wr_data  (regs_wr_data),
    .regs_rd_word  (regs_rd_word),
    .regs_rd_value (regs_rd_value),
    .regs_csts_rdy (regs_csts_rdy),
    .regs_csts_cfs (regs_csts_cfs),
    .regs_csts_shst(regs_csts_shst),
    .regs_cc_en    (regs_cc_en),
    .regs_cc_css   (regs_cc_css),
    .regs_cc_mps   (regs_cc_mps),
    .regs_cc_ams   (regs_cc_ams),
    .regs_cc_shn   (regs_cc_shn),
    .regs_aqa_asqs (regs_aqa_asqs),
    .regs_aqa_acqs (regs_aqa_acqs),
    .regs_asq_base (regs_asq_base),
    .regs_acq_base (regs_acq_base),
    .regs_cc       (regs_cc),
    .regs_arb_wrr  (regs_arb_wrr)
  );

  // ----------------------------------------------------------------------------
  // Controller sequence
  // ----------------------------------------------------------------------------
  csh_regs_ctrl u_ctrl (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_cc_en           (regs_cc_en),
    .regs_cc_css          (regs_cc_css),
    .regs_cc_mps          (regs_cc_mps),
    .regs_cc_ams          (regs_cc_ams),
    .regs_cc_shn          (regs_cc_shn),
    .regs_aqa_asqs        (regs_aqa_asqs),
    .regs_aqa_acqs        (regs_aqa_acqs),
    .regs_asq_base        (regs_asq_base),
    .regs_acq_base        (regs_acq_base),
    .regs_csts_rdy        (regs_csts_rdy),
    .regs_csts_cfs        (regs_csts_cfs),
    .regs_csts_shst       (regs_csts_shst),
    .regs_sq_db_ok        (regs_sq_db_ok),
    .regs_fetch_enable    (regs_fetch_enable),
    .regs_ctrl_stop       (regs_ctrl_stop),
    .regs_fw_evt_valid    (regs_fw_evt_valid),
    .regs_fw_evt_code     (regs_fw_evt_code),
    .regs_fw_shn_normal   (regs_fw_shn_normal),
    .regs_qctx_valid      (regs_qctx_valid),
    .regs_qctx_op         (regs_qctx_op),
    .regs_qctx_qid        (regs_qctx_qid),
    .regs_qctx_base       (regs_qctx_base),
    .regs_qctx_qsize      (regs_qctx_qsize),
    .regs_qctx_cqid       (regs_qctx_cqid),
    .regs_qctx_prio       (regs_qctx_prio),
    .regs_qctx_iv         (regs_qctx_iv),
    .regs_qctx_ien        (regs_qctx_ien),
    .regs_qctx_thr        (regs_qctx_thr),
    .regs_qctx_time       (regs_qctx_time),
    .regs_qctx_cd         (regs_qctx_cd),
    .regs_qctx_ready      (regs_qctx_ready),
    .qctx_regs_done_valid (qctx_regs_done_valid),
    .qctx_regs_done_result(qctx_regs_done_result),
    .fw_shutdown_ack      (fw_shutdown_ack),
    .fetch_idle           (fetch_idle),
    .cmd_idle             (cmd_idle),
    .cmd_hw_idle          (cmd_hw_idle),
    .cmd_mbox_taken       (cmd_mbox_taken),
    .dma_idle             (dma_idle),
    .cpl_idle             (cpl_idle),
    .cmd_init_done        (cmd_init_done),
    .fetch_fatal          (fetch_fatal),
    .dma_fatal            (dma_fatal)
  );

  // ----------------------------------------------------------------------------
  // Doorbells
  // ----------------------------------------------------------------------------
  csh_regs_db #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_db (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_db_start       (regs_db_start),
    .regs_db_is_sq       (regs_db_is_sq),
    .regs_db_index       (regs_db_index),
    .regs_db_value       (regs_db_value),
    .regs_db_done        (regs_db_done),
    .regs_sq_db_ok       (regs_sq_db_ok),
    .regs_qrd_valid      (regs_qrd_valid),
    .regs_qrd_qid        (regs_qrd_qid),
    .regs_qrd_ready      (regs_qrd_ready),
    .qctx_regs_rd_valid  (qctx_regs_rd_valid),
    .qctx_rd_row         (qctx_rd_row),
    .qctx_sq_valid       (qctx_sq_valid),
    .qctx_cq_valid       (qctx_cq_valid),
    .qctx_evt_valid      (qctx_evt_valid),
    .qctx_evt_op         (qctx_evt_op),
    .qctx_evt_qid        (qctx_evt_qid),
    .fetch_sqt_rd_valid  (fetch_sqt_rd_valid),
    .fetch_sqt_rd_qid    (fetch_sqt_rd_qid),
    .regs_sqt_rd_data    (regs_sqt_rd_data),
    .regs_sq_db_valid    (regs_sq_db_valid),
    .regs_sq_db_qid      (regs_sq_db_qid),
    .regs_cq_db_valid    (regs_cq_db_valid),
    .regs_cq_db_ready    (regs_cq_db_ready),
    .regs_cq_db_qid      (regs_cq_db_qid),
    .regs_cq_db_value    (regs_cq_db_value),
    .cpl_cq_db_done_valid(cpl_cq_db_done_valid),
    .cpl_cq_db_done_ok   (cpl_cq_db_done_ok),
    .regs_fw_dberr_valid (regs_fw_dberr_valid),
    .regs_fw_dberr_sq    (regs_fw_dberr_sq),
    .regs_fw_dberr_qid   (regs_fw_dberr_qid),
    .regs_fw_dberr_value (regs_fw_dberr_value),
    .regs_fw_dberr_reason(regs_fw_dberr_reason)
  );

endmodule
