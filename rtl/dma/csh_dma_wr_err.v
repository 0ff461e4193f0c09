// ============================================================================
// csh_dma_wr_err.v
// Host and buffer error event queues
// ============================================================================

module csh_dma_wr_err (
  clk,
  rst_n,
  wresp_valid,
  wresp_err,
  wresp_kind,
  wresp_addr,
  wresp_resp,
  host_err_ctx,
  wresp_room,
  rd_err_valid,
  rd_err_addr,
  rd_err_ctx,
  rd_err_resp,
  rd_err_room,
  dma_wr_err_valid,
  dma_wr_err_ready,
  dma_wr_err_kind,
  dma_wr_err_addr,
  dma_wr_err_ctx,
  dma_wr_err_resp,
  err_idle
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_dma_wr_defs.vh"
  `include "csh_clog2.vh"

  localparam ERR_CW = csh_clog2(CSH_DMA_WR_ERR_DEPTH + 1);
  localparam ERR_W = CSH_ERRK_W + CSH_HADDR_W + CSH_CTX_W + CSH_RESP_W;

  localparam integer ERR_FULL_INT = CSH_DMA_WR_ERR_DEPTH;
  localparam [ERR_CW-1:0] ERR_FULL = ERR_FULL_INT[ERR_CW-1:0];

  input wire clk;
  input wire rst_n;
  input wire wresp_valid;
  input wire wresp_err;
  input wire [CSH_DMA_WR_KIND_W-1:0] wresp_kind;
  input wire [CSH_HADDR_W-1:0] wresp_addr;
  input wire [CSH_RESP_W-1:0] wresp_resp;
  input wire [CSH_CTX_W-1:0] host_err_ctx;
  output wire wresp_room;
  input wire rd_err_valid;
  input wire [CSH_BUF_AW-1:0] rd_err_addr;
  input wire [CSH_CTX_W-1:0] rd_err_ctx;
  input wire [CSH_RESP_W-1:0] rd_err_resp;
  output wire rd_err_room;
  output wire dma_wr_err_valid;
  input wire dma_wr_err_ready;
  output wire [CSH_ERRK_W-1:0] dma_wr_err_kind;
  output wire [CSH_HADDR_W-1:0] dma_wr_err_addr;
  output wire [CSH_CTX_W-1:0] dma_wr_err_ctx;
  output wire [CSH_RESP_W-1:0] dma_wr_err_resp;
  output wire err_idle;

  // ----------------------------------------------------------------------------
  // Error events
  // ----------------------------------------------------------------------------
  // Host and buffer errors queue apart, so both can be taken in one cycle.
  // A full queue holds off BREADY or the realigner step, and no event is lost.
  wire [    ERR_CW-1:0] host_err_count;
  wire [    ERR_CW-1:0] rd_err_count;
  wire                  host_err_push = wresp_valid && wresp_err;
  wire                  host_err_in_ready;
  wire                  rd_err_in_ready;
  wire [CSH_ERRK_W-1:0] host_err_kind;
  wire [     ERR_W-1:0] host_err_in;
  wire [     ERR_W-1:0] rd_err_in;

  assign host_err_kind = (wresp_kind == CSH_DMA_WR_KIND_CQE)  ? CSH_ERRK_CQ_WRITE :
                         (wresp_kind == CSH_DMA_WR_KIND_MSIX) ? CSH_ERRK_MSIX_WRITE :
                         CSH_ERRK_DATA_WRITE;
  assign host_err_in = {host_err_kind, wresp_addr, host_err_ctx, wresp_resp};
  assign rd_err_in = {CSH_ERRK_BUF_READ, {(CSH_HADDR_W - CSH_BUF_AW) {1'b0}}, rd_err_addr, rd_err_ctx, rd_err_resp};

  assign wresp_room = (host_err_count != ERR_FULL);
  assign rd_err_room = (rd_err_count != ERR_FULL);

  wire             host_err_valid;
  wire             host_err_pop;
  wire [ERR_W-1:0] host_err_head;
  wire             rd_err_q_valid;
  wire             rd_err_pop;
  wire [ERR_W-1:0] rd_err_head;

  csh_fifo #(
    .WIDTH(ERR_W),
    .DEPTH(CSH_DMA_WR_ERR_DEPTH)
  ) u_host_err_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (host_err_push && host_err_in_ready),
    .in_ready  (host_err_in_ready),
    .in_data   (host_err_in),
    .out_valid (host_err_valid),
    .out_ready (host_err_pop),
    .out_data  (host_err_head),
    .fifo_count(host_err_count)
  );

  csh_fifo #(
    .WIDTH(ERR_W),
    .DEPTH(CSH_DMA_WR_ERR_DEPTH)
  ) u_rd_err_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (rd_err_valid && rd_err_in_ready),
    .in_ready  (rd_err_in_ready),
    .in_data   (rd_err_in),
    .out_valid (rd_err_q_valid),
    .out_ready (rd_err_pop),
    .out_data  (rd_err_head),
    .fifo_count(rd_err_count)
  );

  reg              err_valid_q;
  reg  [ERR_W-1:0] err_data_q;
  reg              err_prefer_buf_q;

  wire             err_free = !err_valid_q || dma_wr_err_ready;
  wire             err_take_buf = rd_err_q_valid && (!host_err_valid || err_prefer_buf_q);

  assign host_err_pop = err_free && host_err_valid && !err_take_buf;
  assign rd_err_pop   = err_free && err_take_buf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q      <= 1'b0;
      err_prefer_buf_q <= 1'b0;
    end else begin
      if (err_free) begin
        err_valid_q <= host_err_valid || rd_err_q_valid;
      end
      if (host_err_pop) begin
        err_prefer_buf_q <= 1'b1;
      end else if (rd_err_pop) begin
        err_prefer_buf_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (host_err_pop) begin
      err_data_q <= host_err_head;
    end else if (rd_err_pop) begin
      err_data_q <= rd_err_head;
    end
  end

  assign dma_wr_err_valid = err_valid_q;
  assign {dma_wr_err_kind, dma_wr_err_addr, dma_wr_err_ctx, dma_wr_err_resp} = err_data_q;

  assign err_idle = !host_err_valid && !rd_err_q_valid && !err_valid_q;

endmodule
