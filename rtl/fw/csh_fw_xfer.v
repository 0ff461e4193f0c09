// ============================================================================
// csh_fw_xfer.v
// Firmware completions, DMA requests and DMA returns
// ============================================================================

module csh_fw_xfer (
  clk,
  rst_n,
  fw_bus_acc,
  fw_bus_write,
  fw_bus_addr,
  fw_bus_wdata,
  fw_bus_wr,
  fw_xfer_hold,
  fw_xfer_rdata,
  fw_xfer_ret_nonempty,
  fw_cpl_valid,
  fw_cpl_ready,
  fw_cpl_ctx,
  fw_cpl_status,
  fw_cpl_dw0,
  fw_cpl_dw1,
  fw_cpl_nreq,
  cmd_fw_stray_valid,
  cmd_fw_stray_ctx,
  fw_dma_valid,
  fw_dma_ready,
  fw_dma_ctx,
  fw_dma_chunk,
  fw_dma_total_len,
  fw_dma_nbytes,
  fw_dma_buf_addr,
  fw_dma_dir,
  cmd_dmaret_valid,
  cmd_dmaret_ready,
  cmd_dmaret_ctx,
  cmd_dmaret_chunk,
  cmd_dmaret_status
);

  `include "csh_params.vh"
  `include "csh_apb_map.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_fw_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire fw_bus_acc;
  input wire fw_bus_write;
  input wire [CSH_APB_AW-1:2] fw_bus_addr;
  input wire [CSH_REG_W-1:0] fw_bus_wdata;
  input wire fw_bus_wr;
  output wire fw_xfer_hold;
  output wire [CSH_REG_W-1:0] fw_xfer_rdata;
  output wire fw_xfer_ret_nonempty;

  output wire fw_cpl_valid;
  input wire fw_cpl_ready;
  output wire [CSH_CTX_W-1:0] fw_cpl_ctx;
  output wire [CSH_STATUS_W-1:0] fw_cpl_status;
  output wire [CSH_DW_W-1:0] fw_cpl_dw0;
  output wire [CSH_DW_W-1:0] fw_cpl_dw1;
  output wire [CSH_SLOTCNT_W-1:0] fw_cpl_nreq;
  input wire cmd_fw_stray_valid;
  input wire [CSH_CTX_W-1:0] cmd_fw_stray_ctx;

  output wire fw_dma_valid;
  input wire fw_dma_ready;
  output wire [CSH_CTX_W-1:0] fw_dma_ctx;
  output wire [CSH_CHUNK_W-1:0] fw_dma_chunk;
  output wire [CSH_XFER_W-1:0] fw_dma_total_len;
  output wire [CSH_CHUNK_LEN_W-1:0] fw_dma_nbytes;
  output wire [CSH_BUF_AW-1:0] fw_dma_buf_addr;
  output wire fw_dma_dir;

  input wire cmd_dmaret_valid;
  output wire cmd_dmaret_ready;
  input wire [CSH_CTX_W-1:0] cmd_dmaret_ctx;
  input wire [CSH_CHUNK_W-1:0] cmd_dmaret_chunk;
  input wire [CSH_STATUS_W-1:0] cmd_dmaret_status;

  localparam WORD_W = CSH_APB_AW - 2;
  localparam BUF_LSB = CSH_CHUNK_SHIFT;
  localparam BUF_PG_W = CSH_BUF_AW - BUF_LSB;
  localparam RET_W = CSH_FW_RET_W;

  localparam [CSH_FW_RET_CNT_W-1:0] RET_FULL = CSH_FW_RET_DEPTH;

  // ----------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------
  wire [WORD_W-1:0] fw_xfer_word = fw_bus_addr[CSH_APB_AW-1:2];

  wire fw_xfer_hit_cpl_ctx = (fw_xfer_word == CSH_APB_FWCPL_CTX[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_cpl_status = (fw_xfer_word == CSH_APB_FWCPL_STATUS[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_cpl_dw0 = (fw_xfer_word == CSH_APB_FWCPL_DW0[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_cpl_dw1 = (fw_xfer_word == CSH_APB_FWCPL_DW1[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_cpl_ndma = (fw_xfer_word == CSH_APB_FWCPL_NDMA[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_cpl_ctrl = (fw_xfer_word == CSH_APB_FWCPL_CTRL[CSH_APB_AW-1:2]);

  wire fw_xfer_hit_dma_ctx = (fw_xfer_word == CSH_APB_FWDMA_CTX[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_dma_total = (fw_xfer_word == CSH_APB_FWDMA_TOTAL[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_dma_chunk = (fw_xfer_word == CSH_APB_FWDMA_CHUNK[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_dma_bytes = (fw_xfer_word == CSH_APB_FWDMA_BYTES[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_dma_buf = (fw_xfer_word == CSH_APB_FWDMA_BUFADDR[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_dma_dir = (fw_xfer_word == CSH_APB_FWDMA_DIR[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_dma_ctrl = (fw_xfer_word == CSH_APB_FWDMA_CTRL[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_ret_count = (fw_xfer_word == CSH_APB_FWDMA_RET_COUNT[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_ret = (fw_xfer_word == CSH_APB_FWDMA_RET[CSH_APB_AW-1:2]);
  wire fw_xfer_hit_ret_pop = (fw_xfer_word == CSH_APB_FWDMA_RET_POP[CSH_APB_AW-1:2]);

  wire fw_xfer_hit_cpl = fw_xfer_hit_cpl_ctx || fw_xfer_hit_cpl_status || fw_xfer_hit_cpl_dw0 ||
                         fw_xfer_hit_cpl_dw1 || fw_xfer_hit_cpl_ndma || fw_xfer_hit_cpl_ctrl;

  // ----------------------------------------------------------------------------
  // Firmware completion
  // ----------------------------------------------------------------------------
  reg fw_xfer_cpl_valid_q;
  reg [CSH_CTX_W-1:0] fw_xfer_cpl_ctx_q;
  reg [CSH_STATUS_W-1:0] fw_xfer_cpl_status_q;
  reg [CSH_DW_W-1:0] fw_xfer_cpl_dw0_q;
  reg [CSH_DW_W-1:0] fw_xfer_cpl_dw1_q;
  reg [CSH_SLOTCNT_W-1:0] fw_xfer_cpl_ndma_q;
  reg [CSH_CTX_W-1:0] fw_xfer_drop_ctx_q;

  // The completion registers are the payload, so firmware waits on any write
  // to them until the previous completion was taken. A second GO is then
  // accepted rather than lost.
  wire fw_xfer_cpl_hold = fw_bus_acc && fw_bus_write && fw_xfer_hit_cpl && fw_xfer_cpl_valid_q;
  wire fw_xfer_cpl_go = fw_bus_wr && fw_xfer_hit_cpl_ctrl && fw_bus_wdata[CSH_APB_FWCPL_GO_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_xfer_cpl_valid_q  <= 1'b0;
      fw_xfer_cpl_ctx_q    <= {CSH_CTX_W{1'b0}};
      fw_xfer_cpl_status_q <= {CSH_STATUS_W{1'b0}};
      fw_xfer_cpl_dw0_q    <= {CSH_DW_W{1'b0}};
      fw_xfer_cpl_dw1_q    <= {CSH_DW_W{1'b0}};
      fw_xfer_cpl_ndma_q   <= {CSH_SLOTCNT_W{1'b0}};
      fw_xfer_drop_ctx_q   <= {CSH_CTX_W{1'b0}};
    end else begin
      if (fw_xfer_cpl_go) begin
        fw_xfer_cpl_valid_q <= 1'b1;
      end else if (fw_cpl_ready) begin
        fw_xfer_cpl_valid_q <= 1'b0;
      end

      if (fw_bus_wr && fw_xfer_hit_cpl_ctx) begin
        fw_xfer_cpl_ctx_q <= fw_bus_wdata[CSH_APB_FWCPL_CTX_LSB+:CSH_CTX_W];
      end
      if (fw_bus_wr && fw_xfer_hit_cpl_status) begin
        fw_xfer_cpl_status_q <= fw_bus_wdata[CSH_APB_FWCPL_STATUS_LSB+:CSH_STATUS_W];
      end
      if (fw_bus_wr && fw_xfer_hit_cpl_dw0) begin
        fw_xfer_cpl_dw0_q <= fw_bus_wdata;
      end
      if (fw_bus_wr && fw_xfer_hit_cpl_dw1) begin
        fw_xfer_cpl_dw1_q <= fw_bus_wdata;
      end
      if (fw_bus_wr && fw_xfer_hit_cpl_ndma) begin
        fw_xfer_cpl_ndma_q <= fw_bus_wdata[CSH_APB_FWCPL_NDMA_LSB+:CSH_SLOTCNT_W];
      end

      if (cmd_fw_stray_valid) begin
        fw_xfer_drop_ctx_q <= cmd_fw_stray_ctx;
      end
    end
  end

  assign fw_cpl_valid  = fw_xfer_cpl_valid_q;
  assign fw_cpl_ctx    = fw_xfer_cpl_ctx_q;
  assign fw_cpl_status = fw_xfer_cpl_status_q;
  assign fw_cpl_dw0    = fw_xfer_cpl_dw0_q;
  assign fw_cpl_dw1    = fw_xfer_cpl_dw1_q;
  assign fw_cpl_nreq   = fw_xfer_cpl_ndma_q;

  // ----------------------------------------------------------------------------
  // Firmware DMA operands
  // ----------------------------------------------------------------------------
  reg [      CSH_CTX_W-1:0] fw_xfer_dma_ctx_q;
  reg [     CSH_XFER_W-1:0] fw_xfer_dma_total_q;
  reg [    CSH_CHUNK_W-1:0] fw_xfer_dma_chunk_q;
  reg [CSH_CHUNK_LEN_W-1:0] fw_xfer_dma_bytes_q;
  reg [       BUF_PG_W-1:0] fw_xfer_dma_buf_q;
  reg                       fw_xfer_dma_dir_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_xfer_dma_ctx_q   <= {CSH_CTX_W{1'b0}};
      fw_xfer_dma_total_q <= {CSH_XFER_W{1'b0}};
      fw_xfer_dma_chunk_q <= {CSH_CHUNK_W{1'b0}};
      fw_xfer_dma_bytes_q <= {CSH_CHUNK_LEN_W{1'b0}};
      fw_xfer_dma_buf_q   <= {BUF_PG_W{1'b0}};
      fw_xfer_dma_dir_q   <= 1'b0;
    end else if (fw_bus_wr) begin
      if (fw_xfer_hit_dma_ctx) begin
        fw_xfer_dma_ctx_q <= fw_bus_wdata[CSH_APB_FWDMA_CTX_LSB+:CSH_CTX_W];
      end
      if (fw_xfer_hit_dma_total) begin
        fw_xfer_dma_total_q <= fw_bus_wdata[CSH_APB_FWDMA_TOTAL_LSB+:CSH_XFER_W];
      end
      if (fw_xfer_hit_dma_chunk) begin
        fw_xfer_dma_chunk_q <= fw_bus_wdata[CSH_APB_FWDMA_CHUNK_LSB+:CSH_CHUNK_W];
      end
      if (fw_xfer_hit_dma_bytes) begin
        fw_xfer_dma_bytes_q <= fw_bus_wdata[CSH_APB_FWDMA_BYTES_LSB+:CSH_CHUNK_LEN_W];
      end
      if (fw_xfer_hit_dma_buf) begin
        fw_xfer_dma_buf_q <= fw_bus_wdata[CSH_BUF_AW-1:BUF_LSB];
      end
      if (fw_xfer_hit_dma_dir) begin
        fw_xfer_dma_dir_q <= fw_bus_wdata[CSH_APB_FWDMA_DIR_LSB];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Firmware DMA request
  // ----------------------------------------------------------------------------
  // Requests are counted until their return is popped, so the return FIFO
  // always has room for every request in flight.
  reg fw_xfer_req_valid_q;
  reg [CSH_CTX_W-1:0] fw_xfer_req_ctx_q;
  reg [CSH_XFER_W-1:0] fw_xfer_req_total_q;
  reg [CSH_CHUNK_W-1:0] fw_xfer_req_chunk_q;
  reg [CSH_CHUNK_LEN_W-1:0] fw_xfer_req_bytes_q;
  reg [BUF_PG_W-1:0] fw_xfer_req_buf_q;
  reg fw_xfer_req_dir_q;
  reg [CSH_FW_RET_CNT_W-1:0] fw_xfer_dma_out_q;

  wire fw_xfer_dma_full = (fw_xfer_dma_out_q == RET_FULL);
  wire fw_xfer_dma_busy = fw_xfer_req_valid_q || fw_xfer_dma_full;
  wire fw_xfer_dma_go = fw_bus_wr && fw_xfer_hit_dma_ctrl && fw_bus_wdata[CSH_APB_FWDMA_GO_LSB] && !fw_xfer_dma_busy;
  wire fw_xfer_dma_take = fw_xfer_req_valid_q && fw_dma_ready;

  reg [CSH_FW_RET_CNT_W-1:0] fw_xfer_ret_count_q;
  wire fw_xfer_ret_pop = fw_bus_wr && fw_xfer_hit_ret_pop && fw_bus_wdata[CSH_APB_FWDMA_RET_POP_LSB] &&
                         (fw_xfer_ret_count_q != {CSH_FW_RET_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_xfer_req_valid_q <= 1'b0;
      fw_xfer_dma_out_q   <= {CSH_FW_RET_CNT_W{1'b0}};
    end else begin
      if (fw_xfer_dma_go) begin
        fw_xfer_req_valid_q <= 1'b1;
      end else if (fw_xfer_dma_take) begin
        fw_xfer_req_valid_q <= 1'b0;
      end

      if (fw_xfer_dma_take && !fw_xfer_ret_pop) begin
        fw_xfer_dma_out_q <= fw_xfer_dma_out_q + 1'b1;
      end else if (fw_xfer_ret_pop && !fw_xfer_dma_take) begin
        fw_xfer_dma_out_q <= fw_xfer_dma_out_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fw_xfer_dma_go) begin
      fw_xfer_req_ctx_q   <= fw_xfer_dma_ctx_q;
      fw_xfer_req_total_q <= fw_xfer_dma_total_q;
      fw_xfer_req_chunk_q <= fw_xfer_dma_chunk_q;
      fw_xfer_req_bytes_q <= fw_xfer_dma_bytes_q;
      fw_xfer_req_buf_q   <= fw_xfer_dma_buf_q;
      fw_xfer_req_dir_q   <= fw_xfer_dma_dir_q;
    end
  end

  assign fw_dma_valid     = fw_xfer_req_valid_q;
  assign fw_dma_ctx       = fw_xfer_req_ctx_q;
  assign fw_dma_chunk     = fw_xfer_req_chunk_q;
  assign fw_dma_total_len = fw_xfer_req_total_q;
  assign fw_dma_nbytes    = fw_xfer_req_bytes_q;
  assign fw_dma_buf_addr  = {fw_xfer_req_buf_q, {BUF_LSB{1'b0}}};
  assign fw_dma_dir       = fw_xfer_req_dir_q;

  // ----------------------------------------------------------------------------
  // Return FIFO
  // ----------------------------------------------------------------------------
  reg  [CSH_FW_RET_PTR_W-1:0] fw_xfer_ret_head_q;
  reg  [CSH_FW_RET_PTR_W-1:0] fw_xfer_ret_tail_q;

  reg                         fw_xfer_live_q;

  wire                        fw_xfer_ret_empty = (fw_xfer_ret_count_q == {CSH_FW_RET_CNT_W{1'b0}});
  wire                        fw_xfer_ret_full = (fw_xfer_ret_count_q == RET_FULL);
  wire                        fw_xfer_ret_open = fw_xfer_live_q && !fw_xfer_ret_full;
  wire                        fw_xfer_ret_push = cmd_dmaret_valid && fw_xfer_ret_open;

  // Returns are refused while in reset, as every other port is
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_xfer_live_q <= 1'b0;
    end else begin
      fw_xfer_live_q <= 1'b1;
    end
  end

  assign cmd_dmaret_ready     = fw_xfer_ret_open;
  assign fw_xfer_ret_nonempty = !fw_xfer_ret_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_xfer_ret_head_q  <= {CSH_FW_RET_PTR_W{1'b0}};
      fw_xfer_ret_tail_q  <= {CSH_FW_RET_PTR_W{1'b0}};
      fw_xfer_ret_count_q <= {CSH_FW_RET_CNT_W{1'b0}};
    end else begin
      if (fw_xfer_ret_push) begin
        fw_xfer_ret_tail_q <= fw_xfer_ret_tail_q + 1'b1;
      end

      if (fw_xfer_ret_pop) begin
        fw_xfer_ret_head_q <= fw_xfer_ret_head_q + 1'b1;
      end

      if (fw_xfer_ret_push && !fw_xfer_ret_pop) begin
        fw_xfer_ret_count_q <= fw_xfer_ret_count_q + 1'b1;
      end else if (fw_xfer_ret_pop && !fw_xfer_ret_push) begin
        fw_xfer_ret_count_q <= fw_xfer_ret_count_q - 1'b1;
      end
    end
  end

  wire [      RET_W-1:0] fw_xfer_ret_wdata = {cmd_dmaret_status, cmd_dmaret_chunk, cmd_dmaret_ctx};
  wire [      RET_W-1:0] fw_xfer_ret_rdata;

  reg  [CSH_FW_RD_W-1:0] fw_xfer_rd_state_q;
  reg  [      RET_W-1:0] fw_xfer_rd_data_q;

  wire                   fw_xfer_rd_want = fw_bus_acc && !fw_bus_write && fw_xfer_hit_ret && !fw_xfer_ret_empty;
  wire                   fw_xfer_rd_go = fw_xfer_rd_want && (fw_xfer_rd_state_q == CSH_FW_RD_IDLE);

  csh_ram_1r1w #(
    .DEPTH(CSH_FW_RET_DEPTH),
    .WIDTH(RET_W),
    .SHAPE(CSH_SHAPE_RF_32X46)
  ) u_ret_ram (
    .clk      (clk),
    .ram_ren  (fw_xfer_rd_go),
    .ram_raddr(fw_xfer_ret_head_q),
    .ram_rdata(fw_xfer_ret_rdata),
    .ram_wen  (fw_xfer_ret_push),
    .ram_waddr(fw_xfer_ret_tail_q),
    .ram_wdata(fw_xfer_ret_wdata),
    .ram_wmask({RET_W{1'b1}})
  );

  // ----------------------------------------------------------------------------
  // Return read
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_xfer_rd_state_q <= CSH_FW_RD_IDLE;
      fw_xfer_rd_data_q  <= {RET_W{1'b0}};
    end else begin
      case (fw_xfer_rd_state_q)
        CSH_FW_RD_IDLE: begin
          if (fw_xfer_rd_go) begin
            fw_xfer_rd_state_q <= CSH_FW_RD_DATA;
          end
        end

        CSH_FW_RD_DATA: begin
          fw_xfer_rd_data_q  <= fw_xfer_ret_rdata;
          fw_xfer_rd_state_q <= CSH_FW_RD_DONE;
        end

        CSH_FW_RD_DONE: begin
          fw_xfer_rd_state_q <= CSH_FW_RD_IDLE;
        end

        default: begin
          fw_xfer_rd_state_q <= CSH_FW_RD_IDLE;
        end
      endcase
    end
  end

  wire fw_xfer_rd_hold = fw_xfer_rd_want && (fw_xfer_rd_state_q != CSH_FW_RD_DONE);

  assign fw_xfer_hold = fw_xfer_cpl_hold || fw_xfer_rd_hold;

  // ----------------------------------------------------------------------------
  // Read data
  // ----------------------------------------------------------------------------
  reg [CSH_REG_W-1:0] fw_xfer_rdata_c;

  always @(*) begin
    fw_xfer_rdata_c = {CSH_REG_W{1'b0}};
    if (fw_xfer_hit_cpl_ctx) begin
      fw_xfer_rdata_c[CSH_APB_FWCPL_CTX_LSB+:CSH_CTX_W] = fw_xfer_cpl_ctx_q;
    end
    if (fw_xfer_hit_cpl_status) begin
      fw_xfer_rdata_c[CSH_APB_FWCPL_STATUS_LSB+:CSH_STATUS_W] = fw_xfer_cpl_status_q;
    end
    if (fw_xfer_hit_cpl_dw0) begin
      fw_xfer_rdata_c = fw_xfer_cpl_dw0_q;
    end
    if (fw_xfer_hit_cpl_dw1) begin
      fw_xfer_rdata_c = fw_xfer_cpl_dw1_q;
    end
    if (fw_xfer_hit_cpl_ndma) begin
      fw_xfer_rdata_c[CSH_APB_FWCPL_NDMA_LSB+:CSH_SLOTCNT_W] = fw_xfer_cpl_ndma_q;
    end
    if (fw_xfer_hit_cpl_ctrl) begin
      fw_xfer_rdata_c[CSH_APB_FWCPL_GO_LSB]                  = fw_xfer_cpl_valid_q;
      fw_xfer_rdata_c[CSH_APB_FWCPL_DROP_CTX_LSB+:CSH_CTX_W] = fw_xfer_drop_ctx_q;
    end
    if (fw_xfer_hit_dma_ctx) begin
      fw_xfer_rdata_c[CSH_APB_FWDMA_CTX_LSB+:CSH_CTX_W] = fw_xfer_dma_ctx_q;
    end
    if (fw_xfer_hit_dma_total) begin
      fw_xfer_rdata_c[CSH_APB_FWDMA_TOTAL_LSB+:CSH_XFER_W] = fw_xfer_dma_total_q;
    end
    if (fw_xfer_hit_dma_chunk) begin
      fw_xfer_rdata_c[CSH_APB_FWDMA_CHUNK_LSB+:CSH_CHUNK_W] = fw_xfer_dma_chunk_q;
    end
    if (fw_xfer_hit_dma_bytes) begin
      fw_xfer_rdata_c[CSH_APB_FWDMA_BYTES_LSB+:CSH_CHUNK_LEN_W] = fw_xfer_dma_bytes_q;
    end
    if (fw_xfer_hit_dma_buf) begin
      fw_xfer_rdata_c[CSH_BUF_AW-1:BUF_LSB] = fw_xfer_dma_buf_q;
    end
    if (fw_xfer_hit_dma_dir) begin
      fw_xfer_rdata_c[CSH_APB_FWDMA_DIR_LSB] = fw_xfer_dma_dir_q;
    end
    if (fw_xfer_hit_dma_ctrl) begin
      fw_xfer_rdata_c[CSH_APB_FWDMA_GO_LSB] = fw_xfer_dma_busy;
    end
    if (fw_xfer_hit_ret_count) begin
      fw_xfer_rdata_c[CSH_APB_FWDMA_RET_COUNT_LSB+:CSH_FW_RET_CNT_W] = fw_xfer_ret_count_q;
    end
    if (fw_xfer_hit_ret && (fw_xfer_rd_state_q == CSH_FW_RD_DONE)) begin
      fw_xfer_rdata_c[CSH_APB_FWDMA_RET_CTX_LSB+:CSH_CTX_W] = fw_xfer_rd_data_q[CSH_CTX_W-1:0];
      fw_xfer_rdata_c[CSH_APB_FWDMA_RET_CHUNK_LSB+:CSH_CHUNK_W] = fw_xfer_rd_data_q[CSH_CTX_W+:CSH_CHUNK_W];
      fw_xfer_rdata_c[CSH_APB_FWDMA_RET_STATUS_LSB+:CSH_STATUS_W] =
          fw_xfer_rd_data_q[CSH_CTX_W+CSH_CHUNK_W+:CSH_STATUS_W];
    end
  end

  assign fw_xfer_rdata = fw_xfer_rdata_c;

endmodule
