// ============================================================================
// csh_cmd_parse.v
// Entry checks, allocation and dispatch
// ============================================================================

module csh_cmd_parse (
  clk,
  rst_n,
  fetch_cmd_valid,
  fetch_cmd_ready,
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
  qctx_sq_deleting,
  regs_ctrl_stop,
  cmd_init_done,
  cmd_head_valid_s0,
  cmd_head_ctx_s0,
  cmd_pop_s0,
  cmd_chk_pop_fw_s0,
  cmd_disp_valid,
  cmd_disp_ready,
  cmd_disp_ctx,
  cmd_disp_sqid,
  cmd_disp_seq,
  cmd_disp_fw,
  cmd_disp_len,
  cmd_disp_chunks,
  cmd_disp_sqe,
  cmd_alloc_valid_s3,
  cmd_alloc_grant_s3,
  cmd_alloc_ctx_s3,
  cmd_alloc_sqid_s3,
  cmd_alloc_cid_s3,
  cmd_alloc_seq_s3,
  cmd_alloc_slot_s3,
  cmd_alloc_opc_s3,
  cmd_alloc_dir_s3,
  cmd_alloc_fw_s3,
  cmd_alloc_len_s3,
  cmd_alloc_chunks_s3,
  cmd_alloc_status_s3,
  cmd_alloc_report_s3,
  cmd_alloc_report_mask_s3,
  cmd_alloc_report_result_s3
);

  parameter NUM_QUEUES = 33;

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_cmd_defs.vh"

  localparam QID_SPAN = 1 << CSH_QID_W;
  localparam HI_W = CSH_LBA_W / 2;
  localparam SPAN_W = CSH_CMD_SPAN_W;
  localparam NLB1_W = CSH_CMD_NLB1_W;

  localparam [SPAN_W-1:0] SPAN_ONE_PAGE = CSH_CHUNK_BYTES;
  localparam [SPAN_W-1:0] SPAN_TWO_PAGES = 2 * CSH_CHUNK_BYTES;
  localparam integer MAX_4K_INT = CSH_CMD_MAX_LBAS_4K;
  localparam integer MAX_512_INT = CSH_CMD_MAX_LBAS_512;
  localparam [NLB1_W-1:0] MAX_LBAS_4K = MAX_4K_INT[NLB1_W-1:0];
  localparam [NLB1_W-1:0] MAX_LBAS_512 = MAX_512_INT[NLB1_W-1:0];
  localparam [CSH_NSID_W-1:0] NSID_LAST = CSH_NUM_NS;

  input wire clk;
  input wire rst_n;
  input wire fetch_cmd_valid;
  output wire fetch_cmd_ready;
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
  input wire [NUM_QUEUES-1:0] qctx_sq_deleting;
  input wire regs_ctrl_stop;
  input wire cmd_init_done;
  input wire cmd_head_valid_s0;
  input wire [CSH_CTX_W-1:0] cmd_head_ctx_s0;
  output wire cmd_pop_s0;
  output wire cmd_chk_pop_fw_s0;
  output wire cmd_disp_valid;
  input wire cmd_disp_ready;
  output wire [CSH_CTX_W-1:0] cmd_disp_ctx;
  output wire [CSH_QID_W-1:0] cmd_disp_sqid;
  output wire [CSH_SEQ_W-1:0] cmd_disp_seq;
  output wire cmd_disp_fw;
  output wire [CSH_XFER_W-1:0] cmd_disp_len;
  output wire [CSH_SLOTCNT_W-1:0] cmd_disp_chunks;
  output wire [CSH_SQE_W-1:0] cmd_disp_sqe;
  output wire cmd_alloc_valid_s3;
  input wire cmd_alloc_grant_s3;
  output wire [CSH_CTX_W-1:0] cmd_alloc_ctx_s3;
  output wire [CSH_QID_W-1:0] cmd_alloc_sqid_s3;
  output wire [CSH_CID_W-1:0] cmd_alloc_cid_s3;
  output wire [CSH_SEQ_W-1:0] cmd_alloc_seq_s3;
  output wire [CSH_QPTR_W-1:0] cmd_alloc_slot_s3;
  output wire [CSH_OPC_W-1:0] cmd_alloc_opc_s3;
  output wire cmd_alloc_dir_s3;
  output wire cmd_alloc_fw_s3;
  output wire [CSH_XFER_W-1:0] cmd_alloc_len_s3;
  output wire [CSH_SLOTCNT_W-1:0] cmd_alloc_chunks_s3;
  output wire [CSH_STATUS_W-1:0] cmd_alloc_status_s3;
  output wire cmd_alloc_report_s3;
  output wire [CSH_ABORT_SLOTS-1:0] cmd_alloc_report_mask_s3;
  output wire cmd_alloc_report_result_s3;

  // ----------------------------------------------------------------------------
  // Entry fields
  // ----------------------------------------------------------------------------
  wire [CSH_OPC_W-1:0] cmd_opc_s0 = fetch_cmd_sqe[CSH_SQE_OPC_LSB+:CSH_SQE_OPC_W];
  wire [CSH_SQE_PSDT_W-1:0] cmd_psdt_s0 = fetch_cmd_sqe[CSH_SQE_PSDT_LSB+:CSH_SQE_PSDT_W];
  wire [CSH_CID_W-1:0] cmd_cid_s0 = fetch_cmd_sqe[CSH_SQE_CID_LSB+:CSH_SQE_CID_W];
  wire [CSH_NSID_W-1:0] cmd_nsid_s0 = fetch_cmd_sqe[CSH_SQE_NSID_LSB+:CSH_SQE_NSID_W];
  wire [CSH_LBA_W-1:0] cmd_slba_s0 = fetch_cmd_sqe[CSH_SQE_SLBA_LSB+:CSH_SQE_SLBA_W];
  wire [CSH_NLB_W-1:0] cmd_nlb_s0 = fetch_cmd_sqe[CSH_SQE_NLB_LSB+:CSH_SQE_NLB_W];
  wire [CSH_PAGE_OFS_W-1:0] cmd_prp1_s0 = fetch_cmd_sqe[CSH_SQE_PRP1_LSB+:CSH_PAGE_OFS_W];
  wire [CSH_PAGE_OFS_W-1:0] cmd_prp2_s0 = fetch_cmd_sqe[CSH_SQE_PRP2_LSB+:CSH_PAGE_OFS_W];

  // ----------------------------------------------------------------------------
  // Peek stage
  // ----------------------------------------------------------------------------
  // The first half of the checks runs on the entry while fetch still offers it.
  // The payload must hold until taken, so the results stay valid for it.
  wire cmd_ns_in_range_s0 = (cmd_nsid_s0 != {CSH_NSID_W{1'b0}}) && (cmd_nsid_s0 <= NSID_LAST);
  wire cmd_ns_all_s0 = (cmd_nsid_s0 == CSH_NSID_ALL);
  wire [CSH_NSIDX_W-1:0] cmd_ns_index_s0 = cmd_nsid_s0[CSH_NSIDX_W-1:0] - 1'b1;
  wire [HI_W:0]          cmd_end_lo_s0      = {1'b0, cmd_slba_s0[HI_W-1:0]} +
                                              {{(HI_W + 1 - CSH_NLB_W) {1'b0}}, cmd_nlb_s0} +
                                              {{HI_W{1'b0}}, 1'b1};
  wire [HI_W:0] cmd_hi_inc_s0 = {1'b0, cmd_slba_s0[CSH_LBA_W-1:HI_W]} + {{HI_W{1'b0}}, 1'b1};
  wire [NLB1_W-1:0] cmd_nlb1_s0 = {1'b0, cmd_nlb_s0} + {{CSH_NLB_W{1'b0}}, 1'b1};
  wire [NLB1_W-1:0]      cmd_up512_s0       = {1'b0, cmd_nlb_s0} +
                                              {{(NLB1_W - 3) {1'b0}}, cmd_prp1_s0[11:9]} +
                                              {{CSH_NLB_W{1'b0}}, 1'b1};

  // Abort slot match by SQID, CID and an older sequence number
  reg [CSH_ABORT_SLOTS-1:0] cmd_match_s0;
  reg [CSH_SEQ_W-1:0] cmd_seq_diff_s0;
  integer slot;
  always @(*) begin
    for (slot = 0; slot < CSH_ABORT_SLOTS; slot = slot + 1) begin
      cmd_seq_diff_s0 = fw_abort_seq_flat[slot*CSH_SEQ_W+:CSH_SEQ_W] - fetch_cmd_seq;
      cmd_match_s0[slot] = fw_abort_armed[slot] &&
                           (fw_abort_sqid_flat[slot*CSH_QID_W+:CSH_QID_W] == fetch_cmd_sqid) &&
                           (fw_abort_cid_flat[slot*16+:16] == cmd_cid_s0) &&
                           (cmd_seq_diff_s0 != {CSH_SEQ_W{1'b0}}) &&
                           !cmd_seq_diff_s0[CSH_SEQ_W-1];
    end
  end

  reg cmd_peek_valid_s1;
  reg cmd_ns_in_range_s1;
  reg cmd_ns_all_s1;
  reg [CSH_NSIDX_W-1:0] cmd_ns_index_s1;
  reg [HI_W:0] cmd_end_lo_s1;
  reg [HI_W:0] cmd_hi_inc_s1;
  reg [NLB1_W-1:0] cmd_nlb1_s1;
  reg [NLB1_W-1:0] cmd_up512_s1;
  reg [CSH_ABORT_SLOTS-1:0] cmd_match_s1;

  reg cmd_entry_valid_s2;
  reg cmd_alloc_valid_q;

  wire cmd_take_ok_s1 = cmd_init_done && cmd_peek_valid_s1 && !cmd_entry_valid_s2 && cmd_head_valid_s0;
  wire cmd_accept_s1 = fetch_cmd_valid && cmd_take_ok_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_peek_valid_s1 <= 1'b0;
    end else begin
      cmd_peek_valid_s1 <= fetch_cmd_valid && !cmd_accept_s1;
    end
  end

  always @(posedge clk) begin
    cmd_ns_in_range_s1 <= cmd_ns_in_range_s0;
    cmd_ns_all_s1      <= cmd_ns_all_s0;
    cmd_ns_index_s1    <= cmd_ns_index_s0;
    cmd_end_lo_s1      <= cmd_end_lo_s0;
    cmd_hi_inc_s1      <= cmd_hi_inc_s0;
    cmd_nlb1_s1        <= cmd_nlb1_s0;
    cmd_up512_s1       <= cmd_up512_s0;
    cmd_match_s1       <= cmd_match_s0;
  end

  // ----------------------------------------------------------------------------
  // Opcode class
  // ----------------------------------------------------------------------------
  wire cmd_io_s1 = (fetch_cmd_sqid != {CSH_QID_W{1'b0}});
  wire cmd_flush_s1 = cmd_io_s1 && (cmd_opc_s0 == CSH_OPC_NVM_FLUSH);
  wire cmd_write_s1 = cmd_io_s1 && (cmd_opc_s0 == CSH_OPC_NVM_WRITE);
  wire cmd_read_s1 = cmd_io_s1 && (cmd_opc_s0 == CSH_OPC_NVM_READ);
  wire cmd_rw_s1 = cmd_write_s1 || cmd_read_s1;
  wire cmd_fw_s1 = !(cmd_rw_s1 || cmd_flush_s1);

  // ----------------------------------------------------------------------------
  // Namespace, size and range checks
  // ----------------------------------------------------------------------------
  wire cmd_ns_active_s1 = fw_ns_active[cmd_ns_index_s1];
  wire cmd_lba4k_s1 = fw_ns_lba4k[cmd_ns_index_s1];
  wire [CSH_LBA_W-1:0] cmd_nsze_s1 = fw_ns_size_flat[cmd_ns_index_s1*CSH_LBA_W+:CSH_LBA_W];
  wire cmd_ns_ok_s1 = cmd_ns_in_range_s1 && cmd_ns_active_s1;

  wire cmd_psdt_bad_s1 = cmd_rw_s1 && (cmd_psdt_s0 != {CSH_SQE_PSDT_W{1'b0}});
  wire cmd_ns_bad_s1 = cmd_rw_s1 ? !cmd_ns_ok_s1 : cmd_flush_s1 ? !(cmd_ns_ok_s1 || cmd_ns_all_s1) : 1'b0;
  wire cmd_mdts_bad_s1 = cmd_rw_s1 && (cmd_lba4k_s1 ? (cmd_nlb1_s1 > MAX_LBAS_4K) : (cmd_nlb1_s1 > MAX_LBAS_512));

  // The low half carry picks the precomputed high half, so one compare remains
  wire [HI_W:0] cmd_end_hi_s1 = cmd_end_lo_s1[HI_W] ? cmd_hi_inc_s1 : {1'b0, cmd_slba_s0[CSH_LBA_W-1:HI_W]};
  wire [HI_W:0] cmd_nsze_hi_s1 = {1'b0, cmd_nsze_s1[CSH_LBA_W-1:HI_W]};

  wire cmd_range_bad_s1 = cmd_rw_s1 &&
                          ((cmd_end_hi_s1 > cmd_nsze_hi_s1) ||
                           ((cmd_end_hi_s1 == cmd_nsze_hi_s1) &&
                            (cmd_end_lo_s1[HI_W-1:0] > cmd_nsze_s1[HI_W-1:0])));

  // ----------------------------------------------------------------------------
  // PRP offset checks
  // ----------------------------------------------------------------------------
  wire [SPAN_W-1:0] cmd_span_s1 = cmd_lba4k_s1 ?
                                  {cmd_nlb1_s1, cmd_prp1_s0[CSH_PAGE_OFS_W-1:0]} :
                                  {3'b000, cmd_up512_s1, cmd_prp1_s0[8:0]};

  wire cmd_two_pages_s1 = (cmd_span_s1 > SPAN_ONE_PAGE) && (cmd_span_s1 <= SPAN_TWO_PAGES);
  wire cmd_many_pages_s1 = (cmd_span_s1 > SPAN_TWO_PAGES);

  wire cmd_prp1_bad_s1 = cmd_rw_s1 && (cmd_prp1_s0[1:0] != 2'b00);
  wire cmd_prp2_bad_s1 = cmd_rw_s1 &&
                         ((cmd_two_pages_s1 && (cmd_prp2_s0[CSH_PAGE_OFS_W-1:0] != 12'h000)) ||
                          (cmd_many_pages_s1 && (cmd_prp2_s0[2:0] != 3'b000)));

  // ----------------------------------------------------------------------------
  // Status and abort checkpoint
  // ----------------------------------------------------------------------------
  // Allocation and dispatch are one checkpoint here, because dispatch valid
  // cannot be withdrawn once raised.
  wire [CSH_STATUS_W-1:0] cmd_check_status_s1 =
      cmd_psdt_bad_s1                      ? CSH_STS_INVALID_FIELD :
      cmd_ns_bad_s1                        ? CSH_STS_INVALID_NS :
      cmd_mdts_bad_s1                      ? CSH_STS_INVALID_FIELD :
      cmd_range_bad_s1                     ? CSH_STS_LBA_RANGE :
      (cmd_prp1_bad_s1 || cmd_prp2_bad_s1) ? CSH_STS_PRP_OFFSET : CSH_STS_SUCCESS;

  wire [QID_SPAN-1:0] cmd_deleting_pad = {{(QID_SPAN - NUM_QUEUES) {1'b0}}, qctx_sq_deleting};

  wire cmd_slot_hit_s1 = |cmd_match_s1;

  wire cmd_check_fail_s1 = (cmd_check_status_s1 != CSH_STS_SUCCESS);
  wire cmd_stop_hit_s1 = cmd_deleting_pad[fetch_cmd_sqid] || regs_ctrl_stop;

  wire [CSH_STATUS_W-1:0] cmd_status_s1 =
      cmd_check_fail_s1 ? cmd_check_status_s1 :
      cmd_slot_hit_s1   ? CSH_STS_ABORT_REQUESTED :
      cmd_stop_hit_s1   ? CSH_CMD_STS_SQ_DELETED : CSH_STS_SUCCESS;

  wire cmd_ok_s1 = !cmd_check_fail_s1 && !cmd_slot_hit_s1 && !cmd_stop_hit_s1;

  // ----------------------------------------------------------------------------
  // Length and chunk count
  // ----------------------------------------------------------------------------
  // Only lengths within the transfer limit are used, so the shifts may drop bits
  wire [CSH_XFER_W-1:0] cmd_len_4k_s1 = {cmd_nlb1_s1[CSH_XFER_W-CSH_CMD_LBA4K_SHIFT-1:0], {CSH_CMD_LBA4K_SHIFT{1'b0}}};
  wire [CSH_XFER_W-1:0] cmd_len_512_s1 = {
    cmd_nlb1_s1[CSH_XFER_W-CSH_CMD_LBA512_SHIFT-1:0], {CSH_CMD_LBA512_SHIFT{1'b0}}
  };

  wire [CSH_XFER_W-1:0] cmd_len_s1 = !cmd_rw_s1 ? {CSH_XFER_W{1'b0}} : cmd_lba4k_s1 ? cmd_len_4k_s1 : cmd_len_512_s1;

  wire [CSH_SLOTCNT_W-1:0] cmd_chunks_512_s1 = cmd_nlb1_s1[CSH_SLOTCNT_W+2:3] +
                                               {{(CSH_SLOTCNT_W - 1) {1'b0}}, |cmd_nlb1_s1[2:0]};

  wire [CSH_SLOTCNT_W-1:0] cmd_chunks_s1 =
      !cmd_rw_s1   ? {CSH_SLOTCNT_W{1'b0}} :
      cmd_lba4k_s1 ? cmd_nlb1_s1[CSH_SLOTCNT_W-1:0] : cmd_chunks_512_s1;

  // ----------------------------------------------------------------------------
  // Entry register
  // ----------------------------------------------------------------------------
  reg [CSH_SQE_W-1:0] cmd_entry_sqe_s2;
  reg [CSH_QID_W-1:0] cmd_entry_sqid_s2;
  reg [CSH_SEQ_W-1:0] cmd_entry_seq_s2;
  reg [CSH_QPTR_W-1:0] cmd_entry_slot_s2;
  reg [CSH_CTX_W-1:0] cmd_entry_ctx_s2;
  reg cmd_entry_fw_s2;
  reg cmd_entry_dir_s2;
  reg [CSH_XFER_W-1:0] cmd_entry_len_s2;
  reg [CSH_SLOTCNT_W-1:0] cmd_entry_chunks_s2;
  reg [CSH_STATUS_W-1:0] cmd_entry_status_s2;
  reg cmd_entry_ok_s2;
  reg cmd_entry_report_s2;
  reg [CSH_ABORT_SLOTS-1:0] cmd_entry_report_mask_s2;
  reg cmd_entry_report_result_s2;

  wire cmd_entry_leave_s2 = cmd_entry_valid_s2 && !cmd_alloc_valid_q && (!cmd_entry_ok_s2 || cmd_disp_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_entry_valid_s2 <= 1'b0;
      cmd_entry_ok_s2    <= 1'b0;
    end else if (cmd_accept_s1) begin
      cmd_entry_valid_s2 <= 1'b1;
      cmd_entry_ok_s2    <= cmd_ok_s1;
    end else if (cmd_entry_leave_s2) begin
      cmd_entry_valid_s2 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_accept_s1) begin
      cmd_entry_sqe_s2           <= fetch_cmd_sqe;
      cmd_entry_sqid_s2          <= fetch_cmd_sqid;
      cmd_entry_seq_s2           <= fetch_cmd_seq;
      cmd_entry_slot_s2          <= fetch_cmd_slot;
      cmd_entry_ctx_s2           <= cmd_head_ctx_s0;
      cmd_entry_fw_s2            <= cmd_fw_s1;
      cmd_entry_dir_s2           <= cmd_write_s1 ? CSH_DIR_FROM_HOST : CSH_DIR_TO_HOST;
      cmd_entry_len_s2           <= cmd_len_s1;
      cmd_entry_chunks_s2        <= cmd_chunks_s1;
      cmd_entry_status_s2        <= cmd_status_s1;
      cmd_entry_report_s2        <= cmd_slot_hit_s1;
      cmd_entry_report_mask_s2   <= cmd_match_s1;
      cmd_entry_report_result_s2 <= cmd_check_fail_s1 ? CSH_ABRES_NORMAL : CSH_ABRES_ABORTED;
    end
  end

  // ----------------------------------------------------------------------------
  // Allocation request to the tracker
  // ----------------------------------------------------------------------------
  reg [      CSH_CTX_W-1:0] cmd_alloc_ctx_q;
  reg [      CSH_QID_W-1:0] cmd_alloc_sqid_q;
  reg [      CSH_CID_W-1:0] cmd_alloc_cid_q;
  reg [      CSH_SEQ_W-1:0] cmd_alloc_seq_q;
  reg [     CSH_QPTR_W-1:0] cmd_alloc_slot_q;
  reg [      CSH_OPC_W-1:0] cmd_alloc_opc_q;
  reg                       cmd_alloc_dir_q;
  reg                       cmd_alloc_fw_q;
  reg [     CSH_XFER_W-1:0] cmd_alloc_len_q;
  reg [  CSH_SLOTCNT_W-1:0] cmd_alloc_chunks_q;
  reg [   CSH_STATUS_W-1:0] cmd_alloc_status_q;
  reg                       cmd_alloc_report_q;
  reg [CSH_ABORT_SLOTS-1:0] cmd_alloc_report_mask_q;
  reg                       cmd_alloc_report_result_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_alloc_valid_q <= 1'b0;
    end else if (cmd_entry_leave_s2) begin
      cmd_alloc_valid_q <= 1'b1;
    end else if (cmd_alloc_grant_s3) begin
      cmd_alloc_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_entry_leave_s2) begin
      cmd_alloc_ctx_q           <= cmd_entry_ctx_s2;
      cmd_alloc_sqid_q          <= cmd_entry_sqid_s2;
      cmd_alloc_cid_q           <= cmd_entry_sqe_s2[CSH_SQE_CID_LSB+:CSH_SQE_CID_W];
      cmd_alloc_seq_q           <= cmd_entry_seq_s2;
      cmd_alloc_slot_q          <= cmd_entry_slot_s2;
      cmd_alloc_opc_q           <= cmd_entry_sqe_s2[CSH_SQE_OPC_LSB+:CSH_SQE_OPC_W];
      cmd_alloc_dir_q           <= cmd_entry_dir_s2;
      cmd_alloc_fw_q            <= cmd_entry_fw_s2;
      cmd_alloc_len_q           <= cmd_entry_len_s2;
      cmd_alloc_chunks_q        <= cmd_entry_chunks_s2;
      cmd_alloc_status_q        <= cmd_entry_status_s2;
      cmd_alloc_report_q        <= cmd_entry_report_s2;
      cmd_alloc_report_mask_q   <= cmd_entry_report_mask_s2;
      cmd_alloc_report_result_q <= cmd_entry_report_result_s2;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign fetch_cmd_ready            = cmd_take_ok_s1;
  assign cmd_pop_s0                 = cmd_accept_s1;
  assign cmd_chk_pop_fw_s0          = cmd_fw_s1 && cmd_ok_s1;

  assign cmd_disp_valid             = cmd_entry_valid_s2 && cmd_entry_ok_s2 && !cmd_alloc_valid_q;
  assign cmd_disp_ctx               = cmd_entry_ctx_s2;
  assign cmd_disp_sqid              = cmd_entry_sqid_s2;
  assign cmd_disp_seq               = cmd_entry_seq_s2;
  assign cmd_disp_fw                = cmd_entry_fw_s2;
  assign cmd_disp_len               = cmd_entry_len_s2;
  assign cmd_disp_chunks            = cmd_entry_chunks_s2;
  assign cmd_disp_sqe               = cmd_entry_sqe_s2;

  assign cmd_alloc_valid_s3         = cmd_alloc_valid_q;
  assign cmd_alloc_ctx_s3           = cmd_alloc_ctx_q;
  assign cmd_alloc_sqid_s3          = cmd_alloc_sqid_q;
  assign cmd_alloc_cid_s3           = cmd_alloc_cid_q;
  assign cmd_alloc_seq_s3           = cmd_alloc_seq_q;
  assign cmd_alloc_slot_s3          = cmd_alloc_slot_q;
  assign cmd_alloc_opc_s3           = cmd_alloc_opc_q;
  assign cmd_alloc_dir_s3           = cmd_alloc_dir_q;
  assign cmd_alloc_fw_s3            = cmd_alloc_fw_q;
  assign cmd_alloc_len_s3           = cmd_alloc_len_q;
  assign cmd_alloc_chunks_s3        = cmd_alloc_chunks_q;
  assign cmd_alloc_status_s3        = cmd_alloc_status_q;
  assign cmd_alloc_report_s3        = cmd_alloc_report_q;
  assign cmd_alloc_report_mask_s3   = cmd_alloc_report_mask_q;
  assign cmd_alloc_report_result_s3 = cmd_alloc_report_result_q;

endmodule
