// ============================================================================
// csh_nvme.v
// NVMe command and data path, top level
// ============================================================================

module csh_nvme #(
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
  apb_psel,
  apb_penable,
  apb_pwrite,
  apb_paddr,
  apb_pwdata,
  apb_pready,
  apb_prdata,
  apb_pslverr,
  be_cmd_valid,
  be_cmd_ready,
  be_cmd_ctx,
  be_cmd_opcode,
  be_cmd_nsid,
  be_cmd_slba,
  be_cmd_nlb,
  be_cmd_fua,
  be_cmd_chunks,
  be_cmd_sqid,
  be_cmd_cid,
  be_cmd_seq,
  be_abort_valid,
  be_abort_ready,
  be_abort_kind,
  be_abort_sqid,
  be_abort_cid,
  be_abort_seq,
  be_slot_valid,
  be_slot_ready,
  be_slot_ctx,
  be_slot_chunk,
  be_slot_addr,
  be_slot_err,
  be_chunk_valid,
  be_chunk_ready,
  be_chunk_ctx,
  be_chunk_chunk,
  be_chunk_addr,
  be_chunk_err,
  be_done_valid,
  be_done_ready,
  be_done_ctx,
  be_done_status,
  be_done_slots,
  msix_enable,
  msix_fn_mask,
  fw_irq
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"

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
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [CSH_APB_AW-1:0] apb_paddr;
  input wire [CSH_REG_W-1:0] apb_pwdata;
  output wire apb_pready;
  output wire [CSH_REG_W-1:0] apb_prdata;
  output wire apb_pslverr;
  output wire be_cmd_valid;
  input wire be_cmd_ready;
  output wire [CSH_CTX_W-1:0] be_cmd_ctx;
  output wire [CSH_OPC_W-1:0] be_cmd_opcode;
  output wire [CSH_NSID_W-1:0] be_cmd_nsid;
  output wire [CSH_LBA_W-1:0] be_cmd_slba;
  output wire [CSH_NLB_W-1:0] be_cmd_nlb;
  output wire be_cmd_fua;
  output wire [CSH_SLOTCNT_W-1:0] be_cmd_chunks;
  output wire [CSH_QID_W-1:0] be_cmd_sqid;
  output wire [CSH_CID_W-1:0] be_cmd_cid;
  output wire [CSH_SEQ_W-1:0] be_cmd_seq;
  output wire be_abort_valid;
  input wire be_abort_ready;
  output wire [CSH_ABK_W-1:0] be_abort_kind;
  output wire [CSH_QID_W-1:0] be_abort_sqid;
  output wire [CSH_CID_W-1:0] be_abort_cid;
  output wire [CSH_SEQ_W-1:0] be_abort_seq;
  input wire be_slot_valid;
  output wire be_slot_ready;
  input wire [CSH_CTX_W-1:0] be_slot_ctx;
  input wire [CSH_CHUNK_W-1:0] be_slot_chunk;
  input wire [CSH_BUF_AW-1:0] be_slot_addr;
  input wire be_slot_err;
  output wire be_chunk_valid;
  input wire be_chunk_ready;
  output wire [CSH_CTX_W-1:0] be_chunk_ctx;
  output wire [CSH_CHUNK_W-1:0] be_chunk_chunk;
  output wire [CSH_BUF_AW-1:0] be_chunk_addr;
  output wire be_chunk_err;
  input wire be_done_valid;
  output wire be_done_ready;
  input wire [CSH_CTX_W-1:0] be_done_ctx;
  input wire [CSH_STATUS_W-1:0] be_done_status;
  input wire [CSH_SLOTCNT_W-1:0] be_done_slots;
  input wire msix_enable;
  input wire msix_fn_mask;
  output wire fw_irq;

  // ----------------------------------------------------------------------------
  // Unit interconnect
  // ----------------------------------------------------------------------------
  wire                                 regs_msix_valid;
  wire                                 regs_msix_ready;
  wire                                 regs_msix_write;
  wire [              CSH_MSIX_AW-1:0] regs_msix_addr;
  wire [                 CSH_DW_W-1:0] regs_msix_wdata;
  wire [              CSH_REG_W/8-1:0] regs_msix_wstrb;
  wire                                 irq_msix_rsp_valid;
  wire [                 CSH_DW_W-1:0] irq_msix_rsp_rdata;
  wire                                 fw_msixrd_valid;
  wire                                 fw_msixrd_ready;
  wire [              CSH_MSIX_AW-1:0] fw_msixrd_addr;
  wire                                 irq_msixrd_valid;
  wire [                 CSH_DW_W-1:0] irq_msixrd_rdata;
  wire [           CSH_MSIX_CNT_W-1:0] dma_msix_issued;
  wire [           CSH_MSIX_CNT_W-1:0] dma_msix_done;
  wire                                 regs_qctx_valid;
  wire                                 regs_qctx_ready;
  wire [                CSH_QOP_W-1:0] regs_qctx_op;
  wire [                CSH_QID_W-1:0] regs_qctx_qid;
  wire [              CSH_HADDR_W-1:0] regs_qctx_base;
  wire [               CSH_QPTR_W-1:0] regs_qctx_qsize;
  wire [                CSH_QID_W-1:0] regs_qctx_cqid;
  wire [               CSH_PRIO_W-1:0] regs_qctx_prio;
  wire [                 CSH_IV_W-1:0] regs_qctx_iv;
  wire                                 regs_qctx_ien;
  wire [                CSH_AGG_W-1:0] regs_qctx_thr;
  wire [                CSH_AGG_W-1:0] regs_qctx_time;
  wire                                 regs_qctx_cd;
  wire                                 qctx_regs_done_valid;
  wire [               CSH_QRES_W-1:0] qctx_regs_done_result;
  wire                                 fw_qctx_valid;
  wire                                 fw_qctx_ready;
  wire [                CSH_QOP_W-1:0] fw_qctx_op;
  wire [                CSH_QID_W-1:0] fw_qctx_qid;
  wire [              CSH_HADDR_W-1:0] fw_qctx_base;
  wire [               CSH_QPTR_W-1:0] fw_qctx_qsize;
  wire [                CSH_QID_W-1:0] fw_qctx_cqid;
  wire [               CSH_PRIO_W-1:0] fw_qctx_prio;
  wire [                 CSH_IV_W-1:0] fw_qctx_iv;
  wire                                 fw_qctx_ien;
  wire [                CSH_AGG_W-1:0] fw_qctx_thr;
  wire [                CSH_AGG_W-1:0] fw_qctx_time;
  wire                                 fw_qctx_cd;
  wire                                 qctx_fw_done_valid;
  wire [               CSH_QRES_W-1:0] qctx_fw_done_result;
  wire                                 regs_qrd_valid;
  wire                                 regs_qrd_ready;
  wire [                CSH_QID_W-1:0] regs_qrd_qid;
  wire                                 qctx_regs_rd_valid;
  wire                                 fetch_qrd_valid;
  wire                                 fetch_qrd_ready;
  wire [                CSH_QID_W-1:0] fetch_qrd_qid;
  wire                                 qctx_fetch_rd_valid;
  wire                                 fetch_sqt_rd_valid;
  wire [                CSH_QID_W-1:0] fetch_sqt_rd_qid;
  wire                                 cpl_qrd_valid;
  wire                                 cpl_qrd_ready;
  wire [                CSH_QID_W-1:0] cpl_qrd_qid;
  wire                                 qctx_cpl_rd_valid;
  wire                                 irq_qrd_valid;
  wire                                 irq_qrd_ready;
  wire [                CSH_QID_W-1:0] irq_qrd_qid;
  wire                                 qctx_irq_rd_valid;
  wire [               CSH_QROW_W-1:0] qctx_rd_row;
  wire [               NUM_QUEUES-1:0] qctx_sq_valid;
  wire [               NUM_QUEUES-1:0] qctx_cq_valid;
  wire [               NUM_QUEUES-1:0] qctx_sq_deleting;
  wire                                 qctx_evt_valid;
  wire [                CSH_QOP_W-1:0] qctx_evt_op;
  wire [                CSH_QID_W-1:0] qctx_evt_qid;
  wire [               NUM_QUEUES-1:0] fetch_sq_idle;
  wire [               CSH_QPTR_W-1:0] regs_sqt_rd_data;
  wire                                 regs_sq_db_valid;
  wire [                CSH_QID_W-1:0] regs_sq_db_qid;
  wire                                 regs_cq_db_valid;
  wire [                CSH_QID_W-1:0] regs_cq_db_qid;
  wire [               CSH_QPTR_W-1:0] regs_cq_db_value;
  wire                                 regs_cq_db_ready;
  wire                                 cpl_cq_db_done_valid;
  wire                                 cpl_cq_db_done_ok;
  wire                                 regs_fetch_enable;
  wire                                 regs_arb_wrr;
  wire                                 regs_ctrl_stop;
  wire [                CSH_REG_W-1:0] regs_cc;
  wire                                 regs_fw_evt_valid;
  wire [               CSH_CEVT_W-1:0] regs_fw_evt_code;
  wire                                 regs_fw_shn_normal;
  wire                                 regs_fw_dberr_valid;
  wire                                 regs_fw_dberr_sq;
  wire [                CSH_QID_W-1:0] regs_fw_dberr_qid;
  wire [                CSH_REG_W-1:0] regs_fw_dberr_value;
  wire [              CSH_DBERR_W-1:0] regs_fw_dberr_reason;
  wire                                 fw_shutdown_ack;
  wire                                 fetch_idle;
  wire                                 cmd_idle;
  wire                                 cmd_hw_idle;
  wire                                 cmd_mbox_taken;
  wire                                 dma_idle;
  wire                                 cpl_idle;
  wire                                 cmd_init_done;
  wire                                 fetch_fatal;
  wire                                 dma_fatal;
  wire                                 fetch_hrd_valid;
  wire                                 fetch_hrd_ready;
  wire [              CSH_HADDR_W-1:0] fetch_hrd_addr;
  wire [           CSH_RD_BEATS_W-1:0] fetch_hrd_beats;
  wire [             CSH_COOKIE_W-1:0] fetch_hrd_cookie;
  wire                                 prp_hrd_valid;
  wire                                 prp_hrd_ready;
  wire [              CSH_HADDR_W-1:0] prp_hrd_addr;
  wire [           CSH_RD_BEATS_W-1:0] prp_hrd_beats;
  wire [             CSH_COOKIE_W-1:0] prp_hrd_cookie;
  wire                                 dma_fetch_rsp_valid;
  wire                                 dma_prp_rsp_valid;
  wire [             CSH_COOKIE_W-1:0] dma_rsp_cookie;
  wire [           CSH_BEAT_IDX_W-1:0] dma_rsp_beat;
  wire [              CSH_HDATA_W-1:0] dma_rsp_data;
  wire                                 dma_rsp_err;
  wire                                 dma_rsp_last;
  wire [                 CSH_AB_W-1:0] fw_arb_burst;
  wire [             CSH_WEIGHT_W-1:0] fw_arb_lpw;
  wire [             CSH_WEIGHT_W-1:0] fw_arb_mpw;
  wire [             CSH_WEIGHT_W-1:0] fw_arb_hpw;
  wire                                 cpl_free_valid;
  wire [                CSH_CTX_W-1:0] cpl_free_ctx;
  wire [                CSH_QID_W-1:0] cpl_free_sqid;
  wire                                 fetch_cmd_valid;
  wire                                 fetch_cmd_ready;
  wire [                CSH_SQE_W-1:0] fetch_cmd_sqe;
  wire [                CSH_QID_W-1:0] fetch_cmd_sqid;
  wire [                CSH_SEQ_W-1:0] fetch_cmd_seq;
  wire [               CSH_QPTR_W-1:0] fetch_cmd_slot;
  wire [                CSH_SEQ_W-1:0] fetch_seq_next;
  wire [               CSH_NUM_NS-1:0] fw_ns_active;
  wire [               CSH_NUM_NS-1:0] fw_ns_lba4k;
  wire [     CSH_NUM_NS*CSH_LBA_W-1:0] fw_ns_size_flat;
  wire [          CSH_ABORT_SLOTS-1:0] fw_abort_armed;
  wire [CSH_ABORT_SLOTS*CSH_QID_W-1:0] fw_abort_sqid_flat;
  wire [       CSH_ABORT_SLOTS*16-1:0] fw_abort_cid_flat;
  wire [CSH_ABORT_SLOTS*CSH_SEQ_W-1:0] fw_abort_seq_flat;
  wire                                 cmd_disp_valid;
  wire                                 cmd_disp_ready;
  wire [                CSH_CTX_W-1:0] cmd_disp_ctx;
  wire [                CSH_QID_W-1:0] cmd_disp_sqid;
  wire [                CSH_SEQ_W-1:0] cmd_disp_seq;
  wire                                 cmd_disp_fw;
  wire [               CSH_XFER_W-1:0] cmd_disp_len;
  wire [            CSH_SLOTCNT_W-1:0] cmd_disp_chunks;
  wire [                CSH_SQE_W-1:0] cmd_disp_sqe;
  wire                                 prp_bedesc_valid;
  wire [                CSH_CTX_W-1:0] prp_bedesc_ctx;
  wire [                CSH_OPC_W-1:0] prp_bedesc_opcode;
  wire [               CSH_NSID_W-1:0] prp_bedesc_nsid;
  wire [                CSH_LBA_W-1:0] prp_bedesc_slba;
  wire [                CSH_NLB_W-1:0] prp_bedesc_nlb;
  wire                                 prp_bedesc_fua;
  wire [            CSH_SLOTCNT_W-1:0] prp_bedesc_chunks;
  wire [                CSH_QID_W-1:0] prp_bedesc_sqid;
  wire [                CSH_CID_W-1:0] prp_bedesc_cid;
  wire [                CSH_SEQ_W-1:0] prp_bedesc_seq;
  wire                                 prp_bedesc_ready;
  wire                                 prp_mbox_valid;
  wire [                CSH_CTX_W-1:0] prp_mbox_ctx;
  wire [                CSH_QID_W-1:0] prp_mbox_sqid;
  wire [                CSH_SEQ_W-1:0] prp_mbox_seq;
  wire [                CSH_SQE_W-1:0] prp_mbox_sqe;
  wire                                 prp_mbox_ready;
  wire                                 be_tslot_valid;
  wire [                CSH_CTX_W-1:0] be_tslot_ctx;
  wire [              CSH_CHUNK_W-1:0] be_tslot_chunk;
  wire [               CSH_BUF_AW-1:0] be_tslot_addr;
  wire                                 be_tslot_err;
  wire                                 be_tslot_ready;
  wire                                 be_tdone_valid;
  wire [                CSH_CTX_W-1:0] be_tdone_ctx;
  wire [             CSH_STATUS_W-1:0] be_tdone_status;
  wire [            CSH_SLOTCNT_W-1:0] be_tdone_slots;
  wire                                 be_tdone_ready;
  wire                                 fw_dma_valid;
  wire [                CSH_CTX_W-1:0] fw_dma_ctx;
  wire [              CSH_CHUNK_W-1:0] fw_dma_chunk;
  wire [               CSH_XFER_W-1:0] fw_dma_total_len;
  wire [          CSH_CHUNK_LEN_W-1:0] fw_dma_nbytes;
  wire [               CSH_BUF_AW-1:0] fw_dma_buf_addr;
  wire                                 fw_dma_dir;
  wire                                 fw_dma_ready;
  wire                                 fw_cpl_valid;
  wire [                CSH_CTX_W-1:0] fw_cpl_ctx;
  wire [             CSH_STATUS_W-1:0] fw_cpl_status;
  wire [                 CSH_DW_W-1:0] fw_cpl_dw0;
  wire [                 CSH_DW_W-1:0] fw_cpl_dw1;
  wire [            CSH_SLOTCNT_W-1:0] fw_cpl_nreq;
  wire                                 fw_cpl_ready;
  wire                                 cmd_fw_stray_valid;
  wire [                CSH_CTX_W-1:0] cmd_fw_stray_ctx;
  wire                                 cmd_fw_abort_valid;
  wire [          CSH_ABORT_SLOTS-1:0] cmd_fw_abort_mask;
  wire                                 cmd_fw_abort_result;
  wire                                 cmd_chunk_valid;
  wire [                CSH_CTX_W-1:0] cmd_chunk_ctx;
  wire [              CSH_CHUNK_W-1:0] cmd_chunk_chunk;
  wire                                 cmd_chunk_dir;
  wire [               CSH_BUF_AW-1:0] cmd_chunk_buf_addr;
  wire [          CSH_CHUNK_LEN_W-1:0] cmd_chunk_nbytes;
  wire [               CSH_XFER_W-1:0] cmd_chunk_total_len;
  wire                                 cmd_chunk_skip;
  wire                                 cmd_chunk_fw;
  wire                                 cmd_chunk_ready;
  wire [                  NUM_CTX-1:0] cmd_ctx_err;
  wire                                 prp_chunk_valid;
  wire [                CSH_CTX_W-1:0] prp_chunk_ctx;
  wire [              CSH_CHUNK_W-1:0] prp_chunk_chunk;
  wire                                 prp_chunk_dir;
  wire [               CSH_BUF_AW-1:0] prp_chunk_buf_addr;
  wire [          CSH_CHUNK_LEN_W-1:0] prp_chunk_nbytes;
  wire                                 prp_chunk_fw;
  wire                                 prp_chunk_skip;
  wire [             CSH_STATUS_W-1:0] prp_chunk_status;
  wire [              CSH_HADDR_W-1:0] prp_chunk_seg0_addr;
  wire [          CSH_CHUNK_LEN_W-1:0] prp_chunk_seg0_len;
  wire [              CSH_HADDR_W-1:0] prp_chunk_seg1_addr;
  wire                                 prp_chunk_ready;
  wire                                 dma_ret_valid;
  wire [                CSH_CTX_W-1:0] dma_ret_ctx;
  wire [              CSH_CHUNK_W-1:0] dma_ret_chunk;
  wire                                 dma_ret_dir;
  wire [               CSH_BUF_AW-1:0] dma_ret_buf_addr;
  wire                                 dma_ret_fw;
  wire [             CSH_STATUS_W-1:0] dma_ret_status;
  wire                                 dma_ret_ready;
  wire                                 cmd_bechunk_valid;
  wire [                CSH_CTX_W-1:0] cmd_bechunk_ctx;
  wire [              CSH_CHUNK_W-1:0] cmd_bechunk_chunk;
  wire [               CSH_BUF_AW-1:0] cmd_bechunk_addr;
  wire                                 cmd_bechunk_err;
  wire                                 cmd_bechunk_ready;
  wire                                 be_tchunk_taken;
  wire                                 cmd_dmaret_valid;
  wire [                CSH_CTX_W-1:0] cmd_dmaret_ctx;
  wire [              CSH_CHUNK_W-1:0] cmd_dmaret_chunk;
  wire [             CSH_STATUS_W-1:0] cmd_dmaret_status;
  wire                                 cmd_dmaret_ready;
  wire                                 cmd_cpl_valid;
  wire [                CSH_CTX_W-1:0] cmd_cpl_ctx;
  wire [                CSH_QID_W-1:0] cmd_cpl_sqid;
  wire [                CSH_CID_W-1:0] cmd_cpl_cid;
  wire [             CSH_STATUS_W-1:0] cmd_cpl_status;
  wire [                 CSH_DW_W-1:0] cmd_cpl_dw0;
  wire [                 CSH_DW_W-1:0] cmd_cpl_dw1;
  wire [               CSH_QPTR_W-1:0] cmd_cpl_slot;
  wire [                CSH_SEQ_W-1:0] cmd_cpl_seq;
  wire [               CSH_QPTR_W-1:0] cmd_cpl_head_slot;
  wire                                 cmd_cpl_ready;
  wire                                 fw_beabort_valid;
  wire [                CSH_ABK_W-1:0] fw_beabort_kind;
  wire [                CSH_QID_W-1:0] fw_beabort_sqid;
  wire [                CSH_CID_W-1:0] fw_beabort_cid;
  wire [                CSH_SEQ_W-1:0] fw_beabort_seq;
  wire                                 fw_beabort_ready;
  wire                                 fw_befence_pend;
  wire                                 cpl_cqe_valid;
  wire                                 cpl_cqe_ready;
  wire [              CSH_HADDR_W-1:0] cpl_cqe_addr;
  wire [                CSH_CQE_W-1:0] cpl_cqe_data;
  wire                                 cpl_irq_valid;
  wire                                 cpl_irq_ready;
  wire [                CSH_QID_W-1:0] cpl_irq_cqid;
  wire                                 irq_token_valid;
  wire                                 irq_token_ready;
  wire [                 CSH_IV_W-1:0] irq_token_vector;
  wire                                 dma_lookup_valid;
  wire [                 CSH_IV_W-1:0] dma_lookup_vector;
  wire                                 irq_lookup_valid;
  wire                                 irq_lookup_send;
  wire [              CSH_HADDR_W-1:0] irq_lookup_addr;
  wire [                 CSH_DW_W-1:0] irq_lookup_data;
  wire                                 dma_err_valid;
  wire [               CSH_ERRK_W-1:0] dma_err_kind;
  wire [              CSH_HADDR_W-1:0] dma_err_addr;
  wire [                CSH_CTX_W-1:0] dma_err_ctx;
  wire [               CSH_RESP_W-1:0] dma_err_resp;
  wire [               CSH_TICK_W-1:0] fw_agg_tick;

  // ----------------------------------------------------------------------------
  // regs
  // ----------------------------------------------------------------------------
  csh_regs #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_regs (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .regs_msix_valid      (regs_msix_valid),
    .regs_msix_write      (regs_msix_write),
    .regs_msix_addr       (regs_msix_addr),
    .regs_msix_wdata      (regs_msix_wdata),
    .regs_msix_wstrb      (regs_msix_wstrb),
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
    .regs_qrd_valid       (regs_qrd_valid),
    .regs_qrd_qid         (regs_qrd_qid),
    .regs_sqt_rd_data     (regs_sqt_rd_data),
    .regs_sq_db_valid     (regs_sq_db_valid),
    .regs_sq_db_qid       (regs_sq_db_qid),
    .regs_cq_db_valid     (regs_cq_db_valid),
    .regs_cq_db_qid       (regs_cq_db_qid),
    .regs_cq_db_value     (regs_cq_db_value),
    .regs_fetch_enable    (regs_fetch_enable),
    .regs_arb_wrr         (regs_arb_wrr),
    .regs_ctrl_stop       (regs_ctrl_stop),
    .regs_cc              (regs_cc),
    .regs_fw_evt_valid    (regs_fw_evt_valid),
    .regs_fw_evt_code     (regs_fw_evt_code),
    .regs_fw_shn_normal   (regs_fw_shn_normal),
    .regs_fw_dberr_valid  (regs_fw_dberr_valid),
    .regs_fw_dberr_sq     (regs_fw_dberr_sq),
    .regs_fw_dberr_qid    (regs_fw_dberr_qid),
    .regs_fw_dberr_value  (regs_fw_dberr_value),
    .regs_fw_dberr_reason (regs_fw_dberr_reason),
    .regs_msix_ready      (regs_msix_ready),
    .irq_msix_rsp_valid   (irq_msix_rsp_valid),
    .irq_msix_rsp_rdata   (irq_msix_rsp_rdata),
    .dma_msix_issued      (dma_msix_issued),
    .dma_msix_done        (dma_msix_done),
    .regs_qctx_ready      (regs_qctx_ready),
    .qctx_regs_done_valid (qctx_regs_done_valid),
    .qctx_regs_done_result(qctx_regs_done_result),
    .regs_qrd_ready       (regs_qrd_ready),
    .qctx_regs_rd_valid   (qctx_regs_rd_valid),
    .qctx_rd_row          (qctx_rd_row),
    .qctx_sq_valid        (qctx_sq_valid),
    .qctx_cq_valid        (qctx_cq_valid),
    .qctx_evt_valid       (qctx_evt_valid),
    .qctx_evt_op          (qctx_evt_op),
    .qctx_evt_qid         (qctx_evt_qid),
    .fetch_sqt_rd_valid   (fetch_sqt_rd_valid),
    .fetch_sqt_rd_qid     (fetch_sqt_rd_qid),
    .regs_cq_db_ready     (regs_cq_db_ready),
    .cpl_cq_db_done_valid (cpl_cq_db_done_valid),
    .cpl_cq_db_done_ok    (cpl_cq_db_done_ok),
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
  // qctx
  // ----------------------------------------------------------------------------
  csh_qctx #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_qctx (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_qctx_ready      (regs_qctx_ready),
    .qctx_regs_done_valid (qctx_regs_done_valid),
    .qctx_regs_done_result(qctx_regs_done_result),
    .fw_qctx_ready        (fw_qctx_ready),
    .qctx_fw_done_valid   (qctx_fw_done_valid),
    .qctx_fw_done_result  (qctx_fw_done_result),
    .regs_qrd_ready       (regs_qrd_ready),
    .qctx_regs_rd_valid   (qctx_regs_rd_valid),
    .fetch_qrd_ready      (fetch_qrd_ready),
    .qctx_fetch_rd_valid  (qctx_fetch_rd_valid),
    .cpl_qrd_ready        (cpl_qrd_ready),
    .qctx_cpl_rd_valid    (qctx_cpl_rd_valid),
    .irq_qrd_ready        (irq_qrd_ready),
    .qctx_irq_rd_valid    (qctx_irq_rd_valid),
    .qctx_rd_row          (qctx_rd_row),
    .qctx_sq_valid        (qctx_sq_valid),
    .qctx_cq_valid        (qctx_cq_valid),
    .qctx_sq_deleting     (qctx_sq_deleting),
    .qctx_evt_valid       (qctx_evt_valid),
    .qctx_evt_op          (qctx_evt_op),
    .qctx_evt_qid         (qctx_evt_qid),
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
    .fw_qctx_valid        (fw_qctx_valid),
    .fw_qctx_op           (fw_qctx_op),
    .fw_qctx_qid          (fw_qctx_qid),
    .fw_qctx_base         (fw_qctx_base),
    .fw_qctx_qsize        (fw_qctx_qsize),
    .fw_qctx_cqid         (fw_qctx_cqid),
    .fw_qctx_prio         (fw_qctx_prio),
    .fw_qctx_iv           (fw_qctx_iv),
    .fw_qctx_ien          (fw_qctx_ien),
    .fw_qctx_thr          (fw_qctx_thr),
    .fw_qctx_time         (fw_qctx_time),
    .fw_qctx_cd           (fw_qctx_cd),
    .regs_qrd_valid       (regs_qrd_valid),
    .regs_qrd_qid         (regs_qrd_qid),
    .fetch_qrd_valid      (fetch_qrd_valid),
    .fetch_qrd_qid        (fetch_qrd_qid),
    .cpl_qrd_valid        (cpl_qrd_valid),
    .cpl_qrd_qid          (cpl_qrd_qid),
    .irq_qrd_valid        (irq_qrd_valid),
    .irq_qrd_qid          (irq_qrd_qid),
    .fetch_sq_idle        (fetch_sq_idle)
  );

  // ----------------------------------------------------------------------------
  // fetch
  // ----------------------------------------------------------------------------
  csh_fetch #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_fetch (
    .clk                (clk),
    .rst_n              (rst_n),
    .fetch_qrd_valid    (fetch_qrd_valid),
    .fetch_qrd_qid      (fetch_qrd_qid),
    .fetch_sqt_rd_valid (fetch_sqt_rd_valid),
    .fetch_sqt_rd_qid   (fetch_sqt_rd_qid),
    .fetch_sq_idle      (fetch_sq_idle),
    .fetch_idle         (fetch_idle),
    .fetch_fatal        (fetch_fatal),
    .fetch_hrd_valid    (fetch_hrd_valid),
    .fetch_hrd_addr     (fetch_hrd_addr),
    .fetch_hrd_beats    (fetch_hrd_beats),
    .fetch_hrd_cookie   (fetch_hrd_cookie),
    .fetch_cmd_valid    (fetch_cmd_valid),
    .fetch_cmd_sqe      (fetch_cmd_sqe),
    .fetch_cmd_sqid     (fetch_cmd_sqid),
    .fetch_cmd_seq      (fetch_cmd_seq),
    .fetch_cmd_slot     (fetch_cmd_slot),
    .fetch_seq_next     (fetch_seq_next),
    .fetch_qrd_ready    (fetch_qrd_ready),
    .qctx_fetch_rd_valid(qctx_fetch_rd_valid),
    .qctx_rd_row        (qctx_rd_row),
    .qctx_sq_valid      (qctx_sq_valid),
    .qctx_sq_deleting   (qctx_sq_deleting),
    .qctx_evt_valid     (qctx_evt_valid),
    .qctx_evt_op        (qctx_evt_op),
    .qctx_evt_qid       (qctx_evt_qid),
    .regs_sqt_rd_data   (regs_sqt_rd_data),
    .regs_sq_db_valid   (regs_sq_db_valid),
    .regs_sq_db_qid     (regs_sq_db_qid),
    .regs_fetch_enable  (regs_fetch_enable),
    .regs_arb_wrr       (regs_arb_wrr),
    .fetch_hrd_ready    (fetch_hrd_ready),
    .dma_fetch_rsp_valid(dma_fetch_rsp_valid),
    .dma_rsp_cookie     (dma_rsp_cookie),
    .dma_rsp_beat       (dma_rsp_beat),
    .dma_rsp_data       (dma_rsp_data),
    .dma_rsp_err        (dma_rsp_err),
    .dma_rsp_last       (dma_rsp_last),
    .fw_arb_burst       (fw_arb_burst),
    .fw_arb_lpw         (fw_arb_lpw),
    .fw_arb_mpw         (fw_arb_mpw),
    .fw_arb_hpw         (fw_arb_hpw),
    .cpl_free_valid     (cpl_free_valid),
    .cpl_free_ctx       (cpl_free_ctx),
    .cpl_free_sqid      (cpl_free_sqid),
    .fetch_cmd_ready    (fetch_cmd_ready)
  );

  // ----------------------------------------------------------------------------
  // cmd
  // ----------------------------------------------------------------------------
  csh_cmd #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_cmd (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_idle           (cmd_idle),
    .cmd_hw_idle        (cmd_hw_idle),
    .cmd_mbox_taken     (cmd_mbox_taken),
    .cmd_init_done      (cmd_init_done),
    .fetch_cmd_ready    (fetch_cmd_ready),
    .cmd_disp_valid     (cmd_disp_valid),
    .cmd_disp_ctx       (cmd_disp_ctx),
    .cmd_disp_sqid      (cmd_disp_sqid),
    .cmd_disp_seq       (cmd_disp_seq),
    .cmd_disp_fw        (cmd_disp_fw),
    .cmd_disp_len       (cmd_disp_len),
    .cmd_disp_chunks    (cmd_disp_chunks),
    .cmd_disp_sqe       (cmd_disp_sqe),
    .be_tslot_ready     (be_tslot_ready),
    .be_tdone_ready     (be_tdone_ready),
    .fw_dma_ready       (fw_dma_ready),
    .fw_cpl_ready       (fw_cpl_ready),
    .cmd_fw_stray_valid (cmd_fw_stray_valid),
    .cmd_fw_stray_ctx   (cmd_fw_stray_ctx),
    .cmd_fw_abort_valid (cmd_fw_abort_valid),
    .cmd_fw_abort_mask  (cmd_fw_abort_mask),
    .cmd_fw_abort_result(cmd_fw_abort_result),
    .cmd_chunk_valid    (cmd_chunk_valid),
    .cmd_chunk_ctx      (cmd_chunk_ctx),
    .cmd_chunk_chunk    (cmd_chunk_chunk),
    .cmd_chunk_dir      (cmd_chunk_dir),
    .cmd_chunk_buf_addr (cmd_chunk_buf_addr),
    .cmd_chunk_nbytes   (cmd_chunk_nbytes),
    .cmd_chunk_total_len(cmd_chunk_total_len),
    .cmd_chunk_skip     (cmd_chunk_skip),
    .cmd_chunk_fw       (cmd_chunk_fw),
    .cmd_ctx_err        (cmd_ctx_err),
    .dma_ret_ready      (dma_ret_ready),
    .cmd_bechunk_valid  (cmd_bechunk_valid),
    .cmd_bechunk_ctx    (cmd_bechunk_ctx),
    .cmd_bechunk_chunk  (cmd_bechunk_chunk),
    .cmd_bechunk_addr   (cmd_bechunk_addr),
    .cmd_bechunk_err    (cmd_bechunk_err),
    .cmd_dmaret_valid   (cmd_dmaret_valid),
    .cmd_dmaret_ctx     (cmd_dmaret_ctx),
    .cmd_dmaret_chunk   (cmd_dmaret_chunk),
    .cmd_dmaret_status  (cmd_dmaret_status),
    .cmd_cpl_valid      (cmd_cpl_valid),
    .cmd_cpl_ctx        (cmd_cpl_ctx),
    .cmd_cpl_sqid       (cmd_cpl_sqid),
    .cmd_cpl_cid        (cmd_cpl_cid),
    .cmd_cpl_status     (cmd_cpl_status),
    .cmd_cpl_dw0        (cmd_cpl_dw0),
    .cmd_cpl_dw1        (cmd_cpl_dw1),
    .cmd_cpl_slot       (cmd_cpl_slot),
    .cmd_cpl_seq        (cmd_cpl_seq),
    .cmd_cpl_head_slot  (cmd_cpl_head_slot),
    .qctx_sq_deleting   (qctx_sq_deleting),
    .regs_ctrl_stop     (regs_ctrl_stop),
    .cpl_free_valid     (cpl_free_valid),
    .cpl_free_ctx       (cpl_free_ctx),
    .cpl_free_sqid      (cpl_free_sqid),
    .fetch_cmd_valid    (fetch_cmd_valid),
    .fetch_cmd_sqe      (fetch_cmd_sqe),
    .fetch_cmd_sqid     (fetch_cmd_sqid),
    .fetch_cmd_seq      (fetch_cmd_seq),
    .fetch_cmd_slot     (fetch_cmd_slot),
    .fw_ns_active       (fw_ns_active),
    .fw_ns_lba4k        (fw_ns_lba4k),
    .fw_ns_size_flat    (fw_ns_size_flat),
    .fw_abort_armed     (fw_abort_armed),
    .fw_abort_sqid_flat (fw_abort_sqid_flat),
    .fw_abort_cid_flat  (fw_abort_cid_flat),
    .fw_abort_seq_flat  (fw_abort_seq_flat),
    .cmd_disp_ready     (cmd_disp_ready),
    .be_tslot_valid     (be_tslot_valid),
    .be_tslot_ctx       (be_tslot_ctx),
    .be_tslot_chunk     (be_tslot_chunk),
    .be_tslot_addr      (be_tslot_addr),
    .be_tslot_err       (be_tslot_err),
    .be_tdone_valid     (be_tdone_valid),
    .be_tdone_ctx       (be_tdone_ctx),
    .be_tdone_status    (be_tdone_status),
    .be_tdone_slots     (be_tdone_slots),
    .fw_dma_valid       (fw_dma_valid),
    .fw_dma_ctx         (fw_dma_ctx),
    .fw_dma_chunk       (fw_dma_chunk),
    .fw_dma_total_len   (fw_dma_total_len),
    .fw_dma_nbytes      (fw_dma_nbytes),
    .fw_dma_buf_addr    (fw_dma_buf_addr),
    .fw_dma_dir         (fw_dma_dir),
    .fw_cpl_valid       (fw_cpl_valid),
    .fw_cpl_ctx         (fw_cpl_ctx),
    .fw_cpl_status      (fw_cpl_status),
    .fw_cpl_dw0         (fw_cpl_dw0),
    .fw_cpl_dw1         (fw_cpl_dw1),
    .fw_cpl_nreq        (fw_cpl_nreq),
    .prp_mbox_valid     (prp_mbox_valid),
    .prp_mbox_ready     (prp_mbox_ready),
    .cmd_chunk_ready    (cmd_chunk_ready),
    .dma_ret_valid      (dma_ret_valid),
    .dma_ret_ctx        (dma_ret_ctx),
    .dma_ret_chunk      (dma_ret_chunk),
    .dma_ret_dir        (dma_ret_dir),
    .dma_ret_buf_addr   (dma_ret_buf_addr),
    .dma_ret_fw         (dma_ret_fw),
    .dma_ret_status     (dma_ret_status),
    .cmd_bechunk_ready  (cmd_bechunk_ready),
    .be_tchunk_taken    (be_tchunk_taken),
    .cmd_dmaret_ready   (cmd_dmaret_ready),
    .cmd_cpl_ready      (cmd_cpl_ready)
  );

  // ----------------------------------------------------------------------------
  // prp
  // ----------------------------------------------------------------------------
  csh_prp #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_prp (
    .clk                (clk),
    .rst_n              (rst_n),
    .prp_hrd_valid      (prp_hrd_valid),
    .prp_hrd_addr       (prp_hrd_addr),
    .prp_hrd_beats      (prp_hrd_beats),
    .prp_hrd_cookie     (prp_hrd_cookie),
    .cmd_disp_ready     (cmd_disp_ready),
    .prp_bedesc_valid   (prp_bedesc_valid),
    .prp_bedesc_ctx     (prp_bedesc_ctx),
    .prp_bedesc_opcode  (prp_bedesc_opcode),
    .prp_bedesc_nsid    (prp_bedesc_nsid),
    .prp_bedesc_slba    (prp_bedesc_slba),
    .prp_bedesc_nlb     (prp_bedesc_nlb),
    .prp_bedesc_fua     (prp_bedesc_fua),
    .prp_bedesc_chunks  (prp_bedesc_chunks),
    .prp_bedesc_sqid    (prp_bedesc_sqid),
    .prp_bedesc_cid     (prp_bedesc_cid),
    .prp_bedesc_seq     (prp_bedesc_seq),
    .prp_mbox_valid     (prp_mbox_valid),
    .prp_mbox_ctx       (prp_mbox_ctx),
    .prp_mbox_sqid      (prp_mbox_sqid),
    .prp_mbox_seq       (prp_mbox_seq),
    .prp_mbox_sqe       (prp_mbox_sqe),
    .cmd_chunk_ready    (cmd_chunk_ready),
    .prp_chunk_valid    (prp_chunk_valid),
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
    .prp_chunk_seg1_addr(prp_chunk_seg1_addr),
    .prp_hrd_ready      (prp_hrd_ready),
    .dma_prp_rsp_valid  (dma_prp_rsp_valid),
    .dma_rsp_cookie     (dma_rsp_cookie),
    .dma_rsp_beat       (dma_rsp_beat),
    .dma_rsp_data       (dma_rsp_data),
    .dma_rsp_err        (dma_rsp_err),
    .dma_rsp_last       (dma_rsp_last),
    .cmd_disp_valid     (cmd_disp_valid),
    .cmd_disp_ctx       (cmd_disp_ctx),
    .cmd_disp_sqid      (cmd_disp_sqid),
    .cmd_disp_seq       (cmd_disp_seq),
    .cmd_disp_fw        (cmd_disp_fw),
    .cmd_disp_len       (cmd_disp_len),
    .cmd_disp_chunks    (cmd_disp_chunks),
    .cmd_disp_sqe       (cmd_disp_sqe),
    .prp_bedesc_ready   (prp_bedesc_ready),
    .prp_mbox_ready     (prp_mbox_ready),
    .cmd_chunk_valid    (cmd_chunk_valid),
    .cmd_chunk_ctx      (cmd_chunk_ctx),
    .cmd_chunk_chunk    (cmd_chunk_chunk),
    .cmd_chunk_dir      (cmd_chunk_dir),
    .cmd_chunk_buf_addr (cmd_chunk_buf_addr),
    .cmd_chunk_nbytes   (cmd_chunk_nbytes),
    .cmd_chunk_total_len(cmd_chunk_total_len),
    .cmd_chunk_skip     (cmd_chunk_skip),
    .cmd_chunk_fw       (cmd_chunk_fw),
    .cmd_ctx_err        (cmd_ctx_err),
    .prp_chunk_ready    (prp_chunk_ready)
  );

  // ----------------------------------------------------------------------------
  // dma
  // ----------------------------------------------------------------------------
  csh_dma #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_dma (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_ctx_err        (cmd_ctx_err),
    .m_axi_host_awvalid (m_axi_host_awvalid),
    .m_axi_host_awready (m_axi_host_awready),
    .m_axi_host_awid    (m_axi_host_awid),
    .m_axi_host_awaddr  (m_axi_host_awaddr),
    .m_axi_host_awlen   (m_axi_host_awlen),
    .m_axi_host_awsize  (m_axi_host_awsize),
    .m_axi_host_awburst (m_axi_host_awburst),
    .m_axi_host_wvalid  (m_axi_host_wvalid),
    .m_axi_host_wready  (m_axi_host_wready),
    .m_axi_host_wdata   (m_axi_host_wdata),
    .m_axi_host_wstrb   (m_axi_host_wstrb),
    .m_axi_host_wlast   (m_axi_host_wlast),
    .m_axi_host_bvalid  (m_axi_host_bvalid),
    .m_axi_host_bready  (m_axi_host_bready),
    .m_axi_host_bid     (m_axi_host_bid),
    .m_axi_host_bresp   (m_axi_host_bresp),
    .m_axi_host_arvalid (m_axi_host_arvalid),
    .m_axi_host_arready (m_axi_host_arready),
    .m_axi_host_arid    (m_axi_host_arid),
    .m_axi_host_araddr  (m_axi_host_araddr),
    .m_axi_host_arlen   (m_axi_host_arlen),
    .m_axi_host_arsize  (m_axi_host_arsize),
    .m_axi_host_arburst (m_axi_host_arburst),
    .m_axi_host_rvalid  (m_axi_host_rvalid),
    .m_axi_host_rready  (m_axi_host_rready),
    .m_axi_host_rid     (m_axi_host_rid),
    .m_axi_host_rdata   (m_axi_host_rdata),
    .m_axi_host_rresp   (m_axi_host_rresp),
    .m_axi_host_rlast   (m_axi_host_rlast),
    .m_axi_buf_awvalid  (m_axi_buf_awvalid),
    .m_axi_buf_awready  (m_axi_buf_awready),
    .m_axi_buf_awaddr   (m_axi_buf_awaddr),
    .m_axi_buf_awlen    (m_axi_buf_awlen),
    .m_axi_buf_awsize   (m_axi_buf_awsize),
    .m_axi_buf_awburst  (m_axi_buf_awburst),
    .m_axi_buf_wvalid   (m_axi_buf_wvalid),
    .m_axi_buf_wready   (m_axi_buf_wready),
    .m_axi_buf_wdata    (m_axi_buf_wdata),
    .m_axi_buf_wstrb    (m_axi_buf_wstrb),
    .m_axi_buf_wlast    (m_axi_buf_wlast),
    .m_axi_buf_bvalid   (m_axi_buf_bvalid),
    .m_axi_buf_bready   (m_axi_buf_bready),
    .m_axi_buf_bresp    (m_axi_buf_bresp),
    .m_axi_buf_arvalid  (m_axi_buf_arvalid),
    .m_axi_buf_arready  (m_axi_buf_arready),
    .m_axi_buf_araddr   (m_axi_buf_araddr),
    .m_axi_buf_arlen    (m_axi_buf_arlen),
    .m_axi_buf_arsize   (m_axi_buf_arsize),
    .m_axi_buf_arburst  (m_axi_buf_arburst),
    .m_axi_buf_rvalid   (m_axi_buf_rvalid),
    .m_axi_buf_rready   (m_axi_buf_rready),
    .m_axi_buf_rdata    (m_axi_buf_rdata),
    .m_axi_buf_rresp    (m_axi_buf_rresp),
    .m_axi_buf_rlast    (m_axi_buf_rlast),
    .dma_msix_issued    (dma_msix_issued),
    .dma_msix_done      (dma_msix_done),
    .dma_idle           (dma_idle),
    .dma_fatal          (dma_fatal),
    .fetch_hrd_ready    (fetch_hrd_ready),
    .prp_hrd_ready      (prp_hrd_ready),
    .dma_fetch_rsp_valid(dma_fetch_rsp_valid),
    .dma_prp_rsp_valid  (dma_prp_rsp_valid),
    .dma_rsp_cookie     (dma_rsp_cookie),
    .dma_rsp_beat       (dma_rsp_beat),
    .dma_rsp_data       (dma_rsp_data),
    .dma_rsp_err        (dma_rsp_err),
    .dma_rsp_last       (dma_rsp_last),
    .prp_chunk_ready    (prp_chunk_ready),
    .dma_ret_valid      (dma_ret_valid),
    .dma_ret_ctx        (dma_ret_ctx),
    .dma_ret_chunk      (dma_ret_chunk),
    .dma_ret_dir        (dma_ret_dir),
    .dma_ret_buf_addr   (dma_ret_buf_addr),
    .dma_ret_fw         (dma_ret_fw),
    .dma_ret_status     (dma_ret_status),
    .cpl_cqe_ready      (cpl_cqe_ready),
    .irq_token_ready    (irq_token_ready),
    .dma_lookup_valid   (dma_lookup_valid),
    .dma_lookup_vector  (dma_lookup_vector),
    .dma_err_valid      (dma_err_valid),
    .dma_err_kind       (dma_err_kind),
    .dma_err_addr       (dma_err_addr),
    .dma_err_ctx        (dma_err_ctx),
    .dma_err_resp       (dma_err_resp),
    .fetch_hrd_valid    (fetch_hrd_valid),
    .fetch_hrd_addr     (fetch_hrd_addr),
    .fetch_hrd_beats    (fetch_hrd_beats),
    .fetch_hrd_cookie   (fetch_hrd_cookie),
    .prp_hrd_valid      (prp_hrd_valid),
    .prp_hrd_addr       (prp_hrd_addr),
    .prp_hrd_beats      (prp_hrd_beats),
    .prp_hrd_cookie     (prp_hrd_cookie),
    .prp_chunk_valid    (prp_chunk_valid),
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
    .prp_chunk_seg1_addr(prp_chunk_seg1_addr),
    .dma_ret_ready      (dma_ret_ready),
    .cpl_cqe_valid      (cpl_cqe_valid),
    .cpl_cqe_addr       (cpl_cqe_addr),
    .cpl_cqe_data       (cpl_cqe_data),
    .irq_token_valid    (irq_token_valid),
    .irq_token_vector   (irq_token_vector),
    .irq_lookup_valid   (irq_lookup_valid),
    .irq_lookup_send    (irq_lookup_send),
    .irq_lookup_addr    (irq_lookup_addr),
    .irq_lookup_data    (irq_lookup_data)
  );

  // ----------------------------------------------------------------------------
  // be
  // ----------------------------------------------------------------------------
  csh_be #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_be (
    .clk              (clk),
    .rst_n            (rst_n),
    .be_cmd_valid     (be_cmd_valid),
    .be_cmd_ready     (be_cmd_ready),
    .be_cmd_ctx       (be_cmd_ctx),
    .be_cmd_opcode    (be_cmd_opcode),
    .be_cmd_nsid      (be_cmd_nsid),
    .be_cmd_slba      (be_cmd_slba),
    .be_cmd_nlb       (be_cmd_nlb),
    .be_cmd_fua       (be_cmd_fua),
    .be_cmd_chunks    (be_cmd_chunks),
    .be_cmd_sqid      (be_cmd_sqid),
    .be_cmd_cid       (be_cmd_cid),
    .be_cmd_seq       (be_cmd_seq),
    .be_abort_valid   (be_abort_valid),
    .be_abort_ready   (be_abort_ready),
    .be_abort_kind    (be_abort_kind),
    .be_abort_sqid    (be_abort_sqid),
    .be_abort_cid     (be_abort_cid),
    .be_abort_seq     (be_abort_seq),
    .be_slot_valid    (be_slot_valid),
    .be_slot_ready    (be_slot_ready),
    .be_slot_ctx      (be_slot_ctx),
    .be_slot_chunk    (be_slot_chunk),
    .be_slot_addr     (be_slot_addr),
    .be_slot_err      (be_slot_err),
    .be_chunk_valid   (be_chunk_valid),
    .be_chunk_ready   (be_chunk_ready),
    .be_chunk_ctx     (be_chunk_ctx),
    .be_chunk_chunk   (be_chunk_chunk),
    .be_chunk_addr    (be_chunk_addr),
    .be_chunk_err     (be_chunk_err),
    .be_done_valid    (be_done_valid),
    .be_done_ready    (be_done_ready),
    .be_done_ctx      (be_done_ctx),
    .be_done_status   (be_done_status),
    .be_done_slots    (be_done_slots),
    .prp_bedesc_ready (prp_bedesc_ready),
    .be_tslot_valid   (be_tslot_valid),
    .be_tslot_ctx     (be_tslot_ctx),
    .be_tslot_chunk   (be_tslot_chunk),
    .be_tslot_addr    (be_tslot_addr),
    .be_tslot_err     (be_tslot_err),
    .be_tdone_valid   (be_tdone_valid),
    .be_tdone_ctx     (be_tdone_ctx),
    .be_tdone_status  (be_tdone_status),
    .be_tdone_slots   (be_tdone_slots),
    .cmd_bechunk_ready(cmd_bechunk_ready),
    .be_tchunk_taken  (be_tchunk_taken),
    .fw_beabort_ready (fw_beabort_ready),
    .prp_bedesc_valid (prp_bedesc_valid),
    .prp_bedesc_ctx   (prp_bedesc_ctx),
    .prp_bedesc_opcode(prp_bedesc_opcode),
    .prp_bedesc_nsid  (prp_bedesc_nsid),
    .prp_bedesc_slba  (prp_bedesc_slba),
    .prp_bedesc_nlb   (prp_bedesc_nlb),
    .prp_bedesc_fua   (prp_bedesc_fua),
    .prp_bedesc_chunks(prp_bedesc_chunks),
    .prp_bedesc_sqid  (prp_bedesc_sqid),
    .prp_bedesc_cid   (prp_bedesc_cid),
    .prp_bedesc_seq   (prp_bedesc_seq),
    .be_tslot_ready   (be_tslot_ready),
    .be_tdone_ready   (be_tdone_ready),
    .cmd_bechunk_valid(cmd_bechunk_valid),
    .cmd_bechunk_ctx  (cmd_bechunk_ctx),
    .cmd_bechunk_chunk(cmd_bechunk_chunk),
    .cmd_bechunk_addr (cmd_bechunk_addr),
    .cmd_bechunk_err  (cmd_bechunk_err),
    .fw_beabort_valid (fw_beabort_valid),
    .fw_beabort_kind  (fw_beabort_kind),
    .fw_beabort_sqid  (fw_beabort_sqid),
    .fw_beabort_cid   (fw_beabort_cid),
    .fw_beabort_seq   (fw_beabort_seq),
    .fw_befence_pend  (fw_befence_pend)
  );

  // ----------------------------------------------------------------------------
  // cpl
  // ----------------------------------------------------------------------------
  csh_cpl #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_cpl (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cpl_qrd_valid       (cpl_qrd_valid),
    .cpl_qrd_qid         (cpl_qrd_qid),
    .cpl_idle            (cpl_idle),
    .cpl_free_valid      (cpl_free_valid),
    .cpl_free_ctx        (cpl_free_ctx),
    .cpl_free_sqid       (cpl_free_sqid),
    .cmd_cpl_ready       (cmd_cpl_ready),
    .cpl_cqe_valid       (cpl_cqe_valid),
    .cpl_cqe_addr        (cpl_cqe_addr),
    .cpl_cqe_data        (cpl_cqe_data),
    .cpl_irq_valid       (cpl_irq_valid),
    .cpl_irq_cqid        (cpl_irq_cqid),
    .regs_cq_db_ready    (regs_cq_db_ready),
    .cpl_cq_db_done_valid(cpl_cq_db_done_valid),
    .cpl_cq_db_done_ok   (cpl_cq_db_done_ok),
    .cpl_qrd_ready       (cpl_qrd_ready),
    .qctx_cpl_rd_valid   (qctx_cpl_rd_valid),
    .qctx_rd_row         (qctx_rd_row),
    .qctx_cq_valid       (qctx_cq_valid),
    .qctx_sq_deleting    (qctx_sq_deleting),
    .qctx_evt_valid      (qctx_evt_valid),
    .qctx_evt_op         (qctx_evt_op),
    .qctx_evt_qid        (qctx_evt_qid),
    .regs_cq_db_valid    (regs_cq_db_valid),
    .regs_cq_db_qid      (regs_cq_db_qid),
    .regs_cq_db_value    (regs_cq_db_value),
    .regs_ctrl_stop      (regs_ctrl_stop),
    .cmd_cpl_valid       (cmd_cpl_valid),
    .cmd_cpl_ctx         (cmd_cpl_ctx),
    .cmd_cpl_sqid        (cmd_cpl_sqid),
    .cmd_cpl_cid         (cmd_cpl_cid),
    .cmd_cpl_status      (cmd_cpl_status),
    .cmd_cpl_dw0         (cmd_cpl_dw0),
    .cmd_cpl_dw1         (cmd_cpl_dw1),
    .cmd_cpl_slot        (cmd_cpl_slot),
    .cmd_cpl_seq         (cmd_cpl_seq),
    .cmd_cpl_head_slot   (cmd_cpl_head_slot),
    .cpl_cqe_ready       (cpl_cqe_ready),
    .cpl_irq_ready       (cpl_irq_ready)
  );

  // ----------------------------------------------------------------------------
  // irq
  // ----------------------------------------------------------------------------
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

  // ----------------------------------------------------------------------------
  // fw
  // ----------------------------------------------------------------------------
  csh_fw #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_fw (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_pwdata          (apb_pwdata),
    .apb_pready          (apb_pready),
    .apb_prdata          (apb_prdata),
    .apb_pslverr         (apb_pslverr),
    .fw_irq              (fw_irq),
    .fw_msixrd_valid     (fw_msixrd_valid),
    .fw_msixrd_addr      (fw_msixrd_addr),
    .fw_qctx_valid       (fw_qctx_valid),
    .fw_qctx_op          (fw_qctx_op),
    .fw_qctx_qid         (fw_qctx_qid),
    .fw_qctx_base        (fw_qctx_base),
    .fw_qctx_qsize       (fw_qctx_qsize),
    .fw_qctx_cqid        (fw_qctx_cqid),
    .fw_qctx_prio        (fw_qctx_prio),
    .fw_qctx_iv          (fw_qctx_iv),
    .fw_qctx_ien         (fw_qctx_ien),
    .fw_qctx_thr         (fw_qctx_thr),
    .fw_qctx_time        (fw_qctx_time),
    .fw_qctx_cd          (fw_qctx_cd),
    .fw_shutdown_ack     (fw_shutdown_ack),
    .fw_arb_burst        (fw_arb_burst),
    .fw_arb_lpw          (fw_arb_lpw),
    .fw_arb_mpw          (fw_arb_mpw),
    .fw_arb_hpw          (fw_arb_hpw),
    .fw_ns_active        (fw_ns_active),
    .fw_ns_lba4k         (fw_ns_lba4k),
    .fw_ns_size_flat     (fw_ns_size_flat),
    .fw_abort_armed      (fw_abort_armed),
    .fw_abort_sqid_flat  (fw_abort_sqid_flat),
    .fw_abort_cid_flat   (fw_abort_cid_flat),
    .fw_abort_seq_flat   (fw_abort_seq_flat),
    .prp_mbox_ready      (prp_mbox_ready),
    .fw_dma_valid        (fw_dma_valid),
    .fw_dma_ctx          (fw_dma_ctx),
    .fw_dma_chunk        (fw_dma_chunk),
    .fw_dma_total_len    (fw_dma_total_len),
    .fw_dma_nbytes       (fw_dma_nbytes),
    .fw_dma_buf_addr     (fw_dma_buf_addr),
    .fw_dma_dir          (fw_dma_dir),
    .fw_cpl_valid        (fw_cpl_valid),
    .fw_cpl_ctx          (fw_cpl_ctx),
    .fw_cpl_status       (fw_cpl_status),
    .fw_cpl_dw0          (fw_cpl_dw0),
    .fw_cpl_dw1          (fw_cpl_dw1),
    .fw_cpl_nreq         (fw_cpl_nreq),
    .cmd_dmaret_ready    (cmd_dmaret_ready),
    .fw_beabort_valid    (fw_beabort_valid),
    .fw_beabort_kind     (fw_beabort_kind),
    .fw_beabort_sqid     (fw_beabort_sqid),
    .fw_beabort_cid      (fw_beabort_cid),
    .fw_beabort_seq      (fw_beabort_seq),
    .fw_befence_pend     (fw_befence_pend),
    .fw_agg_tick         (fw_agg_tick),
    .fw_msixrd_ready     (fw_msixrd_ready),
    .irq_msixrd_valid    (irq_msixrd_valid),
    .irq_msixrd_rdata    (irq_msixrd_rdata),
    .fw_qctx_ready       (fw_qctx_ready),
    .qctx_fw_done_valid  (qctx_fw_done_valid),
    .qctx_fw_done_result (qctx_fw_done_result),
    .qctx_sq_valid       (qctx_sq_valid),
    .qctx_cq_valid       (qctx_cq_valid),
    .qctx_evt_valid      (qctx_evt_valid),
    .qctx_evt_op         (qctx_evt_op),
    .qctx_evt_qid        (qctx_evt_qid),
    .regs_ctrl_stop      (regs_ctrl_stop),
    .regs_cc             (regs_cc),
    .regs_fw_evt_valid   (regs_fw_evt_valid),
    .regs_fw_evt_code    (regs_fw_evt_code),
    .regs_fw_shn_normal  (regs_fw_shn_normal),
    .regs_fw_dberr_valid (regs_fw_dberr_valid),
    .regs_fw_dberr_sq    (regs_fw_dberr_sq),
    .regs_fw_dberr_qid   (regs_fw_dberr_qid),
    .regs_fw_dberr_value (regs_fw_dberr_value),
    .regs_fw_dberr_reason(regs_fw_dberr_reason),
    .fetch_seq_next      (fetch_seq_next),
    .prp_mbox_valid      (prp_mbox_valid),
    .prp_mbox_ctx        (prp_mbox_ctx),
    .prp_mbox_sqid       (prp_mbox_sqid),
    .prp_mbox_seq        (prp_mbox_seq),
    .prp_mbox_sqe        (prp_mbox_sqe),
    .fw_dma_ready        (fw_dma_ready),
    .fw_cpl_ready        (fw_cpl_ready),
    .cmd_fw_stray_valid  (cmd_fw_stray_valid),
    .cmd_fw_stray_ctx    (cmd_fw_stray_ctx),
    .cmd_fw_abort_valid  (cmd_fw_abort_valid),
    .cmd_fw_abort_mask   (cmd_fw_abort_mask),
    .cmd_fw_abort_result (cmd_fw_abort_result),
    .cmd_dmaret_valid    (cmd_dmaret_valid),
    .cmd_dmaret_ctx      (cmd_dmaret_ctx),
    .cmd_dmaret_chunk    (cmd_dmaret_chunk),
    .cmd_dmaret_status   (cmd_dmaret_status),
    .fw_beabort_ready    (fw_beabort_ready),
    .dma_err_valid       (dma_err_valid),
    .dma_err_kind        (dma_err_kind),
    .dma_err_addr        (dma_err_addr),
    .dma_err_ctx         (dma_err_ctx),
    .dma_err_resp        (dma_err_resp)
  );

endmodule
