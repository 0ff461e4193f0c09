// ============================================================================
// csh_regs_bar.v
// BAR0 port, write and read engines
// ============================================================================

module csh_regs_bar (
  clk,
  rst_n,
  s_axil_awvalid,
  s_axil_awready,
  s_axil_awaddr,
  s_axil_wvalid,
  s_axil_wready,
  s_axil_wdata,
  s_axil_wstrb,
  s_axil_bvalid,
  s_axil_bready,
  s_axil_bresp,
  s_axil_arvalid,
  s_axil_arready,
  s_axil_araddr,
  s_axil_rvalid,
  s_axil_rready,
  s_axil_rdata,
  s_axil_rresp,
  regs_msix_valid,
  regs_msix_ready,
  regs_msix_write,
  regs_msix_addr,
  regs_msix_wdata,
  regs_msix_wstrb,
  irq_msix_rsp_valid,
  irq_msix_rsp_rdata,
  dma_msix_issued,
  dma_msix_done,
  regs_wr_reg,
  regs_wr_word,
  regs_wr_data,
  regs_rd_word,
  regs_rd_value,
  regs_db_start,
  regs_db_is_sq,
  regs_db_index,
  regs_db_value,
  regs_db_done
);

  parameter NUM_QUEUES = 33;

  `include "csh_params.vh"
  `include "csh_bar0_map.vh"
  `include "csh_regs_defs.vh"

  localparam WORD_W = CSH_BAR0_AW - CSH_REGS_WORD_LSB;

  input wire clk;
  input wire rst_n;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [CSH_BAR0_AW-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [CSH_REG_W-1:0] s_axil_wdata;
  input wire [CSH_REG_W/8-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [CSH_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [CSH_BAR0_AW-1:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [CSH_REG_W-1:0] s_axil_rdata;
  output wire [CSH_RESP_W-1:0] s_axil_rresp;

  output wire regs_msix_valid;
  input wire regs_msix_ready;
  output wire regs_msix_write;
  output wire [CSH_MSIX_AW-1:0] regs_msix_addr;
  output wire [CSH_DW_W-1:0] regs_msix_wdata;
  output wire [CSH_REG_W/8-1:0] regs_msix_wstrb;
  input wire irq_msix_rsp_valid;
  input wire [CSH_DW_W-1:0] irq_msix_rsp_rdata;
  input wire [CSH_MSIX_CNT_W-1:0] dma_msix_issued;
  input wire [CSH_MSIX_CNT_W-1:0] dma_msix_done;

  output wire regs_wr_reg;
  output wire [WORD_W-1:0] regs_wr_word;
  output wire [CSH_REG_W-1:0] regs_wr_data;
  output wire [WORD_W-1:0] regs_rd_word;
  input wire [CSH_REG_W-1:0] regs_rd_value;
  output wire regs_db_start;
  output wire regs_db_is_sq;
  output wire [CSH_QID_W-1:0] regs_db_index;
  output wire [CSH_REG_W-1:0] regs_db_value;
  input wire regs_db_done;

  localparam STRB_W = CSH_REG_W / 8;

  localparam [STRB_W-1:0] STRB_FULL = {STRB_W{1'b1}};
  localparam [CSH_RESP_W-1:0] RESP_OKAY = 2'b00;

  // ----------------------------------------------------------------------------
  // Address regions
  // ----------------------------------------------------------------------------
  function is_msix;
    input [CSH_BAR0_AW-1:0] addr;
    begin
      is_msix = (addr >= CSH_BAR0_MSIX_TABLE);
    end
  endfunction

  // Doorbells above the last queue pair are unmapped
  localparam integer DB_INDEX_INT = NUM_QUEUES;
  localparam [CSH_BAR0_DB_IDX_W-1:0] DB_INDEX_LIMIT = DB_INDEX_INT[CSH_BAR0_DB_IDX_W-1:0];

  function is_doorbell;
    input [CSH_BAR0_AW-1:0] addr;
    begin
      is_doorbell = (addr >= CSH_BAR0_DB_BASE) && (addr <= CSH_BAR0_DB_LIMIT) &&
                    (addr[CSH_BAR0_DB_IDX_LSB+:CSH_BAR0_DB_IDX_W] < DB_INDEX_LIMIT);
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Port run flag
  // ----------------------------------------------------------------------------
  // Every ready of the BAR0 port is gated by this flop rather than by rst_n,
  // so no output depends on rst_n through logic. An access in the first cycle
  // after reset is taken one cycle later.
  reg regs_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_run_q <= 1'b0;
    end else begin
      regs_run_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Write address and data holding
  // ----------------------------------------------------------------------------
  reg                      regs_aw_full_q;
  reg  [  CSH_BAR0_AW-1:0] regs_aw_addr_q;
  reg                      regs_w_full_q;
  reg  [    CSH_REG_W-1:0] regs_w_data_q;
  reg  [       STRB_W-1:0] regs_w_strb_q;

  reg  [CSH_REGS_WR_W-1:0] regs_wr_state_q;

  wire                     regs_wr_start = (regs_wr_state_q == CSH_REGS_WR_IDLE) && regs_aw_full_q && regs_w_full_q;
  wire                     regs_aw_take = s_axil_awvalid && s_axil_awready;
  wire                     regs_w_take = s_axil_wvalid && s_axil_wready;

  assign s_axil_awready = regs_run_q && !regs_aw_full_q;
  assign s_axil_wready  = regs_run_q && !regs_w_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_aw_full_q <= 1'b0;
      regs_w_full_q  <= 1'b0;
    end else begin
      if (regs_aw_take) begin
        regs_aw_full_q <= 1'b1;
      end else if (regs_wr_start) begin
        regs_aw_full_q <= 1'b0;
      end

      if (regs_w_take) begin
        regs_w_full_q <= 1'b1;
      end else if (regs_wr_start) begin
        regs_w_full_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (regs_aw_take) begin
      regs_aw_addr_q <= s_axil_awaddr;
    end
    if (regs_w_take) begin
      regs_w_data_q <= s_axil_wdata;
      regs_w_strb_q <= s_axil_wstrb;
    end
  end

  // ----------------------------------------------------------------------------
  // Write decode
  // ----------------------------------------------------------------------------
  wire                     regs_wr_full = (regs_w_strb_q == STRB_FULL);
  wire                     regs_wr_msix = is_msix(regs_aw_addr_q);
  wire                     regs_wr_db = is_doorbell(regs_aw_addr_q);
  wire                     regs_wr_take_reg = regs_wr_start && regs_wr_full && !regs_wr_msix && !regs_wr_db;
  wire                     regs_wr_take_db = regs_wr_start && regs_wr_full && regs_wr_db;

  reg  [  CSH_BAR0_AW-1:0] regs_rd_addr_q;

  // ----------------------------------------------------------------------------
  // MSI-X forward
  // ----------------------------------------------------------------------------
  // One request is outstanding at a time, so each answer belongs to the
  // engine that issued the request.
  reg  [CSH_REGS_RD_W-1:0] regs_rd_state_q;
  reg                      regs_mx_valid_q;
  reg                      regs_mx_busy_q;
  reg                      regs_mx_owner_wr_q;
  reg                      regs_mx_write_q;
  reg  [  CSH_MSIX_AW-1:0] regs_mx_addr_q;
  reg  [     CSH_DW_W-1:0] regs_mx_wdata_q;
  reg  [       STRB_W-1:0] regs_mx_wstrb_q;

  reg  [  CSH_MSIX_AW-1:0] regs_wr_addr_s1;
  reg  [    CSH_REG_W-1:0] regs_wr_data_s1;
  reg  [       STRB_W-1:0] regs_wr_strb_s1;

  wire                     regs_mx_wr_req = (regs_wr_state_q == CSH_REGS_WR_MSIX_REQ);
  wire                     regs_mx_rd_req = (regs_rd_state_q == CSH_REGS_RD_MSIX_REQ);
  wire                     regs_mx_issue_wr = !regs_mx_busy_q && regs_mx_wr_req;
  wire                     regs_mx_issue_rd = !regs_mx_busy_q && !regs_mx_wr_req && regs_mx_rd_req;
  wire                     regs_mx_rsp_wr = irq_msix_rsp_valid && regs_mx_busy_q && regs_mx_owner_wr_q;
  wire                     regs_mx_rsp_rd = irq_msix_rsp_valid && regs_mx_busy_q && !regs_mx_owner_wr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_mx_valid_q    <= 1'b0;
      regs_mx_busy_q     <= 1'b0;
      regs_mx_owner_wr_q <= 1'b0;
      regs_mx_write_q    <= 1'b0;
    end else begin
      if (regs_mx_issue_wr || regs_mx_issue_rd) begin
        regs_mx_valid_q    <= 1'b1;
        regs_mx_busy_q     <= 1'b1;
        regs_mx_owner_wr_q <= regs_mx_issue_wr;
        regs_mx_write_q    <= regs_mx_issue_wr;
      end else begin
        if (regs_mx_valid_q && regs_msix_ready) begin
          regs_mx_valid_q <= 1'b0;
        end
        if (irq_msix_rsp_valid) begin
          regs_mx_busy_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (regs_mx_issue_wr) begin
      regs_mx_addr_q  <= regs_wr_addr_s1;
      regs_mx_wdata_q <= regs_wr_data_s1;
      regs_mx_wstrb_q <= regs_wr_strb_s1;
    end else if (regs_mx_issue_rd) begin
      regs_mx_addr_q  <= regs_rd_addr_q[CSH_MSIX_AW-1:0];
      regs_mx_wdata_q <= {CSH_DW_W{1'b0}};
      regs_mx_wstrb_q <= {STRB_W{1'b0}};
    end
  end

  assign regs_msix_valid = regs_mx_valid_q;
  assign regs_msix_write = regs_mx_write_q;
  assign regs_msix_addr  = regs_mx_addr_q;
  assign regs_msix_wdata = regs_mx_wdata_q;
  assign regs_msix_wstrb = regs_mx_wstrb_q;

  // ----------------------------------------------------------------------------
  // Write engine
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (regs_wr_start) begin
      regs_wr_addr_s1 <= regs_aw_addr_q[CSH_MSIX_AW-1:0];
      regs_wr_data_s1 <= regs_w_data_q;
      regs_wr_strb_s1 <= regs_w_strb_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_wr_state_q <= CSH_REGS_WR_IDLE;
    end else begin
      case (regs_wr_state_q)
        CSH_REGS_WR_IDLE: begin
          if (regs_wr_start) begin
            if (regs_wr_msix) begin
              regs_wr_state_q <= CSH_REGS_WR_MSIX_REQ;
            end else if (regs_wr_take_db) begin
              regs_wr_state_q <= CSH_REGS_WR_DB;
            end else begin
              regs_wr_state_q <= CSH_REGS_WR_RESP;
            end
          end
        end

        CSH_REGS_WR_DB: begin
          if (regs_db_done) begin
            regs_wr_state_q <= CSH_REGS_WR_RESP;
          end
        end

        CSH_REGS_WR_MSIX_REQ: begin
          if (regs_mx_issue_wr) begin
            regs_wr_state_q <= CSH_REGS_WR_MSIX_WAIT;
          end
        end

        CSH_REGS_WR_MSIX_WAIT: begin
          if (regs_mx_rsp_wr) begin
            regs_wr_state_q <= CSH_REGS_WR_RESP;
          end
        end

        CSH_REGS_WR_RESP: begin
          if (s_axil_bready) begin
            regs_wr_state_q <= CSH_REGS_WR_IDLE;
          end
        end

        default: begin
          regs_wr_state_q <= CSH_REGS_WR_IDLE;
        end
      endcase
    end
  end

  assign s_axil_bvalid = (regs_wr_state_q == CSH_REGS_WR_RESP);
  assign s_axil_bresp  = RESP_OKAY;

  // ----------------------------------------------------------------------------
  // Read engine
  // ----------------------------------------------------------------------------
  reg  [     CSH_REG_W-1:0] regs_rd_data_q;
  reg  [CSH_MSIX_CNT_W-1:0] regs_rd_base_q;
  reg  [CSH_MSIX_CNT_W-1:0] regs_rd_need_q;
  reg                       regs_rd_flushed_q;

  wire                      regs_ar_take = s_axil_arvalid && s_axil_arready;
  wire                      regs_ar_msix = is_msix(s_axil_araddr);

  assign s_axil_arready = regs_run_q && (regs_rd_state_q == CSH_REGS_RD_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rd_state_q <= CSH_REGS_RD_IDLE;
    end else begin
      case (regs_rd_state_q)
        CSH_REGS_RD_IDLE: begin
          if (regs_ar_take) begin
            regs_rd_state_q <= regs_ar_msix ? CSH_REGS_RD_MSIX_REQ : CSH_REGS_RD_DATA;
          end
        end

        CSH_REGS_RD_DATA: begin
          regs_rd_state_q <= CSH_REGS_RD_HOLD;
        end

        CSH_REGS_RD_MSIX_REQ: begin
          if (regs_mx_issue_rd) begin
            regs_rd_state_q <= CSH_REGS_RD_MSIX_WAIT;
          end
        end

        CSH_REGS_RD_MSIX_WAIT: begin
          if (regs_mx_rsp_rd) begin
            regs_rd_state_q <= CSH_REGS_RD_HOLD;
          end
        end

        CSH_REGS_RD_HOLD: begin
          if (regs_rd_flushed_q && s_axil_rready) begin
            regs_rd_state_q <= CSH_REGS_RD_IDLE;
          end
        end

        default: begin
          regs_rd_state_q <= CSH_REGS_RD_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (regs_ar_take) begin
      regs_rd_addr_q <= s_axil_araddr;
    end
    if (regs_rd_state_q == CSH_REGS_RD_DATA) begin
      regs_rd_data_q <= regs_rd_value;
    end else if (regs_mx_rsp_rd) begin
      regs_rd_data_q <= irq_msix_rsp_rdata;
    end
  end

  // ----------------------------------------------------------------------------
  // MSI-X flush hold
  // ----------------------------------------------------------------------------
  // The read waits until as many messages have completed since its arrival as
  // were outstanding when it arrived. The counts are compared as distances
  // from the arrival value, so the 8-bit wrap needs no special case.
  wire [CSH_MSIX_CNT_W-1:0] regs_rd_progress = dma_msix_done - regs_rd_base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rd_base_q    <= {CSH_MSIX_CNT_W{1'b0}};
      regs_rd_need_q    <= {CSH_MSIX_CNT_W{1'b0}};
      regs_rd_flushed_q <= 1'b0;
    end else if (regs_ar_take) begin
      regs_rd_base_q    <= dma_msix_done;
      regs_rd_need_q    <= dma_msix_issued - dma_msix_done;
      regs_rd_flushed_q <= 1'b0;
    end else if ((regs_rd_state_q != CSH_REGS_RD_IDLE) && (regs_rd_progress >= regs_rd_need_q)) begin
      regs_rd_flushed_q <= 1'b1;
    end
  end

  assign s_axil_rvalid = (regs_rd_state_q == CSH_REGS_RD_HOLD) && regs_rd_flushed_q;
  assign s_axil_rdata  = regs_rd_data_q;
  assign s_axil_rresp  = RESP_OKAY;

  // ----------------------------------------------------------------------------
  // Register and doorbell requests
  // ----------------------------------------------------------------------------
  assign regs_wr_reg   = regs_wr_take_reg;
  assign regs_wr_word  = regs_aw_addr_q[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  assign regs_wr_data  = regs_w_data_q;
  assign regs_rd_word  = regs_rd_addr_q[CSH_BAR0_AW-1:CSH_REGS_WORD_LSB];
  assign regs_db_start = regs_wr_take_db;
  assign regs_db_is_sq = !regs_aw_addr_q[CSH_BAR0_DB_CQ_BIT];
  assign regs_db_index = regs_aw_addr_q[CSH_BAR0_DB_IDX_LSB+:CSH_QID_W];
  assign regs_db_value = regs_w_data_q;

endmodule
