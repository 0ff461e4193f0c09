// ============================================================================
// csh_cmd.v
// Command parser, contexts and tracker
// ============================================================================

module csh_cmd #(
  parameter NUM_QUEUES = 33,
  parameter NUM_CTX    = 256
) (
  clk,
  rst_n,
  cmd_idle,
  cmd_hw_idle,
  cmd_mbox_taken,
  cmd_init_done,
  fetch_cmd_ready,
  cmd_disp_valid,
  cmd_disp_ctx,
  cmd_disp_sqid,
  cmd_disp_seq,
  cmd_disp_fw,
  cmd_disp_len,
  cmd_disp_chunks,
  cmd_disp_sqe,
  be_tslot_ready,
  be_tdone_ready,
  fw_dma_ready,
  fw_cpl_ready,
  cmd_fw_stray_valid,
  cmd_fw_stray_ctx,
  cmd_fw_abort_valid,
  cmd_fw_abort_mask,
  cmd_fw_abort_result,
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
  dma_ret_ready,
  cmd_bechunk_valid,
  cmd_bechunk_ctx,
  cmd_bechunk_chunk,
  cmd_bechunk_addr,
  cmd_bechunk_err,
  cmd_dmaret_valid,
  cmd_dmaret_ctx,
  cmd_dmaret_chunk,
  cmd_dmaret_status,
  cmd_cpl_valid,
  cmd_cpl_ctx,
  cmd_cpl_sqid,
  cmd_cpl_cid,
  cmd_cpl_status,
  cmd_cpl_dw0,
  cmd_cpl_dw1,
  cmd_cpl_slot,
  cmd_cpl_seq,
  cmd_cpl_head_slot,
  qctx_sq_deleting,
  regs_ctrl_stop,
  cpl_free_valid,
  cpl_free_ctx,
  cpl_free_sqid,
  fetch_cmd_valid,
  fetch_cmd_sqe,
  fetch_cmd_sqid,
  fetch_cmd_seq,
  fetch_cmd_slot,
  fw_ns_active,
  fw_ns_lba4k,
  fw_ns_size_flat,
  fw_abort_armed,
  fw_abort_sqid_flat,
  fw_abort_cid_flat,
  fw_abort_seq_flat,
  cmd_disp_ready,
  be_tslot_valid,
  be_tslot_ctx,
  be_tslot_chunk,
  be_tslot_addr,
  be_tslot_err,
  be_tdone_valid,
  be_tdone_ctx,
  be_tdone_status,
  be_tdone_slots,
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
  prp_mbox_valid,
  prp_mbox_ready,
  cmd_chunk_ready,
  dma_ret_valid,
  dma_ret_ctx,
  dma_ret_chunk,
  dma_ret_dir,
  dma_ret_buf_addr,
  dma_ret_fw,
  dma_ret_status,
  cmd_bechunk_ready,
  be_tchunk_taken,
  cmd_dmaret_ready,
  cmd_cpl_ready
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_clog2.vh"
  `include "csh_cmd_defs.vh"

  input wire clk;
  input wire rst_n;

  output wire cmd_idle;
  output wire cmd_hw_idle;
  output wire cmd_mbox_taken;
  output wire cmd_init_done;
  output wire fetch_cmd_ready;
  output wire cmd_disp_valid;
  output wire [CSH_CTX_W-1:0] cmd_disp_ctx;
  output wire [CSH_QID_W-1:0] cmd_disp_sqid;
  output wire [CSH_SEQ_W-1:0] cmd_disp_seq;
  output wire cmd_disp_fw;
  output wire [CSH_XFER_W-1:0] cmd_disp_len;
  output wire [CSH_SLOTCNT_W-1:0] cmd_disp_chunks;
  output wire [CSH_SQE_W-1:0] cmd_disp_sqe;
  output wire be_tslot_ready;
  output wire be_tdone_ready;
  output wire fw_dma_ready;
  output wire fw_cpl_ready;
  output wire cmd_fw_stray_valid;
  output wire [CSH_CTX_W-1:0] cmd_fw_stray_ctx;
  output wire cmd_fw_abort_valid;
  output wire [CSH_ABORT_SLOTS-1:0] cmd_fw_abort_mask;
  output wire cmd_fw_abort_result;
  output wire cmd_chunk_valid;
  output wire [CSH_CTX_W-1:0] cmd_chunk_ctx;
  output wire [CSH_CHUNK_W-1:0] cmd_chunk_chunk;
  output wire cmd_chunk_dir;
  output wire [CSH_BUF_AW-1:0] cmd_chunk_buf_addr;
  output wire [CSH_CHUNK_LEN_W-1:0] cmd_chunk_nbytes;
  output wire [CSH_XFER_W-1:0] cmd_chunk_total_len;
  output wire cmd_chunk_skip;
  output wire cmd_chunk_fw;
  output wire [NUM_CTX-1:0] cmd_ctx_err;
  output wire dma_ret_ready;
  output wire cmd_bechunk_valid;
  output wire [CSH_CTX_W-1:0] cmd_bechunk_ctx;
  output wire [CSH_CHUNK_W-1:0] cmd_bechunk_chunk;
  output wire [CSH_BUF_AW-1:0] cmd_bechunk_addr;
  output wire cmd_bechunk_err;
  output wire cmd_dmaret_valid;
  output wire [CSH_CTX_W-1:0] cmd_dmaret_ctx;
  output wire [CSH_CHUNK_W-1:0] cmd_dmaret_chunk;
  output wire [CSH_STATUS_W-1:0] cmd_dmaret_status;
  output wire cmd_cpl_valid;
  output wire [CSH_CTX_W-1:0] cmd_cpl_ctx;
  output wire [CSH_QID_W-1:0] cmd_cpl_sqid;
  output wire [CSH_CID_W-1:0] cmd_cpl_cid;
  output wire [CSH_STATUS_W-1:0] cmd_cpl_status;
  output wire [CSH_DW_W-1:0] cmd_cpl_dw0;
  output wire [CSH_DW_W-1:0] cmd_cpl_dw1;
  output wire [CSH_QPTR_W-1:0] cmd_cpl_slot;
  output wire [CSH_SEQ_W-1:0] cmd_cpl_seq;
  output wire [CSH_QPTR_W-1:0] cmd_cpl_head_slot;

  input wire [NUM_QUEUES-1:0] qctx_sq_deleting;
  input wire regs_ctrl_stop;
  input wire cpl_free_valid;
  input wire [CSH_CTX_W-1:0] cpl_free_ctx;
  input wire [CSH_QID_W-1:0] cpl_free_sqid;
  input wire fetch_cmd_valid;
  input wire [CSH_SQE_W-1:0] fetch_cmd_sqe;
  input wire [CSH_QID_W-1:0] fetch_cmd_sqid;
  input wire [CSH_SEQ_W-1:0] fetch_cmd_seq;
  input wire [CSH_QPTR_W-1:0] fetch_cmd_slot;
  input wire [CSH_NUM_NS-1:0] fw_ns_active;
  input wire [CSH_NUM_NS-1:0] fw_ns_lba4k;
  input wire [CSH_NUM_NS*CSH_LBA_W-1:0] fw_ns_size_flat;
  input wire [CSH_ABORT_SLOTS-1:0] fw_abort_armed;
  input wire [CSH_ABORT_SLOTS*CSH_QID_W-1:0] fw_abort_sqid_flat;
  input wire [CSH_ABORT_SLOTS*16-1:0] fw_abort_cid_flat;
  input wire [CSH_ABORT_SLOTS*CSH_SEQ_W-1:0] fw_abort_seq_flat;
  input wire cmd_disp_ready;
  input wire be_tslot_valid;
  input wire [CSH_CTX_W-1:0] be_tslot_ctx;
  input wire [CSH_CHUNK_W-1:0] be_tslot_chunk;
  input wire [CSH_BUF_AW-1:0] be_tslot_addr;
  input wire be_tslot_err;
  input wire be_tdone_valid;
  input wire [CSH_CTX_W-1:0] be_tdone_ctx;
  input wire [CSH_STATUS_W-1:0] be_tdone_status;
  input wire [CSH_SLOTCNT_W-1:0] be_tdone_slots;
  input wire fw_dma_valid;
  input wire [CSH_CTX_W-1:0] fw_dma_ctx;
  input wire [CSH_CHUNK_W-1:0] fw_dma_chunk;
  input wire [CSH_XFER_W-1:0] fw_dma_total_len;
  input wire [CSH_CHUNK_LEN_W-1:0] fw_dma_nbytes;
  input wire [CSH_BUF_AW-1:0] fw_dma_buf_addr;
  input wire fw_dma_dir;
  input wire fw_cpl_valid;
  input wire [CSH_CTX_W-1:0] fw_cpl_ctx;
  input wire [CSH_STATUS_W-1:0] fw_cpl_status;
  input wire [CSH_DW_W-1:0] fw_cpl_dw0;
  input wire [CSH_DW_W-1:0] fw_cpl_dw1;
  input wire [CSH_SLOTCNT_W-1:0] fw_cpl_nreq;
  input wire prp_mbox_valid;
  input wire prp_mbox_ready;
  input wire cmd_chunk_ready;
  input wire dma_ret_valid;
  input wire [CSH_CTX_W-1:0] dma_ret_ctx;
  input wire [CSH_CHUNK_W-1:0] dma_ret_chunk;
  input wire dma_ret_dir;
  input wire [CSH_BUF_AW-1:0] dma_ret_buf_addr;
  input wire dma_ret_fw;
  input wire [CSH_STATUS_W-1:0] dma_ret_status;
  input wire cmd_bechunk_ready;
  input wire be_tchunk_taken;
  input wire cmd_dmaret_ready;
  input wire cmd_cpl_ready;


  localparam CTX_AW = csh_clog2(NUM_CTX);
  localparam COUNT_W = csh_clog2(NUM_CTX + 1);

  // ----------------------------------------------------------------------------
  // Free list
  // ----------------------------------------------------------------------------
  wire                 cmd_pop_s0;
  wire                 cmd_chk_pop_fw_s0;
  wire                 cmd_head_valid_s0;
  wire [CSH_CTX_W-1:0] cmd_head_ctx_s0;
  wire                 cmd_init_busy_s0;
  wire [   CTX_AW-1:0] cmd_init_index_s0;
  wire [  COUNT_W-1:0] cmd_chk_free_count;

  csh_cmd_freelist #(
    .NUM_CTX(NUM_CTX)
  ) u_freelist (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_free_valid_s0(cpl_free_valid),
    .cmd_free_ctx_s0  (cpl_free_ctx),
    .cmd_pop_s0       (cmd_pop_s0),
    .cmd_head_valid_s0(cmd_head_valid_s0),
    .cmd_head_ctx_s0  (cmd_head_ctx_s0),
    .cmd_init_busy_s0 (cmd_init_busy_s0),
    .cmd_init_index_s0(cmd_init_index_s0),
    .cmd_init_done    (cmd_init_done),
    .cmd_free_count   (cmd_chk_free_count)
  );

  // ----------------------------------------------------------------------------
  // Parser and dispatch
  // ----------------------------------------------------------------------------
  wire                       cmd_alloc_valid_s3;
  wire                       cmd_alloc_grant_s3;
  wire [      CSH_CTX_W-1:0] cmd_alloc_ctx_s3;
  wire [      CSH_QID_W-1:0] cmd_alloc_sqid_s3;
  wire [      CSH_CID_W-1:0] cmd_alloc_cid_s3;
  wire [      CSH_SEQ_W-1:0] cmd_alloc_seq_s3;
  wire [     CSH_QPTR_W-1:0] cmd_alloc_slot_s3;
  wire [      CSH_OPC_W-1:0] cmd_alloc_opc_s3;
  wire                       cmd_alloc_dir_s3;
  wire                       cmd_alloc_fw_s3;
  wire [     CSH_XFER_W-1:0] cmd_alloc_len_s3;
  wire [  CSH_SLOTCNT_W-1:0] cmd_alloc_chunks_s3;
  wire [   CSH_STATUS_W-1:0] cmd_alloc_status_s3;
  wire                       cmd_alloc_report_s3;
  wire [CSH_ABORT_SLOTS-1:0] cmd_alloc_report_mask_s3;
  wire                       cmd_alloc_report_result_s3;

  csh_cmd_parse #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_parse (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .fetch_cmd_valid           (fetch_cmd_valid),
    .fetch_cmd_ready           (fetch_cmd_ready),
    .fetch_cmd_sqe             (fetch_cmd_sqe),
    .fetch_cmd_sqid            (fetch_cmd_sqid),
    .fetch_cmd_seq             (fetch_cmd_seq),
    .fetch_cmd_slot            (fetch_cmd_slot),
    .fw_ns_active              (fw_ns_active),
    .fw_ns_lba4k               (fw_ns_lba4k),
    .fw_ns_size_flat           (fw_ns_size_flat),
    .fw_abort_armed            (fw_abort_armed),
    .fw_abort_sqid_flat        (fw_abort_sqid_flat),
    .fw_abort_cid_flat         (fw_abort_cid_flat),
    .fw_abort_seq_flat         (fw_abort_seq_flat),
    .qctx_sq_deleting          (qctx_sq_deleting),
    .regs_ctrl_stop            (regs_ctrl_stop),
    .cmd_init_done             (cmd_init_done),
    .cmd_head_valid_s0         (cmd_head_valid_s0),
    .cmd_head_ctx_s0           (cmd_head_ctx_s0),
    .cmd_pop_s0                (cmd_pop_s0),
    .cmd_chk_pop_fw_s0         (cmd_chk_pop_fw_s0),
    .cmd_disp_valid            (cmd_disp_valid),
    .cmd_disp_ready            (cmd_disp_ready),
    .cmd_disp_ctx              (cmd_disp_ctx),
    .cmd_disp_sqid             (cmd_disp_sqid),
    .cmd_disp_seq              (cmd_disp_seq),
    .cmd_disp_fw               (cmd_disp_fw),
    .cmd_disp_len              (cmd_disp_len),
    .cmd_disp_chunks           (cmd_disp_chunks),
    .cmd_disp_sqe              (cmd_disp_sqe),
    .cmd_alloc_valid_s3        (cmd_alloc_valid_s3),
    .cmd_alloc_grant_s3        (cmd_alloc_grant_s3),
    .cmd_alloc_ctx_s3          (cmd_alloc_ctx_s3),
    .cmd_alloc_sqid_s3         (cmd_alloc_sqid_s3),
    .cmd_alloc_cid_s3          (cmd_alloc_cid_s3),
    .cmd_alloc_seq_s3          (cmd_alloc_seq_s3),
    .cmd_alloc_slot_s3         (cmd_alloc_slot_s3),
    .cmd_alloc_opc_s3          (cmd_alloc_opc_s3),
    .cmd_alloc_dir_s3          (cmd_alloc_dir_s3),
    .cmd_alloc_fw_s3           (cmd_alloc_fw_s3),
    .cmd_alloc_len_s3          (cmd_alloc_len_s3),
    .cmd_alloc_chunks_s3       (cmd_alloc_chunks_s3),
    .cmd_alloc_status_s3       (cmd_alloc_status_s3),
    .cmd_alloc_report_s3       (cmd_alloc_report_s3),
    .cmd_alloc_report_mask_s3  (cmd_alloc_report_mask_s3),
    .cmd_alloc_report_result_s3(cmd_alloc_report_result_s3)
  );

  // ----------------------------------------------------------------------------
  // Tracker
  // ----------------------------------------------------------------------------
  wire                    cmd_rec_valid;
  wire                    cmd_rec_ready;
  wire [   CSH_CTX_W-1:0] cmd_rec_ctx;
  wire [   CSH_QID_W-1:0] cmd_rec_sqid;
  wire [   CSH_CID_W-1:0] cmd_rec_cid;
  wire [CSH_STATUS_W-1:0] cmd_rec_status;
  wire [    CSH_DW_W-1:0] cmd_rec_dw0;
  wire [    CSH_DW_W-1:0] cmd_rec_dw1;
  wire [  CSH_QPTR_W-1:0] cmd_rec_slot;
  wire [   CSH_SEQ_W-1:0] cmd_rec_seq;
  wire                    cmd_fw_release_s2;
  wire                    cmd_chk_read_s0;
  wire                    cmd_chk_write_s2;
  wire                    cmd_chk_slot_owner_s2;
  wire                    cmd_chk_slot_chunk_s2;
  wire                    cmd_chk_done_owner_s2;
  wire                    cmd_chk_done_again_s2;
  wire                    cmd_chk_ret_owner_s2;
  wire                    cmd_chk_count_s2;
  wire                    cmd_chk_overflow_s2;
  wire                    cmd_chk_short_s2;

  csh_cmd_track #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CTX   (NUM_CTX)
  ) u_track (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .cmd_init_busy_s0          (cmd_init_busy_s0),
    .cmd_init_index_s0         (cmd_init_index_s0),
    .cmd_init_done             (cmd_init_done),
    .cmd_alloc_valid_s3        (cmd_alloc_valid_s3),
    .cmd_alloc_grant_s3        (cmd_alloc_grant_s3),
    .cmd_alloc_ctx_s3          (cmd_alloc_ctx_s3),
    .cmd_alloc_sqid_s3         (cmd_alloc_sqid_s3),
    .cmd_alloc_cid_s3          (cmd_alloc_cid_s3),
    .cmd_alloc_seq_s3          (cmd_alloc_seq_s3),
    .cmd_alloc_slot_s3         (cmd_alloc_slot_s3),
    .cmd_alloc_opc_s3          (cmd_alloc_opc_s3),
    .cmd_alloc_dir_s3          (cmd_alloc_dir_s3),
    .cmd_alloc_fw_s3           (cmd_alloc_fw_s3),
    .cmd_alloc_len_s3          (cmd_alloc_len_s3),
    .cmd_alloc_chunks_s3       (cmd_alloc_chunks_s3),
    .cmd_alloc_status_s3       (cmd_alloc_status_s3),
    .cmd_alloc_report_s3       (cmd_alloc_report_s3),
    .cmd_alloc_report_mask_s3  (cmd_alloc_report_mask_s3),
    .cmd_alloc_report_result_s3(cmd_alloc_report_result_s3),
    .be_tslot_valid            (be_tslot_valid),
    .be_tslot_ready            (be_tslot_ready),
    .be_tslot_ctx              (be_tslot_ctx),
    .be_tslot_chunk            (be_tslot_chunk),
    .be_tslot_addr             (be_tslot_addr),
    .be_tslot_err              (be_tslot_err),
    .be_tdone_valid            (be_tdone_valid),
    .be_tdone_ready            (be_tdone_ready),
    .be_tdone_ctx              (be_tdone_ctx),
    .be_tdone_status           (be_tdone_status),
    .be_tdone_slots            (be_tdone_slots),
    .fw_dma_valid              (fw_dma_valid),
    .fw_dma_ready              (fw_dma_ready),
    .fw_dma_ctx                (fw_dma_ctx),
    .fw_dma_chunk              (fw_dma_chunk),
    .fw_dma_total_len          (fw_dma_total_len),
    .fw_dma_nbytes             (fw_dma_nbytes),
    .fw_dma_buf_addr           (fw_dma_buf_addr),
    .fw_dma_dir                (fw_dma_dir),
    .fw_cpl_valid              (fw_cpl_valid),
    .fw_cpl_ready              (fw_cpl_ready),
    .fw_cpl_ctx                (fw_cpl_ctx),
    .fw_cpl_status             (fw_cpl_status),
    .fw_cpl_dw0                (fw_cpl_dw0),
    .fw_cpl_dw1                (fw_cpl_dw1),
    .fw_cpl_nreq               (fw_cpl_nreq),
    .dma_ret_valid             (dma_ret_valid),
    .dma_ret_ready             (dma_ret_ready),
    .dma_ret_ctx               (dma_ret_ctx),
    .dma_ret_chunk             (dma_ret_chunk),
    .dma_ret_buf_addr          (dma_ret_buf_addr),
    .dma_ret_fw                (dma_ret_fw),
    .dma_ret_status            (dma_ret_status),
    .fw_abort_armed            (fw_abort_armed),
    .fw_abort_sqid_flat        (fw_abort_sqid_flat),
    .fw_abort_cid_flat         (fw_abort_cid_flat),
    .fw_abort_seq_flat         (fw_abort_seq_flat),
    .qctx_sq_deleting          (qctx_sq_deleting),
    .regs_ctrl_stop            (regs_ctrl_stop),
    .cmd_chunk_valid           (cmd_chunk_valid),
    .cmd_chunk_ready           (cmd_chunk_ready),
    .cmd_chunk_ctx             (cmd_chunk_ctx),
    .cmd_chunk_chunk           (cmd_chunk_chunk),
    .cmd_chunk_dir             (cmd_chunk_dir),
    .cmd_chunk_buf_addr        (cmd_chunk_buf_addr),
    .cmd_chunk_nbytes          (cmd_chunk_nbytes),
    .cmd_chunk_total_len       (cmd_chunk_total_len),
    .cmd_chunk_skip            (cmd_chunk_skip),
    .cmd_chunk_fw              (cmd_chunk_fw),
    .cmd_ctx_err               (cmd_ctx_err),
    .cmd_bechunk_valid         (cmd_bechunk_valid),
    .cmd_bechunk_ready         (cmd_bechunk_ready),
    .be_tchunk_taken           (be_tchunk_taken),
    .cmd_bechunk_ctx           (cmd_bechunk_ctx),
    .cmd_bechunk_chunk         (cmd_bechunk_chunk),
    .cmd_bechunk_addr          (cmd_bechunk_addr),
    .cmd_bechunk_err           (cmd_bechunk_err),
    .cmd_dmaret_valid          (cmd_dmaret_valid),
    .cmd_dmaret_ready          (cmd_dmaret_ready),
    .cmd_dmaret_ctx            (cmd_dmaret_ctx),
    .cmd_dmaret_chunk          (cmd_dmaret_chunk),
    .cmd_dmaret_status         (cmd_dmaret_status),
    .cmd_cpl_valid             (cmd_rec_valid),
    .cmd_cpl_ready             (cmd_rec_ready),
    .cmd_cpl_ctx               (cmd_rec_ctx),
    .cmd_cpl_sqid              (cmd_rec_sqid),
    .cmd_cpl_cid               (cmd_rec_cid),
    .cmd_cpl_status            (cmd_rec_status),
    .cmd_cpl_dw0               (cmd_rec_dw0),
    .cmd_cpl_dw1               (cmd_rec_dw1),
    .cmd_cpl_slot              (cmd_rec_slot),
    .cmd_cpl_seq               (cmd_rec_seq),
    .cmd_fw_stray_valid        (cmd_fw_stray_valid),
    .cmd_fw_stray_ctx          (cmd_fw_stray_ctx),
    .cmd_fw_abort_valid        (cmd_fw_abort_valid),
    .cmd_fw_abort_mask         (cmd_fw_abort_mask),
    .cmd_fw_abort_result       (cmd_fw_abort_result),
    .cmd_fw_release_s2         (cmd_fw_release_s2),
    .cmd_chk_read_s0           (cmd_chk_read_s0),
    .cmd_chk_write_s2          (cmd_chk_write_s2),
    .cmd_chk_slot_owner_s2     (cmd_chk_slot_owner_s2),
    .cmd_chk_slot_chunk_s2     (cmd_chk_slot_chunk_s2),
    .cmd_chk_done_owner_s2     (cmd_chk_done_owner_s2),
    .cmd_chk_done_again_s2     (cmd_chk_done_again_s2),
    .cmd_chk_ret_owner_s2      (cmd_chk_ret_owner_s2),
    .cmd_chk_count_s2          (cmd_chk_count_s2),
    .cmd_chk_overflow_s2       (cmd_chk_overflow_s2),
    .cmd_chk_short_s2          (cmd_chk_short_s2)
  );

  // ----------------------------------------------------------------------------
  // SQ head stamp
  // ----------------------------------------------------------------------------
  localparam REC_W = CSH_CTX_W + CSH_CID_W + CSH_STATUS_W + 2 * CSH_DW_W + CSH_QPTR_W + CSH_SEQ_W;

  wire [REC_W-1:0] cmd_rec_data = {
    cmd_rec_ctx, cmd_rec_cid, cmd_rec_status, cmd_rec_dw0, cmd_rec_dw1, cmd_rec_slot, cmd_rec_seq
  };
  wire [REC_W-1:0] cmd_cpl_data;

  csh_cmd_stamp #(
    .NUM_QUEUES(NUM_QUEUES),
    .DATA_W    (REC_W)
  ) u_stamp (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_alloc_valid  (cmd_pop_s0),
    .cmd_alloc_sqid   (fetch_cmd_sqid),
    .cmd_alloc_slot   (fetch_cmd_slot),
    .cmd_rec_valid    (cmd_rec_valid),
    .cmd_rec_ready    (cmd_rec_ready),
    .cmd_rec_sqid     (cmd_rec_sqid),
    .cmd_rec_data     (cmd_rec_data),
    .cmd_cpl_valid    (cmd_cpl_valid),
    .cmd_cpl_ready    (cmd_cpl_ready),
    .cmd_cpl_sqid     (cmd_cpl_sqid),
    .cmd_cpl_data     (cmd_cpl_data),
    .cmd_cpl_head_slot(cmd_cpl_head_slot)
  );

  assign {cmd_cpl_ctx, cmd_cpl_cid, cmd_cpl_status, cmd_cpl_dw0, cmd_cpl_dw1, cmd_cpl_slot, cmd_cpl_seq} = cmd_cpl_data;

  // ----------------------------------------------------------------------------
  // Context counts
  // ----------------------------------------------------------------------------
  // A firmware-bound context counts as held by the hardware path until its
  // mailbox handshake, so a normal shutdown cannot end while it waits for
  // room. It rejoins the count when firmware completes it. The handshake is
  // registered first because it arrives from csh_prp and csh_fw, and the
  // registered pulse also tells csh_regs that an acknowledge is out of date.
  reg [COUNT_W-1:0] cmd_alloc_count_q;
  reg [COUNT_W-1:0] cmd_hw_count_q;
  reg cmd_idle_q;
  reg cmd_hw_idle_q;
  reg cmd_mbox_take_q;

  wire [COUNT_W-1:0] cmd_one = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] cmd_zero = {COUNT_W{1'b0}};

  wire [COUNT_W-1:0] cmd_alloc_count_next = cmd_alloc_count_q +
                                            (cmd_pop_s0 ? cmd_one : cmd_zero) -
                                            (cpl_free_valid ? cmd_one : cmd_zero);

  wire [COUNT_W-1:0] cmd_hw_count_next = cmd_hw_count_q +
                                         (cmd_pop_s0 ? cmd_one : cmd_zero) +
                                         (cmd_fw_release_s2 ? cmd_one : cmd_zero) -
                                         (cmd_mbox_take_q ? cmd_one : cmd_zero) -
                                         (cpl_free_valid ? cmd_one : cmd_zero);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_alloc_count_q <= {COUNT_W{1'b0}};
      cmd_hw_count_q    <= {COUNT_W{1'b0}};
      cmd_idle_q        <= 1'b1;
      cmd_hw_idle_q     <= 1'b1;
      cmd_mbox_take_q   <= 1'b0;
    end else begin
      cmd_mbox_take_q   <= prp_mbox_valid && prp_mbox_ready;
      cmd_alloc_count_q <= cmd_alloc_count_next;
      cmd_hw_count_q    <= cmd_hw_count_next;
      cmd_idle_q        <= (cmd_alloc_count_next == cmd_zero);
      cmd_hw_idle_q     <= (cmd_hw_count_next == cmd_zero);
    end
  end

  assign cmd_idle    = cmd_idle_q;
  assign cmd_hw_idle = cmd_hw_idle_q;
  assign cmd_mbox_taken = cmd_mbox_take_q;

endmodule
