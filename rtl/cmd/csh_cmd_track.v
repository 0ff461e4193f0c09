// ============================================================================
// csh_cmd_track.v
// Command tracker pipeline on the context table
// ============================================================================

module csh_cmd_track (
  clk,
  rst_n,
  cmd_init_busy_s0,
  cmd_init_index_s0,
  cmd_init_done,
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
  cmd_alloc_report_result_s3,
  be_tslot_valid,
  be_tslot_ready,
  be_tslot_ctx,
  be_tslot_chunk,
  be_tslot_addr,
  be_tslot_err,
  be_tdone_valid,
  be_tdone_ready,
  be_tdone_ctx,
  be_tdone_status,
  be_tdone_slots,
  fw_dma_valid,
  fw_dma_ready,
  fw_dma_ctx,
  fw_dma_chunk,
  fw_dma_total_len,
  fw_dma_nbytes,
  fw_dma_buf_addr,
  fw_dma_dir,
  fw_cpl_valid,
  fw_cpl_ready,
  fw_cpl_ctx,
  fw_cpl_status,
  fw_cpl_dw0,
  fw_cpl_dw1,
  fw_cpl_nreq,
  dma_ret_valid,
  dma_ret_ready,
  dma_ret_ctx,
  dma_ret_chunk,
  dma_ret_buf_addr,
  dma_ret_fw,
  dma_ret_status,
  fw_abort_armed,
  fw_abort_sqid_flat,
  fw_abort_cid_flat,
  fw_abort_seq_flat,
  qctx_sq_deleting,
  regs_ctrl_stop,
  cmd_chunk_valid,
  cmd_chunk_ready,
  cmd_chunk_ctx,
  cmd_chunk_chunk,
  cmd_chunk_dir,
  cmd_chunk_buf_addr,
  cmd_chunk_nbytes,
  cmd_chunk_total_len,
  cmd_chunk_skip,
  cmd_chunk_fw,
  cmd_ctx_err,
  cmd_bechunk_valid,
  cmd_bechunk_ready,
  be_tchunk_taken,
  cmd_bechunk_ctx,
  cmd_bechunk_chunk,
  cmd_bechunk_addr,
  cmd_bechunk_err,
  cmd_dmaret_valid,
  cmd_dmaret_ready,
  cmd_dmaret_ctx,
  cmd_dmaret_chunk,
  cmd_dmaret_status,
  cmd_cpl_valid,
  cmd_cpl_ready,
  cmd_cpl_ctx,
  cmd_cpl_sqid,
  cmd_cpl_cid,
  cmd_cpl_status,
  cmd_cpl_dw0,
  cmd_cpl_dw1,
  cmd_cpl_slot,
  cmd_cpl_seq,
  cmd_fw_stray_valid,
  cmd_fw_stray_ctx,
  cmd_fw_abort_valid,
  cmd_fw_abort_mask,
  cmd_fw_abort_result,
  cmd_fw_release_s2,
  cmd_chk_read_s0,
  cmd_chk_write_s2,
  cmd_chk_slot_owner_s2,
  cmd_chk_slot_chunk_s2,
  cmd_chk_done_owner_s2,
  cmd_chk_done_again_s2,
  cmd_chk_ret_owner_s2,
  cmd_chk_count_s2,
  cmd_chk_overflow_s2,
  cmd_chk_short_s2
);

  parameter NUM_QUEUES = 33;
  parameter NUM_CTX = 256;

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_clog2.vh"
  `include "csh_cmd_defs.vh"

  localparam CTX_AW = csh_clog2(NUM_CTX);
  localparam ROW_W = CSH_CMD_ROW_USED_W;
  localparam NUM_OPS = CSH_CMD_NUM_OPS;
  localparam CHUNK_DATA_W = CSH_CTX_W + CSH_CHUNK_W + 1 + CSH_BUF_AW + CSH_CHUNK_LEN_W + CSH_XFER_W + 2;
  localparam BECH_DATA_W = CSH_CTX_W + CSH_CHUNK_W + CSH_BUF_AW + 1;
  localparam DRET_DATA_W = CSH_CTX_W + CSH_CHUNK_W + CSH_STATUS_W;
  localparam CPL_DATA_W = CSH_CTX_W + CSH_QID_W + CSH_CID_W + CSH_STATUS_W + 2 * CSH_DW_W + CSH_QPTR_W + CSH_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire cmd_init_busy_s0;
  input wire [CTX_AW-1:0] cmd_init_index_s0;
  input wire cmd_init_done;
  input wire cmd_alloc_valid_s3;
  output wire cmd_alloc_grant_s3;
  input wire [CSH_CTX_W-1:0] cmd_alloc_ctx_s3;
  input wire [CSH_QID_W-1:0] cmd_alloc_sqid_s3;
  input wire [CSH_CID_W-1:0] cmd_alloc_cid_s3;
  input wire [CSH_SEQ_W-1:0] cmd_alloc_seq_s3;
  input wire [CSH_QPTR_W-1:0] cmd_alloc_slot_s3;
  input wire [CSH_OPC_W-1:0] cmd_alloc_opc_s3;
  input wire cmd_alloc_dir_s3;
  input wire cmd_alloc_fw_s3;
  input wire [CSH_XFER_W-1:0] cmd_alloc_len_s3;
  input wire [CSH_SLOTCNT_W-1:0] cmd_alloc_chunks_s3;
  input wire [CSH_STATUS_W-1:0] cmd_alloc_status_s3;
  input wire cmd_alloc_report_s3;
  input wire [CSH_ABORT_SLOTS-1:0] cmd_alloc_report_mask_s3;
  input wire cmd_alloc_report_result_s3;
  input wire be_tslot_valid;
  output wire be_tslot_ready;
  input wire [CSH_CTX_W-1:0] be_tslot_ctx;
  input wire [CSH_CHUNK_W-1:0] be_tslot_chunk;
  input wire [CSH_BUF_AW-1:0] be_tslot_addr;
  input wire be_tslot_err;
  input wire be_tdone_valid;
  output wire be_tdone_ready;
  input wire [CSH_CTX_W-1:0] be_tdone_ctx;
  input wire [CSH_STATUS_W-1:0] be_tdone_status;
  input wire [CSH_SLOTCNT_W-1:0] be_tdone_slots;
  input wire fw_dma_valid;
  output wire fw_dma_ready;
  input wire [CSH_CTX_W-1:0] fw_dma_ctx;
  input wire [CSH_CHUNK_W-1:0] fw_dma_chunk;
  input wire [CSH_XFER_W-1:0] fw_dma_total_len;
  input wire [CSH_CHUNK_LEN_W-1:0] fw_dma_nbytes;
  input wire [CSH_BUF_AW-1:0] fw_dma_buf_addr;
  input wire fw_dma_dir;
  input wire fw_cpl_valid;
  output wire fw_cpl_ready;
  input wire [CSH_CTX_W-1:0] fw_cpl_ctx;
  input wire [CSH_STATUS_W-1:0] fw_cpl_status;
  input wire [CSH_DW_W-1:0] fw_cpl_dw0;
  input wire [CSH_DW_W-1:0] fw_cpl_dw1;
  input wire [CSH_SLOTCNT_W-1:0] fw_cpl_nreq;
  input wire dma_ret_valid;
  output wire dma_ret_ready;
  input wire [CSH_CTX_W-1:0] dma_ret_ctx;
  input wire [CSH_CHUNK_W-1:0] dma_ret_chunk;
  input wire [CSH_BUF_AW-1:0] dma_ret_buf_addr;
  input wire dma_ret_fw;
  input wire [CSH_STATUS_W-1:0] dma_ret_status;
  input wire [CSH_ABORT_SLOTS-1:0] fw_abort_armed;
  input wire [CSH_ABORT_SLOTS*CSH_QID_W-1:0] fw_abort_sqid_flat;
  input wire [CSH_ABORT_SLOTS*16-1:0] fw_abort_cid_flat;
  input wire [CSH_ABORT_SLOTS*CSH_SEQ_W-1:0] fw_abort_seq_flat;
  input wire [NUM_QUEUES-1:0] qctx_sq_deleting;
  input wire regs_ctrl_stop;
  output wire cmd_chunk_valid;
  input wire cmd_chunk_ready;
  output wire [CSH_CTX_W-1:0] cmd_chunk_ctx;
  output wire [CSH_CHUNK_W-1:0] cmd_chunk_chunk;
  output wire cmd_chunk_dir;
  output wire [CSH_BUF_AW-1:0] cmd_chunk_buf_addr;
  output wire [CSH_CHUNK_LEN_W-1:0] cmd_chunk_nbytes;
  output wire [CSH_XFER_W-1:0] cmd_chunk_total_len;
  output wire cmd_chunk_skip;
  output wire cmd_chunk_fw;
  output wire [NUM_CTX-1:0] cmd_ctx_err;
  output wire cmd_bechunk_valid;
  input wire cmd_bechunk_ready;
  input wire be_tchunk_taken;
  output wire [CSH_CTX_W-1:0] cmd_bechunk_ctx;
  output wire [CSH_CHUNK_W-1:0] cmd_bechunk_chunk;
  output wire [CSH_BUF_AW-1:0] cmd_bechunk_addr;
  output wire cmd_bechunk_err;
  output wire cmd_dmaret_valid;
  input wire cmd_dmaret_ready;
  output wire [CSH_CTX_W-1:0] cmd_dmaret_ctx;
  output wire [CSH_CHUNK_W-1:0] cmd_dmaret_chunk;
  output wire [CSH_STATUS_W-1:0] cmd_dmaret_status;
  output wire cmd_cpl_valid;
  input wire cmd_cpl_ready;
  output wire [CSH_CTX_W-1:0] cmd_cpl_ctx;
  output wire [CSH_QID_W-1:0] cmd_cpl_sqid;
  output wire [CSH_CID_W-1:0] cmd_cpl_cid;
  output wire [CSH_STATUS_W-1:0] cmd_cpl_status;
  output wire [CSH_DW_W-1:0] cmd_cpl_dw0;
  output wire [CSH_DW_W-1:0] cmd_cpl_dw1;
  output wire [CSH_QPTR_W-1:0] cmd_cpl_slot;
  output wire [CSH_SEQ_W-1:0] cmd_cpl_seq;
  output wire cmd_fw_stray_valid;
  output wire [CSH_CTX_W-1:0] cmd_fw_stray_ctx;
  output wire cmd_fw_abort_valid;
  output wire [CSH_ABORT_SLOTS-1:0] cmd_fw_abort_mask;
  output wire cmd_fw_abort_result;
  output wire cmd_fw_release_s2;
  output wire cmd_chk_read_s0;
  output wire cmd_chk_write_s2;
  output wire cmd_chk_slot_owner_s2;
  output wire cmd_chk_slot_chunk_s2;
  output wire cmd_chk_done_owner_s2;
  output wire cmd_chk_done_again_s2;
  output wire cmd_chk_ret_owner_s2;
  output wire cmd_chk_count_s2;
  output wire cmd_chk_overflow_s2;
  output wire cmd_chk_short_s2;

  // ----------------------------------------------------------------------------
  // Pipeline registers
  // ----------------------------------------------------------------------------
  reg                        cmd_op_valid_s1;
  reg  [   CSH_CMD_OP_W-1:0] cmd_op_s1;
  reg  [      CSH_CTX_W-1:0] cmd_ctx_s1;
  reg  [    CSH_CHUNK_W-1:0] cmd_chunk_s1;
  reg  [     CSH_BUF_AW-1:0] cmd_addr_s1;
  reg                        cmd_flag_s1;
  reg  [   CSH_STATUS_W-1:0] cmd_status_s1;
  reg  [  CSH_SLOTCNT_W-1:0] cmd_count_s1;
  reg  [     CSH_XFER_W-1:0] cmd_len_s1;
  reg  [CSH_CHUNK_LEN_W-1:0] cmd_nbytes_s1;
  reg  [       CSH_DW_W-1:0] cmd_dw0_s1;
  reg  [       CSH_DW_W-1:0] cmd_dw1_s1;
  reg                        cmd_report_s1;
  reg  [CSH_ABORT_SLOTS-1:0] cmd_report_mask_s1;
  reg                        cmd_report_result_s1;
  reg  [      CSH_QID_W-1:0] cmd_new_sqid_s1;
  reg  [      CSH_CID_W-1:0] cmd_new_cid_s1;
  reg  [      CSH_SEQ_W-1:0] cmd_new_seq_s1;
  reg  [     CSH_QPTR_W-1:0] cmd_new_slot_s1;
  reg  [      CSH_OPC_W-1:0] cmd_new_opc_s1;
  reg                        cmd_new_fw_s1;

  reg                        cmd_op_valid_s2;
  reg  [   CSH_CMD_OP_W-1:0] cmd_op_s2;
  reg  [      CSH_CTX_W-1:0] cmd_ctx_s2;
  reg  [    CSH_CHUNK_W-1:0] cmd_chunk_s2;
  reg  [     CSH_BUF_AW-1:0] cmd_addr_s2;
  reg                        cmd_flag_s2;
  reg  [   CSH_STATUS_W-1:0] cmd_status_s2;
  reg  [  CSH_SLOTCNT_W-1:0] cmd_count_s2;
  reg  [     CSH_XFER_W-1:0] cmd_len_s2;
  reg  [CSH_CHUNK_LEN_W-1:0] cmd_nbytes_s2;
  reg  [       CSH_DW_W-1:0] cmd_dw0_s2;
  reg  [       CSH_DW_W-1:0] cmd_dw1_s2;
  reg                        cmd_report_s2;
  reg  [CSH_ABORT_SLOTS-1:0] cmd_report_mask_s2;
  reg                        cmd_report_result_s2;
  reg  [          ROW_W-1:0] cmd_row_s2;


  // ----------------------------------------------------------------------------
  // Issue conditions
  // ----------------------------------------------------------------------------
  // Same-context operations are stalled, never forwarded. A read is held while
  // the operation one stage ahead may still write the row, and no read issues
  // while stage 2 owns the port.
  wire                       cmd_read_ok_s0 = cmd_init_done && !cmd_op_valid_s2;

  wire                       cmd_chunk_room_s0;
  wire                       cmd_bechunk_room_s0;
  wire                       cmd_dmaret_room_s0;
  wire                       cmd_cpl_room_s0;

  function busy_ctx;
    input [CSH_CTX_W-1:0] ctx;
    begin
      busy_ctx = (cmd_op_valid_s1 && (cmd_ctx_s1 == ctx)) || (cmd_alloc_valid_s3 && (cmd_alloc_ctx_s3 == ctx));
    end
  endfunction

  wire               cmd_alloc_fail_s0 = (cmd_alloc_status_s3 != CSH_STS_SUCCESS);

  wire [NUM_OPS-1:0] cmd_req_s0;
  assign cmd_req_s0[CSH_CMD_OP_ALLOC] = cmd_alloc_valid_s3 && cmd_init_done && (!cmd_alloc_fail_s0 || cmd_cpl_room_s0);
  assign cmd_req_s0[CSH_CMD_OP_SLOT] = be_tslot_valid && cmd_read_ok_s0 && !busy_ctx(be_tslot_ctx) && cmd_chunk_room_s0;
  assign cmd_req_s0[CSH_CMD_OP_RET] = dma_ret_valid && cmd_read_ok_s0 && !busy_ctx(
      dma_ret_ctx
  ) && cmd_cpl_room_s0 && (dma_ret_fw ? cmd_dmaret_room_s0 : cmd_bechunk_room_s0);
  assign cmd_req_s0[CSH_CMD_OP_DONE] = be_tdone_valid && cmd_read_ok_s0 && !busy_ctx(be_tdone_ctx) && cmd_cpl_room_s0;
  assign cmd_req_s0[CSH_CMD_OP_FWDMA] = fw_dma_valid && cmd_read_ok_s0 && !busy_ctx(
      fw_dma_ctx
  ) && cmd_chunk_room_s0 && cmd_dmaret_room_s0;
  assign cmd_req_s0[CSH_CMD_OP_FWCPL] = fw_cpl_valid && cmd_read_ok_s0 && !busy_ctx(fw_cpl_ctx) && cmd_cpl_room_s0;

  // Reads share a round robin. An allocation needs no read, so it takes the
  // cycles in which no read issues. Letting it into the round robin would reset
  // the pointer between read windows and starve the later requesters.
  wire [NUM_OPS-2:0] cmd_read_req_s0 = cmd_req_s0[NUM_OPS-1:1];
  wire [NUM_OPS-2:0] cmd_read_grant_s0;
  wire               cmd_read_issue_s0 = |cmd_read_grant_s0;

  csh_rr_arb #(
    .NUM(NUM_OPS - 1)
  ) u_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (cmd_read_req_s0),
    .arb_grant (cmd_read_grant_s0),
    .arb_accept(cmd_read_issue_s0)
  );

  wire [NUM_OPS-1:0] cmd_grant_s0 = {cmd_read_grant_s0, cmd_req_s0[CSH_CMD_OP_ALLOC] && !cmd_read_issue_s0};
  wire               cmd_issue_s0 = |cmd_grant_s0;

  assign cmd_alloc_grant_s3 = cmd_grant_s0[CSH_CMD_OP_ALLOC];
  assign be_tslot_ready     = cmd_grant_s0[CSH_CMD_OP_SLOT];
  assign dma_ret_ready      = cmd_grant_s0[CSH_CMD_OP_RET];
  assign be_tdone_ready     = cmd_grant_s0[CSH_CMD_OP_DONE];
  assign fw_dma_ready       = cmd_grant_s0[CSH_CMD_OP_FWDMA];
  assign fw_cpl_ready       = cmd_grant_s0[CSH_CMD_OP_FWCPL];

  // ----------------------------------------------------------------------------
  // Operand select
  // ----------------------------------------------------------------------------
  reg [ CSH_CMD_OP_W-1:0] cmd_op_s0;
  reg [    CSH_CTX_W-1:0] cmd_ctx_s0;
  reg [  CSH_CHUNK_W-1:0] cmd_chunk_s0;
  reg [   CSH_BUF_AW-1:0] cmd_addr_s0;
  reg                     cmd_flag_s0;
  reg [ CSH_STATUS_W-1:0] cmd_status_s0;
  reg [CSH_SLOTCNT_W-1:0] cmd_count_s0;
  reg [   CSH_XFER_W-1:0] cmd_len_s0;

  always @(*) begin
    cmd_op_s0     = CSH_CMD_OP_ALLOC;
    cmd_ctx_s0    = cmd_alloc_ctx_s3;
    cmd_chunk_s0  = {CSH_CHUNK_W{1'b0}};
    cmd_addr_s0   = {CSH_BUF_AW{1'b0}};
    cmd_flag_s0   = cmd_alloc_dir_s3;
    cmd_status_s0 = cmd_alloc_status_s3;
    cmd_count_s0  = cmd_alloc_chunks_s3;
    cmd_len_s0    = cmd_alloc_len_s3;
    if (cmd_grant_s0[CSH_CMD_OP_SLOT]) begin
      cmd_op_s0    = CSH_CMD_OP_SLOT;
      cmd_ctx_s0   = be_tslot_ctx;
      cmd_chunk_s0 = be_tslot_chunk;
      cmd_addr_s0  = be_tslot_addr;
      cmd_flag_s0  = be_tslot_err;
    end else if (cmd_grant_s0[CSH_CMD_OP_RET]) begin
      cmd_op_s0     = CSH_CMD_OP_RET;
      cmd_ctx_s0    = dma_ret_ctx;
      cmd_chunk_s0  = dma_ret_chunk;
      cmd_addr_s0   = dma_ret_buf_addr;
      cmd_flag_s0   = dma_ret_fw;
      cmd_status_s0 = dma_ret_status;
    end else if (cmd_grant_s0[CSH_CMD_OP_DONE]) begin
      cmd_op_s0     = CSH_CMD_OP_DONE;
      cmd_ctx_s0    = be_tdone_ctx;
      cmd_status_s0 = be_tdone_status;
      cmd_count_s0  = be_tdone_slots;
    end else if (cmd_grant_s0[CSH_CMD_OP_FWDMA]) begin
      cmd_op_s0    = CSH_CMD_OP_FWDMA;
      cmd_ctx_s0   = fw_dma_ctx;
      cmd_chunk_s0 = fw_dma_chunk;
      cmd_addr_s0  = fw_dma_buf_addr;
      cmd_flag_s0  = fw_dma_dir;
      cmd_len_s0   = fw_dma_total_len;
    end else if (cmd_grant_s0[CSH_CMD_OP_FWCPL]) begin
      cmd_op_s0     = CSH_CMD_OP_FWCPL;
      cmd_ctx_s0    = fw_cpl_ctx;
      cmd_status_s0 = fw_cpl_status;
      cmd_count_s0  = fw_cpl_nreq;
    end
  end

  // ----------------------------------------------------------------------------
  // Output reservations
  // ----------------------------------------------------------------------------
  // Every operation books the output buffers it may push before it issues, so
  // the pipeline never stalls after the read. Unused bookings end in stage 2.
  function res_chunk;
    input [CSH_CMD_OP_W-1:0] op;
    begin
      res_chunk = (op == CSH_CMD_OP_SLOT) || (op == CSH_CMD_OP_FWDMA);
    end
  endfunction

  function res_bechunk;
    input [CSH_CMD_OP_W-1:0] op;
    input flag;
    begin
      res_bechunk = (op == CSH_CMD_OP_RET) && !flag;
    end
  endfunction

  function res_dmaret;
    input [CSH_CMD_OP_W-1:0] op;
    input flag;
    begin
      res_dmaret = ((op == CSH_CMD_OP_RET) && flag) || (op == CSH_CMD_OP_FWDMA);
    end
  endfunction

  function res_cpl;
    input [CSH_CMD_OP_W-1:0] op;
    input [CSH_STATUS_W-1:0] status;
    begin
      res_cpl = (op == CSH_CMD_OP_RET) || (op == CSH_CMD_OP_DONE) || (op == CSH_CMD_OP_FWCPL) ||
                ((op == CSH_CMD_OP_ALLOC) && (status != CSH_STS_SUCCESS));
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Context table
  // ----------------------------------------------------------------------------
  wire cmd_write_s2;
  wire [ROW_W-1:0] cmd_row_next_s2;
  wire [ROW_W-1:0] cmd_ram_rdata_s1;

  wire cmd_ram_wr_s2 = cmd_op_valid_s2 && cmd_write_s2;
  wire cmd_ram_rd_s0 = cmd_issue_s0 && !cmd_grant_s0[CSH_CMD_OP_ALLOC];

  wire cmd_ram_ce = cmd_init_busy_s0 || cmd_ram_wr_s2 || cmd_ram_rd_s0;
  wire cmd_ram_we = cmd_init_busy_s0 || cmd_ram_wr_s2;
  wire [CTX_AW-1:0]        cmd_ram_addr  = cmd_init_busy_s0 ? cmd_init_index_s0 :
                                           cmd_ram_wr_s2    ? cmd_ctx_s2[CTX_AW-1:0] :
                                                              cmd_ctx_s0[CTX_AW-1:0];
  wire [ROW_W-1:0] cmd_ram_wdata = cmd_init_busy_s0 ? {ROW_W{1'b0}} : cmd_row_next_s2;

  // The wrapper pads the row to the macro width
  csh_ram_sp #(
    .DEPTH(NUM_CTX),
    .WIDTH(ROW_W),
    .SHAPE(CSH_SHAPE_RAM7_256X256)
  ) u_ram (
    .clk      (clk),
    .ram_ce   (cmd_ram_ce),
    .ram_we   (cmd_ram_we),
    .ram_addr (cmd_ram_addr),
    .ram_wdata(cmd_ram_wdata),
    .ram_rdata(cmd_ram_rdata_s1)
  );

  // ----------------------------------------------------------------------------
  // Stage 1
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op_valid_s1 <= 1'b0;
      cmd_op_s1       <= CSH_CMD_OP_ALLOC;
      cmd_ctx_s1      <= {CSH_CTX_W{1'b0}};
    end else begin
      cmd_op_valid_s1 <= cmd_issue_s0;
      if (cmd_issue_s0) begin
        cmd_op_s1  <= cmd_op_s0;
        cmd_ctx_s1 <= cmd_ctx_s0;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_issue_s0) begin
      cmd_chunk_s1         <= cmd_chunk_s0;
      cmd_addr_s1          <= cmd_addr_s0;
      cmd_flag_s1          <= cmd_flag_s0;
      cmd_status_s1        <= cmd_status_s0;
      cmd_count_s1         <= cmd_count_s0;
      cmd_len_s1           <= cmd_len_s0;
      cmd_nbytes_s1        <= fw_dma_nbytes;
      cmd_dw0_s1           <= fw_cpl_dw0;
      cmd_dw1_s1           <= fw_cpl_dw1;
      cmd_report_s1        <= cmd_alloc_report_s3;
      cmd_report_mask_s1   <= cmd_alloc_report_mask_s3;
      cmd_report_result_s1 <= cmd_alloc_report_result_s3;
      cmd_new_sqid_s1      <= cmd_alloc_sqid_s3;
      cmd_new_cid_s1       <= cmd_alloc_cid_s3;
      cmd_new_seq_s1       <= cmd_alloc_seq_s3;
      cmd_new_slot_s1      <= cmd_alloc_slot_s3;
      cmd_new_opc_s1       <= cmd_alloc_opc_s3;
      cmd_new_fw_s1        <= cmd_alloc_fw_s3;
    end
  end

  // ----------------------------------------------------------------------------
  // Fresh row of an allocation
  // ----------------------------------------------------------------------------
  wire cmd_new_fail_s1 = (cmd_status_s1 != CSH_STS_SUCCESS);

  wire [CSH_CMD_OWN_W-1:0] cmd_new_own_s1 = cmd_new_fail_s1 ? CSH_CMD_OWN_DONE :
                                            cmd_new_fw_s1   ? CSH_CMD_OWN_FW : CSH_CMD_OWN_HW;

  reg [ROW_W-1:0] cmd_new_row_s1;
  always @(*) begin
    cmd_new_row_s1                                        = {ROW_W{1'b0}};
    cmd_new_row_s1[CSH_CMD_ROW_OWN_LSB+:CSH_CMD_OWN_W]    = cmd_new_own_s1;
    cmd_new_row_s1[CSH_CMD_ROW_SQID_LSB+:CSH_QID_W]       = cmd_new_sqid_s1;
    cmd_new_row_s1[CSH_CMD_ROW_CID_LSB+:CSH_CID_W]        = cmd_new_cid_s1;
    cmd_new_row_s1[CSH_CMD_ROW_SEQ_LSB+:CSH_SEQ_W]        = cmd_new_seq_s1;
    cmd_new_row_s1[CSH_CMD_ROW_SLOT_LSB+:CSH_QPTR_W]      = cmd_new_slot_s1;
    cmd_new_row_s1[CSH_CMD_ROW_OPC_LSB+:CSH_OPC_W]        = cmd_new_opc_s1;
    cmd_new_row_s1[CSH_CMD_ROW_DIR_BIT]                   = cmd_flag_s1;
    cmd_new_row_s1[CSH_CMD_ROW_LEN_LSB+:CSH_XFER_W]       = cmd_len_s1;
    cmd_new_row_s1[CSH_CMD_ROW_CHUNKS_LSB+:CSH_SLOTCNT_W] = cmd_count_s1;
    cmd_new_row_s1[CSH_CMD_ROW_ERR_LSB+:CSH_STATUS_W]     = cmd_status_s1;
    cmd_new_row_s1[CSH_CMD_ROW_ABORT_BIT]                 = cmd_new_fail_s1;
  end

  // ----------------------------------------------------------------------------
  // Stage 2
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op_valid_s2 <= 1'b0;
      cmd_op_s2       <= CSH_CMD_OP_ALLOC;
      cmd_ctx_s2      <= {CSH_CTX_W{1'b0}};
    end else begin
      cmd_op_valid_s2 <= cmd_op_valid_s1;
      if (cmd_op_valid_s1) begin
        cmd_op_s2  <= cmd_op_s1;
        cmd_ctx_s2 <= cmd_ctx_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_op_valid_s1) begin
      cmd_chunk_s2         <= cmd_chunk_s1;
      cmd_addr_s2          <= cmd_addr_s1;
      cmd_flag_s2          <= cmd_flag_s1;
      cmd_status_s2        <= cmd_status_s1;
      cmd_count_s2         <= cmd_count_s1;
      cmd_len_s2           <= cmd_len_s1;
      cmd_nbytes_s2        <= cmd_nbytes_s1;
      cmd_dw0_s2           <= cmd_dw0_s1;
      cmd_dw1_s2           <= cmd_dw1_s1;
      cmd_report_s2        <= cmd_report_s1;
      cmd_report_mask_s2   <= cmd_report_mask_s1;
      cmd_report_result_s2 <= cmd_report_result_s1;
      cmd_row_s2           <= (cmd_op_s1 == CSH_CMD_OP_ALLOC) ? cmd_new_row_s1 : cmd_ram_rdata_s1;
    end
  end

  // ----------------------------------------------------------------------------
  // Row update
  // ----------------------------------------------------------------------------
  wire                       cmd_chunk_push_s2;
  wire [   CHUNK_DATA_W-1:0] cmd_chunk_data_s2;
  wire                       cmd_bechunk_push_s2;
  wire [    BECH_DATA_W-1:0] cmd_bechunk_data_s2;
  wire                       cmd_dmaret_push_s2;
  wire [    DRET_DATA_W-1:0] cmd_dmaret_data_s2;
  wire                       cmd_cpl_push_s2;
  wire [     CPL_DATA_W-1:0] cmd_cpl_data_s2;
  wire                       cmd_stray_s2;
  wire                       cmd_abort_report_s2;
  wire [CSH_ABORT_SLOTS-1:0] cmd_abort_mask_s2;
  wire                       cmd_abort_result_s2;
  wire                       cmd_release_s2;
  wire                       cmd_fault_slot_owner;
  wire                       cmd_fault_slot_chunk;
  wire                       cmd_fault_done_owner;
  wire                       cmd_fault_done_again;
  wire                       cmd_fault_ret_owner;
  wire                       cmd_fault_count;

  csh_cmd_update #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_update (
    .cmd_op_s2              (cmd_op_s2),
    .cmd_ctx_s2             (cmd_ctx_s2),
    .cmd_chunk_s2           (cmd_chunk_s2),
    .cmd_addr_s2            (cmd_addr_s2),
    .cmd_flag_s2            (cmd_flag_s2),
    .cmd_status_s2          (cmd_status_s2),
    .cmd_count_s2           (cmd_count_s2),
    .cmd_len_s2             (cmd_len_s2),
    .cmd_nbytes_s2          (cmd_nbytes_s2),
    .cmd_dw0_s2             (cmd_dw0_s2),
    .cmd_dw1_s2             (cmd_dw1_s2),
    .cmd_report_s2          (cmd_report_s2),
    .cmd_report_mask_s2     (cmd_report_mask_s2),
    .cmd_report_result_s2   (cmd_report_result_s2),
    .cmd_row_s2             (cmd_row_s2),
    .fw_abort_armed         (fw_abort_armed),
    .fw_abort_sqid_flat     (fw_abort_sqid_flat),
    .fw_abort_cid_flat      (fw_abort_cid_flat),
    .fw_abort_seq_flat      (fw_abort_seq_flat),
    .qctx_sq_deleting       (qctx_sq_deleting),
    .regs_ctrl_stop         (regs_ctrl_stop),
    .cmd_write_s2           (cmd_write_s2),
    .cmd_row_next_s2        (cmd_row_next_s2),
    .cmd_chunk_push_s2      (cmd_chunk_push_s2),
    .cmd_chunk_data_s2      (cmd_chunk_data_s2),
    .cmd_bechunk_push_s2    (cmd_bechunk_push_s2),
    .cmd_bechunk_data_s2    (cmd_bechunk_data_s2),
    .cmd_dmaret_push_s2     (cmd_dmaret_push_s2),
    .cmd_dmaret_data_s2     (cmd_dmaret_data_s2),
    .cmd_cpl_push_s2        (cmd_cpl_push_s2),
    .cmd_cpl_data_s2        (cmd_cpl_data_s2),
    .cmd_stray_s2           (cmd_stray_s2),
    .cmd_abort_report_s2    (cmd_abort_report_s2),
    .cmd_abort_mask_s2      (cmd_abort_mask_s2),
    .cmd_abort_result_s2    (cmd_abort_result_s2),
    .cmd_fw_release_s2      (cmd_release_s2),
    .cmd_fault_slot_owner_s2(cmd_fault_slot_owner),
    .cmd_fault_slot_chunk_s2(cmd_fault_slot_chunk),
    .cmd_fault_done_owner_s2(cmd_fault_done_owner),
    .cmd_fault_done_again_s2(cmd_fault_done_again),
    .cmd_fault_ret_owner_s2 (cmd_fault_ret_owner),
    .cmd_fault_count_s2     (cmd_fault_count)
  );

  // ----------------------------------------------------------------------------
  // Recorded-error flags
  // ----------------------------------------------------------------------------
  // Every row write copies whether the row holds an error, so a flag rises in
  // the cycle the first error is written and falls on the next allocation.
  // A disable or abrupt shutdown marks every command in flight at once, so it
  // sets every flag while it lasts rather than waiting for each checkpoint.
  reg  [NUM_CTX-1:0] cmd_ctx_err_q;

  wire               cmd_row_err_s2 = (cmd_row_next_s2[CSH_CMD_ROW_ERR_LSB+:CSH_STATUS_W] != CSH_STS_SUCCESS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ctx_err_q <= {NUM_CTX{1'b0}};
    end else if (regs_ctrl_stop) begin
      cmd_ctx_err_q <= {NUM_CTX{1'b1}};
    end else if (cmd_ram_wr_s2) begin
      cmd_ctx_err_q[cmd_ctx_s2[CTX_AW-1:0]] <= cmd_row_err_s2;
    end
  end

  assign cmd_ctx_err = cmd_ctx_err_q;

  wire cmd_push_chunk_s2 = cmd_op_valid_s2 && cmd_chunk_push_s2;
  wire cmd_push_bechunk_s2 = cmd_op_valid_s2 && cmd_bechunk_push_s2;
  wire cmd_push_dmaret_s2 = cmd_op_valid_s2 && cmd_dmaret_push_s2;
  wire cmd_push_cpl_s2 = cmd_op_valid_s2 && cmd_cpl_push_s2;

  // ----------------------------------------------------------------------------
  // Output buffers
  // ----------------------------------------------------------------------------
  wire cmd_take_chunk_s0 = cmd_issue_s0 && res_chunk(cmd_op_s0);
  wire cmd_take_bechunk_s0 = cmd_issue_s0 && res_bechunk(cmd_op_s0, cmd_flag_s0);
  wire cmd_take_dmaret_s0 = cmd_issue_s0 && res_dmaret(cmd_op_s0, cmd_flag_s0);
  wire cmd_take_cpl_s0 = cmd_issue_s0 && res_cpl(cmd_op_s0, cmd_status_s0);

  wire cmd_drop_chunk_s2 = cmd_op_valid_s2 && res_chunk(cmd_op_s2) && !cmd_chunk_push_s2;
  wire cmd_drop_bechunk_s2 = cmd_op_valid_s2 && res_bechunk(cmd_op_s2, cmd_flag_s2) && !cmd_bechunk_push_s2;
  wire cmd_drop_dmaret_s2 = cmd_op_valid_s2 && res_dmaret(cmd_op_s2, cmd_flag_s2) && !cmd_dmaret_push_s2;
  wire cmd_drop_cpl_s2 = cmd_op_valid_s2 && res_cpl(cmd_op_s2, cmd_status_s2) && !cmd_cpl_push_s2;

  csh_cmd_outbuf u_outbuf (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_take_chunk_s0  (cmd_take_chunk_s0),
    .cmd_take_bechunk_s0(cmd_take_bechunk_s0),
    .cmd_take_dmaret_s0 (cmd_take_dmaret_s0),
    .cmd_take_cpl_s0    (cmd_take_cpl_s0),
    .cmd_drop_chunk_s2  (cmd_drop_chunk_s2),
    .cmd_drop_bechunk_s2(cmd_drop_bechunk_s2),
    .cmd_drop_dmaret_s2 (cmd_drop_dmaret_s2),
    .cmd_drop_cpl_s2    (cmd_drop_cpl_s2),
    .cmd_push_chunk_s2  (cmd_push_chunk_s2),
    .cmd_chunk_data_s2  (cmd_chunk_data_s2),
    .cmd_push_bechunk_s2(cmd_push_bechunk_s2),
    .cmd_bechunk_data_s2(cmd_bechunk_data_s2),
    .cmd_push_dmaret_s2 (cmd_push_dmaret_s2),
    .cmd_dmaret_data_s2 (cmd_dmaret_data_s2),
    .cmd_push_cpl_s2    (cmd_push_cpl_s2),
    .cmd_cpl_data_s2    (cmd_cpl_data_s2),
    .cmd_chunk_room_s0  (cmd_chunk_room_s0),
    .cmd_bechunk_room_s0(cmd_bechunk_room_s0),
    .cmd_dmaret_room_s0 (cmd_dmaret_room_s0),
    .cmd_cpl_room_s0    (cmd_cpl_room_s0),
    .cmd_chunk_valid    (cmd_chunk_valid),
    .cmd_chunk_ready    (cmd_chunk_ready),
    .cmd_chunk_ctx      (cmd_chunk_ctx),
    .cmd_chunk_chunk    (cmd_chunk_chunk),
    .cmd_chunk_dir      (cmd_chunk_dir),
    .cmd_chunk_buf_addr (cmd_chunk_buf_addr),
    .cmd_chunk_nbytes   (cmd_chunk_nbytes),
    .cmd_chunk_total_len(cmd_chunk_total_len),
    .cmd_chunk_skip     (cmd_chunk_skip),
    .cmd_chunk_fw       (cmd_chunk_fw),
    .cmd_bechunk_valid  (cmd_bechunk_valid),
    .cmd_bechunk_ready  (cmd_bechunk_ready),
    .be_tchunk_taken    (be_tchunk_taken),
    .cmd_bechunk_ctx    (cmd_bechunk_ctx),
    .cmd_bechunk_chunk  (cmd_bechunk_chunk),
    .cmd_bechunk_addr   (cmd_bechunk_addr),
    .cmd_bechunk_err    (cmd_bechunk_err),
    .cmd_dmaret_valid   (cmd_dmaret_valid),
    .cmd_dmaret_ready   (cmd_dmaret_ready),
    .cmd_dmaret_ctx     (cmd_dmaret_ctx),
    .cmd_dmaret_chunk   (cmd_dmaret_chunk),
    .cmd_dmaret_status  (cmd_dmaret_status),
    .cmd_cpl_valid      (cmd_cpl_valid),
    .cmd_cpl_ready      (cmd_cpl_ready),
    .cmd_cpl_ctx        (cmd_cpl_ctx),
    .cmd_cpl_sqid       (cmd_cpl_sqid),
    .cmd_cpl_cid        (cmd_cpl_cid),
    .cmd_cpl_status     (cmd_cpl_status),
    .cmd_cpl_dw0        (cmd_cpl_dw0),
    .cmd_cpl_dw1        (cmd_cpl_dw1),
    .cmd_cpl_slot       (cmd_cpl_slot),
    .cmd_cpl_seq        (cmd_cpl_seq),
    .cmd_chk_overflow_s2(cmd_chk_overflow_s2),
    .cmd_chk_short_s2   (cmd_chk_short_s2)
  );

  // ----------------------------------------------------------------------------
  // Firmware events
  // ----------------------------------------------------------------------------
  reg                       cmd_stray_q;
  reg [      CSH_CTX_W-1:0] cmd_stray_ctx_q;
  reg                       cmd_abort_q;
  reg [CSH_ABORT_SLOTS-1:0] cmd_abort_mask_q;
  reg                       cmd_abort_result_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_stray_q        <= 1'b0;
      cmd_stray_ctx_q    <= {CSH_CTX_W{1'b0}};
      cmd_abort_q        <= 1'b0;
      cmd_abort_mask_q   <= {CSH_ABORT_SLOTS{1'b0}};
      cmd_abort_result_q <= CSH_ABRES_NORMAL;
    end else begin
      cmd_stray_q <= cmd_op_valid_s2 && cmd_stray_s2;
      cmd_abort_q <= cmd_op_valid_s2 && cmd_abort_report_s2;
      if (cmd_op_valid_s2) begin
        cmd_stray_ctx_q    <= cmd_ctx_s2;
        cmd_abort_mask_q   <= cmd_abort_mask_s2;
        cmd_abort_result_q <= cmd_abort_result_s2;
      end
    end
  end

  assign cmd_fw_stray_valid    = cmd_stray_q;
  assign cmd_fw_stray_ctx      = cmd_stray_ctx_q;
  assign cmd_fw_abort_valid    = cmd_abort_q;
  assign cmd_fw_abort_mask     = cmd_abort_mask_q;
  assign cmd_fw_abort_result   = cmd_abort_result_q;

  // ----------------------------------------------------------------------------
  // Status for the counters and the checker
  // ----------------------------------------------------------------------------
  assign cmd_fw_release_s2     = cmd_op_valid_s2 && cmd_release_s2;
  assign cmd_chk_read_s0       = cmd_ram_rd_s0;
  assign cmd_chk_write_s2      = cmd_ram_wr_s2;
  assign cmd_chk_slot_owner_s2 = cmd_op_valid_s2 && cmd_fault_slot_owner;
  assign cmd_chk_slot_chunk_s2 = cmd_op_valid_s2 && cmd_fault_slot_chunk;
  assign cmd_chk_done_owner_s2 = cmd_op_valid_s2 && cmd_fault_done_owner;
  assign cmd_chk_done_again_s2 = cmd_op_valid_s2 && cmd_fault_done_again;
  assign cmd_chk_ret_owner_s2  = cmd_op_valid_s2 && cmd_fault_ret_owner;
  assign cmd_chk_count_s2      = cmd_op_valid_s2 && cmd_fault_count;

endmodule
