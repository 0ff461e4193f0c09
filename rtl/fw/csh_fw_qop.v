// ============================================================================
// csh_fw_qop.v
// Queue primitive registers and request to csh_qctx
// ============================================================================

module csh_fw_qop (
  clk,
  rst_n,
  fw_bus_acc,
  fw_bus_write,
  fw_bus_addr,
  fw_bus_wdata,
  fw_bus_wr,
  fw_qop_hold,
  fw_qop_rdata,
  fw_qop_done,
  fw_qop_abort_pend,
  fw_qctx_valid,
  fw_qctx_op,
  fw_qctx_qid,
  fw_qctx_base,
  fw_qctx_qsize,
  fw_qctx_cqid,
  fw_qctx_prio,
  fw_qctx_iv,
  fw_qctx_ien,
  fw_qctx_thr,
  fw_qctx_time,
  fw_qctx_cd,
  fw_qctx_ready,
  qctx_fw_done_valid,
  qctx_fw_done_result
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_apb_map.vh"
  `include "csh_fw_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire fw_bus_acc;
  input wire fw_bus_write;
  input wire [CSH_APB_AW-1:2] fw_bus_addr;
  input wire [CSH_REG_W-1:0] fw_bus_wdata;
  input wire fw_bus_wr;
  output wire fw_qop_hold;
  output wire [CSH_REG_W-1:0] fw_qop_rdata;
  output wire fw_qop_done;
  input wire fw_qop_abort_pend;

  output wire fw_qctx_valid;
  output wire [CSH_QOP_W-1:0] fw_qctx_op;
  output wire [CSH_QID_W-1:0] fw_qctx_qid;
  output wire [CSH_HADDR_W-1:0] fw_qctx_base;
  output wire [CSH_QPTR_W-1:0] fw_qctx_qsize;
  output wire [CSH_QID_W-1:0] fw_qctx_cqid;
  output wire [CSH_PRIO_W-1:0] fw_qctx_prio;
  output wire [CSH_IV_W-1:0] fw_qctx_iv;
  output wire fw_qctx_ien;
  output wire [CSH_AGG_W-1:0] fw_qctx_thr;
  output wire [CSH_AGG_W-1:0] fw_qctx_time;
  output wire fw_qctx_cd;
  input wire fw_qctx_ready;
  input wire qctx_fw_done_valid;
  input wire [CSH_QRES_W-1:0] qctx_fw_done_result;

  localparam WORD_W = CSH_APB_AW - 2;
  localparam BASE_LSB = CSH_PAGE_OFS_W;
  localparam BASE_LO_W = CSH_REG_W - BASE_LSB;
  localparam BASE_HI_W = CSH_HADDR_W - CSH_REG_W;

  // ----------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------
  wire [WORD_W-1:0] fw_qop_word = fw_bus_addr[CSH_APB_AW-1:2];

  wire fw_qop_hit_base_lo = (fw_qop_word == CSH_APB_QOP_BASE_LO[CSH_APB_AW-1:2]);
  wire fw_qop_hit_base_hi = (fw_qop_word == CSH_APB_QOP_BASE_HI[CSH_APB_AW-1:2]);
  wire fw_qop_hit_size = (fw_qop_word == CSH_APB_QOP_SIZE[CSH_APB_AW-1:2]);
  wire fw_qop_hit_attr = (fw_qop_word == CSH_APB_QOP_ATTR[CSH_APB_AW-1:2]);
  wire fw_qop_hit_agg = (fw_qop_word == CSH_APB_QOP_AGG[CSH_APB_AW-1:2]);
  wire fw_qop_hit_ctrl = (fw_qop_word == CSH_APB_QOP_CTRL[CSH_APB_AW-1:2]);
  wire fw_qop_hit_status = (fw_qop_word == CSH_APB_QOP_STATUS[CSH_APB_AW-1:2]);

  wire fw_qop_hit_operand = fw_qop_hit_base_lo || fw_qop_hit_base_hi || fw_qop_hit_size ||
                            fw_qop_hit_attr || fw_qop_hit_agg || fw_qop_hit_ctrl;

  // ----------------------------------------------------------------------------
  // Operand registers
  // ----------------------------------------------------------------------------
  reg [CSH_FW_QOP_ST_W-1:0] fw_qop_state_q;

  // The operands drive the request directly, so a write to them waits while
  // the request is offered and the payload stays stable until it is taken.
  assign fw_qop_hold = fw_bus_acc && fw_bus_write && fw_qop_hit_operand && (fw_qop_state_q == CSH_FW_QOP_REQ);

  reg [ BASE_LO_W-1:0] fw_qop_base_lo_q;
  reg [ BASE_HI_W-1:0] fw_qop_base_hi_q;
  reg [CSH_QPTR_W-1:0] fw_qop_size_q;
  reg [ CSH_QID_W-1:0] fw_qop_cqid_q;
  reg [CSH_PRIO_W-1:0] fw_qop_prio_q;
  reg [  CSH_IV_W-1:0] fw_qop_iv_q;
  reg                  fw_qop_ien_q;
  reg [ CSH_AGG_W-1:0] fw_qop_thr_q;
  reg [ CSH_AGG_W-1:0] fw_qop_time_q;
  reg                  fw_qop_cd_q;
  reg [ CSH_QOP_W-1:0] fw_qop_op_q;
  reg [ CSH_QID_W-1:0] fw_qop_qid_q;
  reg [CSH_QRES_W-1:0] fw_qop_result_q;
  reg                  fw_qop_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_qop_base_lo_q <= {BASE_LO_W{1'b0}};
      fw_qop_base_hi_q <= {BASE_HI_W{1'b0}};
      fw_qop_size_q    <= {CSH_QPTR_W{1'b0}};
      fw_qop_cqid_q    <= {CSH_QID_W{1'b0}};
      fw_qop_prio_q    <= {CSH_PRIO_W{1'b0}};
      fw_qop_iv_q      <= {CSH_IV_W{1'b0}};
      fw_qop_ien_q     <= 1'b0;
      fw_qop_thr_q     <= {CSH_AGG_W{1'b0}};
      fw_qop_time_q    <= {CSH_AGG_W{1'b0}};
      fw_qop_cd_q      <= 1'b0;
      fw_qop_op_q      <= {CSH_QOP_W{1'b0}};
      fw_qop_qid_q     <= {CSH_QID_W{1'b0}};
    end else if (fw_bus_wr) begin
      if (fw_qop_hit_base_lo) begin
        fw_qop_base_lo_q <= fw_bus_wdata[CSH_REG_W-1:BASE_LSB];
      end
      if (fw_qop_hit_base_hi) begin
        fw_qop_base_hi_q <= fw_bus_wdata;
      end
      if (fw_qop_hit_size) begin
        fw_qop_size_q <= fw_bus_wdata[CSH_APB_QOP_SIZE_LSB+:CSH_QPTR_W];
      end
      if (fw_qop_hit_attr) begin
        fw_qop_cqid_q <= fw_bus_wdata[CSH_APB_QOP_CQID_LSB+:CSH_QID_W];
        fw_qop_prio_q <= fw_bus_wdata[CSH_APB_QOP_QPRIO_LSB+:CSH_PRIO_W];
        fw_qop_iv_q   <= fw_bus_wdata[CSH_APB_QOP_IV_LSB+:CSH_IV_W];
        fw_qop_ien_q  <= fw_bus_wdata[CSH_APB_QOP_IEN_LSB];
      end
      if (fw_qop_hit_agg) begin
        fw_qop_thr_q  <= fw_bus_wdata[CSH_APB_QOP_THR_LSB+:CSH_AGG_W];
        fw_qop_time_q <= fw_bus_wdata[CSH_APB_QOP_TIME_LSB+:CSH_AGG_W];
        fw_qop_cd_q   <= fw_bus_wdata[CSH_APB_QOP_CD_LSB];
      end
      if (fw_qop_hit_ctrl) begin
        fw_qop_op_q  <= fw_bus_wdata[CSH_APB_QOP_OP_LSB+:CSH_QOP_W];
        fw_qop_qid_q <= fw_bus_wdata[CSH_APB_QOP_QID_LSB+:CSH_QID_W];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Primitive sequencer
  // ----------------------------------------------------------------------------
  // BUSY also waits for the SQ abort of a deletion to leave, so the next
  // DELETE_SQ can never find the abort request still occupied.
  wire fw_qop_busy = (fw_qop_state_q != CSH_FW_QOP_IDLE);
  wire fw_qop_go = fw_bus_wr && fw_qop_hit_ctrl && fw_bus_wdata[CSH_APB_QOP_GO_LSB] && !fw_qop_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_qop_state_q  <= CSH_FW_QOP_IDLE;
      fw_qop_result_q <= CSH_APB_QOP_OK;
      fw_qop_done_q   <= 1'b0;
    end else begin
      fw_qop_done_q <= 1'b0;

      case (fw_qop_state_q)
        CSH_FW_QOP_IDLE: begin
          if (fw_qop_go) begin
            fw_qop_state_q <= CSH_FW_QOP_REQ;
          end
        end

        CSH_FW_QOP_REQ: begin
          if (fw_qctx_ready) begin
            fw_qop_state_q <= CSH_FW_QOP_WAIT;
          end
        end

        CSH_FW_QOP_WAIT: begin
          if (qctx_fw_done_valid) begin
            fw_qop_result_q <= qctx_fw_done_result;
            fw_qop_state_q  <= CSH_FW_QOP_FLUSH;
          end
        end

        CSH_FW_QOP_FLUSH: begin
          if (!fw_qop_abort_pend) begin
            fw_qop_done_q  <= 1'b1;
            fw_qop_state_q <= CSH_FW_QOP_IDLE;
          end
        end

        default: begin
          fw_qop_state_q <= CSH_FW_QOP_IDLE;
        end
      endcase
    end
  end

  assign fw_qop_done   = fw_qop_done_q;

  // ----------------------------------------------------------------------------
  // Request
  // ----------------------------------------------------------------------------
  assign fw_qctx_valid = (fw_qop_state_q == CSH_FW_QOP_REQ);
  assign fw_qctx_op    = fw_qop_op_q;
  assign fw_qctx_qid   = fw_qop_qid_q;
  assign fw_qctx_base  = {fw_qop_base_hi_q, fw_qop_base_lo_q, {BASE_LSB{1'b0}}};
  assign fw_qctx_qsize = fw_qop_size_q;
  assign fw_qctx_cqid  = fw_qop_cqid_q;
  assign fw_qctx_prio  = fw_qop_prio_q;
  assign fw_qctx_iv    = fw_qop_iv_q;
  assign fw_qctx_ien   = fw_qop_ien_q;
  assign fw_qctx_thr   = fw_qop_thr_q;
  assign fw_qctx_time  = fw_qop_time_q;
  assign fw_qctx_cd    = fw_qop_cd_q;

  // ----------------------------------------------------------------------------
  // Read data
  // ----------------------------------------------------------------------------
  reg [CSH_REG_W-1:0] fw_qop_rdata_c;

  always @(*) begin
    fw_qop_rdata_c = {CSH_REG_W{1'b0}};
    if (fw_qop_hit_base_lo) begin
      fw_qop_rdata_c[CSH_REG_W-1:BASE_LSB] = fw_qop_base_lo_q;
    end
    if (fw_qop_hit_base_hi) begin
      fw_qop_rdata_c = fw_qop_base_hi_q;
    end
    if (fw_qop_hit_size) begin
      fw_qop_rdata_c[CSH_APB_QOP_SIZE_LSB+:CSH_QPTR_W] = fw_qop_size_q;
    end
    if (fw_qop_hit_attr) begin
      fw_qop_rdata_c[CSH_APB_QOP_CQID_LSB+:CSH_QID_W]   = fw_qop_cqid_q;
      fw_qop_rdata_c[CSH_APB_QOP_QPRIO_LSB+:CSH_PRIO_W] = fw_qop_prio_q;
      fw_qop_rdata_c[CSH_APB_QOP_IV_LSB+:CSH_IV_W]      = fw_qop_iv_q;
      fw_qop_rdata_c[CSH_APB_QOP_IEN_LSB]               = fw_qop_ien_q;
    end
    if (fw_qop_hit_agg) begin
      fw_qop_rdata_c[CSH_APB_QOP_THR_LSB+:CSH_AGG_W]  = fw_qop_thr_q;
      fw_qop_rdata_c[CSH_APB_QOP_TIME_LSB+:CSH_AGG_W] = fw_qop_time_q;
      fw_qop_rdata_c[CSH_APB_QOP_CD_LSB]              = fw_qop_cd_q;
    end
    if (fw_qop_hit_ctrl) begin
      fw_qop_rdata_c[CSH_APB_QOP_OP_LSB+:CSH_QOP_W]  = fw_qop_op_q;
      fw_qop_rdata_c[CSH_APB_QOP_QID_LSB+:CSH_QID_W] = fw_qop_qid_q;
      fw_qop_rdata_c[CSH_APB_QOP_GO_LSB]             = fw_qop_busy;
    end
    if (fw_qop_hit_status) begin
      fw_qop_rdata_c[CSH_APB_QOP_BUSY_LSB]                         = fw_qop_busy;
      fw_qop_rdata_c[CSH_APB_QOP_RESULT_LSB+:CSH_APB_QOP_RESULT_W] = fw_qop_result_q;
    end
  end

  assign fw_qop_rdata = fw_qop_rdata_c;

endmodule
