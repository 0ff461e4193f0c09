// ============================================================================
// csh_fw_evt.v
// Controller state, events, error captures and interrupt
// ============================================================================

module csh_fw_evt (
  clk,
  rst_n,
  fw_bus_addr,
  fw_bus_wdata,
  fw_bus_wr,
  fw_evt_rdata,
  fw_evt_mbox,
  fw_evt_mbox_held,
  fw_evt_dmaret,
  fw_evt_qop_done,
  fw_evt_abort,
  fw_evt_abort_all,
  fw_irq,
  fw_shutdown_ack,
  regs_fw_evt_valid,
  regs_fw_evt_code,
  regs_fw_shn_normal,
  regs_fw_dberr_valid,
  regs_fw_dberr_sq,
  regs_fw_dberr_qid,
  regs_fw_dberr_value,
  regs_fw_dberr_reason,
  cmd_fw_stray_valid,
  dma_err_valid,
  dma_err_kind,
  dma_err_addr,
  dma_err_ctx,
  dma_err_resp
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_apb_map.vh"
  `include "csh_fw_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire [CSH_APB_AW-1:2] fw_bus_addr;
  input wire [CSH_REG_W-1:0] fw_bus_wdata;
  input wire fw_bus_wr;
  output wire [CSH_REG_W-1:0] fw_evt_rdata;

  input wire fw_evt_mbox;
  input wire fw_evt_mbox_held;
  input wire fw_evt_dmaret;
  input wire fw_evt_qop_done;
  input wire fw_evt_abort;
  output wire fw_evt_abort_all;
  output wire fw_irq;
  output wire fw_shutdown_ack;

  input wire regs_fw_evt_valid;
  input wire [CSH_CEVT_W-1:0] regs_fw_evt_code;
  input wire regs_fw_shn_normal;
  input wire regs_fw_dberr_valid;
  input wire regs_fw_dberr_sq;
  input wire [CSH_QID_W-1:0] regs_fw_dberr_qid;
  input wire [CSH_REG_W-1:0] regs_fw_dberr_value;
  input wire [CSH_DBERR_W-1:0] regs_fw_dberr_reason;
  input wire cmd_fw_stray_valid;
  input wire dma_err_valid;
  input wire [CSH_ERRK_W-1:0] dma_err_kind;
  input wire [CSH_HADDR_W-1:0] dma_err_addr;
  input wire [CSH_CTX_W-1:0] dma_err_ctx;
  input wire [CSH_RESP_W-1:0] dma_err_resp;

  localparam WORD_W = CSH_APB_AW - 2;

  // ----------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------
  wire [WORD_W-1:0] fw_evt_word = fw_bus_addr[CSH_APB_AW-1:2];

  wire              fw_evt_hit_hwstat = (fw_evt_word == CSH_APB_HWSTAT[CSH_APB_AW-1:2]);
  wire              fw_evt_hit_status = (fw_evt_word == CSH_APB_EVT_STATUS[CSH_APB_AW-1:2]);
  wire              fw_evt_hit_enable = (fw_evt_word == CSH_APB_EVT_ENABLE[CSH_APB_AW-1:2]);
  wire              fw_evt_hit_shn_ack = (fw_evt_word == CSH_APB_SHN_ACK[CSH_APB_AW-1:2]);
  wire              fw_evt_hit_dbinfo = (fw_evt_word == CSH_APB_DBERR_INFO[CSH_APB_AW-1:2]);
  wire              fw_evt_hit_dbvalue = (fw_evt_word == CSH_APB_DBERR_VALUE[CSH_APB_AW-1:2]);
  wire              fw_evt_hit_errinfo = (fw_evt_word == CSH_APB_ERR_INFO[CSH_APB_AW-1:2]);
  wire              fw_evt_hit_errlo = (fw_evt_word == CSH_APB_ERR_ADDR_LO[CSH_APB_AW-1:2]);
  wire              fw_evt_hit_errhi = (fw_evt_word == CSH_APB_ERR_ADDR_HI[CSH_APB_AW-1:2]);

  // ----------------------------------------------------------------------------
  // Controller events
  // ----------------------------------------------------------------------------
  wire              fw_evt_cev_enable = regs_fw_evt_valid && (regs_fw_evt_code == CSH_CEVT_ENABLE);
  wire              fw_evt_cev_disable = regs_fw_evt_valid && (regs_fw_evt_code == CSH_CEVT_DISABLE);
  wire              fw_evt_cev_shn_norm = regs_fw_evt_valid && (regs_fw_evt_code == CSH_CEVT_SHN_NORMAL);
  wire              fw_evt_cev_shn_abr = regs_fw_evt_valid && (regs_fw_evt_code == CSH_CEVT_SHN_ABRUPT);
  wire              fw_evt_cev_badcfg = regs_fw_evt_valid && (regs_fw_evt_code == CSH_CEVT_BAD_CONFIG);
  wire              fw_evt_cev_fatal = regs_fw_evt_valid && (regs_fw_evt_code == CSH_CEVT_FATAL);
  wire              fw_evt_cev_disabled = regs_fw_evt_valid && (regs_fw_evt_code == CSH_CEVT_DISABLED);

  assign fw_evt_abort_all = fw_evt_cev_disable || fw_evt_cev_shn_abr;

  reg [CSH_APB_HWSTAT_STATE_W-1:0] fw_evt_state_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_evt_state_q <= CSH_APB_STATE_DISABLED;
    end else if (fw_evt_cev_enable) begin
      fw_evt_state_q <= CSH_APB_STATE_READY;
    end else if (fw_evt_cev_disable) begin
      fw_evt_state_q <= CSH_APB_STATE_DISABLING;
    end else if (fw_evt_cev_shn_norm) begin
      fw_evt_state_q <= CSH_APB_STATE_SHN_NORMAL;
    end else if (fw_evt_cev_shn_abr) begin
      fw_evt_state_q <= CSH_APB_STATE_SHN_ABRUPT;
    end else if (fw_evt_cev_badcfg) begin
      fw_evt_state_q <= CSH_APB_STATE_FAILED;
    end else if (fw_evt_cev_disabled) begin
      fw_evt_state_q <= CSH_APB_STATE_DISABLED;
    end
  end

  // ----------------------------------------------------------------------------
  // Shutdown acknowledge
  // ----------------------------------------------------------------------------
  // During a normal shutdown an acknowledge is refused while the mailbox holds
  // or is taking an entry, because firmware cannot have served that entry.
  // SHN_NORMAL is raised again so that firmware acknowledges once more.
  // The shutdown is judged by regs_fw_shn_normal, which csh_regs also takes
  // the acknowledge by, and not by HWSTAT, which lags it by two cycles.
  wire fw_evt_ack_write   = fw_bus_wr && fw_evt_hit_shn_ack && fw_bus_wdata[CSH_APB_SHN_ACK_LSB];
  wire fw_evt_ack_refused = fw_evt_ack_write && fw_evt_mbox_held && regs_fw_shn_normal;

  // ----------------------------------------------------------------------------
  // Event status and enable
  // ----------------------------------------------------------------------------
  reg [CSH_FW_EVT_W-1:0] fw_evt_set_c;

  always @(*) begin
    fw_evt_set_c                         = {CSH_FW_EVT_W{1'b0}};
    fw_evt_set_c[CSH_APB_EVT_QOP_DONE]   = fw_evt_qop_done;
    fw_evt_set_c[CSH_APB_EVT_DB_ERR]     = regs_fw_dberr_valid;
    fw_evt_set_c[CSH_APB_EVT_XFER_ERR]   = dma_err_valid;
    fw_evt_set_c[CSH_APB_EVT_FWCPL_DROP] = cmd_fw_stray_valid;
    fw_evt_set_c[CSH_APB_EVT_ENABLED]    = fw_evt_cev_enable;
    fw_evt_set_c[CSH_APB_EVT_DISABLING]  = fw_evt_cev_disable;
    fw_evt_set_c[CSH_APB_EVT_SHN_NORMAL] = fw_evt_cev_shn_norm || fw_evt_ack_refused;
    fw_evt_set_c[CSH_APB_EVT_SHN_ABRUPT] = fw_evt_cev_shn_abr;
    fw_evt_set_c[CSH_APB_EVT_BAD_CONFIG] = fw_evt_cev_badcfg;
    fw_evt_set_c[CSH_APB_EVT_FATAL]      = fw_evt_cev_fatal;
    fw_evt_set_c[CSH_APB_EVT_DISABLED]   = fw_evt_cev_disabled;
    fw_evt_set_c[CSH_APB_EVT_ABORT]      = fw_evt_abort;
  end

  wire [CSH_FW_EVT_W-1:0] fw_evt_w1c_mask = CSH_APB_EVT_W1C_MASK[CSH_FW_EVT_W-1:0];
  wire [CSH_FW_EVT_W-1:0] fw_evt_clear    = (fw_bus_wr && fw_evt_hit_status) ?
                                            (fw_bus_wdata[CSH_FW_EVT_W-1:0] & fw_evt_w1c_mask) :
                                            {CSH_FW_EVT_W{1'b0}};

  reg [CSH_FW_EVT_W-1:0] fw_evt_sticky_q;
  reg [CSH_FW_EVT_W-1:0] fw_evt_enable_q;
  reg fw_evt_irq_q;
  reg fw_evt_shn_ack_q;

  wire [CSH_FW_EVT_W-1:0] fw_evt_status = (fw_evt_sticky_q & fw_evt_w1c_mask) |
                                          {{(CSH_FW_EVT_W - 2) {1'b0}}, fw_evt_dmaret, fw_evt_mbox};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_evt_sticky_q  <= {CSH_FW_EVT_W{1'b0}};
      fw_evt_enable_q  <= {CSH_FW_EVT_W{1'b0}};
      fw_evt_irq_q     <= 1'b0;
      fw_evt_shn_ack_q <= 1'b0;
    end else begin
      // A new event wins over a clear in the same cycle
      fw_evt_sticky_q <= ((fw_evt_sticky_q & ~fw_evt_clear) | fw_evt_set_c) & fw_evt_w1c_mask;

      if (fw_bus_wr && fw_evt_hit_enable) begin
        fw_evt_enable_q <= fw_bus_wdata[CSH_FW_EVT_W-1:0];
      end

      fw_evt_irq_q     <= |(fw_evt_status & fw_evt_enable_q);
      fw_evt_shn_ack_q <= fw_evt_ack_write && !fw_evt_ack_refused;
    end
  end

  assign fw_irq          = fw_evt_irq_q;
  assign fw_shutdown_ack = fw_evt_shn_ack_q;

  // ----------------------------------------------------------------------------
  // Doorbell error capture
  // ----------------------------------------------------------------------------
  wire                   fw_evt_db_clear = fw_evt_clear[CSH_APB_EVT_DB_ERR];
  wire                   fw_evt_db_armed = !fw_evt_sticky_q[CSH_APB_EVT_DB_ERR] || fw_evt_db_clear;

  reg  [  CSH_QID_W-1:0] fw_evt_db_qid_q;
  reg                    fw_evt_db_sq_q;
  reg  [CSH_DBERR_W-1:0] fw_evt_db_reason_q;
  reg                    fw_evt_db_over_q;
  reg  [  CSH_REG_W-1:0] fw_evt_db_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_evt_db_qid_q    <= {CSH_QID_W{1'b0}};
      fw_evt_db_sq_q     <= 1'b0;
      fw_evt_db_reason_q <= {CSH_DBERR_W{1'b0}};
      fw_evt_db_over_q   <= 1'b0;
      fw_evt_db_value_q  <= {CSH_REG_W{1'b0}};
    end else if (regs_fw_dberr_valid && fw_evt_db_armed) begin
      fw_evt_db_qid_q    <= regs_fw_dberr_qid;
      fw_evt_db_sq_q     <= regs_fw_dberr_sq;
      fw_evt_db_reason_q <= regs_fw_dberr_reason;
      fw_evt_db_over_q   <= 1'b0;
      fw_evt_db_value_q  <= regs_fw_dberr_value;
    end else if (regs_fw_dberr_valid) begin
      fw_evt_db_over_q <= 1'b1;
    end else if (fw_evt_db_clear) begin
      fw_evt_db_over_q <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Transfer error capture
  // ----------------------------------------------------------------------------
  wire                   fw_evt_err_clear = fw_evt_clear[CSH_APB_EVT_XFER_ERR];
  wire                   fw_evt_err_armed = !fw_evt_sticky_q[CSH_APB_EVT_XFER_ERR] || fw_evt_err_clear;

  reg  [ CSH_ERRK_W-1:0] fw_evt_err_kind_q;
  reg  [ CSH_RESP_W-1:0] fw_evt_err_resp_q;
  reg  [  CSH_CTX_W-1:0] fw_evt_err_ctx_q;
  reg                    fw_evt_err_over_q;
  reg  [CSH_HADDR_W-1:0] fw_evt_err_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_evt_err_kind_q <= {CSH_ERRK_W{1'b0}};
      fw_evt_err_resp_q <= {CSH_RESP_W{1'b0}};
      fw_evt_err_ctx_q  <= {CSH_CTX_W{1'b0}};
      fw_evt_err_over_q <= 1'b0;
      fw_evt_err_addr_q <= {CSH_HADDR_W{1'b0}};
    end else if (dma_err_valid && fw_evt_err_armed) begin
      fw_evt_err_kind_q <= dma_err_kind;
      fw_evt_err_resp_q <= dma_err_resp;
      fw_evt_err_ctx_q  <= dma_err_ctx;
      fw_evt_err_over_q <= 1'b0;
      fw_evt_err_addr_q <= dma_err_addr;
    end else if (dma_err_valid) begin
      fw_evt_err_over_q <= 1'b1;
    end else if (fw_evt_err_clear) begin
      fw_evt_err_over_q <= 1'b0;
    end
  end

  wire fw_evt_err_buf = (fw_evt_err_kind_q == CSH_ERRK_BUF_READ) || (fw_evt_err_kind_q == CSH_ERRK_BUF_WRITE);

  // ----------------------------------------------------------------------------
  // Read data
  // ----------------------------------------------------------------------------
  reg [CSH_REG_W-1:0] fw_evt_rdata_c;

  always @(*) begin
    fw_evt_rdata_c = {CSH_REG_W{1'b0}};
    if (fw_evt_hit_hwstat) begin
      fw_evt_rdata_c[CSH_APB_HWSTAT_STATE_LSB+:CSH_APB_HWSTAT_STATE_W] = fw_evt_state_q;
    end
    if (fw_evt_hit_status) begin
      fw_evt_rdata_c[CSH_FW_EVT_W-1:0] = fw_evt_status;
    end
    if (fw_evt_hit_enable) begin
      fw_evt_rdata_c[CSH_FW_EVT_W-1:0] = fw_evt_enable_q;
    end
    if (fw_evt_hit_dbinfo) begin
      fw_evt_rdata_c[CSH_APB_DBERR_QID_LSB+:CSH_APB_DBERR_QID_W]       = fw_evt_db_qid_q;
      fw_evt_rdata_c[CSH_APB_DBERR_SQ_LSB]                             = fw_evt_db_sq_q;
      fw_evt_rdata_c[CSH_APB_DBERR_REASON_LSB+:CSH_APB_DBERR_REASON_W] = fw_evt_db_reason_q;
      fw_evt_rdata_c[CSH_APB_DBERR_OVERFLOW_LSB]                       = fw_evt_db_over_q;
    end
    if (fw_evt_hit_dbvalue) begin
      fw_evt_rdata_c = fw_evt_db_value_q;
    end
    if (fw_evt_hit_errinfo) begin
      fw_evt_rdata_c[CSH_APB_ERR_KIND_LSB+:CSH_APB_ERR_KIND_W] = fw_evt_err_kind_q;
      fw_evt_rdata_c[CSH_APB_ERR_BUF_LSB]                      = fw_evt_err_buf;
      fw_evt_rdata_c[CSH_APB_ERR_RESP_LSB+:CSH_APB_ERR_RESP_W] = fw_evt_err_resp_q;
      fw_evt_rdata_c[CSH_APB_ERR_CTX_LSB+:CSH_APB_ERR_CTX_W]   = fw_evt_err_ctx_q;
      fw_evt_rdata_c[CSH_APB_ERR_OVERFLOW_LSB]                 = fw_evt_err_over_q;
    end
    if (fw_evt_hit_errlo) begin
      fw_evt_rdata_c = fw_evt_err_addr_q[CSH_REG_W-1:0];
    end
    if (fw_evt_hit_errhi) begin
      fw_evt_rdata_c = fw_evt_err_addr_q[CSH_HADDR_W-1:CSH_REG_W];
    end
  end

  assign fw_evt_rdata = fw_evt_rdata_c;

endmodule
