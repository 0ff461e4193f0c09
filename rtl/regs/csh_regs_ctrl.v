// ============================================================================
// csh_regs_ctrl.v
// Enable, disable and shutdown sequencing
// ============================================================================

module csh_regs_ctrl (
  clk,
  rst_n,
  regs_cc_en,
  regs_cc_css,
  regs_cc_mps,
  regs_cc_ams,
  regs_cc_shn,
  regs_aqa_asqs,
  regs_aqa_acqs,
  regs_asq_base,
  regs_acq_base,
  regs_csts_rdy,
  regs_csts_cfs,
  regs_csts_shst,
  regs_sq_db_ok,
  regs_fetch_enable,
  regs_ctrl_stop,
  regs_fw_evt_valid,
  regs_fw_evt_code,
  regs_fw_shn_normal,
  regs_qctx_valid,
  regs_qctx_op,
  regs_qctx_qid,
  regs_qctx_base,
  regs_qctx_qsize,
  regs_qctx_cqid,
  regs_qctx_prio,
  regs_qctx_iv,
  regs_qctx_ien,
  regs_qctx_thr,
  regs_qctx_time,
  regs_qctx_cd,
  regs_qctx_ready,
  qctx_regs_done_valid,
  qctx_regs_done_result,
  fw_shutdown_ack,
  fetch_idle,
  cmd_idle,
  cmd_hw_idle,
  cmd_mbox_taken,
  dma_idle,
  cpl_idle,
  cmd_init_done,
  fetch_fatal,
  dma_fatal
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_bar0_map.vh"
  `include "csh_regs_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire regs_cc_en;
  input wire [CSH_BAR0_CC_CSS_W-1:0] regs_cc_css;
  input wire [CSH_BAR0_CC_MPS_W-1:0] regs_cc_mps;
  input wire [CSH_BAR0_CC_AMS_W-1:0] regs_cc_ams;
  input wire [CSH_BAR0_CC_SHN_W-1:0] regs_cc_shn;
  input wire [CSH_BAR0_AQA_ASQS_W-1:0] regs_aqa_asqs;
  input wire [CSH_BAR0_AQA_ACQS_W-1:0] regs_aqa_acqs;
  input wire [CSH_BAR0_AQ_BASE_W-1:0] regs_asq_base;
  input wire [CSH_BAR0_AQ_BASE_W-1:0] regs_acq_base;

  output wire regs_csts_rdy;
  output wire regs_csts_cfs;
  output wire [CSH_BAR0_CSTS_SHST_W-1:0] regs_csts_shst;
  output wire regs_sq_db_ok;
  output wire regs_fetch_enable;
  output wire regs_ctrl_stop;
  output wire regs_fw_evt_valid;
  output wire [CSH_CEVT_W-1:0] regs_fw_evt_code;
  output wire regs_fw_shn_normal;

  output wire regs_qctx_valid;
  output wire [CSH_QOP_W-1:0] regs_qctx_op;
  output wire [CSH_QID_W-1:0] regs_qctx_qid;
  output wire [CSH_HADDR_W-1:0] regs_qctx_base;
  output wire [CSH_QPTR_W-1:0] regs_qctx_qsize;
  output wire [CSH_QID_W-1:0] regs_qctx_cqid;
  output wire [CSH_PRIO_W-1:0] regs_qctx_prio;
  output wire [CSH_IV_W-1:0] regs_qctx_iv;
  output wire regs_qctx_ien;
  output wire [CSH_AGG_W-1:0] regs_qctx_thr;
  output wire [CSH_AGG_W-1:0] regs_qctx_time;
  output wire regs_qctx_cd;
  input wire regs_qctx_ready;
  input wire qctx_regs_done_valid;
  input wire [CSH_QRES_W-1:0] qctx_regs_done_result;

  input wire fw_shutdown_ack;
  input wire fetch_idle;
  input wire cmd_idle;
  input wire cmd_hw_idle;
  input wire cmd_mbox_taken;
  input wire dma_idle;
  input wire cpl_idle;
  input wire cmd_init_done;
  input wire fetch_fatal;
  input wire dma_fatal;

  localparam [CSH_REGS_IDLE_HOLD_W-1:0] IDLE_HOLD_LAST = CSH_REGS_IDLE_HOLD - 1;
  localparam [CSH_REGS_EVT_CODES-1:0] EVT_ONE = 1;

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  reg [CSH_REGS_ST_W-1:0] regs_state_q;
  reg regs_rdy_q;
  reg regs_cfs_q;
  reg regs_shn_active_q;
  reg regs_shn_normal_q;
  reg regs_shn_drained_q;
  reg regs_shn_ack_q;
  reg regs_shn_ack_open_q;
  reg [CSH_REGS_IDLE_HOLD_W-1:0] regs_idle_run_q;
  reg regs_idle_done_q;
  reg regs_fetch_enable_q;
  reg regs_stop_q;
  reg [CSH_REGS_EVT_CODES-1:0] regs_evt_pend_q;
  reg regs_evt_valid_q;
  reg [CSH_CEVT_W-1:0] regs_evt_code_q;

  reg regs_prim_valid_q;
  reg [CSH_QOP_W-1:0] regs_prim_op_q;
  reg [CSH_BAR0_AQ_BASE_W-1:0] regs_prim_base_q;
  reg [CSH_QPTR_W-1:0] regs_prim_qsize_q;

  reg [CSH_REGS_EVT_CODES-1:0] regs_evt_new_q;
  reg regs_evt_fatal_q;

  // ----------------------------------------------------------------------------
  // Config check
  // ----------------------------------------------------------------------------
  wire regs_cfg_ok = (regs_cc_mps == CSH_BAR0_CC_MPS_4K) &&
                     (regs_cc_css == CSH_BAR0_CC_CSS_NVM) &&
                     ((regs_cc_ams == CSH_BAR0_CC_AMS_RR) || (regs_cc_ams == CSH_BAR0_CC_AMS_WRR));

  wire regs_prim_done = qctx_regs_done_valid;
  wire regs_prim_ok = (qctx_regs_done_result == CSH_QRES_OK);
  wire regs_fatal = fetch_fatal || dma_fatal;

  wire regs_fatal_hit = regs_fatal && !regs_cfs_q && (regs_state_q != CSH_REGS_ST_DISABLED);

  // ----------------------------------------------------------------------------
  // Admin queue attributes
  // ----------------------------------------------------------------------------
  wire regs_issue_cq = (regs_state_q == CSH_REGS_ST_CHECK) && regs_cfg_ok;
  wire regs_issue_sq = (regs_state_q == CSH_REGS_ST_WAIT_CQ) && regs_prim_done && regs_prim_ok && regs_cc_en;

  always @(posedge clk) begin
    if (regs_issue_cq) begin
      regs_prim_base_q  <= regs_acq_base;
      regs_prim_qsize_q <= regs_aqa_acqs;
    end else if (regs_issue_sq) begin
      regs_prim_base_q  <= regs_asq_base;
      regs_prim_qsize_q <= regs_aqa_asqs;
    end
  end

  // ----------------------------------------------------------------------------
  // Drain condition
  // ----------------------------------------------------------------------------
  wire regs_in_normal = (regs_state_q == CSH_REGS_ST_SHN_NORMAL);
  wire regs_in_drain  = (regs_state_q == CSH_REGS_ST_SHN_NORMAL) ||
                        (regs_state_q == CSH_REGS_ST_SHN_ABRUPT) ||
                        (regs_state_q == CSH_REGS_ST_DRAIN);

  // A normal shutdown leaves firmware-held commands to firmware
  wire regs_idle_now = fetch_idle && dma_idle && cpl_idle && (regs_in_normal ? cmd_hw_idle : cmd_idle);

  reg [CSH_REGS_ST_W-1:0] regs_state_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_idle_run_q   <= {CSH_REGS_IDLE_HOLD_W{1'b0}};
      regs_idle_done_q  <= 1'b0;
      regs_state_prev_q <= CSH_REGS_ST_DISABLED;
    end else begin
      regs_state_prev_q <= regs_state_q;
      if (!regs_in_drain || !regs_idle_now || (regs_state_prev_q != regs_state_q)) begin
        regs_idle_run_q  <= {CSH_REGS_IDLE_HOLD_W{1'b0}};
        regs_idle_done_q <= 1'b0;
      end else if (regs_idle_run_q != IDLE_HOLD_LAST) begin
        regs_idle_run_q <= regs_idle_run_q + 1'b1;
      end else begin
        regs_idle_done_q <= 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Shutdown acknowledge
  // ----------------------------------------------------------------------------
  // csh_fw decides on a refusal by regs_fw_shn_normal in the write cycle and
  // passes the acknowledge on one cycle later. It is taken only if the
  // shutdown was already in progress in its write cycle, so both decisions
  // see the same state and none slips in before the refusals start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_shn_ack_open_q <= 1'b0;
    end else begin
      regs_shn_ack_open_q <= regs_shn_active_q;
    end
  end

  wire regs_shn_ack_take = fw_shutdown_ack && regs_shn_ack_open_q && regs_shn_active_q;

  // ----------------------------------------------------------------------------
  // Controller sequence
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_state_q       <= CSH_REGS_ST_DISABLED;
      regs_rdy_q         <= 1'b0;
      regs_cfs_q         <= 1'b0;
      regs_shn_active_q  <= 1'b0;
      regs_shn_normal_q  <= 1'b0;
      regs_shn_drained_q <= 1'b0;
      regs_shn_ack_q     <= 1'b0;
      regs_prim_valid_q  <= 1'b0;
      regs_prim_op_q     <= CSH_QOP_INVALIDATE;
      regs_evt_new_q     <= {CSH_REGS_EVT_CODES{1'b0}};
    end else begin
      regs_evt_new_q <= {CSH_REGS_EVT_CODES{1'b0}};

      if (regs_prim_valid_q && regs_qctx_ready) begin
        regs_prim_valid_q <= 1'b0;
      end

      if (regs_shn_ack_take) begin
        regs_shn_ack_q <= 1'b1;
      end

      if (regs_fatal_hit) begin
        regs_cfs_q <= 1'b1;
      end

      case (regs_state_q)
        CSH_REGS_ST_DISABLED: begin
          if (regs_cc_en) begin
            regs_state_q <= CSH_REGS_ST_WAIT_INIT;
          end
        end

        CSH_REGS_ST_WAIT_INIT: begin
          if (!regs_cc_en) begin
            regs_evt_new_q <= EVT_ONE << CSH_CEVT_DISABLE;
            regs_state_q   <= CSH_REGS_ST_DRAIN;
          end else if (cmd_init_done) begin
            regs_state_q <= CSH_REGS_ST_CHECK;
          end
        end

        CSH_REGS_ST_CHECK: begin
          if (!regs_cfg_ok) begin
            regs_cfs_q     <= 1'b1;
            regs_evt_new_q <= EVT_ONE << CSH_CEVT_BAD_CONFIG;
            regs_state_q   <= CSH_REGS_ST_FAILED;
          end else begin
            regs_prim_valid_q <= 1'b1;
            regs_prim_op_q    <= CSH_QOP_CREATE_CQ;
            regs_state_q      <= CSH_REGS_ST_WAIT_CQ;
          end
        end

        CSH_REGS_ST_WAIT_CQ: begin
          if (regs_prim_done) begin
            if (!regs_prim_ok) begin
              regs_cfs_q     <= 1'b1;
              regs_evt_new_q <= EVT_ONE << CSH_CEVT_FATAL;
              regs_state_q   <= CSH_REGS_ST_FAILED;
            end else if (!regs_cc_en) begin
              regs_evt_new_q <= EVT_ONE << CSH_CEVT_DISABLE;
              regs_state_q   <= CSH_REGS_ST_DRAIN;
            end else begin
              regs_prim_valid_q <= 1'b1;
              regs_prim_op_q    <= CSH_QOP_CREATE_SQ;
              regs_state_q      <= CSH_REGS_ST_WAIT_SQ;
            end
          end
        end

        CSH_REGS_ST_WAIT_SQ: begin
          if (regs_prim_done) begin
            if (!regs_prim_ok) begin
              regs_cfs_q     <= 1'b1;
              regs_evt_new_q <= EVT_ONE << CSH_CEVT_FATAL;
              regs_state_q   <= CSH_REGS_ST_FAILED;
            end else if (!regs_cc_en) begin
              regs_evt_new_q <= EVT_ONE << CSH_CEVT_DISABLE;
              regs_state_q   <= CSH_REGS_ST_DRAIN;
            end else begin
              regs_rdy_q         <= 1'b1;
              regs_shn_active_q  <= 1'b0;
              regs_shn_normal_q  <= 1'b0;
              regs_shn_drained_q <= 1'b0;
              regs_shn_ack_q     <= 1'b0;
              regs_evt_new_q     <= EVT_ONE << CSH_CEVT_ENABLE;
              regs_state_q       <= CSH_REGS_ST_READY;
            end
          end
        end

        CSH_REGS_ST_READY: begin
          if (!regs_cc_en) begin
            regs_evt_new_q <= EVT_ONE << CSH_CEVT_DISABLE;
            regs_state_q   <= CSH_REGS_ST_DRAIN;
          end else if (regs_cc_shn != CSH_BAR0_CC_SHN_NONE) begin
            regs_shn_active_q  <= 1'b1;
            regs_shn_normal_q  <= (regs_cc_shn == CSH_BAR0_CC_SHN_NORMAL);
            regs_shn_drained_q <= 1'b0;
            regs_shn_ack_q     <= 1'b0;
            if (regs_cc_shn == CSH_BAR0_CC_SHN_NORMAL) begin
              regs_evt_new_q <= EVT_ONE << CSH_CEVT_SHN_NORMAL;
              regs_state_q   <= CSH_REGS_ST_SHN_NORMAL;
            end else begin
              regs_evt_new_q <= EVT_ONE << CSH_CEVT_SHN_ABRUPT;
              regs_state_q   <= CSH_REGS_ST_SHN_ABRUPT;
            end
          end
        end

        CSH_REGS_ST_FAILED: begin
          if (!regs_cc_en) begin
            regs_evt_new_q <= EVT_ONE << CSH_CEVT_DISABLE;
            regs_state_q   <= CSH_REGS_ST_DRAIN;
          end
        end

        CSH_REGS_ST_SHN_NORMAL, CSH_REGS_ST_SHN_ABRUPT: begin
          if (!regs_cc_en) begin
            regs_shn_normal_q <= 1'b0;
            regs_evt_new_q    <= EVT_ONE << CSH_CEVT_DISABLE;
            regs_state_q      <= CSH_REGS_ST_DRAIN;
          end else if (regs_idle_done_q) begin
            regs_shn_drained_q <= 1'b1;
            regs_state_q       <= CSH_REGS_ST_SHN_DONE;
          end else if (regs_in_normal && cmd_mbox_taken && (regs_shn_ack_q || regs_shn_ack_take)) begin
            // An entry that reaches the mailbox after SHN_ACK has not been
            // seen by firmware, so the acknowledge is dropped and asked for again
            regs_shn_ack_q <= 1'b0;
            regs_evt_new_q <= EVT_ONE << CSH_CEVT_SHN_NORMAL;
          end
        end

        CSH_REGS_ST_SHN_DONE: begin
          if (!regs_cc_en) begin
            // Acknowledges are no longer refused from here on, so one that
            // is still owed has to wait for the drain of the disable, which
            // also waits for the commands firmware holds
            regs_shn_normal_q  <= 1'b0;
            regs_shn_drained_q <= regs_shn_ack_q;
            regs_evt_new_q     <= EVT_ONE << CSH_CEVT_DISABLE;
            regs_state_q       <= CSH_REGS_ST_DRAIN;
          end
        end

        CSH_REGS_ST_DRAIN: begin
          if (regs_idle_done_q) begin
            regs_prim_valid_q <= 1'b1;
            regs_prim_op_q    <= CSH_QOP_INVALIDATE;
            regs_state_q      <= CSH_REGS_ST_WAIT_INV;
          end
        end

        CSH_REGS_ST_WAIT_INV: begin
          if (regs_prim_done) begin
            regs_rdy_q     <= 1'b0;
            regs_cfs_q     <= 1'b0;
            regs_evt_new_q <= EVT_ONE << CSH_CEVT_DISABLED;
            regs_state_q   <= CSH_REGS_ST_DISABLED;
            if (regs_shn_active_q) begin
              regs_shn_drained_q <= 1'b1;
            end
          end
        end

        default: begin
          regs_state_q <= CSH_REGS_ST_DISABLED;
        end
      endcase
    end
  end

  // ----------------------------------------------------------------------------
  // Fetch enable and stop
  // ----------------------------------------------------------------------------
  wire regs_stop_next = (regs_state_q == CSH_REGS_ST_SHN_ABRUPT) ||
                        (regs_state_q == CSH_REGS_ST_DRAIN) ||
                        (regs_state_q == CSH_REGS_ST_WAIT_INV);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fetch_enable_q <= 1'b0;
      regs_stop_q         <= 1'b0;
    end else begin
      regs_fetch_enable_q <= (regs_state_q == CSH_REGS_ST_READY) && regs_cc_en &&
                             !regs_cfs_q && !regs_fatal &&
                             (regs_cc_shn == CSH_BAR0_CC_SHN_NONE);
      regs_stop_q <= regs_stop_next;
    end
  end

  // ----------------------------------------------------------------------------
  // Event queue
  // ----------------------------------------------------------------------------
  // Events are kept as pending bits and sent lowest code first, one a cycle.
  // Two events of one code that meet before the first is sent are merged.
  wire [CSH_REGS_EVT_CODES-1:0] regs_evt_all  = regs_evt_pend_q | regs_evt_new_q |
                                                ({CSH_REGS_EVT_CODES{regs_evt_fatal_q}} &
                                                 (EVT_ONE << CSH_CEVT_FATAL));
  wire [CSH_REGS_EVT_CODES-1:0] regs_evt_pick;
  wire [CSH_CEVT_W-1:0] regs_evt_index;
  wire regs_evt_any;

  csh_ffs #(
    .WIDTH(CSH_REGS_EVT_CODES)
  ) u_evt_ffs (
    .ffs_in    (regs_evt_all),
    .ffs_found (regs_evt_any),
    .ffs_onehot(regs_evt_pick),
    .ffs_index (regs_evt_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_evt_fatal_q <= 1'b0;
      regs_evt_pend_q  <= {CSH_REGS_EVT_CODES{1'b0}};
      regs_evt_valid_q <= 1'b0;
      regs_evt_code_q  <= CSH_CEVT_ENABLE;
    end else begin
      regs_evt_fatal_q <= regs_fatal_hit;
      regs_evt_pend_q  <= regs_evt_all & ~regs_evt_pick;
      regs_evt_valid_q <= regs_evt_any;
      if (regs_evt_any) begin
        regs_evt_code_q <= regs_evt_index;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign regs_csts_rdy = regs_rdy_q;
  assign regs_csts_cfs = regs_cfs_q;
  assign regs_csts_shst    = !regs_shn_active_q ? CSH_BAR0_SHST_NORMAL :
                             (regs_shn_drained_q && regs_shn_ack_q) ? CSH_BAR0_SHST_COMPLETE :
                                                                      CSH_BAR0_SHST_OCCURRING;
  assign regs_sq_db_ok = (regs_state_q == CSH_REGS_ST_READY) && regs_cc_en;
  assign regs_fetch_enable = regs_fetch_enable_q;
  assign regs_ctrl_stop = regs_stop_q;
  assign regs_fw_evt_valid = regs_evt_valid_q;
  assign regs_fw_evt_code = regs_evt_code_q;
  assign regs_fw_shn_normal = regs_shn_normal_q;

  assign regs_qctx_valid = regs_prim_valid_q;
  assign regs_qctx_op = regs_prim_op_q;
  assign regs_qctx_qid = CSH_REGS_ADMIN_QID;
  assign regs_qctx_base = {regs_prim_base_q, {CSH_BAR0_AQ_BASE_LSB{1'b0}}};
  assign regs_qctx_qsize = regs_prim_qsize_q;
  assign regs_qctx_cqid = CSH_REGS_ADMIN_QID;
  assign regs_qctx_prio = CSH_PRIO_URGENT;
  assign regs_qctx_iv = CSH_REGS_ADMIN_IV;
  assign regs_qctx_ien = CSH_REGS_ADMIN_IEN;
  assign regs_qctx_thr = {CSH_AGG_W{1'b0}};
  assign regs_qctx_time = {CSH_AGG_W{1'b0}};
  assign regs_qctx_cd = CSH_REGS_ADMIN_CD;

endmodule
