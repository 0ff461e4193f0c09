// ============================================================================
// csh_cmd_chk.sv
// Checker bound into csh_cmd
// ============================================================================

module csh_cmd_chk (
    clk,
    rst_n,
    cmd_idle,
    cmd_hw_idle,
    cmd_init_done,
    fetch_cmd_valid,
    fetch_cmd_ready,
    fetch_cmd_sqe,
    fetch_cmd_sqid,
    fetch_cmd_seq,
    fetch_cmd_slot,
    cmd_disp_valid,
    cmd_disp_ready,
    cmd_disp_ctx,
    cmd_disp_sqid,
    cmd_disp_seq,
    cmd_disp_fw,
    cmd_disp_len,
    cmd_disp_chunks,
    cmd_disp_sqe,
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
    dma_ret_valid,
    dma_ret_ready,
    dma_ret_ctx,
    dma_ret_chunk,
    dma_ret_dir,
    dma_ret_buf_addr,
    dma_ret_fw,
    dma_ret_status,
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
    cmd_cpl_head_slot,
    cmd_fw_stray_valid,
    cmd_fw_stray_ctx,
    cmd_fw_abort_valid,
    cmd_fw_abort_mask,
    cmd_fw_abort_result,
    cpl_free_valid,
    cpl_free_ctx,
    prp_mbox_valid,
    prp_mbox_ready,
    cmd_pop_s0,
    cmd_pop_fw_s0,
    cmd_fw_release_s2,
    cmd_head_valid_s0,
    cmd_head_ctx_s0,
    cmd_peek_valid_s1,
    cmd_entry_valid_s2,
    cmd_init_busy_s0,
    cmd_free_count,
    cmd_push_ram_s0,
    cmd_bypass_s0,
    cmd_read_s0,
    cmd_write_s2,
    cmd_slot_owner_s2,
    cmd_slot_chunk_s2,
    cmd_done_owner_s2,
    cmd_done_again_s2,
    cmd_ret_owner_s2,
    cmd_count_s2,
    cmd_overflow_s2,
    cmd_short_s2,
    cmd_alloc_valid_s3,
    cmd_alloc_grant_s3,
    cmd_alloc_ctx_s3,
    cmd_alloc_slot_s3,
    cmd_alloc_seq_s3,
    cmd_alloc_status_s3,
    cmd_rec_ctx,
    cmd_stamp_load,
    cmd_stamp_load_hit,
    cmd_stamp_alloc_hit,
    cmd_stamp_wr_hit,
    cmd_ctx_err,
    cmd_row_err_s2,
    cmd_ctx_s2,
    cmd_op_valid_s2,
    cmd_op_s2,
    cmd_row_s2,
    fw_abort_armed,
    fw_abort_sqid_flat,
    fw_abort_cid_flat,
    fw_abort_seq_flat,
    regs_ctrl_stop
);

  parameter int NUM_CTX     = 256;
  parameter int NUM_QUEUES  = 33;
  // Cycles be_tdone may wait while the completion output is not held up
  parameter int TDONE_BOUND = 48;

