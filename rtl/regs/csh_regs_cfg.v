// ============================================================================
// csh_regs_cfg.v
// Controller configuration registers and read values
// ============================================================================

module csh_regs_cfg (
  clk,
  rst_n,
  regs_wr_reg,
  regs_wr_word,
  regs_wr_data,
  regs_rd_word,
  regs_rd_value,
  regs_csts_rdy,
  regs_csts_cfs,
  regs_csts_shst,
  regs_cc_en,
  regs_cc_css,
  regs_cc_mps,
  regs_cc_ams,
  regs_cc_shn,
  regs_aqa_asqs,
  regs_aqa_acqs,
  regs_asq_base,
  regs_acq_base,
  regs_cc,
  regs_arb_wrr
);

  `include "csh_params.vh"
  `include "csh_bar0_map.vh"
  `include "csh_regs_defs.vh"

  localparam WORD_W = CSH_BAR0_AW - CSH_REGS_WORD_LSB;
  localparam AQ_LO_W = CSH_REG_W - CSH_BAR0_AQ_BASE_LSB;
  localparam AQ_HI_W = CSH_BAR0_AQ_BASE_W - AQ_LO_W;

  input wire clk;
  input wire rst_n;

  input wire regs_wr_reg;
  input wire [WORD_W-1:0] regs_wr_word;
  input wire [CSH_REG_W-1:0] regs_wr_data;
  input wire [WORD_W-1:0] regs_rd_word;
  output reg [CSH_REG_W-1:0] regs_rd_value;
  input wire regs_csts_rdy;
  input wire regs_csts_cfs;
  input wire [CSH_BAR0_CSTS_SHST_W-1:0] regs_csts_shst;

  output wire regs_cc_en;
  output wire [CSH_BAR0_CC_CSS_W-1:0] regs_cc_css;
  output wire [CSH_BAR0_CC_MPS_W-1:0] regs_cc_mps;
  output wire [CSH_BAR0_CC_AMS_W-1:0] regs_cc_ams;
  output wire [CSH_BAR0_CC_SHN_W-1:0] regs_cc_shn;
  output wire [CSH_BAR0_AQA_ASQS_W-1:0] regs_aqa_asqs;
  output wire [CSH_BAR0_AQA_ACQS_W-1:0] regs_aqa_acqs;
  output wire [CSH_BAR0_AQ_BASE_W-1:0] regs_asq_base;
  output wire [CSH_BAR0_AQ_BASE_W-1:0] regs_acq_base;
  output wire [CSH_REG_W-1:0] regs_cc;
  output wire regs_arb_wrr;

  localparam [WORD_W-1:0] W_CAP = CSH_BAR0_CAP[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_CAP_HI = CSH_BAR0_CAP_HI[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_VS = CSH_BAR0_VS[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_INTMS = CSH_BAR0_INTMS[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_INTMC = CSH_BAR0_INTMC[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_CC = CSH_BAR0_CC[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_CSTS = CSH_BAR0_CSTS[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_AQA = CSH_BAR0_AQA[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_ASQ = CSH_BAR0_ASQ[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_ASQ_HI = CSH_BAR0_ASQ_HI[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_ACQ = CSH_BAR0_ACQ[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  localparam [WORD_W-1:0] W_ACQ_HI = CSH_BAR0_ACQ_HI[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];

  // ----------------------------------------------------------------------------
  // Register state
  // ----------------------------------------------------------------------------
  reg                            regs_cc_en_q;
  reg [   CSH_BAR0_CC_CSS_W-1:0] regs_cc_css_q;
  reg [   CSH_BAR0_CC_MPS_W-1:0] regs_cc_mps_q;
  reg [   CSH_BAR0_CC_AMS_W-1:0] regs_cc_ams_q;
  reg [   CSH_BAR0_CC_SHN_W-1:0] regs_cc_shn_q;
  reg [CSH_BAR0_CC_IOSQES_W-1:0] regs_cc_iosqes_q;
  reg [CSH_BAR0_CC_IOCQES_W-1:0] regs_cc_iocqes_q;
  reg [ CSH_BAR0_AQA_ASQS_W-1:0] regs_aqa_asqs_q;
  reg [ CSH_BAR0_AQA_ACQS_W-1:0] regs_aqa_acqs_q;
  reg [  CSH_BAR0_AQ_BASE_W-1:0] regs_asq_base_q;
  reg [  CSH_BAR0_AQ_BASE_W-1:0] regs_acq_base_q;
  reg [           CSH_REG_W-1:0] regs_intm_q;

  // ----------------------------------------------------------------------------
  // Register writes
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cc_en_q     <= 1'b0;
      regs_cc_css_q    <= {CSH_BAR0_CC_CSS_W{1'b0}};
      regs_cc_mps_q    <= {CSH_BAR0_CC_MPS_W{1'b0}};
      regs_cc_ams_q    <= {CSH_BAR0_CC_AMS_W{1'b0}};
      regs_cc_shn_q    <= {CSH_BAR0_CC_SHN_W{1'b0}};
      regs_cc_iosqes_q <= {CSH_BAR0_CC_IOSQES_W{1'b0}};
      regs_cc_iocqes_q <= {CSH_BAR0_CC_IOCQES_W{1'b0}};
      regs_aqa_asqs_q  <= {CSH_BAR0_AQA_ASQS_W{1'b0}};
      regs_aqa_acqs_q  <= {CSH_BAR0_AQA_ACQS_W{1'b0}};
      regs_asq_base_q  <= {CSH_BAR0_AQ_BASE_W{1'b0}};
      regs_acq_base_q  <= {CSH_BAR0_AQ_BASE_W{1'b0}};
      regs_intm_q      <= {CSH_REG_W{1'b0}};
    end else if (regs_wr_reg) begin
      case (regs_wr_word)
        W_CC: begin
          regs_cc_en_q     <= regs_wr_data[CSH_BAR0_CC_EN_LSB];
          regs_cc_shn_q    <= regs_wr_data[CSH_BAR0_CC_SHN_LSB+:CSH_BAR0_CC_SHN_W];
          regs_cc_iosqes_q <= regs_wr_data[CSH_BAR0_CC_IOSQES_LSB+:CSH_BAR0_CC_IOSQES_W];
          regs_cc_iocqes_q <= regs_wr_data[CSH_BAR0_CC_IOCQES_LSB+:CSH_BAR0_CC_IOCQES_W];
          // CSS, MPS and AMS only change while the controller is disabled
          if (!regs_cc_en_q) begin
            regs_cc_css_q <= regs_wr_data[CSH_BAR0_CC_CSS_LSB+:CSH_BAR0_CC_CSS_W];
            regs_cc_mps_q <= regs_wr_data[CSH_BAR0_CC_MPS_LSB+:CSH_BAR0_CC_MPS_W];
            regs_cc_ams_q <= regs_wr_data[CSH_BAR0_CC_AMS_LSB+:CSH_BAR0_CC_AMS_W];
          end
        end
        W_AQA: begin
          regs_aqa_asqs_q <= regs_wr_data[CSH_BAR0_AQA_ASQS_LSB+:CSH_BAR0_AQA_ASQS_W];
          regs_aqa_acqs_q <= regs_wr_data[CSH_BAR0_AQA_ACQS_LSB+:CSH_BAR0_AQA_ACQS_W];
        end
        W_ASQ: begin
          regs_asq_base_q[AQ_LO_W-1:0] <= regs_wr_data[CSH_REG_W-1:CSH_BAR0_AQ_BASE_LSB];
        end
        W_ASQ_HI: begin
          regs_asq_base_q[CSH_BAR0_AQ_BASE_W-1:AQ_LO_W] <= regs_wr_data[AQ_HI_W-1:0];
        end
        W_ACQ: begin
          regs_acq_base_q[AQ_LO_W-1:0] <= regs_wr_data[CSH_REG_W-1:CSH_BAR0_AQ_BASE_LSB];
        end
        W_ACQ_HI: begin
          regs_acq_base_q[CSH_BAR0_AQ_BASE_W-1:AQ_LO_W] <= regs_wr_data[AQ_HI_W-1:0];
        end
        W_INTMS: begin
          regs_intm_q <= regs_intm_q | regs_wr_data;
        end
        W_INTMC: begin
          regs_intm_q <= regs_intm_q & ~regs_wr_data;
        end
        default: begin
          regs_intm_q <= regs_intm_q;
        end
      endcase
    end
  end

  // ----------------------------------------------------------------------------
  // Register values
  // ----------------------------------------------------------------------------
  wire [CSH_REG_W-1:0] regs_cc_value =
      ({{(CSH_REG_W - 1) {1'b0}}, regs_cc_en_q} << CSH_BAR0_CC_EN_LSB) |
      ({{(CSH_REG_W - CSH_BAR0_CC_CSS_W) {1'b0}}, regs_cc_css_q} << CSH_BAR0_CC_CSS_LSB) |
      ({{(CSH_REG_W - CSH_BAR0_CC_MPS_W) {1'b0}}, regs_cc_mps_q} << CSH_BAR0_CC_MPS_LSB) |
      ({{(CSH_REG_W - CSH_BAR0_CC_AMS_W) {1'b0}}, regs_cc_ams_q} << CSH_BAR0_CC_AMS_LSB) |
      ({{(CSH_REG_W - CSH_BAR0_CC_SHN_W) {1'b0}}, regs_cc_shn_q} << CSH_BAR0_CC_SHN_LSB) |
      ({{(CSH_REG_W - CSH_BAR0_CC_IOSQES_W) {1'b0}}, regs_cc_iosqes_q} << CSH_BAR0_CC_IOSQES_LSB) |
      ({{(CSH_REG_W - CSH_BAR0_CC_IOCQES_W) {1'b0}}, regs_cc_iocqes_q} << CSH_BAR0_CC_IOCQES_LSB);

  wire [CSH_REG_W-1:0] regs_csts_value =
      ({{(CSH_REG_W - 1) {1'b0}}, regs_csts_rdy} << CSH_BAR0_CSTS_RDY_LSB) |
      ({{(CSH_REG_W - 1) {1'b0}}, regs_csts_cfs} << CSH_BAR0_CSTS_CFS_LSB) |
      ({{(CSH_REG_W - CSH_BAR0_CSTS_SHST_W) {1'b0}}, regs_csts_shst} << CSH_BAR0_CSTS_SHST_LSB);

  wire [CSH_REG_W-1:0] regs_aqa_value =
      ({{(CSH_REG_W - CSH_BAR0_AQA_ASQS_W) {1'b0}}, regs_aqa_asqs_q} << CSH_BAR0_AQA_ASQS_LSB) |
      ({{(CSH_REG_W - CSH_BAR0_AQA_ACQS_W) {1'b0}}, regs_aqa_acqs_q} << CSH_BAR0_AQA_ACQS_LSB);

  // ----------------------------------------------------------------------------
  // Read select
  // ----------------------------------------------------------------------------
  always @(*) begin
    case (regs_rd_word)
      W_CAP:    regs_rd_value = CSH_BAR0_CAP_RESET[CSH_REG_W-1:0];
      W_CAP_HI: regs_rd_value = CSH_BAR0_CAP_RESET[2*CSH_REG_W-1:CSH_REG_W];
      W_VS:     regs_rd_value = CSH_BAR0_VS_RESET;
      W_INTMS:  regs_rd_value = regs_intm_q;
      W_INTMC:  regs_rd_value = regs_intm_q;
      W_CC:     regs_rd_value = regs_cc_value;
      W_CSTS:   regs_rd_value = regs_csts_value;
      W_AQA:    regs_rd_value = regs_aqa_value;
      W_ASQ:    regs_rd_value = {regs_asq_base_q[AQ_LO_W-1:0], {CSH_BAR0_AQ_BASE_LSB{1'b0}}};
      W_ASQ_HI: regs_rd_value = {{(CSH_REG_W - AQ_HI_W) {1'b0}}, regs_asq_base_q[CSH_BAR0_AQ_BASE_W-1:AQ_LO_W]};
      W_ACQ:    regs_rd_value = {regs_acq_base_q[AQ_LO_W-1:0], {CSH_BAR0_AQ_BASE_LSB{1'b0}}};
      W_ACQ_HI: regs_rd_value = {{(CSH_REG_W - AQ_HI_W) {1'b0}}, regs_acq_base_q[CSH_BAR0_AQ_BASE_W-1:AQ_LO_W]};
      default:  regs_rd_value = {CSH_REG_W{1'b0}};
    endcase
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign regs_cc_en    = regs_cc_en_q;
  assign regs_cc_css   = regs_cc_css_q;
  assign regs_cc_mps   = regs_cc_mps_q;
  assign regs_cc_ams   = regs_cc_ams_q;
  assign regs_cc_shn   = regs_cc_shn_q;
  assign regs_aqa_asqs = regs_aqa_asqs_q;
  assign regs_aqa_acqs = regs_aqa_acqs_q;
  assign regs_asq_base = regs_asq_base_q;
  assign regs_acq_base = regs_acq_base_q;
  assign regs_cc       = regs_cc_value;
  assign regs_arb_wrr  = (regs_cc_ams_q == CSH_BAR0_CC_AMS_WRR);

endmodule
