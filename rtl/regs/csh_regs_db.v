// ============================================================================
// csh_regs_db.v
// Doorbell checks and pointer flops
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
    cpl_cq_tail_flat,
    regs_sq_tail_flat,
    regs_cq_head_flat,
    regs_sq_db_valid,
    regs_sq_db_qid,
    regs_cq_db_valid,
    regs_cq_db_qid,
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
  input wire [NUM_QUEUES*CSH_QPTR_W-1:0] cpl_cq_tail_flat;

  output wire [NUM_QUEUES*CSH_QPTR_W-1:0] regs_sq_tail_flat;
  output wire [NUM_QUEUES*CSH_QPTR_W-1:0] regs_cq_head_flat;
  output wire regs_sq_db_valid;
  output wire [CSH_QID_W-1:0] regs_sq_db_qid;
  output wire regs_cq_db_valid;
  output wire [CSH_QID_W-1:0] regs_cq_db_qid;
  output wire regs_fw_dberr_valid;
  output wire regs_fw_dberr_sq;
  output wire [CSH_QID_W-1:0] regs_fw_dberr_qid;
  output wire [CSH_REG_W-1:0] regs_fw_dberr_value;
  output wire [CSH_DBERR_W-1:0] regs_fw_dberr_reason;

  localparam VALUE_PAD = CSH_REGS_DB_VALUE_W - CSH_QPTR_W;

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  reg     [        CSH_REGS_DB_W-1:0] regs_db_state_q;
  reg                                 regs_db_sq_s1;
  reg     [            CSH_QID_W-1:0] regs_db_qid_s1;
  reg                                 regs_db_allowed_s1;
  reg     [            CSH_REG_W-1:0] regs_db_value_s1;
  reg     [           CSH_QPTR_W-1:0] regs_db_size_s2;
  reg                                 regs_db_qvalid_s2;
  reg     [           CSH_QPTR_W-1:0] regs_db_head_s2;
  reg     [           CSH_QPTR_W-1:0] regs_db_tail_s2;
  reg                                 regs_db_ok_s3;
  reg     [          CSH_DBERR_W-1:0] regs_db_reason_s3;

  reg     [NUM_QUEUES*CSH_QPTR_W-1:0] regs_sq_tail_q;
  reg     [NUM_QUEUES*CSH_QPTR_W-1:0] regs_cq_head_q;

  reg                                 regs_sq_db_valid_q;
  reg                                 regs_cq_db_valid_q;
  reg     [            CSH_QID_W-1:0] regs_db_evt_qid_q;
  reg                                 regs_dberr_valid_q;
  reg     [          CSH_DBERR_W-1:0] regs_dberr_reason_q;

  // ----------------------------------------------------------------------------
  // Pointer select
  // ----------------------------------------------------------------------------
  reg     [           CSH_QPTR_W-1:0] regs_db_head_sel;
  reg     [           CSH_QPTR_W-1:0] regs_db_tail_sel;
  reg                                 regs_db_sqv_sel;
  reg                                 regs_db_cqv_sel;
  integer                             sel;

  always @(*) begin
    regs_db_head_sel = {CSH_QPTR_W{1'b0}};
    regs_db_tail_sel = {CSH_QPTR_W{1'b0}};
    regs_db_sqv_sel  = 1'b0;
    regs_db_cqv_sel  = 1'b0;
    for (sel = 0; sel < NUM_QUEUES; sel = sel + 1) begin
      if (regs_db_qid_s1 == sel[CSH_QID_W-1:0]) begin
        regs_db_head_sel = regs_cq_head_q[sel*CSH_QPTR_W+:CSH_QPTR_W];
        regs_db_tail_sel = cpl_cq_tail_flat[sel*CSH_QPTR_W+:CSH_QPTR_W];
        regs_db_sqv_sel  = qctx_sq_valid[sel];
        regs_db_cqv_sel  = qctx_cq_valid[sel];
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

  // The new head must lie in [head, tail] on the ring, tail included
  wire regs_db_wrapped = (regs_db_tail_s2 < regs_db_head_s2);
  wire regs_db_above_hd = (regs_db_ptr >= regs_db_head_s2);
  wire regs_db_below_tl = (regs_db_ptr <= regs_db_tail_s2);
  wire regs_db_posted   = regs_db_wrapped ? (regs_db_above_hd || regs_db_below_tl) :
                                            (regs_db_above_hd && regs_db_below_tl);

  // ----------------------------------------------------------------------------
  // Doorbell sequence
  // ----------------------------------------------------------------------------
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
          end else if (!regs_db_sq_s1 && !regs_db_posted) begin
            regs_db_reason_s3 <= CSH_DBERR_BEYOND;
          end else begin
            regs_db_ok_s3 <= 1'b1;
          end
        end

        CSH_REGS_DB_APPLY: begin
          regs_db_state_q <= CSH_REGS_DB_IDLE;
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
      regs_db_head_s2 <= regs_db_head_sel;
      regs_db_tail_s2 <= regs_db_tail_sel;
    end
  end

  // ----------------------------------------------------------------------------
  // Pointer flops
  // ----------------------------------------------------------------------------
  wire regs_db_apply = (regs_db_state_q == CSH_REGS_DB_APPLY) && regs_db_ok_s3;
  wire regs_evt_sq = qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_SQ);
  wire regs_evt_cq = qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_CQ);

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_ptr
      localparam [CSH_QID_W-1:0] QID = queue;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_sq_tail_q[queue*CSH_QPTR_W+:CSH_QPTR_W] <= {CSH_QPTR_W{1'b0}};
        end else if (regs_db_apply && regs_db_sq_s1 && (regs_db_qid_s1 == QID)) begin
          regs_sq_tail_q[queue*CSH_QPTR_W+:CSH_QPTR_W] <= regs_db_ptr;
        end else if (regs_evt_sq && (qctx_evt_qid == QID)) begin
          regs_sq_tail_q[queue*CSH_QPTR_W+:CSH_QPTR_W] <= {CSH_QPTR_W{1'b0}};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_cq_head_q[queue*CSH_QPTR_W+:CSH_QPTR_W] <= {CSH_QPTR_W{1'b0}};
        end else if (regs_db_apply && !regs_db_sq_s1 && (regs_db_qid_s1 == QID)) begin
          regs_cq_head_q[queue*CSH_QPTR_W+:CSH_QPTR_W] <= regs_db_ptr;
        end else if (regs_evt_cq && (qctx_evt_qid == QID)) begin
          regs_cq_head_q[queue*CSH_QPTR_W+:CSH_QPTR_W] <= {CSH_QPTR_W{1'b0}};
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Reports
  // ----------------------------------------------------------------------------
  wire regs_db_finish = (regs_db_state_q == CSH_REGS_DB_APPLY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_sq_db_valid_q  <= 1'b0;
      regs_cq_db_valid_q  <= 1'b0;
      regs_db_evt_qid_q   <= {CSH_QID_W{1'b0}};
      regs_dberr_valid_q  <= 1'b0;
      regs_dberr_reason_q <= CSH_DBERR_ABSENT;
    end else begin
      regs_sq_db_valid_q <= regs_db_apply && regs_db_sq_s1;
      regs_cq_db_valid_q <= regs_db_apply && !regs_db_sq_s1;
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
  assign regs_sq_tail_flat    = regs_sq_tail_q;
  assign regs_cq_head_flat    = regs_cq_head_q;
  assign regs_sq_db_valid     = regs_sq_db_valid_q;
  assign regs_sq_db_qid       = regs_db_evt_qid_q;
  assign regs_cq_db_valid     = regs_cq_db_valid_q;
  assign regs_cq_db_qid       = regs_db_evt_qid_q;
  assign regs_fw_dberr_valid  = regs_dberr_valid_q;
  assign regs_fw_dberr_sq     = regs_db_sq_s1;
  assign regs_fw_dberr_qid    = regs_db_evt_qid_q;
  assign regs_fw_dberr_value  = regs_db_value_s1;
  assign regs_fw_dberr_reason = regs_dberr_reason_q;

endmodule
