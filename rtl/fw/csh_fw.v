// ============================================================================
// csh_fw.v
// Firmware mailbox, aborts and events
// ============================================================================

module csh_fw #(
  parameter NUM_QUEUES = 33,
  parameter NUM_CTX    = 256
) (
  clk,
  rst_n,
  apb_psel,
  apb_penable,
  apb_pwrite,
  apb_paddr,
  apb_pwdata,
  apb_pready,
  apb_prdata,
  apb_pslverr,
  fw_irq,
  fw_msixrd_valid,
  fw_msixrd_addr,
  fw_qctx_valid,
  fw_qctx_op,
  fw_qctx_qid,
  fw_qctx_base,
  fw_qctx_qsize,
  fw_qctx_cqid,
  fw_qctx_prio,
  fw_qctx_iv,
  fw_qctx_ien,
  fw_qctx_thr,
  fw_qctx_time,
  fw_qctx_cd,
  fw_shutdown_ack,
  fw_arb_burst,
  fw_arb_lpw,
  fw_arb_mpw,
  fw_arb_hpw,
  fw_ns_active,
  fw_ns_lba4k,
  fw_ns_size_flat,
  fw_abort_armed,
  fw_abort_sqid_flat,
  fw_abort_cid_flat,
  fw_abort_seq_flat,
  prp_mbox_ready,
  fw_dma_valid,
  fw_dma_ctx,
  fw_dma_chunk,
  fw_dma_total_len,
  fw_dma_nbytes,
  fw_dma_buf_addr,
  fw_dma_dir,
  fw_cpl_valid,
  fw_cpl_ctx,
  fw_cpl_status,
  fw_cpl_dw0,
  fw_cpl_dw1,
  fw_cpl_nreq,
  cmd_dmaret_ready,
  fw_beabort_valid,
  fw_beabort_kind,
  fw_beabort_sqid,
  fw_beabort_cid,
  fw_beabort_seq,
  fw_befence_pend,
  fw_agg_tick,
  fw_msixrd_ready,
  irq_msixrd_valid,
  irq_msixrd_rdata,
  fw_qctx_ready,
  qctx_fw_done_valid,
  qctx_fw_done_result,
  qctx_sq_valid,
  qctx_cq_valid,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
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
  fetch_seq_next,
  prp_mbox_valid,
  prp_mbox_ctx,
  prp_mbox_sqid,
  prp_mbox_seq,
  prp_mbox_sqe,
  fw_dma_ready,
  fw_cpl_ready,
  cmd_fw_stray_valid,
  cmd_fw_stray_ctx,
  cmd_fw_abort_valid,
  cmd_fw_abort_mask,
  cmd_fw_abort_result,
  cmd_dmaret_valid,
  cmd_dmaret_ctx,
  cmd_dmaret_chunk,
  cmd_dmaret_status,
  fw_beabort_ready,
  dma_err_valid,
  dma_err_kind,
  dma_err_addr,
  dma_err_ctx,
  dma_err_resp
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_apb_map.vh"
  `include "csh_fw_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [CSH_APB_AW-1:0] apb_paddr;
  input wire [CSH_REG_W-1:0] apb_pwdata;
  output wire apb_pready;
  output wire [CSH_REG_W-1:0] apb_prdata;
  output wire apb_pslverr;
  output wire fw_irq;

  output wire fw_msixrd_valid;
  output wire [CSH_MSIX_AW-1:0] fw_msixrd_addr;
  output wire fw_qctx_valid;
  output wire [CSH_QOP_W-1:0] fw_qctx_op;
  output wire [CSH_QID_W-1:0] fw_qctx_qid;
  output wire [CSH_HADDR_W-1:0] fw_qctx_base;
  output wire [CSH_QPTR_W-1:0] fw_qctx_qsize;
  output wire [CSH_QID_W-1:0] fw_qctx_cqid;
  output wire [CSH_PRIO_W-1:0] fw_qctx_prio;
  output wire [CSH_IV_W-1:0] fw_qctx_iv;
  output wire fw_qctx_ien;
  output wire [CSH_AGG_W-1:0] fw_qctx_thr;
  output wire [CSH_AGG_W-1:0] fw_qctx_time;
  output wire fw_qctx_cd;
  output wire fw_shutdown_ack;
  output wire [CSH_AB_W-1:0] fw_arb_burst;
  output wire [CSH_WEIGHT_W-1:0] fw_arb_lpw;
  output wire [CSH_WEIGHT_W-1:0] fw_arb_mpw;
  output wire [CSH_WEIGHT_W-1:0] fw_arb_hpw;
  output wire [CSH_NUM_NS-1:0] fw_ns_active;
  output wire [CSH_NUM_NS-1:0] fw_ns_lba4k;
  output wire [CSH_NUM_NS*CSH_LBA_W-1:0] fw_ns_size_flat;
  output wire [CSH_ABORT_SLOTS-1:0] fw_abort_armed;
  output wire [CSH_ABORT_SLOTS*CSH_QID_W-1:0] fw_abort_sqid_flat;
  output wire [CSH_ABORT_SLOTS*16-1:0] fw_abort_cid_flat;
  output wire [CSH_ABORT_SLOTS*CSH_SEQ_W-1:0] fw_abort_seq_flat;
  output wire prp_mbox_ready;
  output wire fw_dma_valid;
  output wire [CSH_CTX_W-1:0] fw_dma_ctx;
  output wire [CSH_CHUNK_W-1:0] fw_dma_chunk;
  output wire [CSH_XFER_W-1:0] fw_dma_total_len;
  output wire [CSH_CHUNK_LEN_W-1:0] fw_dma_nbytes;
  output wire [CSH_BUF_AW-1:0] fw_dma_buf_addr;
  output wire fw_dma_dir;
  output wire fw_cpl_valid;
  output wire [CSH_CTX_W-1:0] fw_cpl_ctx;
  output wire [CSH_STATUS_W-1:0] fw_cpl_status;
  output wire [CSH_DW_W-1:0] fw_cpl_dw0;
  output wire [CSH_DW_W-1:0] fw_cpl_dw1;
  output wire [CSH_SLOTCNT_W-1:0] fw_cpl_nreq;
  output wire cmd_dmaret_ready;
  output wire fw_beabort_valid;
  output wire [CSH_ABK_W-1:0] fw_beabort_kind;
  output wire [CSH_QID_W-1:0] fw_beabort_sqid;
  output wire [CSH_CID_W-1:0] fw_beabort_cid;
  output wire [CSH_SEQ_W-1:0] fw_beabort_seq;
  output wire fw_befence_pend;
  output wire [CSH_TICK_W-1:0] fw_agg_tick;

  input wire fw_msixrd_ready;
  input wire irq_msixrd_valid;
  input wire [CSH_DW_W-1:0] irq_msixrd_rdata;
  input wire fw_qctx_ready;
  input wire qctx_fw_done_valid;
  input wire [CSH_QRES_W-1:0] qctx_fw_done_result;
  input wire [NUM_QUEUES-1:0] qctx_sq_valid;
  input wire [NUM_QUEUES-1:0] qctx_cq_valid;
  input wire qctx_evt_valid;
  input wire [CSH_QOP_W-1:0] qctx_evt_op;
  input wire [CSH_QID_W-1:0] qctx_evt_qid;
  input wire regs_ctrl_stop;
  input wire [CSH_REG_W-1:0] regs_cc;
  input wire regs_fw_evt_valid;
  input wire [CSH_CEVT_W-1:0] regs_fw_evt_code;
  input wire regs_fw_shn_normal;
  input wire regs_fw_dberr_valid;
  input wire regs_fw_dberr_sq;
  input wire [CSH_QID_W-1:0] regs_fw_dberr_qid;
  input wire [CSH_REG_W-1:0] regs_fw_dberr_value;
  input wire [CSH_DBERR_W-1:0] regs_fw_dberr_reason;
  input wire [CSH_SEQ_W-1:0] fetch_seq_next;
  input wire prp_mbox_valid;
  input wire [CSH_CTX_W-1:0] prp_mbox_ctx;
  input wire [CSH_QID_W-1:0] prp_mbox_sqid;
  input wire [CSH_SEQ_W-1:0] prp_mbox_seq;
  input wire [CSH_SQE_W-1:0] prp_mbox_sqe;
  input wire fw_dma_ready;
  input wire fw_cpl_ready;
  input wire cmd_fw_stray_valid;
  input wire [CSH_CTX_W-1:0] cmd_fw_stray_ctx;
  input wire cmd_fw_abort_valid;
  input wire [CSH_ABORT_SLOTS-1:0] cmd_fw_abort_mask;
  input wire cmd_fw_abort_result;
  input wire cmd_dmaret_valid;
  input wire [CSH_CTX_W-1:0] cmd_dmaret_ctx;
  input wire [CSH_CHUNK_W-1:0] cmd_dmaret_chunk;
  input wire [CSH_STATUS_W-1:0] cmd_dmaret_status;
  input wire fw_beabort_ready;
  input wire dma_err_valid;
  input wire [CSH_ERRK_W-1:0] dma_err_kind;
  input wire [CSH_HADDR_W-1:0] dma_err_addr;
  input wire [CSH_CTX_W-1:0] dma_err_ctx;
  input wire [CSH_RESP_W-1:0] dma_err_resp;

  // ----------------------------------------------------------------------------
  // APB front end
  // ----------------------------------------------------------------------------
  wire                  fw_bus_acc;
  wire                  fw_bus_write;
  wire [CSH_APB_AW-1:2] fw_bus_addr;
  wire [ CSH_REG_W-1:0] fw_bus_wdata;
  wire                  fw_bus_wr;
  wire                  fw_bus_hold;
  wire [ CSH_REG_W-1:0] fw_bus_rdata;

  wire                  fw_qop_hold;
  wire                  fw_mbox_hold;
  wire                  fw_xfer_hold;
  wire                  fw_abt_hold;

  wire [ CSH_REG_W-1:0] fw_cfg_rdata;
  wire [ CSH_REG_W-1:0] fw_evt_rdata;
  wire [ CSH_REG_W-1:0] fw_qop_rdata;
  wire [ CSH_REG_W-1:0] fw_mbox_rdata;
  wire [ CSH_REG_W-1:0] fw_xfer_rdata;
  wire [ CSH_REG_W-1:0] fw_abt_rdata;

  assign fw_bus_hold  = fw_qop_hold || fw_mbox_hold || fw_xfer_hold || fw_abt_hold;
  assign fw_bus_rdata = fw_cfg_rdata | fw_evt_rdata | fw_qop_rdata | fw_mbox_rdata | fw_xfer_rdata | fw_abt_rdata;

  csh_fw_apb u_apb (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_paddr   (apb_paddr),
    .apb_pwdata  (apb_pwdata),
    .apb_pready  (apb_pready),
    .apb_prdata  (apb_prdata),
    .apb_pslverr (apb_pslverr),
    .fw_bus_acc  (fw_bus_acc),
    .fw_bus_write(fw_bus_write),
    .fw_bus_addr (fw_bus_addr),
    .fw_bus_wdata(fw_bus_wdata),
    .fw_bus_wr   (fw_bus_wr),
    .fw_bus_hold (fw_bus_hold),
    .fw_bus_rdata(fw_bus_rdata)
  );

  // ----------------------------------------------------------------------------
  // Settings and namespace table
  // ----------------------------------------------------------------------------
  csh_fw_cfg u_cfg (
    .clk            (clk),
    .rst_n          (rst_n),
    .fw_bus_addr    (fw_bus_addr),
    .fw_bus_wdata   (fw_bus_wdata),
    .fw_bus_wr      (fw_bus_wr),
    .fw_cfg_rdata   (fw_cfg_rdata),
    .regs_cc        (regs_cc),
    .fw_arb_burst   (fw_arb_burst),
    .fw_arb_lpw     (fw_arb_lpw),
    .fw_arb_mpw     (fw_arb_mpw),
    .fw_arb_hpw     (fw_arb_hpw),
    .fw_agg_tick    (fw_agg_tick),
    .fw_ns_active   (fw_ns_active),
    .fw_ns_lba4k    (fw_ns_lba4k),
    .fw_ns_size_flat(fw_ns_size_flat)
  );

  // ----------------------------------------------------------------------------
  // Events
  // ----------------------------------------------------------------------------
  wire fw_mbox_nonempty;
  wire fw_mbox_held;
  wire fw_xfer_ret_nonempty;
  wire fw_qop_done;
  wire fw_abt_event;
  wire fw_abt_all_req;
  wire fw_abt_sq_pend;

  csh_fw_evt u_evt (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fw_bus_addr         (fw_bus_addr),
    .fw_bus_wdata        (fw_bus_wdata),
    .fw_bus_wr           (fw_bus_wr),
    .fw_evt_rdata        (fw_evt_rdata),
    .fw_evt_mbox         (fw_mbox_nonempty),
    .fw_evt_mbox_held    (fw_mbox_held),
    .fw_evt_dmaret       (fw_xfer_ret_nonempty),
    .fw_evt_qop_done     (fw_qop_done),
    .fw_evt_abort        (fw_abt_event),
    .fw_evt_abort_all    (fw_abt_all_req),
    .fw_irq              (fw_irq),
    .fw_shutdown_ack     (fw_shutdown_ack),
    .regs_fw_evt_valid   (regs_fw_evt_valid),
    .regs_fw_evt_code    (regs_fw_evt_code),
    .regs_fw_shn_normal  (regs_fw_shn_normal),
    .regs_fw_dberr_valid (regs_fw_dberr_valid),
    .regs_fw_dberr_sq    (regs_fw_dberr_sq),
    .regs_fw_dberr_qid   (regs_fw_dberr_qid),
    .regs_fw_dberr_value (regs_fw_dberr_value),
    .regs_fw_dberr_reason(regs_fw_dberr_reason),
    .cmd_fw_stray_valid  (cmd_fw_stray_valid),
    .dma_err_valid       (dma_err_valid),
    .dma_err_kind        (dma_err_kind),
    .dma_err_addr        (dma_err_addr),
    .dma_err_ctx         (dma_err_ctx),
    .dma_err_resp        (dma_err_resp)
  );

  // ----------------------------------------------------------------------------
  // Queue primitives
  // ----------------------------------------------------------------------------
  csh_fw_qop u_qop (
    .clk                (clk),
    .rst_n              (rst_n),
    .fw_bus_acc         (fw_bus_acc),
    .fw_bus_write       (fw_bus_write),
    .fw_bus_addr        (fw_bus_addr),
    .fw_bus_wdata       (fw_bus_wdata),
    .fw_bus_wr          (fw_bus_wr),
    .fw_qop_hold        (fw_qop_hold),
    .fw_qop_rdata       (fw_qop_rdata),
    .fw_qop_done        (fw_qop_done),
    .fw_qop_abort_pend  (fw_abt_sq_pend),
    .fw_qctx_valid      (fw_qctx_valid),
    .fw_qctx_op         (fw_qctx_op),
    .fw_qctx_qid        (fw_qctx_qid),
    .fw_qctx_base       (fw_qctx_base),
    .fw_qctx_qsize      (fw_qctx_qsize),
    .fw_qctx_cqid       (fw_qctx_cqid),
    .fw_qctx_prio       (fw_qctx_prio),
    .fw_qctx_iv         (fw_qctx_iv),
    .fw_qctx_ien        (fw_qctx_ien),
    .fw_qctx_thr        (fw_qctx_thr),
    .fw_qctx_time       (fw_qctx_time),
    .fw_qctx_cd         (fw_qctx_cd),
    .fw_qctx_ready      (fw_qctx_ready),
    .qctx_fw_done_valid (qctx_fw_done_valid),
    .qctx_fw_done_result(qctx_fw_done_result)
  );

  // ----------------------------------------------------------------------------
  // Mailbox
  // ----------------------------------------------------------------------------
  csh_fw_mbox u_mbox (
    .clk             (clk),
    .rst_n           (rst_n),
    .fw_bus_acc      (fw_bus_acc),
    .fw_bus_write    (fw_bus_write),
    .fw_bus_addr     (fw_bus_addr),
    .fw_bus_wdata    (fw_bus_wdata),
    .fw_bus_wr       (fw_bus_wr),
    .fw_mbox_hold    (fw_mbox_hold),
    .fw_mbox_rdata   (fw_mbox_rdata),
    .fw_mbox_nonempty(fw_mbox_nonempty),
    .fw_mbox_held    (fw_mbox_held),
    .prp_mbox_valid  (prp_mbox_valid),
    .prp_mbox_ready  (prp_mbox_ready),
    .prp_mbox_ctx    (prp_mbox_ctx),
    .prp_mbox_sqid   (prp_mbox_sqid),
    .prp_mbox_seq    (prp_mbox_seq),
    .prp_mbox_sqe    (prp_mbox_sqe)
  );

  // ----------------------------------------------------------------------------
  // Firmware completion and DMA
  // ----------------------------------------------------------------------------
  csh_fw_xfer u_xfer (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fw_bus_acc          (fw_bus_acc),
    .fw_bus_write        (fw_bus_write),
    .fw_bus_addr         (fw_bus_addr),
    .fw_bus_wdata        (fw_bus_wdata),
    .fw_bus_wr           (fw_bus_wr),
    .fw_xfer_hold        (fw_xfer_hold),
    .fw_xfer_rdata       (fw_xfer_rdata),
    .fw_xfer_ret_nonempty(fw_xfer_ret_nonempty),
    .fw_cpl_valid        (fw_cpl_valid),
    .fw_cpl_ready        (fw_cpl_ready),
    .fw_cpl_ctx          (fw_cpl_ctx),
    .fw_cpl_status       (fw_cpl_status),
    .fw_cpl_dw0          (fw_cpl_dw0),
    .fw_cpl_dw1          (fw_cpl_dw1),
    .fw_cpl_nreq         (fw_cpl_nreq),
    .cmd_fw_stray_valid  (cmd_fw_stray_valid),
    .cmd_fw_stray_ctx    (cmd_fw_stray_ctx),
    .fw_dma_valid        (fw_dma_valid),
    .fw_dma_ready        (fw_dma_ready),
    .fw_dma_ctx          (fw_dma_ctx),
    .fw_dma_chunk        (fw_dma_chunk),
    .fw_dma_total_len    (fw_dma_total_len),
    .fw_dma_nbytes       (fw_dma_nbytes),
    .fw_dma_buf_addr     (fw_dma_buf_addr),
    .fw_dma_dir          (fw_dma_dir),
    .cmd_dmaret_valid    (cmd_dmaret_valid),
    .cmd_dmaret_ready    (cmd_dmaret_ready),
    .cmd_dmaret_ctx      (cmd_dmaret_ctx),
    .cmd_dmaret_chunk    (cmd_dmaret_chunk),
    .cmd_dmaret_status   (cmd_dmaret_status)
  );

  // ----------------------------------------------------------------------------
  // Abort slots
  // ----------------------------------------------------------------------------
  csh_fw_abort u_abort (
    .clk                (clk),
    .rst_n              (rst_n),
    .fw_bus_acc         (fw_bus_acc),
    .fw_bus_write       (fw_bus_write),
    .fw_bus_addr        (fw_bus_addr),
    .fw_bus_wdata       (fw_bus_wdata),
    .fw_bus_wr          (fw_bus_wr),
    .fw_abt_hold        (fw_abt_hold),
    .fw_abt_rdata       (fw_abt_rdata),
    .fw_abt_event       (fw_abt_event),
    .fw_abt_all_req     (fw_abt_all_req),
    .fw_abt_sq_pend     (fw_abt_sq_pend),
    .fetch_seq_next     (fetch_seq_next),
    .qctx_evt_valid     (qctx_evt_valid),
    .qctx_evt_op        (qctx_evt_op),
    .qctx_evt_qid       (qctx_evt_qid),
    .cmd_fw_abort_valid (cmd_fw_abort_valid),
    .cmd_fw_abort_mask  (cmd_fw_abort_mask),
    .cmd_fw_abort_result(cmd_fw_abort_result),
    .fw_abort_armed     (fw_abort_armed),
    .fw_abort_sqid_flat (fw_abort_sqid_flat),
    .fw_abort_cid_flat  (fw_abort_cid_flat),
    .fw_abort_seq_flat  (fw_abort_seq_flat),
    .fw_beabort_valid   (fw_beabort_valid),
    .fw_beabort_ready   (fw_beabort_ready),
    .fw_beabort_kind    (fw_beabort_kind),
    .fw_beabort_sqid    (fw_beabort_sqid),
    .fw_beabort_cid     (fw_beabort_cid),
    .fw_beabort_seq     (fw_beabort_seq),
    .fw_befence_pend    (fw_befence_pend)
  );

  // ----------------------------------------------------------------------------
  // MSI-X window
  // ----------------------------------------------------------------------------
  // Firmware has no APB window on the MSI-X table or PBA
  assign fw_msixrd_valid = 1'b0;
  assign fw_msixrd_addr  = {CSH_MSIX_AW{1'b0}};

endmodule
