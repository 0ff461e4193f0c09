// ============================================================================
// csh_cmd_formal.sv
// Command unit proof wrapper and environment rules
// ============================================================================

module csh_cmd_formal (
    clk,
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
    cmd_chunk_ready,
    dma_ret_valid,
    dma_ret_ctx,
    dma_ret_chunk,
    dma_ret_dir,
    dma_ret_buf_addr,
    dma_ret_fw,
    dma_ret_status,
    cmd_bechunk_ready,
    cmd_dmaret_ready,
    cmd_cpl_ready
);

  localparam NQ   = 4;
  localparam NCTX = 8;

`include "csh_params.vh"
`include "csh_nvme_defs.vh"
`include "csh_msg.vh"
`include "csh_cmd_defs.vh"

  input wire clk;
  input wire [NQ-1:0]                        qctx_sq_deleting;
  input wire                                 regs_ctrl_stop;
  input wire                                 cpl_free_valid;
  input wire [CSH_CTX_W-1:0]                 cpl_free_ctx;
  input wire [CSH_QID_W-1:0]                 cpl_free_sqid;
  input wire                                 fetch_cmd_valid;
  input wire [CSH_SQE_W-1:0]                 fetch_cmd_sqe;
  input wire [CSH_QID_W-1:0]                 fetch_cmd_sqid;
  input wire [CSH_SEQ_W-1:0]                 fetch_cmd_seq;
  input wire [CSH_QPTR_W-1:0]                fetch_cmd_slot;
  input wire [CSH_NUM_NS-1:0]                fw_ns_active;
  input wire [CSH_NUM_NS-1:0]                fw_ns_lba4k;
  input wire [CSH_NUM_NS*CSH_LBA_W-1:0]      fw_ns_size_flat;
  input wire [CSH_ABORT_SLOTS-1:0]           fw_abort_armed;
  input wire [CSH_ABORT_SLOTS*CSH_QID_W-1:0] fw_abort_sqid_flat;
  input wire [CSH_ABORT_SLOTS*16-1:0]        fw_abort_cid_flat;
  input wire [CSH_ABORT_SLOTS*CSH_SEQ_W-1:0] fw_abort_seq_flat;
  input wire                                 cmd_disp_ready;
  input wire                                 be_tslot_valid;
  input wire [CSH_CTX_W-1:0]                 be_tslot_ctx;
  input wire [CSH_CHUNK_W-1:0]               be_tslot_chunk;
  input wire [CSH_BUF_AW-1:0]                be_tslot_addr;
  input wire                                 be_tslot_err;
  input wire                                 be_tdone_valid;
  input wire [CSH_CTX_W-1:0]                 be_tdone_ctx;
  input wire [CSH_STATUS_W-1:0]              be_tdone_status;
  input wire [CSH_SLOTCNT_W-1:0]             be_tdone_slots;
  input wire                                 fw_dma_valid;
  input wire [CSH_CTX_W-1:0]                 fw_dma_ctx;
  input wire [CSH_CHUNK_W-1:0]               fw_dma_chunk;
  input wire [CSH_XFER_W-1:0]                fw_dma_total_len;
  input wire [CSH_CHUNK_LEN_W-1:0]           fw_dma_nbytes;
  input wire [CSH_BUF_AW-1:0]                fw_dma_buf_addr;
  input wire                                 fw_dma_dir;
  input wire                                 fw_cpl_valid;
  input wire [CSH_CTX_W-1:0]                 fw_cpl_ctx;
  input wire [CSH_STATUS_W-1:0]              fw_cpl_status;
  input wire [CSH_DW_W-1:0]                  fw_cpl_dw0;
  input wire [CSH_DW_W-1:0]                  fw_cpl_dw1;
  input wire [CSH_SLOTCNT_W-1:0]             fw_cpl_nreq;
  input wire                                 cmd_chunk_ready;
  input wire                                 dma_ret_valid;
  input wire [CSH_CTX_W-1:0]                 dma_ret_ctx;
  input wire [CSH_CHUNK_W-1:0]               dma_ret_chunk;
  input wire                                 dma_ret_dir;
  input wire [CSH_BUF_AW-1:0]                dma_ret_buf_addr;
  input wire                                 dma_ret_fw;
  input wire [CSH_STATUS_W-1:0]              dma_ret_status;
  input wire                                 cmd_bechunk_ready;
  input wire                                 cmd_dmaret_ready;
  input wire                                 cmd_cpl_ready;

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  // ----------------------------------------------------------------------------
  // Mailbox
  // ----------------------------------------------------------------------------
  // csh_prp offers a firmware-bound dispatch to the mailbox and passes the
  // mailbox ready straight back as cmd_disp_ready, so the mailbox handshake
  // is the handshake of a firmware-bound dispatch, and cmd_disp_ready stays
  // free.
  wire prp_mbox_valid;
  wire prp_mbox_ready;

  // ----------------------------------------------------------------------------
  // Unit under proof
  // ----------------------------------------------------------------------------
  wire                                 cmd_idle;
  wire                                 cmd_hw_idle;
  wire                                 cmd_mbox_taken;
  wire                                 cmd_init_done;
  wire                                 fetch_cmd_ready;
  wire                                 cmd_disp_valid;
  wire [CSH_CTX_W-1:0]                 cmd_disp_ctx;
  wire [CSH_QID_W-1:0]                 cmd_disp_sqid;
  wire [CSH_SEQ_W-1:0]                 cmd_disp_seq;
  wire                                 cmd_disp_fw;
  wire [CSH_XFER_W-1:0]                cmd_disp_len;
  wire [CSH_SLOTCNT_W-1:0]             cmd_disp_chunks;
  wire [CSH_SQE_W-1:0]                 cmd_disp_sqe;
  wire                                 be_tslot_ready;
  wire                                 be_tdone_ready;
  wire                                 fw_dma_ready;
  wire                                 fw_cpl_ready;
  wire                                 cmd_fw_stray_valid;
  wire [CSH_CTX_W-1:0]                 cmd_fw_stray_ctx;
  wire                                 cmd_fw_abort_valid;
  wire [CSH_ABORT_SLOTS-1:0]           cmd_fw_abort_mask;
  wire                                 cmd_fw_abort_result;
  wire                                 cmd_chunk_valid;
  wire [CSH_CTX_W-1:0]                 cmd_chunk_ctx;
  wire [CSH_CHUNK_W-1:0]               cmd_chunk_chunk;
  wire                                 cmd_chunk_dir;
  wire [CSH_BUF_AW-1:0]                cmd_chunk_buf_addr;
  wire [CSH_CHUNK_LEN_W-1:0]           cmd_chunk_nbytes;
  wire [CSH_XFER_W-1:0]                cmd_chunk_total_len;
  wire                                 cmd_chunk_skip;
  wire                                 cmd_chunk_fw;
  wire [NCTX-1:0]                      cmd_ctx_err;
  wire                                 dma_ret_ready;
  wire                                 cmd_bechunk_valid;
  wire [CSH_CTX_W-1:0]                 cmd_bechunk_ctx;
  wire [CSH_CHUNK_W-1:0]               cmd_bechunk_chunk;
  wire [CSH_BUF_AW-1:0]                cmd_bechunk_addr;
  wire                                 cmd_bechunk_err;
  wire                                 cmd_dmaret_valid;
  wire [CSH_CTX_W-1:0]                 cmd_dmaret_ctx;
  wire [CSH_CHUNK_W-1:0]               cmd_dmaret_chunk;
  wire [CSH_STATUS_W-1:0]              cmd_dmaret_status;
  wire                                 cmd_cpl_valid;
  wire [CSH_CTX_W-1:0]                 cmd_cpl_ctx;
  wire [CSH_QID_W-1:0]                 cmd_cpl_sqid;
  wire [CSH_CID_W-1:0]                 cmd_cpl_cid;
  wire [CSH_STATUS_W-1:0]              cmd_cpl_status;
  wire [CSH_DW_W-1:0]                  cmd_cpl_dw0;
  wire [CSH_DW_W-1:0]                  cmd_cpl_dw1;
  wire [CSH_QPTR_W-1:0]                cmd_cpl_slot;
  wire [CSH_SEQ_W-1:0]                 cmd_cpl_seq;
  wire [CSH_QPTR_W-1:0]                cmd_cpl_head_slot;

  csh_cmd #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (NCTX)
  ) u_cmd (
      .clk  (clk),
      .rst_n(rst_n),
      .cmd_idle            (cmd_idle),
      .cmd_hw_idle         (cmd_hw_idle),
      .cmd_mbox_taken      (cmd_mbox_taken),
      .cmd_init_done       (cmd_init_done),
      .fetch_cmd_ready     (fetch_cmd_ready),
      .cmd_disp_valid      (cmd_disp_valid),
      .cmd_disp_ctx        (cmd_disp_ctx),
      .cmd_disp_sqid       (cmd_disp_sqid),
      .cmd_disp_seq        (cmd_disp_seq),
      .cmd_disp_fw         (cmd_disp_fw),
      .cmd_disp_len        (cmd_disp_len),
      .cmd_disp_chunks     (cmd_disp_chunks),
      .cmd_disp_sqe        (cmd_disp_sqe),
      .be_tslot_ready      (be_tslot_ready),
      .be_tdone_ready      (be_tdone_ready),
      .fw_dma_ready        (fw_dma_ready),
      .fw_cpl_ready        (fw_cpl_ready),
      .cmd_fw_stray_valid  (cmd_fw_stray_valid),
      .cmd_fw_stray_ctx    (cmd_fw_stray_ctx),
      .cmd_fw_abort_valid  (cmd_fw_abort_valid),
      .cmd_fw_abort_mask   (cmd_fw_abort_mask),
      .cmd_fw_abort_result (cmd_fw_abort_result),
      .cmd_chunk_valid     (cmd_chunk_valid),
      .cmd_chunk_ctx       (cmd_chunk_ctx),
      .cmd_chunk_chunk     (cmd_chunk_chunk),
      .cmd_chunk_dir       (cmd_chunk_dir),
      .cmd_chunk_buf_addr  (cmd_chunk_buf_addr),
      .cmd_chunk_nbytes    (cmd_chunk_nbytes),
      .cmd_chunk_total_len (cmd_chunk_total_len),
      .cmd_chunk_skip      (cmd_chunk_skip),
      .cmd_chunk_fw        (cmd_chunk_fw),
      .cmd_ctx_err         (cmd_ctx_err),
      .dma_ret_ready       (dma_ret_ready),
      .cmd_bechunk_valid   (cmd_bechunk_valid),
      .cmd_bechunk_ctx     (cmd_bechunk_ctx),
      .cmd_bechunk_chunk   (cmd_bechunk_chunk),
      .cmd_bechunk_addr    (cmd_bechunk_addr),
      .cmd_bechunk_err     (cmd_bechunk_err),
      .cmd_dmaret_valid    (cmd_dmaret_valid),
      .cmd_dmaret_ctx      (cmd_dmaret_ctx),
      .cmd_dmaret_chunk    (cmd_dmaret_chunk),
      .cmd_dmaret_status   (cmd_dmaret_status),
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
      .qctx_sq_deleting    (qctx_sq_deleting),
      .regs_ctrl_stop      (regs_ctrl_stop),
      .cpl_free_valid      (cpl_free_valid),
      .cpl_free_ctx        (cpl_free_ctx),
      .cpl_free_sqid       (cpl_free_sqid),
      .fetch_cmd_valid     (fetch_cmd_valid),
      .fetch_cmd_sqe       (fetch_cmd_sqe),
      .fetch_cmd_sqid      (fetch_cmd_sqid),
      .fetch_cmd_seq       (fetch_cmd_seq),
      .fetch_cmd_slot      (fetch_cmd_slot),
      .fw_ns_active        (fw_ns_active),
      .fw_ns_lba4k         (fw_ns_lba4k),
      .fw_ns_size_flat     (fw_ns_size_flat),
      .fw_abort_armed      (fw_abort_armed),
      .fw_abort_sqid_flat  (fw_abort_sqid_flat),
      .fw_abort_cid_flat   (fw_abort_cid_flat),
      .fw_abort_seq_flat   (fw_abort_seq_flat),
      .cmd_disp_ready      (cmd_disp_ready),
      .be_tslot_valid      (be_tslot_valid),
      .be_tslot_ctx        (be_tslot_ctx),
      .be_tslot_chunk      (be_tslot_chunk),
      .be_tslot_addr       (be_tslot_addr),
      .be_tslot_err        (be_tslot_err),
      .be_tdone_valid      (be_tdone_valid),
      .be_tdone_ctx        (be_tdone_ctx),
      .be_tdone_status     (be_tdone_status),
      .be_tdone_slots      (be_tdone_slots),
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
      .prp_mbox_valid      (prp_mbox_valid),
      .prp_mbox_ready      (prp_mbox_ready),
      .cmd_chunk_ready     (cmd_chunk_ready),
      .dma_ret_valid       (dma_ret_valid),
      .dma_ret_ctx         (dma_ret_ctx),
      .dma_ret_chunk       (dma_ret_chunk),
      .dma_ret_dir         (dma_ret_dir),
      .dma_ret_buf_addr    (dma_ret_buf_addr),
      .dma_ret_fw          (dma_ret_fw),
      .dma_ret_status      (dma_ret_status),
      .cmd_bechunk_ready   (cmd_bechunk_ready),
      .be_tchunk_taken     (cmd_bechunk_valid && cmd_bechunk_ready),
      .cmd_dmaret_ready    (cmd_dmaret_ready),
      .cmd_cpl_ready       (cmd_cpl_ready)
  );

  assign prp_mbox_valid = cmd_disp_valid && cmd_disp_fw;
  assign prp_mbox_ready = cmd_disp_ready;

  // ----------------------------------------------------------------------------
  // Contexts held by the hardware path
  // ----------------------------------------------------------------------------
  // From the reference owners of csh_cmd_props (doc/interface.rst, section
  // 10.3): a hardware context from its pop until its free, a firmware
  // context until its mailbox handshake and again from its firmware
  // completion (the tracker's release) until its free. The unit registers
  // the handshake before it counts it, so a context whose handshake was in
  // the previous cycle is still in its count.
  localparam logic [1:0] OWN_HW = 2'd1;
  localparam logic [1:0] OWN_FW = 2'd2;

  wire [2*NCTX-1:0] own    = u_cmd.u_csh_cmd_props.own_q;
  wire [NCTX-1:0]   disped = u_cmd.u_csh_cmd_props.disp_q;
  wire              fw_release = u_cmd.u_track.cmd_op_valid_s2 &&
                                 (u_cmd.u_track.cmd_op_s2 == CSH_CMD_OP_FWCPL) &&
                                 u_cmd.u_track.u_update.cmd_op_ok_s2;
  wire [CSH_CTX_W-1:0] release_ctx = u_cmd.u_track.cmd_ctx_s2;
  wire              pop     = u_cmd.cmd_pop_s0;
  wire [CSH_CTX_W-1:0] pop_ctx = u_cmd.cmd_head_ctx_s0;
  wire              mbox_take = prp_mbox_valid && prp_mbox_ready;

  logic [NCTX-1:0] released_q;
  logic            mbox_take_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q  <= '0;
      mbox_take_q <= 1'b0;
    end else begin
      mbox_take_q <= mbox_take;
      for (int c = 0; c < NCTX; c++) begin
        if (pop && (32'(pop_ctx) == c)) begin
          released_q[c] <= 1'b0;
        end else if (fw_release && (32'(release_ctx) == c)) begin
          released_q[c] <= 1'b1;
        end
      end
    end
  end

  logic [4:0] hw_held_ref;

  always_comb begin
    hw_held_ref = {4'd0, mbox_take_q};
    for (int c = 0; c < NCTX; c++) begin
      if ((own[c*2+:2] == OWN_HW) || ((own[c*2+:2] == OWN_FW) && (!disped[c] || released_q[c]))) begin
        hw_held_ref = hw_held_ref + 5'd1;
      end
    end
  end

  a_hw_count :
  assert property (@(posedge clk) !rst_n || (32'(u_cmd.cmd_hw_count_q) == 32'(hw_held_ref)));

  a_hw_idle :
  assert property (@(posedge clk) !rst_n || (cmd_hw_idle == (hw_held_ref == 5'd0)));

  a_mbox_taken :
  assert property (@(posedge clk) !rst_n || (cmd_mbox_taken == mbox_take_q));

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  c_fw_completion :
  cover property (@(posedge clk) rst_n && cmd_cpl_valid && cmd_cpl_ready &&
      (u_cmd.u_csh_cmd_props.own_q[cmd_cpl_ctx[2:0]*2+:2] == 2'd2));

  c_stray :
  cover property (@(posedge clk) rst_n && cmd_fw_stray_valid);

  // A firmware-bound entry waits for the mailbox as the only context held by
  // the hardware path, after a firmware completion brought a context back
  c_mbox_wait_alone :
  cover property (@(posedge clk) rst_n && prp_mbox_valid && !prp_mbox_ready && (hw_held_ref == 5'd1) &&
      !cmd_hw_idle && (|released_q));

endmodule
