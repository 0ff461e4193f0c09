// ============================================================================
// csh_dma_ret.v
// Chunk steering, return and error arbiters of both movers
// ============================================================================

module csh_dma_ret (
  clk,
  rst_n,
  prp_chunk_valid,
  prp_chunk_ready,
  prp_chunk_dir,
  dma_rd_chunk_valid,
  dma_rd_chunk_ready,
  dma_wr_chunk_valid,
  dma_wr_chunk_ready,
  dma_rd_ret_valid,
  dma_rd_ret_ready,
  dma_rd_ret_ctx,
  dma_rd_ret_chunk,
  dma_rd_ret_buf_addr,
  dma_rd_ret_fw,
  dma_rd_ret_status,
  dma_wr_ret_valid,
  dma_wr_ret_ready,
  dma_wr_ret_ctx,
  dma_wr_ret_chunk,
  dma_wr_ret_buf_addr,
  dma_wr_ret_fw,
  dma_wr_ret_status,
  dma_rd_err_valid,
  dma_rd_err_ready,
  dma_rd_err_kind,
  dma_rd_err_addr,
  dma_rd_err_ctx,
  dma_rd_err_resp,
  dma_wr_err_valid,
  dma_wr_err_ready,
  dma_wr_err_kind,
  dma_wr_err_addr,
  dma_wr_err_ctx,
  dma_wr_err_resp,
  dma_rd_idle,
  dma_wr_idle,
  dma_ret_valid,
  dma_ret_ready,
  dma_ret_ctx,
  dma_ret_chunk,
  dma_ret_dir,
  dma_ret_buf_addr,
  dma_ret_fw,
  dma_ret_status,
  dma_err_valid,
  dma_err_kind,
  dma_err_addr,
  dma_err_ctx,
  dma_err_resp,
  dma_idle
);

  `include "csh_params.vh"
  `include "csh_msg.vh"

  input wire clk;
  input wire rst_n;

  input wire prp_chunk_valid;
  output wire prp_chunk_ready;
  input wire prp_chunk_dir;
  output wire dma_rd_chunk_valid;
  input wire dma_rd_chunk_ready;
  output wire dma_wr_chunk_valid;
  input wire dma_wr_chunk_ready;

  input wire dma_rd_ret_valid;
  output wire dma_rd_ret_ready;
  input wire [CSH_CTX_W-1:0] dma_rd_ret_ctx;
  input wire [CSH_CHUNK_W-1:0] dma_rd_ret_chunk;
  input wire [CSH_BUF_AW-1:0] dma_rd_ret_buf_addr;
  input wire dma_rd_ret_fw;
  input wire [CSH_STATUS_W-1:0] dma_rd_ret_status;
  input wire dma_wr_ret_valid;
  output wire dma_wr_ret_ready;
  input wire [CSH_CTX_W-1:0] dma_wr_ret_ctx;
  input wire [CSH_CHUNK_W-1:0] dma_wr_ret_chunk;
  input wire [CSH_BUF_AW-1:0] dma_wr_ret_buf_addr;
  input wire dma_wr_ret_fw;
  input wire [CSH_STATUS_W-1:0] dma_wr_ret_status;

  input wire dma_rd_err_valid;
  output wire dma_rd_err_ready;
  input wire [CSH_ERRK_W-1:0] dma_rd_err_kind;
  input wire [CSH_HADDR_W-1:0] dma_rd_err_addr;
  input wire [CSH_CTX_W-1:0] dma_rd_err_ctx;
  input wire [CSH_RESP_W-1:0] dma_rd_err_resp;
  input wire dma_wr_err_valid;
  output wire dma_wr_err_ready;
  input wire [CSH_ERRK_W-1:0] dma_wr_err_kind;
  input wire [CSH_HADDR_W-1:0] dma_wr_err_addr;
  input wire [CSH_CTX_W-1:0] dma_wr_err_ctx;
  input wire [CSH_RESP_W-1:0] dma_wr_err_resp;

  input wire dma_rd_idle;
  input wire dma_wr_idle;

  output wire dma_ret_valid;
  input wire dma_ret_ready;
  output wire [CSH_CTX_W-1:0] dma_ret_ctx;
  output wire [CSH_CHUNK_W-1:0] dma_ret_chunk;
  output wire dma_ret_dir;
  output wire [CSH_BUF_AW-1:0] dma_ret_buf_addr;
  output wire dma_ret_fw;
  output wire [CSH_STATUS_W-1:0] dma_ret_status;
  output wire dma_err_valid;
  output wire [CSH_ERRK_W-1:0] dma_err_kind;
  output wire [CSH_HADDR_W-1:0] dma_err_addr;
  output wire [CSH_CTX_W-1:0] dma_err_ctx;
  output wire [CSH_RESP_W-1:0] dma_err_resp;
  output wire dma_idle;

  // ----------------------------------------------------------------------------
  // Chunk split by direction
  // ----------------------------------------------------------------------------
  assign dma_rd_chunk_valid = prp_chunk_valid && (prp_chunk_dir == CSH_DIR_FROM_HOST);
  assign dma_wr_chunk_valid = prp_chunk_valid && (prp_chunk_dir == CSH_DIR_TO_HOST);
  assign prp_chunk_ready    = (prp_chunk_dir == CSH_DIR_FROM_HOST) ? dma_rd_chunk_ready : dma_wr_chunk_ready;

  // ----------------------------------------------------------------------------
  // Chunk return merge
  // ----------------------------------------------------------------------------
  localparam DMA_RET_W = CSH_CTX_W + CSH_CHUNK_W + 1 + CSH_BUF_AW + 1 + CSH_STATUS_W;

  wire [          1:0] dma_ret_req;
  wire [          1:0] dma_ret_grant;
  wire                 dma_ret_mux_valid;
  wire                 dma_ret_mux_ready;
  wire [DMA_RET_W-1:0] dma_ret_rd_data;
  wire [DMA_RET_W-1:0] dma_ret_wr_data;
  wire [DMA_RET_W-1:0] dma_ret_mux_data;
  wire [DMA_RET_W-1:0] dma_ret_out_data;

  assign dma_ret_req = {dma_wr_ret_valid, dma_rd_ret_valid};
  assign dma_ret_mux_valid = |dma_ret_req;
  assign dma_rd_ret_ready = dma_ret_grant[0] && dma_ret_mux_ready;
  assign dma_wr_ret_ready = dma_ret_grant[1] && dma_ret_mux_ready;

  assign dma_ret_rd_data = {
    dma_rd_ret_ctx, dma_rd_ret_chunk, CSH_DIR_FROM_HOST, dma_rd_ret_buf_addr, dma_rd_ret_fw, dma_rd_ret_status
  };
  assign dma_ret_wr_data = {
    dma_wr_ret_ctx, dma_wr_ret_chunk, CSH_DIR_TO_HOST, dma_wr_ret_buf_addr, dma_wr_ret_fw, dma_wr_ret_status
  };
  assign dma_ret_mux_data = dma_ret_grant[1] ? dma_ret_wr_data : dma_ret_rd_data;

  csh_rr_arb #(
    .NUM(2)
  ) u_ret_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (dma_ret_req),
    .arb_grant (dma_ret_grant),
    .arb_accept(dma_ret_mux_valid && dma_ret_mux_ready)
  );

  csh_skid #(
    .WIDTH(DMA_RET_W)
  ) u_ret_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (dma_ret_mux_valid),
    .in_ready (dma_ret_mux_ready),
    .in_data  (dma_ret_mux_data),
    .out_valid(dma_ret_valid),
    .out_ready(dma_ret_ready),
    .out_data (dma_ret_out_data)
  );

  assign {dma_ret_ctx, dma_ret_chunk, dma_ret_dir, dma_ret_buf_addr, dma_ret_fw, dma_ret_status} = dma_ret_out_data;

  // ----------------------------------------------------------------------------
  // Error capture merge
  // ----------------------------------------------------------------------------
  localparam DMA_ERR_W = CSH_ERRK_W + CSH_HADDR_W + CSH_CTX_W + CSH_RESP_W;

  wire [          1:0] dma_err_req;
  wire [          1:0] dma_err_grant;
  reg                  dma_err_valid_q;
  reg  [DMA_ERR_W-1:0] dma_err_data_q;
  wire [DMA_ERR_W-1:0] dma_err_mux_data;

  assign dma_err_req = {dma_wr_err_valid, dma_rd_err_valid};
  assign dma_rd_err_ready = dma_err_grant[0];
  assign dma_wr_err_ready = dma_err_grant[1];
  assign dma_err_mux_data = dma_err_grant[1] ?
                            {dma_wr_err_kind, dma_wr_err_addr, dma_wr_err_ctx, dma_wr_err_resp} :
                            {dma_rd_err_kind, dma_rd_err_addr, dma_rd_err_ctx, dma_rd_err_resp};

  csh_rr_arb #(
    .NUM(2)
  ) u_err_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (dma_err_req),
    .arb_grant (dma_err_grant),
    .arb_accept(|dma_err_req)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_err_valid_q <= 1'b0;
    end else begin
      dma_err_valid_q <= |dma_err_req;
    end
  end

  always @(posedge clk) begin
    if (|dma_err_req) begin
      dma_err_data_q <= dma_err_mux_data;
    end
  end

  assign dma_err_valid = dma_err_valid_q;
  assign {dma_err_kind, dma_err_addr, dma_err_ctx, dma_err_resp} = dma_err_data_q;

  // ----------------------------------------------------------------------------
  // Idle
  // ----------------------------------------------------------------------------
  assign dma_idle = dma_rd_idle && dma_wr_idle && !dma_ret_valid && !dma_err_valid_q;

endmodule
