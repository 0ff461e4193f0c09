// ============================================================================
// csh_cmd_update.v
// Context row update for one tracker operation
// ============================================================================

module csh_cmd_update (
  cmd_op_s2,
  cmd_ctx_s2,
  cmd_chunk_s2,
  cmd_addr_s2,
  cmd_flag_s2,
  cmd_status_s2,
  cmd_count_s2,
  cmd_len_s2,
  cmd_nbytes_s2,
  cmd_dw0_s2,
  cmd_dw1_s2,
  cmd_report_s2,
  cmd_report_mask_s2,
  cmd_report_result_s2,
  cmd_row_s2,
  fw_abort_armed,
  fw_abort_sqid_flat,
  fw_abort_cid_flat,
  fw_abort_seq_flat,
  qctx_sq_deleting,
  regs_ctrl_stop,
  cmd_write_s2,
  cmd_row_next_s2,
  cmd_chunk_push_s2,
  cmd_chunk_data_s2,
  cmd_bechunk_push_s2,
  cmd_bechunk_data_s2,
  cmd_dmaret_push_s2,
  cmd_dmaret_data_s2,
  cmd_cpl_push_s2,
  cmd_cpl_data_s2,
  cmd_stray_s2,
  cmd_abort_report_s2,
  cmd_abort_mask_s2,
  cmd_abort_result_s2,
  cmd_fw_release_s2,
  cmd_fault_slot_owner_s2,
  cmd_fault_slot_chunk_s2,
  cmd_fault_done_owner_s2,
  cmd_fault_done_again_s2,
  cmd_fault_ret_owner_s2,
  cmd_fault_count_s2
);

  parameter NUM_QUEUES = 33;

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_cmd_defs.vh"

  localparam QID_SPAN = 1 << CSH_QID_W;
  localparam ROW_W = CSH_CMD_ROW_USED_W;
  localparam CHUNK_DATA_W = CSH_CTX_W + CSH_CHUNK_W + 1 + CSH_BUF_AW + CSH_CHUNK_LEN_W + CSH_XFER_W + 2;
  localparam BECH_DATA_W = CSH_CTX_W + CSH_CHUNK_W + CSH_BUF_AW + 1;
  localparam DRET_DATA_W = CSH_CTX_W + CSH_CHUNK_W + CSH_STATUS_W;
  localparam CPL_DATA_W = CSH_CTX_W + CSH_QID_W + CSH_CID_W + CSH_STATUS_W + 2 * CSH_DW_W + CSH_QPTR_W + CSH_SEQ_W;

  localparam [CSH_CHUNK_LEN_W-1:0] FULL_CHUNK = CSH_CHUNK_BYTES;

  input wire [CSH_CMD_OP_W-1:0] cmd_op_s2;
  input wire [CSH_CTX_W-1:0] cmd_ctx_s2;
  input wire [CSH_CHUNK_W-1:0] cmd_chunk_s2;
  input wire [CSH_BUF_AW-1:0] cmd_addr_s2;
  input wire cmd_flag_s2;
  input wire [CSH_STATUS_W-1:0] cmd_status_s2;
  input wire [CSH_SLOTCNT_W-1:0] cmd_count_s2;
  input wire [CSH_XFER_W-1:0] cmd_len_s2;
  input wire [CSH_CHUNK_LEN_W-1:0] cmd_nbytes_s2;
  input wire [CSH_DW_W-1:0] cmd_dw0_s2;
  input wire [CSH_DW_W-1:0] cmd_dw1_s2;
  input wire cmd_report_s2;
  input wire [CSH_ABORT_SLOTS-1:0] cmd_report_mask_s2;
  input wire cmd_report_result_s2;
  input wire [ROW_W-1:0] cmd_row_s2;
  input wire [CSH_ABORT_SLOTS-1:0] fw_abort_armed;
  input wire [CSH_ABORT_SLOTS*CSH_QID_W-1:0] fw_abort_sqid_flat;
  input wire [CSH_ABORT_SLOTS*16-1:0] fw_abort_cid_flat;
  input wire [CSH_ABORT_SLOTS*CSH_SEQ_W-1:0] fw_abort_seq_flat;
  input wire [NUM_QUEUES-1:0] qctx_sq_deleting;
  input wire regs_ctrl_stop;
  output wire cmd_write_s2;
  output wire [ROW_W-1:0] cmd_row_next_s2;
  output wire cmd_chunk_push_s2;
  output wire [CHUNK_DATA_W-1:0] cmd_chunk_data_s2;
  output wire cmd_bechunk_push_s2;
  output wire [BECH_DATA_W-1:0] cmd_bechunk_data_s2;
  output wire cmd_dmaret_push_s2;
  output wire [DRET_DATA_W-1:0] cmd_dmaret_data_s2;
  output wire cmd_cpl_push_s2;
  output wire [CPL_DATA_W-1:0] cmd_cpl_data_s2;
  output wire cmd_stray_s2;
  output wire cmd_abort_report_s2;
  output wire [CSH_ABORT_SLOTS-1:0] cmd_abort_mask_s2;
  output wire cmd_abort_result_s2;
  output wire cmd_fw_release_s2;
  output wire cmd_fault_slot_owner_s2;
  output wire cmd_fault_slot_chunk_s2;
  output wire cmd_fault_done_owner_s2;
  output wire cmd_fault_done_again_s2;
  output wire cmd_fault_ret_owner_s2;
  output wire cmd_fault_count_s2;

  // ----------------------------------------------------------------------------
  // Row fields
  // ----------------------------------------------------------------------------
  wire [CSH_CMD_OWN_W-1:0] cmd_own_s2 = cmd_row_s2[CSH_CMD_ROW_OWN_LSB+:CSH_CMD_OWN_W];
  wire [CSH_QID_W-1:0] cmd_sqid_s2 = cmd_row_s2[CSH_CMD_ROW_SQID_LSB+:CSH_QID_W];
  wire [CSH_CID_W-1:0] cmd_cid_s2 = cmd_row_s2[CSH_CMD_ROW_CID_LSB+:CSH_CID_W];
  wire [CSH_SEQ_W-1:0] cmd_seq_s2 = cmd_row_s2[CSH_CMD_ROW_SEQ_LSB+:CSH_SEQ_W];
  wire [CSH_QPTR_W-1:0] cmd_slot_s2 = cmd_row_s2[CSH_CMD_ROW_SLOT_LSB+:CSH_QPTR_W];
  wire cmd_dir_s2 = cmd_row_s2[CSH_CMD_ROW_DIR_BIT];
  wire [CSH_XFER_W-1:0] cmd_xfer_s2 = cmd_row_s2[CSH_CMD_ROW_LEN_LSB+:CSH_XFER_W];
  wire [CSH_SLOTCNT_W-1:0] cmd_chunks_s2 = cmd_row_s2[CSH_CMD_ROW_CHUNKS_LSB+:CSH_SLOTCNT_W];
  wire [CSH_SLOTCNT_W-1:0] cmd_rcvd_s2 = cmd_row_s2[CSH_CMD_ROW_RCVD_LSB+:CSH_SLOTCNT_W];
  wire [CSH_SLOTCNT_W-1:0] cmd_ret_s2 = cmd_row_s2[CSH_CMD_ROW_RET_LSB+:CSH_SLOTCNT_W];
  wire cmd_done_s2 = cmd_row_s2[CSH_CMD_ROW_DONE_BIT];
  wire [CSH_SLOTCNT_W-1:0] cmd_dslots_s2 = cmd_row_s2[CSH_CMD_ROW_DSLOTS_LSB+:CSH_SLOTCNT_W];
  wire [CSH_STATUS_W-1:0] cmd_dstat_s2 = cmd_row_s2[CSH_CMD_ROW_DSTAT_LSB+:CSH_STATUS_W];
  wire [CSH_STATUS_W-1:0] cmd_err_s2 = cmd_row_s2[CSH_CMD_ROW_ERR_LSB+:CSH_STATUS_W];
  wire cmd_aborted_s2 = cmd_row_s2[CSH_CMD_ROW_ABORT_BIT];
  wire [CSH_DW_W-1:0] cmd_row_dw0_s2 = cmd_row_s2[CSH_CMD_ROW_DW0_LSB+:CSH_DW_W];
  wire [CSH_DW_W-1:0] cmd_row_dw1_s2 = cmd_row_s2[CSH_CMD_ROW_DW1_LSB+:CSH_DW_W];

  // ----------------------------------------------------------------------------
  // Operation and ownership
  // ----------------------------------------------------------------------------
  wire cmd_is_alloc_s2 = (cmd_op_s2 == CSH_CMD_OP_ALLOC);
  wire cmd_is_slot_s2 = (cmd_op_s2 == CSH_CMD_OP_SLOT);
  wire cmd_is_ret_s2 = (cmd_op_s2 == CSH_CMD_OP_RET);
  wire cmd_is_done_s2 = (cmd_op_s2 == CSH_CMD_OP_DONE);
  wire cmd_is_fwdma_s2 = (cmd_op_s2 == CSH_CMD_OP_FWDMA);
  wire cmd_is_fwcpl_s2 = (cmd_op_s2 == CSH_CMD_OP_FWCPL);

  wire cmd_held_hw_s2 = (cmd_own_s2 == CSH_CMD_OWN_HW);
  wire cmd_held_fw_s2 = (cmd_own_s2 == CSH_CMD_OWN_FW);

  wire cmd_chunk_in_range_s2 = ({1'b0, cmd_chunk_s2} < cmd_chunks_s2);

  // For a return, the flag says it belongs to a firmware request. A firmware
  // request may still arrive after its completion took the arbiter first.
  wire cmd_op_ok_s2 =
      cmd_is_alloc_s2 ||
      (cmd_is_slot_s2 && cmd_held_hw_s2 && cmd_chunk_in_range_s2) ||
      (cmd_is_ret_s2 && (cmd_flag_s2 ? cmd_held_fw_s2 : cmd_held_hw_s2)) ||
      (cmd_is_done_s2 && cmd_held_hw_s2 && !cmd_done_s2) ||
      (cmd_is_fwdma_s2 && cmd_held_fw_s2) ||
      (cmd_is_fwcpl_s2 && cmd_held_fw_s2 && !cmd_done_s2);

  // ----------------------------------------------------------------------------
  // Counters and completion point
  // ----------------------------------------------------------------------------
  wire cmd_count_in_s2 = cmd_op_ok_s2 && (cmd_is_slot_s2 || cmd_is_fwdma_s2);
  wire cmd_count_out_s2 = cmd_op_ok_s2 && cmd_is_ret_s2;
  wire cmd_done_set_s2 = cmd_op_ok_s2 && (cmd_is_done_s2 || cmd_is_fwcpl_s2);

  wire [CSH_SLOTCNT_W-1:0] cmd_rcvd_next_s2 = cmd_rcvd_s2 + {{(CSH_SLOTCNT_W - 1) {1'b0}}, cmd_count_in_s2};
  wire [CSH_SLOTCNT_W-1:0] cmd_ret_next_s2 = cmd_ret_s2 + {{(CSH_SLOTCNT_W - 1) {1'b0}}, cmd_count_out_s2};
  wire cmd_done_next_s2 = cmd_done_s2 || cmd_done_set_s2;
  wire [CSH_SLOTCNT_W-1:0] cmd_dslots_next_s2 = cmd_done_set_s2 ? cmd_count_s2 : cmd_dslots_s2;
  // A back end that ends a command with success must have sent a slot for
  // every chunk. A short one is completed as an internal error, to avoid
  // reporting success for data that never moved.
  wire cmd_done_short_s2 = cmd_is_done_s2 && (cmd_status_s2 == CSH_STS_SUCCESS) && (cmd_count_s2 != cmd_chunks_s2);
  wire [CSH_STATUS_W-1:0] cmd_done_status_s2 = cmd_done_short_s2 ? CSH_STS_INTERNAL_ERROR : cmd_status_s2;
  wire [CSH_STATUS_W-1:0] cmd_dstat_next_s2 = cmd_done_set_s2 ? cmd_done_status_s2 : cmd_dstat_s2;
  wire [CSH_DW_W-1:0] cmd_dw0_next_s2 = (cmd_done_set_s2 && cmd_is_fwcpl_s2) ? cmd_dw0_s2 : cmd_row_dw0_s2;
  wire [CSH_DW_W-1:0] cmd_dw1_next_s2 = (cmd_done_set_s2 && cmd_is_fwcpl_s2) ? cmd_dw1_s2 : cmd_row_dw1_s2;

  wire cmd_alloc_fail_s2 = cmd_is_alloc_s2 && (cmd_status_s2 != CSH_STS_SUCCESS);

  wire cmd_complete_s2 = cmd_alloc_fail_s2 ||
                         (!cmd_is_alloc_s2 && cmd_op_ok_s2 && cmd_done_next_s2 &&
                          (cmd_rcvd_next_s2 == cmd_ret_next_s2) &&
                          (cmd_ret_next_s2 == cmd_dslots_next_s2));

  // ----------------------------------------------------------------------------
  // Abort checkpoint
  // ----------------------------------------------------------------------------
  reg [CSH_ABORT_SLOTS-1:0] cmd_match_s2;
  reg [CSH_SEQ_W-1:0] cmd_seq_diff_s2;
  integer slot;
  always @(*) begin
    for (slot = 0; slot < CSH_ABORT_SLOTS; slot = slot + 1) begin
      cmd_seq_diff_s2 = fw_abort_seq_flat[slot*CSH_SEQ_W+:CSH_SEQ_W] - cmd_seq_s2;
      cmd_match_s2[slot] = fw_abort_armed[slot] &&
                           (fw_abort_sqid_flat[slot*CSH_QID_W+:CSH_QID_W] == cmd_sqid_s2) &&
                           (fw_abort_cid_flat[slot*16+:16] == cmd_cid_s2) &&
                           (cmd_seq_diff_s2 != {CSH_SEQ_W{1'b0}}) &&
                           !cmd_seq_diff_s2[CSH_SEQ_W-1];
    end
  end

  wire [QID_SPAN-1:0] cmd_deleting_pad = {{(QID_SPAN - NUM_QUEUES) {1'b0}}, qctx_sq_deleting};

  wire cmd_slot_hit_s2 = |cmd_match_s2;
  wire cmd_stop_hit_s2 = cmd_deleting_pad[cmd_sqid_s2] || regs_ctrl_stop;

  // The operation that reaches the completion point marks nothing, because no
  // data is left to stop. A matching slot then reports a normal completion.
  // A stop is the exception: it sets every recorded-error flag at once, so the
  // last chunk may have been dropped and must still come back with its error.
  wire cmd_mark_s2 = !cmd_is_alloc_s2 && cmd_op_ok_s2 && !cmd_aborted_s2 && (!cmd_complete_s2 || regs_ctrl_stop) &&
                     (cmd_slot_hit_s2 || cmd_stop_hit_s2);

  wire [CSH_STATUS_W-1:0] cmd_mark_status_s2 = cmd_slot_hit_s2 ? CSH_STS_ABORT_REQUESTED : CSH_CMD_STS_SQ_DELETED;

  // ----------------------------------------------------------------------------
  // First error
  // ----------------------------------------------------------------------------
  wire [CSH_STATUS_W-1:0] cmd_op_err_s2 =
      (cmd_is_slot_s2 && cmd_flag_s2) ? CSH_STS_UNRECOVERED_READ :
      cmd_is_ret_s2                   ? cmd_status_s2 : CSH_STS_SUCCESS;

  wire cmd_err_old_s2 = (cmd_err_s2 != CSH_STS_SUCCESS);

  wire [CSH_STATUS_W-1:0] cmd_err_next_s2 =
      !cmd_op_ok_s2                       ? cmd_err_s2 :
      cmd_err_old_s2                      ? cmd_err_s2 :
      (cmd_op_err_s2 != CSH_STS_SUCCESS)  ? cmd_op_err_s2 :
      cmd_mark_s2                         ? cmd_mark_status_s2 : CSH_STS_SUCCESS;

  wire cmd_failed_s2 = (cmd_err_next_s2 != CSH_STS_SUCCESS);

  // ----------------------------------------------------------------------------
  // Next row
  // ----------------------------------------------------------------------------
  wire [CSH_CMD_OWN_W-1:0] cmd_own_next_s2 = (!cmd_is_alloc_s2 && cmd_complete_s2) ? CSH_CMD_OWN_DONE : cmd_own_s2;

  reg [ROW_W-1:0] cmd_row_next;
  always @(*) begin
    cmd_row_next                                        = cmd_row_s2;
    cmd_row_next[CSH_CMD_ROW_OWN_LSB+:CSH_CMD_OWN_W]    = cmd_own_next_s2;
    cmd_row_next[CSH_CMD_ROW_RCVD_LSB+:CSH_SLOTCNT_W]   = cmd_rcvd_next_s2;
    cmd_row_next[CSH_CMD_ROW_RET_LSB+:CSH_SLOTCNT_W]    = cmd_ret_next_s2;
    cmd_row_next[CSH_CMD_ROW_DONE_BIT]                  = cmd_done_next_s2;
    cmd_row_next[CSH_CMD_ROW_DSLOTS_LSB+:CSH_SLOTCNT_W] = cmd_dslots_next_s2;
    cmd_row_next[CSH_CMD_ROW_DSTAT_LSB+:CSH_STATUS_W]   = cmd_dstat_next_s2;
    cmd_row_next[CSH_CMD_ROW_ERR_LSB+:CSH_STATUS_W]     = cmd_err_next_s2;
    cmd_row_next[CSH_CMD_ROW_ABORT_BIT]                 = cmd_aborted_s2 || cmd_mark_s2;
    cmd_row_next[CSH_CMD_ROW_DW0_LSB+:CSH_DW_W]         = cmd_dw0_next_s2;
    cmd_row_next[CSH_CMD_ROW_DW1_LSB+:CSH_DW_W]         = cmd_dw1_next_s2;
  end

  assign cmd_write_s2    = cmd_op_ok_s2;
  assign cmd_row_next_s2 = cmd_row_next;

  // ----------------------------------------------------------------------------
  // Chunk to the PRP walker
  // ----------------------------------------------------------------------------
  wire [CSH_SLOTCNT_W-1:0] cmd_chunk_plus_s2 = {1'b0, cmd_chunk_s2} + {{(CSH_SLOTCNT_W - 1) {1'b0}}, 1'b1};
  wire cmd_last_chunk_s2 = (cmd_chunk_plus_s2 == cmd_chunks_s2);
  wire [CSH_PAGE_OFS_W-1:0] cmd_tail_s2 = cmd_xfer_s2[CSH_PAGE_OFS_W-1:0];

  wire [CSH_CHUNK_LEN_W-1:0] cmd_slot_nbytes_s2 =
      (cmd_last_chunk_s2 && (cmd_tail_s2 != {CSH_PAGE_OFS_W{1'b0}})) ?
      {{(CSH_CHUNK_LEN_W - CSH_PAGE_OFS_W) {1'b0}}, cmd_tail_s2} : FULL_CHUNK;

  wire cmd_out_dir_s2 = cmd_is_slot_s2 ? cmd_dir_s2 : cmd_flag_s2;
  wire [CSH_CHUNK_LEN_W-1:0] cmd_out_nbytes_s2 = cmd_is_slot_s2 ? cmd_slot_nbytes_s2 : cmd_nbytes_s2;
  wire [CSH_XFER_W-1:0] cmd_out_total_s2 = cmd_is_slot_s2 ? cmd_xfer_s2 : cmd_len_s2;

  assign cmd_chunk_push_s2 = cmd_count_in_s2;
  assign cmd_chunk_data_s2 = {
    cmd_ctx_s2,
    cmd_chunk_s2,
    cmd_out_dir_s2,
    cmd_addr_s2,
    cmd_out_nbytes_s2,
    cmd_out_total_s2,
    cmd_failed_s2,
    cmd_is_fwdma_s2
  };

  // ----------------------------------------------------------------------------
  // Chunk returns
  // ----------------------------------------------------------------------------
  // A firmware request for a context firmware does not hold moves nothing and
  // returns here at once. Firmware returns are never dropped, so its count of
  // outstanding requests stays right.
  wire cmd_fw_ret_s2 = cmd_is_ret_s2 && cmd_flag_s2;
  wire cmd_fwdma_stray_s2 = cmd_is_fwdma_s2 && !cmd_op_ok_s2;

  wire [CSH_STATUS_W-1:0] cmd_dmaret_status_s2 =
      (cmd_fwdma_stray_s2 || (cmd_fw_ret_s2 && !cmd_op_ok_s2)) ? CSH_STS_INTERNAL_ERROR :
      (cmd_status_s2 != CSH_STS_SUCCESS)                        ? cmd_status_s2 : cmd_err_next_s2;

  assign cmd_bechunk_push_s2 = cmd_count_out_s2 && !cmd_flag_s2;
  assign cmd_bechunk_data_s2 = {cmd_ctx_s2, cmd_chunk_s2, cmd_addr_s2, cmd_failed_s2};

  assign cmd_dmaret_push_s2  = cmd_fw_ret_s2 || cmd_fwdma_stray_s2;
  assign cmd_dmaret_data_s2  = {cmd_ctx_s2, cmd_chunk_s2, cmd_dmaret_status_s2};

  // ----------------------------------------------------------------------------
  // Completion record
  // ----------------------------------------------------------------------------
  wire [CSH_STATUS_W-1:0] cmd_cpl_status_s2 = cmd_failed_s2 ? cmd_err_next_s2 : cmd_dstat_next_s2;

  assign cmd_cpl_push_s2 = cmd_complete_s2;
  assign cmd_cpl_data_s2 = {
    cmd_ctx_s2, cmd_sqid_s2, cmd_cid_s2, cmd_cpl_status_s2, cmd_dw0_next_s2, cmd_dw1_next_s2, cmd_slot_s2, cmd_seq_s2
  };

  // ----------------------------------------------------------------------------
  // Firmware events
  // ----------------------------------------------------------------------------
  // A slot armed after another slot marked the command reports at the
  // completion point. A deletion or a stop stays set until its commands are
  // gone, so a command it marked is told apart by it.
  wire cmd_track_report_s2 = !cmd_is_alloc_s2 && cmd_op_ok_s2 && cmd_slot_hit_s2 &&
                             (cmd_mark_s2 || (cmd_complete_s2 && (!cmd_aborted_s2 || !cmd_stop_hit_s2)));

  assign cmd_stray_s2        = cmd_is_fwcpl_s2 && !cmd_op_ok_s2;
  assign cmd_abort_report_s2 = cmd_is_alloc_s2 ? cmd_report_s2 : cmd_track_report_s2;
  assign cmd_abort_mask_s2   = cmd_is_alloc_s2 ? cmd_report_mask_s2 : cmd_match_s2;
  // A command the back end itself ended with Command Abort Requested reports
  // ABORTED at its completion point, so the slot and the CQ entry agree
  wire cmd_cpl_abort_sts_s2 = (cmd_cpl_status_s2[CSH_STS_SCT_LSB+CSH_STS_SCT_W-1:0] ==
                               CSH_STS_ABORT_REQUESTED[CSH_STS_SCT_LSB+CSH_STS_SCT_W-1:0]);

  // A mark reports ABORTED only when its status becomes the first error.
  // With an error recorded before, that error is the CQ entry status.
  wire cmd_mark_first_s2 = cmd_mark_s2 && !cmd_err_old_s2 && (cmd_op_err_s2 == CSH_STS_SUCCESS);

  assign cmd_abort_result_s2 = cmd_is_alloc_s2                                ? cmd_report_result_s2 :
                               (cmd_mark_first_s2 || (cmd_complete_s2 && cmd_cpl_abort_sts_s2)) ?
                               CSH_ABRES_ABORTED : CSH_ABRES_NORMAL;
  assign cmd_fw_release_s2 = cmd_is_fwcpl_s2 && cmd_op_ok_s2;

  // ----------------------------------------------------------------------------
  // Back-end and pipeline faults
  // ----------------------------------------------------------------------------
  assign cmd_fault_slot_owner_s2 = cmd_is_slot_s2 && !cmd_held_hw_s2;
  assign cmd_fault_slot_chunk_s2 = cmd_is_slot_s2 && cmd_held_hw_s2 && !cmd_chunk_in_range_s2;
  assign cmd_fault_done_owner_s2 = cmd_is_done_s2 && !cmd_held_hw_s2;
  assign cmd_fault_done_again_s2 = cmd_is_done_s2 && cmd_held_hw_s2 && cmd_done_s2;
  assign cmd_fault_ret_owner_s2 = cmd_is_ret_s2 && !cmd_op_ok_s2;
  assign cmd_fault_count_s2      = cmd_op_ok_s2 && !cmd_is_alloc_s2 &&
                                   ((cmd_ret_next_s2 > cmd_rcvd_next_s2) ||
                                    (cmd_done_next_s2 && (cmd_rcvd_next_s2 > cmd_dslots_next_s2)));

endmodule
