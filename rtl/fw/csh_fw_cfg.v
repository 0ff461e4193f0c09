// ============================================================================
// csh_fw_cfg.v
// Identification, settings and namespace table registers
// ============================================================================

module csh_fw_cfg (
  clk,
  rst_n,
  fw_bus_addr,
  fw_bus_wdata,
  fw_bus_wr,
  fw_cfg_rdata,
  regs_cc,
  fw_arb_burst,
  fw_arb_lpw,
  fw_arb_mpw,
  fw_arb_hpw,
  fw_agg_tick,
  fw_ns_active,
  fw_ns_lba4k,
  fw_ns_size_flat
);

  `include "csh_params.vh"
  `include "csh_apb_map.vh"

  input wire clk;
  input wire rst_n;

  input wire [CSH_APB_AW-1:2] fw_bus_addr;
  input wire [CSH_REG_W-1:0] fw_bus_wdata;
  input wire fw_bus_wr;
  output wire [CSH_REG_W-1:0] fw_cfg_rdata;

  input wire [CSH_REG_W-1:0] regs_cc;

  output wire [CSH_AB_W-1:0] fw_arb_burst;
  output wire [CSH_WEIGHT_W-1:0] fw_arb_lpw;
  output wire [CSH_WEIGHT_W-1:0] fw_arb_mpw;
  output wire [CSH_WEIGHT_W-1:0] fw_arb_hpw;
  output wire [CSH_TICK_W-1:0] fw_agg_tick;
  output wire [CSH_NUM_NS-1:0] fw_ns_active;
  output wire [CSH_NUM_NS-1:0] fw_ns_lba4k;
  output wire [CSH_NUM_NS*CSH_LBA_W-1:0] fw_ns_size_flat;

  localparam WORD_W = CSH_APB_AW - 2;
  localparam NS_IDX_LSB = 4;

  // ----------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------
  wire [      WORD_W-1:0] fw_cfg_word = fw_bus_addr[CSH_APB_AW-1:2];

  wire                    fw_cfg_hit_id = (fw_cfg_word == CSH_APB_ID[CSH_APB_AW-1:2]);
  wire                    fw_cfg_hit_cc = (fw_cfg_word == CSH_APB_CC[CSH_APB_AW-1:2]);
  wire                    fw_cfg_hit_arb = (fw_cfg_word == CSH_APB_ARB[CSH_APB_AW-1:2]);
  wire                    fw_cfg_hit_tick = (fw_cfg_word == CSH_APB_AGG_TICK[CSH_APB_AW-1:2]);

  wire                    fw_cfg_hit_ns = (fw_bus_addr[CSH_APB_AW-1:6] == CSH_APB_NS_BASE[CSH_APB_AW-1:6]);
  wire [ CSH_NSIDX_W-1:0] fw_cfg_ns_idx = fw_bus_addr[NS_IDX_LSB+:CSH_NSIDX_W];
  wire [             3:0] fw_cfg_ns_reg = {fw_bus_addr[3:2], 2'b00};

  wire                    fw_cfg_hit_ns_cfg = fw_cfg_hit_ns && (fw_cfg_ns_reg == CSH_APB_NS_CFG);
  wire                    fw_cfg_hit_ns_lo = fw_cfg_hit_ns && (fw_cfg_ns_reg == CSH_APB_NS_NSZE_LO);
  wire                    fw_cfg_hit_ns_hi = fw_cfg_hit_ns && (fw_cfg_ns_reg == CSH_APB_NS_NSZE_HI);

  // ----------------------------------------------------------------------------
  // Arbitration and aggregation tick
  // ----------------------------------------------------------------------------
  reg  [    CSH_AB_W-1:0] fw_cfg_ab_q;
  reg  [CSH_WEIGHT_W-1:0] fw_cfg_lpw_q;
  reg  [CSH_WEIGHT_W-1:0] fw_cfg_mpw_q;
  reg  [CSH_WEIGHT_W-1:0] fw_cfg_hpw_q;
  reg  [  CSH_TICK_W-1:0] fw_cfg_tick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_cfg_ab_q   <= CSH_APB_ARB_RESET[CSH_APB_ARB_AB_LSB+:CSH_AB_W];
      fw_cfg_lpw_q  <= CSH_APB_ARB_RESET[CSH_APB_ARB_LPW_LSB+:CSH_WEIGHT_W];
      fw_cfg_mpw_q  <= CSH_APB_ARB_RESET[CSH_APB_ARB_MPW_LSB+:CSH_WEIGHT_W];
      fw_cfg_hpw_q  <= CSH_APB_ARB_RESET[CSH_APB_ARB_HPW_LSB+:CSH_WEIGHT_W];
      fw_cfg_tick_q <= CSH_APB_AGG_TICK_RESET[CSH_APB_AGG_TICK_LSB+:CSH_TICK_W];
    end else begin
      if (fw_bus_wr && fw_cfg_hit_arb) begin
        fw_cfg_ab_q  <= fw_bus_wdata[CSH_APB_ARB_AB_LSB+:CSH_AB_W];
        fw_cfg_lpw_q <= fw_bus_wdata[CSH_APB_ARB_LPW_LSB+:CSH_WEIGHT_W];
        fw_cfg_mpw_q <= fw_bus_wdata[CSH_APB_ARB_MPW_LSB+:CSH_WEIGHT_W];
        fw_cfg_hpw_q <= fw_bus_wdata[CSH_APB_ARB_HPW_LSB+:CSH_WEIGHT_W];
      end

      if (fw_bus_wr && fw_cfg_hit_tick) begin
        fw_cfg_tick_q <= fw_bus_wdata[CSH_APB_AGG_TICK_LSB+:CSH_TICK_W];
      end
    end
  end

  assign fw_arb_burst = fw_cfg_ab_q;
  assign fw_arb_lpw   = fw_cfg_lpw_q;
  assign fw_arb_mpw   = fw_cfg_mpw_q;
  assign fw_arb_hpw   = fw_cfg_hpw_q;
  assign fw_agg_tick  = fw_cfg_tick_q;

  // ----------------------------------------------------------------------------
  // Namespace table
  // ----------------------------------------------------------------------------
  reg [          CSH_NUM_NS-1:0] fw_cfg_ns_active_q;
  reg [          CSH_NUM_NS-1:0] fw_cfg_ns_lba4k_q;
  reg [CSH_NUM_NS*CSH_LBA_W-1:0] fw_cfg_ns_size_q;

  genvar ns;
  generate
    for (ns = 0; ns < CSH_NUM_NS; ns = ns + 1) begin : g_ns
      localparam [CSH_NSIDX_W-1:0] NS_ID = ns;

      wire fw_cfg_ns_sel = (fw_cfg_ns_idx == NS_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fw_cfg_ns_active_q[ns]                    <= 1'b0;
          fw_cfg_ns_lba4k_q[ns]                     <= 1'b0;
          fw_cfg_ns_size_q[ns*CSH_LBA_W+:CSH_LBA_W] <= {CSH_LBA_W{1'b0}};
        end else if (fw_bus_wr && fw_cfg_ns_sel) begin
          if (fw_cfg_hit_ns_cfg) begin
            fw_cfg_ns_active_q[ns] <= fw_bus_wdata[CSH_APB_NS_ACTIVE_LSB];
            fw_cfg_ns_lba4k_q[ns]  <= fw_bus_wdata[CSH_APB_NS_LBA4K_LSB];
          end

          if (fw_cfg_hit_ns_lo) begin
            fw_cfg_ns_size_q[ns*CSH_LBA_W+:CSH_REG_W] <= fw_bus_wdata;
          end

          if (fw_cfg_hit_ns_hi) begin
            fw_cfg_ns_size_q[ns*CSH_LBA_W+CSH_REG_W+:CSH_REG_W] <= fw_bus_wdata;
          end
        end
      end
    end
  endgenerate

  assign fw_ns_active    = fw_cfg_ns_active_q;
  assign fw_ns_lba4k     = fw_cfg_ns_lba4k_q;
  assign fw_ns_size_flat = fw_cfg_ns_size_q;

  // ----------------------------------------------------------------------------
  // Read data
  // ----------------------------------------------------------------------------
  wire [CSH_LBA_W-1:0] fw_cfg_ns_size_sel = fw_cfg_ns_size_q[fw_cfg_ns_idx*CSH_LBA_W+:CSH_LBA_W];

  reg  [CSH_REG_W-1:0] fw_cfg_rdata_c;

  always @(*) begin
    fw_cfg_rdata_c = {CSH_REG_W{1'b0}};
    if (fw_cfg_hit_id) begin
      fw_cfg_rdata_c = CSH_APB_ID_VAL;
    end
    if (fw_cfg_hit_cc) begin
      fw_cfg_rdata_c = regs_cc;
    end
    if (fw_cfg_hit_arb) begin
      fw_cfg_rdata_c[CSH_APB_ARB_AB_LSB+:CSH_AB_W]      = fw_cfg_ab_q;
      fw_cfg_rdata_c[CSH_APB_ARB_LPW_LSB+:CSH_WEIGHT_W] = fw_cfg_lpw_q;
      fw_cfg_rdata_c[CSH_APB_ARB_MPW_LSB+:CSH_WEIGHT_W] = fw_cfg_mpw_q;
      fw_cfg_rdata_c[CSH_APB_ARB_HPW_LSB+:CSH_WEIGHT_W] = fw_cfg_hpw_q;
    end
    if (fw_cfg_hit_tick) begin
      fw_cfg_rdata_c[CSH_APB_AGG_TICK_LSB+:CSH_TICK_W] = fw_cfg_tick_q;
    end
    if (fw_cfg_hit_ns_cfg) begin
      fw_cfg_rdata_c[CSH_APB_NS_ACTIVE_LSB] = fw_cfg_ns_active_q[fw_cfg_ns_idx];
      fw_cfg_rdata_c[CSH_APB_NS_LBA4K_LSB]  = fw_cfg_ns_lba4k_q[fw_cfg_ns_idx];
    end
    if (fw_cfg_hit_ns_lo) begin
      fw_cfg_rdata_c = fw_cfg_ns_size_sel[CSH_REG_W-1:0];
    end
    if (fw_cfg_hit_ns_hi) begin
      fw_cfg_rdata_c = fw_cfg_ns_size_sel[CSH_LBA_W-1:CSH_REG_W];
    end
  end

  assign fw_cfg_rdata = fw_cfg_rdata_c;

endmodule