`include "csh_params.vh"
`include "csh_nvme_defs.vh"
`include "csh_msg.vh"
`include "csh_cmd_defs.vh"

  localparam int COUNT_W  = $clog2(NUM_CTX + 1);
  localparam int CTX_SPAN = 1 << CSH_CTX_W;
  localparam int QID_SPAN = 1 << CSH_QID_W;

  input logic                          clk;
  input logic                          rst_n;
  input logic                          cmd_idle;
  input logic                          cmd_hw_idle;
  input logic                          cmd_init_done;
  input logic                          fetch_cmd_valid;
  input logic                          fetch_cmd_ready;
  input logic [CSH_SQE_W-1:0]          fetch_cmd_sqe;
  input logic [CSH_QID_W-1:0]          fetch_cmd_sqid;
  input logic [CSH_SEQ_W-1:0]          fetch_cmd_seq;
  input logic [CSH_QPTR_W-1:0]         fetch_cmd_slot;
  input logic                          cmd_disp_valid;
  input logic                          cmd_disp_ready;
  input logic [CSH_CTX_W-1:0]          cmd_disp_ctx;
  input logic [CSH_QID_W-1:0]          cmd_disp_sqid;
  input logic [CSH_SEQ_W-1:0]          cmd_disp_seq;
  input logic                          cmd_disp_fw;
  input logic [CSH_XFER_W-1:0]         cmd_disp_len;
  input logic [CSH_SLOTCNT_W-1:0]      cmd_disp_chunks;
  input logic [CSH_SQE_W-1:0]          cmd_disp_sqe;
  input logic                          be_tslot_valid;
  input logic                          be_tslot_ready;
  input logic [CSH_CTX_W-1:0]          be_tslot_ctx;
  input logic [CSH_CHUNK_W-1:0]        be_tslot_chunk;
  input logic [CSH_BUF_AW-1:0]         be_tslot_addr;
  input logic                          be_tslot_err;
  input logic                          be_tdone_valid;
  input logic                          be_tdone_ready;
  input logic [CSH_CTX_W-1:0]          be_tdone_ctx;
  input logic [CSH_STATUS_W-1:0]       be_tdone_status;
  input logic [CSH_SLOTCNT_W-1:0]      be_tdone_slots;
  input logic                          fw_dma_valid;
  input logic                          fw_dma_ready;
  input logic [CSH_CTX_W-1:0]          fw_dma_ctx;
  input logic [CSH_CHUNK_W-1:0]        fw_dma_chunk;
  input logic [CSH_XFER_W-1:0]         fw_dma_total_len;
  input logic [CSH_CHUNK_LEN_W-1:0]    fw_dma_nbytes;
  input logic [CSH_BUF_AW-1:0]         fw_dma_buf_addr;
  input logic                          fw_dma_dir;
  input logic                          fw_cpl_valid;
  input logic                          fw_cpl_ready;
  input logic [CSH_CTX_W-1:0]          fw_cpl_ctx;
  input logic [CSH_STATUS_W-1:0]       fw_cpl_status;
  input logic [CSH_DW_W-1:0]           fw_cpl_dw0;
  input logic [CSH_DW_W-1:0]           fw_cpl_dw1;
  input logic [CSH_SLOTCNT_W-1:0]      fw_cpl_nreq;
  input logic                          cmd_chunk_valid;
  input logic                          cmd_chunk_ready;
  input logic [CSH_CTX_W-1:0]          cmd_chunk_ctx;
  input logic [CSH_CHUNK_W-1:0]        cmd_chunk_chunk;
  input logic                          cmd_chunk_dir;
  input logic [CSH_BUF_AW-1:0]         cmd_chunk_buf_addr;
  input logic [CSH_CHUNK_LEN_W-1:0]    cmd_chunk_nbytes;
  input logic [CSH_XFER_W-1:0]         cmd_chunk_total_len;
  input logic                          cmd_chunk_skip;
  input logic                          cmd_chunk_fw;
  input logic                          dma_ret_valid;
  input logic                          dma_ret_ready;
  input logic [CSH_CTX_W-1:0]          dma_ret_ctx;
  input logic [CSH_CHUNK_W-1:0]        dma_ret_chunk;
  input logic                          dma_ret_dir;
  input logic [CSH_BUF_AW-1:0]         dma_ret_buf_addr;
  input logic                          dma_ret_fw;
  input logic [CSH_STATUS_W-1:0]       dma_ret_status;
  input logic                          cmd_bechunk_valid;
  input logic                          cmd_bechunk_ready;
  input logic                          be_tchunk_taken;
  input logic [CSH_CTX_W-1:0]          cmd_bechunk_ctx;
  input logic [CSH_CHUNK_W-1:0]        cmd_bechunk_chunk;
  input logic [CSH_BUF_AW-1:0]         cmd_bechunk_addr;
  input logic                          cmd_bechunk_err;
  input logic                          cmd_dmaret_valid;
  input logic                          cmd_dmaret_ready;
  input logic [CSH_CTX_W-1:0]          cmd_dmaret_ctx;
  input logic [CSH_CHUNK_W-1:0]        cmd_dmaret_chunk;
  input logic [CSH_STATUS_W-1:0]       cmd_dmaret_status;
  input logic                          cmd_cpl_valid;
  input logic                          cmd_cpl_ready;
  input logic [CSH_CTX_W-1:0]          cmd_cpl_ctx;
  input logic [CSH_QID_W-1:0]          cmd_cpl_sqid;
  input logic [CSH_CID_W-1:0]          cmd_cpl_cid;
  input logic [CSH_STATUS_W-1:0]       cmd_cpl_status;
  input logic [CSH_DW_W-1:0]           cmd_cpl_dw0;
  input logic [CSH_DW_W-1:0]           cmd_cpl_dw1;
  input logic [CSH_QPTR_W-1:0]         cmd_cpl_slot;
  input logic [CSH_SEQ_W-1:0]          cmd_cpl_seq;
  input logic [CSH_QPTR_W-1:0]         cmd_cpl_head_slot;
  input logic                          cmd_fw_stray_valid;
  input logic [CSH_CTX_W-1:0]          cmd_fw_stray_ctx;
  input logic                          cmd_fw_abort_valid;
  input logic [CSH_ABORT_SLOTS-1:0]    cmd_fw_abort_mask;
  input logic                          cmd_fw_abort_result;
  input logic                          cpl_free_valid;
  input logic [CSH_CTX_W-1:0]          cpl_free_ctx;
  input logic                          prp_mbox_valid;
  input logic                          prp_mbox_ready;
  input logic                          cmd_pop_s0;
  input logic                          cmd_pop_fw_s0;
  input logic                          cmd_fw_release_s2;
  input logic                          cmd_head_valid_s0;
  input logic [CSH_CTX_W-1:0]          cmd_head_ctx_s0;
  input logic                          cmd_peek_valid_s1;
  input logic                          cmd_entry_valid_s2;
  input logic                          cmd_init_busy_s0;
  input logic [COUNT_W-1:0]            cmd_free_count;
  input logic                          cmd_push_ram_s0;
  input logic                          cmd_bypass_s0;
  input logic                          cmd_read_s0;
  input logic                          cmd_write_s2;
  input logic                          cmd_slot_owner_s2;
  input logic                          cmd_slot_chunk_s2;
  input logic                          cmd_done_owner_s2;
  input logic                          cmd_done_again_s2;
  input logic                          cmd_ret_owner_s2;
  input logic                          cmd_count_s2;
  input logic                          cmd_overflow_s2;
  input logic                          cmd_short_s2;
  input logic                          cmd_alloc_valid_s3;
  input logic                          cmd_alloc_grant_s3;
  input logic [CSH_CTX_W-1:0]          cmd_alloc_ctx_s3;
  input logic [CSH_QPTR_W-1:0]         cmd_alloc_slot_s3;
  input logic [CSH_SEQ_W-1:0]          cmd_alloc_seq_s3;
  input logic [CSH_STATUS_W-1:0]       cmd_alloc_status_s3;
  input logic [CSH_CTX_W-1:0]          cmd_rec_ctx;
  input logic                          cmd_stamp_load;
  input logic                          cmd_stamp_load_hit;
  input logic                          cmd_stamp_alloc_hit;
  input logic                          cmd_stamp_wr_hit;
  input logic [NUM_CTX-1:0]            cmd_ctx_err;
  input logic                          cmd_row_err_s2;
  input logic [CSH_CTX_W-1:0]          cmd_ctx_s2;
  input logic                          cmd_op_valid_s2;
  input logic [CSH_CMD_OP_W-1:0]       cmd_op_s2;
  input logic [CSH_CMD_ROW_USED_W-1:0] cmd_row_s2;
  input logic [CSH_ABORT_SLOTS-1:0]    fw_abort_armed;
  input logic [CSH_ABORT_SLOTS*CSH_QID_W-1:0] fw_abort_sqid_flat;
  input logic [CSH_ABORT_SLOTS*CSH_CID_W-1:0] fw_abort_cid_flat;
  input logic [CSH_ABORT_SLOTS*CSH_SEQ_W-1:0] fw_abort_seq_flat;
  input logic                          regs_ctrl_stop;

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(CSH_SQE_W + CSH_QID_W + CSH_SEQ_W + CSH_QPTR_W)
  ) u_fetch_cmd_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_cmd_valid),
      .ready(fetch_cmd_ready),
      .data ({fetch_cmd_sqe, fetch_cmd_sqid, fetch_cmd_seq, fetch_cmd_slot})
  );

  csh_vr_chk #(
      .WIDTH(CSH_CTX_W + CSH_QID_W + CSH_SEQ_W + 1 + CSH_XFER_W + CSH_SLOTCNT_W + CSH_SQE_W)
  ) u_disp_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_disp_valid),
      .ready(cmd_disp_ready),
      .data ({cmd_disp_ctx, cmd_disp_sqid, cmd_disp_seq, cmd_disp_fw, cmd_disp_len,
              cmd_disp_chunks, cmd_disp_sqe})
  );

  csh_vr_chk #(
      .WIDTH(CSH_CTX_W + CSH_CHUNK_W + CSH_BUF_AW + 1)
  ) u_tslot_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(be_tslot_valid),
      .ready(be_tslot_ready),
      .data ({be_tslot_ctx, be_tslot_chunk, be_tslot_addr, be_tslot_err})
  );

  csh_vr_chk #(
      .WIDTH(CSH_CTX_W + CSH_STATUS_W + CSH_SLOTCNT_W)
  ) u_tdone_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(be_tdone_valid),
      .ready(be_tdone_ready),
      .data ({be_tdone_ctx, be_tdone_status, be_tdone_slots})
  );

  csh_vr_chk #(
      .WIDTH(CSH_CTX_W + CSH_CHUNK_W + CSH_XFER_W + CSH_CHUNK_LEN_W + CSH_BUF_AW + 1)
  ) u_fw_dma_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fw_dma_valid),
      .ready(fw_dma_ready),
      .data ({fw_dma_ctx, fw_dma_chunk, fw_dma_total_len, fw_dma_nbytes, fw_dma_buf_addr,
              fw_dma_dir})
  );

  csh_vr_chk #(
      .WIDTH(CSH_CTX_W + CSH_STATUS_W + 2 * CSH_DW_W + CSH_SLOTCNT_W)
  ) u_fw_cpl_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fw_cpl_valid),
      .ready(fw_cpl_ready),
      .data ({fw_cpl_ctx, fw_cpl_status, fw_cpl_dw0, fw_cpl_dw1, fw_cpl_nreq})
  );

  csh_vr_chk #(
      .WIDTH(CSH_CTX_W + CSH_CHUNK_W + 1 + CSH_BUF_AW + CSH_CHUNK_LEN_W + CSH_XFER_W + 2)
  ) u_chunk_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_chunk_valid),
      .ready(cmd_chunk_ready),
      .data ({cmd_chunk_ctx, cmd_chunk_chunk, cmd_chunk_dir, cmd_chunk_buf_addr, cmd_chunk_nbytes,
              cmd_chunk_total_len, cmd_chunk_skip, cmd_chunk_fw})
  );

  csh_vr_chk #(
      .WIDTH(CSH_CTX_W + CSH_CHUNK_W + 1 + CSH_BUF_AW + 1 + CSH_STATUS_W)
  ) u_dma_ret_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dma_ret_valid),
      .ready(dma_ret_ready),
      .data ({dma_ret_ctx, dma_ret_chunk, dma_ret_dir, dma_ret_buf_addr, dma_ret_fw,
              dma_ret_status})
  );

  csh_vr_chk #(
      .WIDTH(CSH_CTX_W + CSH_CHUNK_W + CSH_BUF_AW + 1)
  ) u_bechunk_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_bechunk_valid),
      .ready(cmd_bechunk_ready),
      .data ({cmd_bechunk_ctx, cmd_bechunk_chunk, cmd_bechunk_addr, cmd_bechunk_err})
  );

  csh_vr_chk #(
      .WIDTH(CSH_CTX_W + CSH_CHUNK_W + CSH_STATUS_W)
  ) u_dmaret_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_dmaret_valid),
      .ready(cmd_dmaret_ready),
      .data ({cmd_dmaret_ctx, cmd_dmaret_chunk, cmd_dmaret_status})
  );

  csh_vr_chk #(
      .WIDTH(CSH_CTX_W + CSH_QID_W + CSH_CID_W + CSH_STATUS_W + 2 * CSH_DW_W + CSH_QPTR_W + CSH_SEQ_W)
  ) u_cpl_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_cpl_valid),
      .ready(cmd_cpl_ready),
      .data ({cmd_cpl_ctx, cmd_cpl_sqid, cmd_cpl_cid, cmd_cpl_status, cmd_cpl_dw0, cmd_cpl_dw1,
              cmd_cpl_slot, cmd_cpl_seq})
  );

  // ----------------------------------------------------------------------------
  // Events
  // ----------------------------------------------------------------------------
  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({cpl_free_valid, cmd_fw_stray_valid, cmd_fw_abort_valid,
                                cmd_idle, cmd_hw_idle, cmd_init_done}))
  else $error("csh_cmd_chk: event or status output is X");

  a_events_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_fw_stray_valid && !cmd_fw_abort_valid &&
                                             !cmd_init_done)
  else $error("csh_cmd_chk: event raised in reset");

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_init_done |=> cmd_init_done)
  else $error("csh_cmd_chk: cmd_init_done fell");

  a_no_entry_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_cmd_valid && fetch_cmd_ready |-> cmd_init_done)
  else $error("csh_cmd_chk: entry taken before the free list fill ended");

  a_no_free_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_free_valid |-> !cmd_init_busy_s0)
  else $error("csh_cmd_chk: context freed during the free list fill");

  // The fetch credit guarantees a context, so the free list must never hold
  // an entry back once the parser is ready for it
  a_alloc_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_init_done && fetch_cmd_valid && cmd_peek_valid_s1 && !cmd_entry_valid_s2 |->
                   cmd_head_valid_s0)
  else $error("csh_cmd_chk: allocation waited for the free list");

  // ----------------------------------------------------------------------------
  // Context ownership shadow
  // ----------------------------------------------------------------------------
  logic [CTX_SPAN-1:0] allocated_q;
  logic [CTX_SPAN-1:0] completed_q;
  int unsigned        allocated_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q     <= '0;
      completed_q     <= '0;
      allocated_count <= 0;
    end else begin
      if (cmd_pop_s0) begin
        a_alloc_unique :
        assert (32'(cmd_head_ctx_s0) < NUM_CTX && !allocated_q[cmd_head_ctx_s0])
        else $error("csh_cmd_chk: context %0d handed out twice", cmd_head_ctx_s0);
      end
      if (cmd_cpl_valid && cmd_cpl_ready) begin
        a_cpl_owned :
        assert (allocated_q[cmd_cpl_ctx] && !completed_q[cmd_cpl_ctx])
        else $error("csh_cmd_chk: completion for context %0d not allocated or already done",
                    cmd_cpl_ctx);
      end
      if (cmd_disp_valid && cmd_disp_ready) begin
        a_disp_owned :
        assert (allocated_q[cmd_disp_ctx] && !completed_q[cmd_disp_ctx])
        else $error("csh_cmd_chk: dispatch of context %0d not allocated", cmd_disp_ctx);
      end
      if (cmd_chunk_valid && cmd_chunk_ready) begin
        a_chunk_owned :
        assert (allocated_q[cmd_chunk_ctx] && !completed_q[cmd_chunk_ctx])
        else $error("csh_cmd_chk: chunk for context %0d that is not in flight", cmd_chunk_ctx);
      end
      if (cpl_free_valid) begin
        a_free_owned :
        assert (32'(cpl_free_ctx) < NUM_CTX && allocated_q[cpl_free_ctx] && completed_q[cpl_free_ctx])
        else $error("csh_cmd_chk: free of context %0d that has not completed", cpl_free_ctx);
      end

      for (int ctx = 0; ctx < CTX_SPAN; ctx++) begin
        if (cmd_pop_s0 && (32'(cmd_head_ctx_s0) == ctx)) begin
          allocated_q[ctx] <= 1'b1;
          completed_q[ctx] <= 1'b0;
        end else if (cpl_free_valid && (32'(cpl_free_ctx) == ctx)) begin
          allocated_q[ctx] <= 1'b0;
          completed_q[ctx] <= 1'b0;
        end else if (cmd_cpl_valid && cmd_cpl_ready && (32'(cmd_cpl_ctx) == ctx)) begin
          completed_q[ctx] <= 1'b1;
        end
      end
      allocated_count <= allocated_count + 32'(cmd_pop_s0) - 32'(cpl_free_valid);
    end
  end

  // Slot and sequence number of each context, taken when its entry is accepted
  logic [CSH_QPTR_W-1:0] entry_slot_q[CTX_SPAN];
  logic [CSH_SEQ_W-1:0]  entry_seq_q[CTX_SPAN];

  always_ff @(posedge clk) begin
    if (cmd_pop_s0) begin
      entry_slot_q[cmd_head_ctx_s0] <= fetch_cmd_slot;
      entry_seq_q[cmd_head_ctx_s0]  <= fetch_cmd_seq;
    end
  end

  a_pop_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_pop_s0 |-> fetch_cmd_valid && fetch_cmd_ready)
  else $error("csh_cmd_chk: context taken without an accepted entry");

  a_alloc_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_alloc_valid_s3 && cmd_alloc_grant_s3 |->
                   cmd_alloc_slot_s3 == entry_slot_q[cmd_alloc_ctx_s3] &&
                   cmd_alloc_seq_s3 == entry_seq_q[cmd_alloc_ctx_s3])
  else $error("csh_cmd_chk: context %0d allocated with slot %0d, its entry had slot %0d",
              cmd_alloc_ctx_s3, cmd_alloc_slot_s3, entry_slot_q[cmd_alloc_ctx_s3]);

  a_record_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_cpl_valid |->
                   cmd_cpl_slot == entry_slot_q[cmd_cpl_ctx] &&
                   cmd_cpl_seq == entry_seq_q[cmd_cpl_ctx])
  else $error("csh_cmd_chk: record of context %0d carries slot %0d seq %0d, its entry had %0d %0d",
              cmd_cpl_ctx, cmd_cpl_slot, cmd_cpl_seq, entry_slot_q[cmd_cpl_ctx],
              entry_seq_q[cmd_cpl_ctx]);

  a_idle_matches :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_idle == (allocated_count == 0))
  else $error("csh_cmd_chk: cmd_idle %0b with %0d contexts allocated", cmd_idle, allocated_count);

  a_hw_idle_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_idle |-> cmd_hw_idle)
  else $error("csh_cmd_chk: cmd_hw_idle low with no context allocated");

  // A context popped for firmware is held by the hardware path until its
  // entry is taken into the mailbox (doc/interface.rst, section 10.3), so a
  // normal shutdown cannot end while it waits for room. mbox_wait_count
  // counts the contexts popped with a firmware-bound entry whose mailbox
  // handshake has not yet come. It is registered like cmd_hw_idle, so the
  // assertion allows the pop cycle itself and holds from the cycle after the
  // pop through the cycle of the handshake.
  //
  // hw_held_count counts every context held by the hardware path: from its
  // pop, a firmware-bound one until its mailbox handshake and again from the
  // tracker's firmware release, until its free. cmd_hw_idle may be low one
  // cycle longer than that, because the unit registers the handshake before
  // counting it.
  int unsigned mbox_wait_count;
  int unsigned hw_held_count;
  logic        mbox_take_q;

  wire mbox_take = prp_mbox_valid && prp_mbox_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbox_wait_count <= 0;
      hw_held_count   <= 0;
      mbox_take_q     <= 1'b0;
    end else begin
      if (mbox_take) begin
        a_mbox_take_popped :
        assert (mbox_wait_count > 0)
        else $error("csh_cmd_chk: mailbox handshake with no firmware-bound context waiting");
      end
      if (cpl_free_valid) begin
        a_free_held :
        assert (hw_held_count > 0)
        else $error("csh_cmd_chk: free of a context not held by the hardware path");
      end
      mbox_wait_count <= mbox_wait_count + 32'(cmd_pop_s0 && cmd_pop_fw_s0) - 32'(mbox_take);
      hw_held_count   <= hw_held_count + 32'(cmd_pop_s0) + 32'(cmd_fw_release_s2) - 32'(mbox_take) -
                         32'(cpl_free_valid);
      mbox_take_q     <= mbox_take;
    end
  end

  a_hw_busy_mbox_wait :
  assert property (@(posedge clk) disable iff (!rst_n) mbox_wait_count != 0 |-> !cmd_hw_idle)
  else $error("csh_cmd_chk: cmd_hw_idle high while %0d firmware-bound contexts wait for the mailbox",
              mbox_wait_count);

  a_hw_busy_held :
  assert property (@(posedge clk) disable iff (!rst_n) hw_held_count != 0 |-> !cmd_hw_idle)
  else $error("csh_cmd_chk: cmd_hw_idle high with %0d contexts held by the hardware path", hw_held_count);

  a_hw_idle_late :
  assert property (@(posedge clk) disable iff (!rst_n) hw_held_count == 0 && !mbox_take_q |-> cmd_hw_idle)
  else $error("csh_cmd_chk: cmd_hw_idle low with no context held by the hardware path");

  // Firmware-bound entries wait for the mailbox while every other context
  // held by the hardware path has left
  c_mbox_wait_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mbox_wait_count != 0 && hw_held_count == mbox_wait_count &&
                  prp_mbox_valid && !prp_mbox_ready);

  a_free_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cmd_free_count) <= NUM_CTX)
  else $error("csh_cmd_chk: free count %0d above %0d", cmd_free_count, NUM_CTX);

  a_free_count_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_init_done |-> 32'(cmd_free_count) + allocated_count == NUM_CTX)
  else $error("csh_cmd_chk: %0d free and %0d allocated contexts do not add up",
              cmd_free_count, allocated_count);

  // ----------------------------------------------------------------------------
  // Slot returns taken before the completion
  // ----------------------------------------------------------------------------
  // Returns reach the port in the order they leave here, so the context of
  // each one the back end takes is the oldest of those still in flight.
  int unsigned         slots_given[CTX_SPAN];
  int unsigned         slots_returned[CTX_SPAN];
  logic [CSH_CTX_W-1:0] return_ctx_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_ctx_q.delete();
      for (int ctx = 0; ctx < CTX_SPAN; ctx++) begin
        slots_given[ctx]    <= 0;
        slots_returned[ctx] <= 0;
      end
    end else begin
      if (cmd_bechunk_valid && cmd_bechunk_ready) return_ctx_q.push_back(cmd_bechunk_ctx);
      if (be_tchunk_taken) begin
        a_taken_return_known :
        assert (return_ctx_q.size() > 0)
        else $error("csh_cmd_chk: back end took a return that never left the tracker");
        if (return_ctx_q.size() > 0) begin
          slots_returned[return_ctx_q[0]] <= slots_returned[return_ctx_q[0]] + 1;
          void'(return_ctx_q.pop_front());
        end
      end
      if (be_tslot_valid && be_tslot_ready) begin
        slots_given[be_tslot_ctx] <= slots_given[be_tslot_ctx] + 1;
      end
      if (cmd_pop_s0) begin
        slots_given[cmd_head_ctx_s0]    <= 0;
        slots_returned[cmd_head_ctx_s0] <= 0;
      end
    end
  end

  a_cpl_after_returns_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_cpl_valid |-> slots_returned[cmd_cpl_ctx] == slots_given[cmd_cpl_ctx])
  else $error("csh_cmd_chk: completion of context %0d offered with %0d of %0d slot returns taken",
              cmd_cpl_ctx, slots_returned[cmd_cpl_ctx], slots_given[cmd_cpl_ctx]);

  // ----------------------------------------------------------------------------
  // Back-end protocol
  // ----------------------------------------------------------------------------
  a_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_slot_owner_s2)
  else $error("csh_cmd_chk: back-end slot for a context not held by the hardware path");

  a_slot_chunk :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_slot_chunk_s2)
  else $error("csh_cmd_chk: back-end slot chunk index not below the chunk count");

  a_done_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_done_owner_s2)
  else $error("csh_cmd_chk: back-end done for a context not held by the hardware path");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_done_again_s2)
  else $error("csh_cmd_chk: second back-end done for one command");

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_count_s2)
  else $error("csh_cmd_chk: returns above slots, or slots above the done count");

  // A stalled completion output may hold the done channel, and so may a
  // completion held for returns the back end has not taken, so those cycles
  // are not counted
  int unsigned tdone_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdone_wait <= 0;
    end else if (!be_tdone_valid || be_tdone_ready) begin
      tdone_wait <= 0;
    end else if (!(cmd_cpl_valid && !cmd_cpl_ready) && !cmd_bechunk_valid && (return_ctx_q.size() == 0)) begin
      tdone_wait <= tdone_wait + 1;
    end
  end

  a_tdone_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) tdone_wait < TDONE_BOUND)
  else $error("csh_cmd_chk: be_tdone waited %0d cycles", tdone_wait);

  // ----------------------------------------------------------------------------
  // Tracker pipeline
  // ----------------------------------------------------------------------------
  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd_read_s0 && cmd_write_s2))
  else $error("csh_cmd_chk: context table read and write in one cycle");

  a_ret_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_ret_owner_s2)
  else $error("csh_cmd_chk: chunk return for a context not in flight");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_overflow_s2)
  else $error("csh_cmd_chk: output buffer pushed while full");

  a_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_short_s2)
  else $error("csh_cmd_chk: output buffer holds more than its reservations");

  // ----------------------------------------------------------------------------
  // Output fields
  // ----------------------------------------------------------------------------
  a_disp_fw_no_chunks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_disp_valid && cmd_disp_fw |-> cmd_disp_chunks == '0 && cmd_disp_len == '0)
  else $error("csh_cmd_chk: firmware dispatch with a length or chunks");

  a_disp_chunks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_disp_valid |->
                   32'(cmd_disp_chunks) == (32'(cmd_disp_len) + CSH_CHUNK_BYTES - 1) / CSH_CHUNK_BYTES &&
                   32'(cmd_disp_len) <= CSH_MDTS_BYTES)
  else $error("csh_cmd_chk: dispatch length %0d and %0d chunks disagree", cmd_disp_len,
              cmd_disp_chunks);

  a_chunk_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_chunk_valid && !cmd_chunk_fw |->
                   cmd_chunk_nbytes != '0 && 32'(cmd_chunk_nbytes) <= CSH_CHUNK_BYTES &&
                   32'(cmd_chunk_chunk) * CSH_CHUNK_BYTES + 32'(cmd_chunk_nbytes) <=
                   32'(cmd_chunk_total_len))
  else $error("csh_cmd_chk: chunk %0d of %0d bytes outside a %0d byte command", cmd_chunk_chunk,
              cmd_chunk_nbytes, cmd_chunk_total_len);

  // ----------------------------------------------------------------------------
  // SQ head stamp
  // ----------------------------------------------------------------------------
  // Entries are counted per SQ in the order they are given contexts. The stamp
  // must name the newest entry of its SQ as of the previous cycle.
  logic [QID_SPAN-1:0]   newest_known_q;
  logic [CSH_QPTR_W-1:0] newest_slot_q[QID_SPAN];
  int unsigned           newest_order_q[QID_SPAN];
  int unsigned           entry_order_q[CTX_SPAN];
  logic [CTX_SPAN-1:0]   entry_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_known_q <= '0;
      for (int q = 0; q < QID_SPAN; q++) begin
        newest_order_q[q] <= 0;
      end
    end else if (cmd_pop_s0) begin
      newest_known_q[fetch_cmd_sqid] <= 1'b1;
      newest_slot_q[fetch_cmd_sqid]  <= fetch_cmd_slot;
      newest_order_q[fetch_cmd_sqid] <= newest_order_q[fetch_cmd_sqid] + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_pop_s0) begin
      entry_order_q[cmd_head_ctx_s0] <= newest_order_q[fetch_cmd_sqid] + 1;
    end
    if (cmd_alloc_valid_s3 && cmd_alloc_grant_s3) begin
      entry_failed_q[cmd_alloc_ctx_s3] <= (cmd_alloc_status_s3 != CSH_STS_SUCCESS);
    end
  end

  // The stamp is taken when the record loads and held while it waits, as the
  // handshake requires, so it is checked in the first cycle it is offered
  logic stamp_offered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp_offered_q <= 1'b0;
    else stamp_offered_q <= cmd_cpl_valid && !cmd_cpl_ready;
  end

  a_stamp_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_cpl_valid && !stamp_offered_q |->
                   newest_known_q[cmd_cpl_sqid] &&
                   cmd_cpl_head_slot == newest_slot_q[cmd_cpl_sqid])
  else $error("csh_cmd_chk: record of SQ %0d stamped with slot %0d, newest allocated slot is %0d",
              cmd_cpl_sqid, cmd_cpl_head_slot, newest_slot_q[cmd_cpl_sqid]);

  a_stamp_covers_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_cpl_valid |-> newest_order_q[cmd_cpl_sqid] >= entry_order_q[cmd_cpl_ctx])
  else $error("csh_cmd_chk: record of context %0d stamped behind its own entry", cmd_cpl_ctx);

  a_stamp_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_cpl_valid && !cmd_cpl_ready |=> $stable(cmd_cpl_head_slot))
  else $error("csh_cmd_chk: stamp of a held record changed");

  c_stamp_load_forward :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_stamp_load && cmd_stamp_load_hit);

  // The slot of an acceptance reaches the stamp row one cycle later through
  // a write register, so a record loading in the cycle of the acceptance, or
  // in the next cycle while the registered write lands, takes the slot from
  // outside the RAM, the acceptance first
  c_stamp_load_accept :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_stamp_load && cmd_stamp_alloc_hit);

  c_stamp_load_write :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_stamp_load && cmd_stamp_wr_hit && !cmd_stamp_alloc_hit);


  c_stamp_failure_forward :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_stamp_load && cmd_stamp_load_hit && entry_failed_q[cmd_rec_ctx]);

  c_stamp_failure_own :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_cpl_valid && cmd_cpl_ready && entry_failed_q[cmd_cpl_ctx] &&
                  cmd_cpl_head_slot == cmd_cpl_slot);

  c_stamp_failure_later :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_cpl_valid && cmd_cpl_ready && entry_failed_q[cmd_cpl_ctx] &&
                  cmd_cpl_head_slot != cmd_cpl_slot);

  c_stamp_fw_later :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_cpl_valid && cmd_cpl_ready && !entry_failed_q[cmd_cpl_ctx] &&
                  cmd_cpl_head_slot != cmd_cpl_slot);

  // ----------------------------------------------------------------------------
  // Cover points
  // ----------------------------------------------------------------------------
  logic [CSH_SLOTCNT_W-1:0] slots_seen_q[CTX_SPAN];

  always_ff @(posedge clk) begin
    if (cmd_pop_s0) begin
      slots_seen_q[cmd_head_ctx_s0] <= '0;
    end
    if (be_tslot_valid && be_tslot_ready) begin
      slots_seen_q[be_tslot_ctx] <= slots_seen_q[be_tslot_ctx] + 1'b1;
    end
  end

  c_done_before_last_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
                  be_tdone_valid && be_tdone_ready && slots_seen_q[be_tdone_ctx] < be_tdone_slots);

  // Last hardware chunk returned per context, forgotten at the free
  logic [CSH_CHUNK_W-1:0] ret_last_chunk_q[CTX_SPAN];
  logic [CTX_SPAN-1:0]    ret_last_valid_q;

  wire ret_take_hw = dma_ret_valid && dma_ret_ready && !dma_ret_fw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_last_valid_q <= '0;
    end else begin
      if (cpl_free_valid) ret_last_valid_q[cpl_free_ctx] <= 1'b0;
      if (ret_take_hw) ret_last_valid_q[dma_ret_ctx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_take_hw) ret_last_chunk_q[dma_ret_ctx] <= dma_ret_chunk;
  end

  // The tracker takes returns of one context at most once in three cycles,
  // so the reverse order is seen between consecutive returns of the context
  c_return_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ret_take_hw && ret_last_valid_q[dma_ret_ctx] &&
                  dma_ret_chunk < ret_last_chunk_q[dma_ret_ctx]);

  // ----------------------------------------------------------------------------
  // Recorded-error flags
  // ----------------------------------------------------------------------------
  localparam int CTX_AW = $clog2(NUM_CTX);

  logic [CTX_AW-1:0] alloc_ctx_q[3];
  logic [2:0]        alloc_ok_q;

  wire alloc_ok_s0 = cmd_alloc_valid_s3 && cmd_alloc_grant_s3 && (cmd_alloc_status_s3 == CSH_STS_SUCCESS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ok_q <= '0;
    end else begin
      alloc_ok_q <= {alloc_ok_q[1:0], alloc_ok_s0};
    end
  end

  always_ff @(posedge clk) begin
    alloc_ctx_q[0] <= cmd_alloc_ctx_s3[CTX_AW-1:0];
    alloc_ctx_q[1] <= alloc_ctx_q[0];
    alloc_ctx_q[2] <= alloc_ctx_q[1];
  end

  // A stop sets every flag, and an allocation during the last three cycles of
  // a stop may leave its flag set
  logic [2:0] stop_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_hist_q <= '0;
    end else begin
      stop_hist_q <= {stop_hist_q[1:0], regs_ctrl_stop};
    end
  end

  a_err_flag_follows_row :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_write_s2 && !regs_ctrl_stop |=> cmd_ctx_err[$past(cmd_ctx_s2[CTX_AW-1:0])] == $past(cmd_row_err_s2))
  else $error("csh_cmd_chk: error flag of context %0d differs from its row", $past(cmd_ctx_s2));

  a_err_flag_set_by_stop :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ctrl_stop |=> &cmd_ctx_err)
  else $error("csh_cmd_chk: a stop left an error flag clear");

  a_err_flag_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$past(regs_ctrl_stop) |->
                   ((cmd_ctx_err ^ $past(cmd_ctx_err)) &
                    ~({{(NUM_CTX - 1) {1'b0}}, $past(cmd_write_s2)} << $past(cmd_ctx_s2[CTX_AW-1:0]))) == '0)
  else $error("csh_cmd_chk: error flag changed without a row write of its context");

  a_err_flag_clear_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_ok_q[2] && !regs_ctrl_stop && (stop_hist_q == '0) |-> !cmd_ctx_err[alloc_ctx_q[2]])
  else $error("csh_cmd_chk: error flag of context %0d still set after its allocation", alloc_ctx_q[2]);

  // The parser marks an entry it takes during a stop, so no descriptor or
  // mailbox entry escapes the abort of kind 2
  a_no_dispatch_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_cmd_valid && fetch_cmd_ready && regs_ctrl_stop |=> !cmd_disp_valid)
  else $error("csh_cmd_chk: entry taken during a stop is offered for dispatch");

  // Cycle r, in which the first error is written, lies before the chunk
  // return that carries it to the back end
  a_bechunk_err_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_bechunk_valid && cmd_bechunk_err |-> cmd_ctx_err[cmd_bechunk_ctx[CTX_AW-1:0]])
  else $error("csh_cmd_chk: chunk return of context %0d carries an error not yet flagged", cmd_bechunk_ctx);

  a_skip_chunk_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_chunk_valid && cmd_chunk_skip |-> cmd_ctx_err[cmd_chunk_ctx[CTX_AW-1:0]])
  else $error("csh_cmd_chk: skipped chunk of context %0d without its error flag", cmd_chunk_ctx);

  c_err_flag_set :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(cmd_ctx_err[0]));

  // ----------------------------------------------------------------------------
  // Abort reports
  // ----------------------------------------------------------------------------
  // Every armed slot whose SQID and CID name the command and whose own number
  // lies 1 to 32767 after the command's number is a match
  function automatic logic [CSH_ABORT_SLOTS-1:0] slot_matches(input logic [CSH_QID_W-1:0] sqid,
                                                               input logic [CSH_CID_W-1:0] cid,
                                                               input logic [CSH_SEQ_W-1:0] seq);
    logic [CSH_ABORT_SLOTS-1:0] found;
    logic [CSH_SEQ_W-1:0]       age;
    for (int s = 0; s < CSH_ABORT_SLOTS; s++) begin
      age = fw_abort_seq_flat[s*CSH_SEQ_W+:CSH_SEQ_W] - seq;
      found[s] = fw_abort_armed[s] && (fw_abort_sqid_flat[s*CSH_QID_W+:CSH_QID_W] == sqid) &&
                 (fw_abort_cid_flat[s*CSH_CID_W+:CSH_CID_W] == cid) &&
                 (age != '0) && !age[CSH_SEQ_W-1];
    end
    return found;
  endfunction

  // The command checks take the slots as they were in the cycle before the
  // entry is accepted, and the report of the allocation carries them
  logic [CSH_ABORT_SLOTS-1:0] entry_matches_q;
  logic [CSH_ABORT_SLOTS-1:0] alloc_matches_q[CTX_SPAN];

  always_ff @(posedge clk) begin
    entry_matches_q <= slot_matches(fetch_cmd_sqid, fetch_cmd_sqe[CSH_SQE_CID_LSB+:CSH_SQE_CID_W], fetch_cmd_seq);
    if (cmd_pop_s0) alloc_matches_q[cmd_head_ctx_s0] <= entry_matches_q;
  end

  logic                       report_alloc_q;
  logic                       report_track_q;
  logic [CSH_ABORT_SLOTS-1:0] report_matches_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_alloc_q   <= 1'b0;
      report_track_q   <= 1'b0;
      report_matches_q <= '0;
    end else begin
      report_alloc_q   <= cmd_op_valid_s2 && (cmd_op_s2 == CSH_CMD_OP_ALLOC);
      report_track_q   <= cmd_op_valid_s2 && (cmd_op_s2 != CSH_CMD_OP_ALLOC);
      report_matches_q <= (cmd_op_s2 == CSH_CMD_OP_ALLOC) ? alloc_matches_q[cmd_ctx_s2] :
                          slot_matches(cmd_row_s2[CSH_CMD_ROW_SQID_LSB+:CSH_QID_W],
                                       cmd_row_s2[CSH_CMD_ROW_CID_LSB+:CSH_CID_W],
                                       cmd_row_s2[CSH_CMD_ROW_SEQ_LSB+:CSH_SEQ_W]);
    end
  end

  a_abort_mask_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_fw_abort_valid |-> !$isunknown({cmd_fw_abort_mask, cmd_fw_abort_result}) &&
                                          cmd_fw_abort_mask != '0)
  else $error("csh_cmd_chk: abort report names no slot");

  a_abort_mask_every_match :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_fw_abort_valid |-> (report_alloc_q || report_track_q) &&
                                          cmd_fw_abort_mask == report_matches_q)
  else $error("csh_cmd_chk: abort report names slots %b, the matching slots are %b", cmd_fw_abort_mask,
              report_matches_q);

  a_abort_alloc_reports :
  assert property (@(posedge clk) disable iff (!rst_n)
                   report_alloc_q && report_matches_q != '0 |-> cmd_fw_abort_valid)
  else $error("csh_cmd_chk: command checks met slots %b and reported none", report_matches_q);

  c_abort_two_slots :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_fw_abort_valid && $countones(cmd_fw_abort_mask) == 2);

  c_abort_all_slots :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_fw_abort_valid && &cmd_fw_abort_mask);

  c_abort_marked :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_fw_abort_valid && cmd_fw_abort_result == CSH_ABRES_ABORTED);

  c_abort_normal :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_fw_abort_valid && cmd_fw_abort_result == CSH_ABRES_NORMAL);

  c_fw_stray :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_fw_stray_valid);

  c_free_to_ram :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_push_ram_s0);

  c_free_bypass_with_pop :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_bypass_s0 && cmd_pop_s0);

  c_slot_held :
  cover property (@(posedge clk) disable iff (!rst_n) be_tslot_valid && !be_tslot_ready);

  c_skip_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_chunk_valid && cmd_chunk_skip);

  c_cpl_lba_range :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_cpl_valid && cmd_cpl_ready && cmd_cpl_status == CSH_STS_LBA_RANGE);

  c_cpl_prp_offset :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_cpl_valid && cmd_cpl_ready && cmd_cpl_status == CSH_STS_PRP_OFFSET);

  c_cpl_invalid_ns :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cmd_cpl_valid && cmd_cpl_ready && cmd_cpl_status == CSH_STS_INVALID_NS);

endmodule
