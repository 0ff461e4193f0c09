// ============================================================================
// csh_regs_db.v
// Doorbell checks and SQ tail RAM
// ============================================================================

module csh_regs_db (
  clk,
  rst_n,
  regs_db_start,
  regs_db_is_sq,
  regs_db_index,
  regs_db_value,
  regs_db_done,
  regs_sq_db_ok,
  regs_qrd_valid,
  regs_qrd_qid,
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
  regs_sqt_rd_data,
  regs_sq_db_valid,
  regs_sq_db_qid,
  regs_cq_db_valid,
  regs_cq_db_ready,
  regs_cq_db_qid,
  regs_cq_db_value,
  cpl_cq_db_done_valid,
  cpl_cq_db_done_ok,
  regs_fw_dberr_valid,
  regs_fw_dberr_sq,
  regs_fw_dberr_qid,
  regs_fw_dberr_value,
  regs_fw_dberr_reason
);

  parameter NUM_QUEUES = 33;

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_bar0_map.vh"
  `include "csh_regs_defs.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_clog2.vh"

  input wire clk;
  input wire rst_n;

  input wire regs_db_start;
  input wire regs_db_is_sq;
  input wire [CSH_QID_W-1:0] regs_db_index;
  input wire [CSH_REG_W-1:0] regs_db_value;
  output wire regs_db_done;
  input wire regs_sq_db_ok;

  output wire regs_qrd_valid;
  output wire [CSH_QID_W-1:0] regs_qrd_qid;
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

  output wire [CSH_QPTR_W-1:0] regs_sqt_rd_data;
  output wire regs_sq_db_valid;
  output wire [CSH_QID_W-1:0] regs_sq_db_qid;
  output wire regs_cq_db_valid;
  input wire regs_cq_db_ready;
  output wire [CSH_QID_W-1:0] regs_cq_db_qid;
  output wire [CSH_QPTR_W-1:0] regs_cq_db_value;
  input wire cpl_cq_db_done_valid;
  input wire cpl_cq_db_done_ok;
  output wire regs_fw_dberr_valid;
  output wire regs_fw_dberr_sq;
  output wire [CSH_QID_W-1:0] regs_fw_dberr_qid;
  output wire [CSH_REG_W-1:0] regs_fw_dberr_value;
  output wire [CSH_DBERR_W-1:0] regs_fw_dberr_reason;

  localparam VALUE_PAD = CSH_REGS_DB_VALUE_W - CSH_QPTR_W;
  localparam TAIL_AW = csh_clog2(NUM_QUEUES);

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  reg     [CSH_REGS_DB_W-1:0] regs_db_state_q;
  reg                         regs_db_sq_s1;
  reg     [    CSH_QID_W-1:0] regs_db_qid_s1;
  reg                         regs_db_allowed_s1;
  reg     [    CSH_REG_W-1:0] regs_db_value_s1;
  reg     [   CSH_QPTR_W-1:0] regs_db_size_s2;
  reg                         regs_db_qvalid_s2;
  reg                         regs_db_ok_s3;
  reg     [  CSH_DBERR_W-1:0] regs_db_reason_s3;

  reg                         regs_sq_db_valid_q;
  reg     [    CSH_QID_W-1:0] regs_db_evt_qid_q;
  reg                         regs_dberr_valid_q;
  reg     [  CSH_DBERR_W-1:0] regs_dberr_reason_q;

  // ----------------------------------------------------------------------------
  // Queue valid select
  // ----------------------------------------------------------------------------
  reg                         regs_db_sqv_sel;
  reg                         regs_db_cqv_sel;
  integer                     sel;

  always @(*) begin
    regs_db_sqv_sel = 1'b0;
    regs_db_cqv_sel = 1'b0;
    for (sel = 0; sel < NUM_QUEUES; sel = sel + 1) begin
      if (regs_db_qid_s1 == sel[CSH_QID_W-1:0]) begin
        regs_db_sqv_sel = qctx_sq_valid[sel];
        regs_db_cqv_sel = qctx_cq_valid[sel];
      end
    end
  end

  wire [CSH_QPTR_W-1:0] regs_db_row_size = regs_db_sq_s1 ?
                                           qctx_rd_row[CSH_QROW_SQ_SIZE_LSB+:CSH_QPTR_W] :
                                           qctx_rd_row[CSH_QROW_CQ_SIZE_LSB+:CSH_QPTR_W];

  // ----------------------------------------------------------------------------
  // Checks
  // ----------------------------------------------------------------------------
  wire [CSH_REGS_DB_VALUE_W-1:0] regs_db_field = regs_db_value_s1[CSH_REGS_DB_VALUE_W-1:0];
  wire [CSH_QPTR_W-1:0] regs_db_ptr = regs_db_field[CSH_QPTR_W-1:0];
  wire regs_db_size_ok = (regs_db_field <= {{VALUE_PAD{1'b0}}, regs_db_size_s2});

  // ----------------------------------------------------------------------------
  // Tail write port
  // ----------------------------------------------------------------------------
  wire regs_tail_clear = qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_SQ);
  wire regs_db_apply = (regs_db_state_q == CSH_REGS_DB_APPLY) && regs_db_ok_s3 && regs_db_sq_s1;
  wire regs_db_same_row = (qctx_evt_qid == regs_db_qid_s1);

  // A clear owns the write port, and a doorbell of another SQ waits one cycle
  // in APPLY. A doorbell of the same SQ can only have passed its valid check
  // on the queue before this creation, so it is ordered before the clear and
  // its write is dropped.
  wire regs_db_stall = regs_db_apply && regs_tail_clear && !regs_db_same_row;
  wire regs_db_write = regs_db_apply && !regs_tail_clear;
  wire regs_db_finish = (regs_db_state_q == CSH_REGS_DB_APPLY) && !regs_db_stall;

  wire regs_tail_wen = regs_tail_clear || regs_db_write;
  wire [CSH_QID_W-1:0] regs_tail_waddr = regs_tail_clear ? qctx_evt_qid : regs_db_qid_s1;
  wire [CSH_QPTR_W-1:0] regs_tail_wdata = regs_tail_clear ? {CSH_QPTR_W{1'b0}} : regs_db_ptr;

  // ----------------------------------------------------------------------------
  // CQ deleted under its doorbell
  // ----------------------------------------------------------------------------
  // A CQ that is deleted or invalidated after its doorbell passed the valid
  // check and before the completion engine answers fails the doorbell with
  // ABSENT, whatever the answer. The completion engine leaves the row of a CQ
  // that is no longer valid alone and answers ok, so the verdict is made here.
  reg regs_db_gone_q;
  wire regs_db_gone_evt = qctx_evt_valid && !regs_db_sq_s1 &&
                          ((qctx_evt_op == CSH_QOP_INVALIDATE) ||
                           ((qctx_evt_op == CSH_QOP_DELETE_CQ) && regs_db_same_row));
  wire regs_db_gone = regs_db_gone_q || regs_db_gone_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_db_gone_q <= 1'b0;
    end else if (regs_db_state_q == CSH_REGS_DB_IDLE) begin
      regs_db_gone_q <= 1'b0;
    end else if (regs_db_gone_evt) begin
      regs_db_gone_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Doorbell sequence
  // ----------------------------------------------------------------------------
  wire regs_db_sent = (regs_db_state_q == CSH_REGS_DB_SEND) && regs_cq_db_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_db_state_q    <= CSH_REGS_DB_IDLE;
      regs_db_sq_s1      <= 1'b0;
      regs_db_qid_s1     <= {CSH_QID_W{1'b0}};
      regs_db_allowed_s1 <= 1'b0;
      regs_db_ok_s3      <= 1'b0;
      regs_db_reason_s3  <= CSH_DBERR_ABSENT;
    end else begin
      case (regs_db_state_q)
        CSH_REGS_DB_IDLE: begin
          if (regs_db_start) begin
            regs_db_sq_s1      <= regs_db_is_sq;
            regs_db_qid_s1     <= regs_db_index;
            regs_db_allowed_s1 <= regs_sq_db_ok || !regs_db_is_sq;
            regs_db_state_q    <= CSH_REGS_DB_READ;
          end
        end

        CSH_REGS_DB_READ: begin
          if (regs_qrd_ready) begin
            regs_db_state_q <= CSH_REGS_DB_WAIT;
          end
        end

        CSH_REGS_DB_WAIT: begin
          if (qctx_regs_rd_valid) begin
            regs_db_state_q <= CSH_REGS_DB_CHECK;
          end
        end

        CSH_REGS_DB_CHECK: begin
          regs_db_ok_s3   <= 1'b0;
          regs_db_state_q <= CSH_REGS_DB_APPLY;
          if (!regs_db_qvalid_s2) begin
            regs_db_reason_s3 <= CSH_DBERR_ABSENT;
          end else if (!regs_db_allowed_s1) begin
            regs_db_reason_s3 <= CSH_DBERR_NOT_READY;
          end else if (!regs_db_size_ok) begin
            regs_db_reason_s3 <= CSH_DBERR_SIZE;
          end else if (!regs_db_sq_s1) begin
            regs_db_state_q <= CSH_REGS_DB_SEND;
          end else begin
            regs_db_ok_s3 <= 1'b1;
          end
        end

        // The completion engine checks a CQ head against its posted entries
        // and answers in the cycle of the transfer or later
        CSH_REGS_DB_SEND: begin
          if (regs_db_sent) begin
            if (cpl_cq_db_done_valid) begin
              regs_db_ok_s3     <= cpl_cq_db_done_ok && !regs_db_gone;
              regs_db_reason_s3 <= regs_db_gone ? CSH_DBERR_ABSENT : CSH_DBERR_BEYOND;
              regs_db_state_q   <= CSH_REGS_DB_APPLY;
            end else begin
              regs_db_state_q <= CSH_REGS_DB_VERDICT;
            end
          end
        end

        CSH_REGS_DB_VERDICT: begin
          if (cpl_cq_db_done_valid) begin
            regs_db_ok_s3     <= cpl_cq_db_done_ok && !regs_db_gone;
            regs_db_reason_s3 <= regs_db_gone ? CSH_DBERR_ABSENT : CSH_DBERR_BEYOND;
            regs_db_state_q   <= CSH_REGS_DB_APPLY;
          end
        end

        CSH_REGS_DB_APPLY: begin
          if (!regs_db_stall) begin
            regs_db_state_q <= CSH_REGS_DB_IDLE;
          end
        end

        default: begin
          regs_db_state_q <= CSH_REGS_DB_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((regs_db_state_q == CSH_REGS_DB_IDLE) && regs_db_start) begin
      regs_db_value_s1 <= regs_db_value;
    end
  end

  // Queue state is sampled with the row, so a queue seen valid has its new row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_db_qvalid_s2 <= 1'b0;
    end else if ((regs_db_state_q == CSH_REGS_DB_IDLE) && regs_db_start) begin
      regs_db_qvalid_s2 <= 1'b0;
    end else if ((regs_db_state_q == CSH_REGS_DB_WAIT) && qctx_regs_rd_valid) begin
      regs_db_qvalid_s2 <= regs_db_sq_s1 ? regs_db_sqv_sel : regs_db_cqv_sel;
    end
  end

  always @(posedge clk) begin
    if ((regs_db_state_q == CSH_REGS_DB_WAIT) && qctx_regs_rd_valid) begin
      regs_db_size_s2 <= regs_db_row_size;
    end
  end

  // ----------------------------------------------------------------------------
  // SQ tail RAM
  // ----------------------------------------------------------------------------
  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_QPTR_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_tail_ram (
    .clk      (clk),
    .ram_ren  (fetch_sqt_rd_valid),
    .ram_raddr(fetch_sqt_rd_qid[TAIL_AW-1:0]),
    .ram_rdata(regs_sqt_rd_data),
    .ram_wen  (regs_tail_wen),
    .ram_waddr(regs_tail_waddr[TAIL_AW-1:0]),
    .ram_wdata(regs_tail_wdata),
    .ram_wmask({CSH_QPTR_W{1'b1}})
  );

  // ----------------------------------------------------------------------------
  // Reports
  // ----------------------------------------------------------------------------
  // The SQ event leaves the cycle after the write, so a read issued with it
  // returns the new tail
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_sq_db_valid_q  <= 1'b0;
      regs_db_evt_qid_q   <= {CSH_QID_W{1'b0}};
      regs_dberr_valid_q  <= 1'b0;
      regs_dberr_reason_q <= CSH_DBERR_ABSENT;
    end else begin
      regs_sq_db_valid_q <= regs_db_finish && regs_db_ok_s3 && regs_db_sq_s1;
      regs_dberr_valid_q <= regs_db_finish && !regs_db_ok_s3;
      if (regs_db_finish) begin
        regs_db_evt_qid_q   <= regs_db_qid_s1;
        regs_dberr_reason_q <= regs_db_reason_s3;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign regs_db_done         = regs_db_finish;
  assign regs_qrd_valid       = (regs_db_state_q == CSH_REGS_DB_READ);
  assign regs_qrd_qid         = regs_db_qid_s1;
  assign regs_sq_db_valid     = regs_sq_db_valid_q;
  assign regs_sq_db_qid       = regs_db_evt_qid_q;
  assign regs_cq_db_valid     = (regs_db_state_q == CSH_REGS_DB_SEND);
  assign regs_cq_db_qid       = regs_db_qid_s1;
  assign regs_cq_db_value     = regs_db_ptr;
  assign regs_fw_dberr_valid  = regs_dberr_valid_q;
  assign regs_fw_dberr_sq     = regs_db_sq_s1;
  assign regs_fw_dberr_qid    = regs_db_evt_qid_q;
  assign regs_fw_dberr_value  = regs_db_value_s1;
  assign regs_fw_dberr_reason = regs_dberr_reason_q;

endmodule
