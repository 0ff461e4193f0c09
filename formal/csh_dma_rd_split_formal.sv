// ============================================================================
// csh_dma_rd_split_formal.sv
// Read chunk split proof wrapper
// ============================================================================

module csh_dma_rd_split_formal (
    clk,
    dma_rd_chunk_valid,
    dma_rd_chunk_ctx,
    dma_rd_chunk_chunk,
    dma_rd_chunk_buf_addr,
    dma_rd_chunk_nbytes,
    dma_rd_chunk_fw,
    dma_rd_chunk_skip,
    dma_rd_chunk_status,
    dma_rd_chunk_seg0_addr,
    dma_rd_chunk_seg0_len,
    dma_rd_chunk_seg1_addr,
    dma_rd_chunk_req_ready,
    dma_rd_tag_grant_valid,
    dma_rd_tag_grant_entry,
    dma_rd_tag_grant_last,
    dma_rd_land_done_valid,
    dma_rd_land_done_entry,
    dma_rd_land_beat_valid,
    dma_rd_land_beat_entry,
    dma_rd_land_herr_valid,
    dma_rd_land_herr_entry,
    dma_rd_land_bresp_valid,
    dma_rd_land_bresp_entry,
    dma_rd_land_bresp_beats,
    dma_rd_land_bresp_err,
    dma_rd_ret_ready
);

`include "csh_params.vh"
`include "csh_nvme_defs.vh"
`include "csh_dma_rd_defs.vh"

  localparam NUM = CSH_DMA_RD_CHUNKS;
  localparam EW  = CSH_DMA_RD_ENTRY_W;

  input wire clk;
  input wire                        dma_rd_chunk_valid;
  input wire [CSH_CTX_W-1:0]        dma_rd_chunk_ctx;
  input wire [CSH_CHUNK_W-1:0]      dma_rd_chunk_chunk;
  input wire [CSH_BUF_AW-1:0]       dma_rd_chunk_buf_addr;
  input wire [CSH_CHUNK_LEN_W-1:0]  dma_rd_chunk_nbytes;
  input wire                        dma_rd_chunk_fw;
  input wire                        dma_rd_chunk_skip;
  input wire [CSH_STATUS_W-1:0]     dma_rd_chunk_status;
  input wire [CSH_HADDR_W-1:0]      dma_rd_chunk_seg0_addr;
  input wire [CSH_CHUNK_LEN_W-1:0]  dma_rd_chunk_seg0_len;
  input wire [CSH_HADDR_W-1:0]      dma_rd_chunk_seg1_addr;
  input wire                        dma_rd_chunk_req_ready;
  input wire                        dma_rd_tag_grant_valid;
  input wire [EW-1:0]               dma_rd_tag_grant_entry;
  input wire                        dma_rd_tag_grant_last;
  input wire                        dma_rd_land_done_valid;
  input wire [EW-1:0]               dma_rd_land_done_entry;
  input wire                        dma_rd_land_beat_valid;
  input wire [EW-1:0]               dma_rd_land_beat_entry;
  input wire                        dma_rd_land_herr_valid;
  input wire [EW-1:0]               dma_rd_land_herr_entry;
  input wire                        dma_rd_land_bresp_valid;
  input wire [EW-1:0]               dma_rd_land_bresp_entry;
  input wire [CSH_DMA_RD_RUN_W:0]   dma_rd_land_bresp_beats;
  input wire                        dma_rd_land_bresp_err;
  input wire                        dma_rd_ret_ready;

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  // ----------------------------------------------------------------------------
  // Unit under proof
  // ----------------------------------------------------------------------------
  wire                                 dma_rd_chunk_ready;
  wire                                 dma_rd_chunk_req_valid;
  wire [CSH_DMA_RD_REQ_W-1:0]          dma_rd_chunk_req_data;
  wire [NUM*CSH_DMA_RD_PAGE_HI_W-1:0]  dma_rd_chunk_page_flat;
  wire [NUM*CSH_CTX_W-1:0]             dma_rd_chunk_ctx_flat;
  wire                                 dma_rd_chunk_busy_any;
  wire                                 dma_rd_ret_valid;
  wire [CSH_CTX_W-1:0]                 dma_rd_ret_ctx;
  wire [CSH_CHUNK_W-1:0]               dma_rd_ret_chunk;
  wire [CSH_BUF_AW-1:0]                dma_rd_ret_buf_addr;
  wire                                 dma_rd_ret_fw;
  wire [CSH_STATUS_W-1:0]              dma_rd_ret_status;

  csh_dma_rd_chunk u_chunk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dma_rd_run             (rst_n),
      .cmd_ctx_err            ({CSH_NUM_CTX{1'b0}}),
      .dma_rd_chunk_valid     (dma_rd_chunk_valid),
      .dma_rd_chunk_ready     (dma_rd_chunk_ready),
      .dma_rd_chunk_ctx       (dma_rd_chunk_ctx),
      .dma_rd_chunk_chunk     (dma_rd_chunk_chunk),
      .dma_rd_chunk_buf_addr  (dma_rd_chunk_buf_addr),
      .dma_rd_chunk_nbytes    (dma_rd_chunk_nbytes),
      .dma_rd_chunk_fw        (dma_rd_chunk_fw),
      .dma_rd_chunk_skip      (dma_rd_chunk_skip),
      .dma_rd_chunk_status    (dma_rd_chunk_status),
      .dma_rd_chunk_seg0_addr (dma_rd_chunk_seg0_addr),
      .dma_rd_chunk_seg0_len  (dma_rd_chunk_seg0_len),
      .dma_rd_chunk_seg1_addr (dma_rd_chunk_seg1_addr),
      .dma_rd_chunk_req_valid (dma_rd_chunk_req_valid),
      .dma_rd_chunk_req_ready (dma_rd_chunk_req_ready),
      .dma_rd_chunk_req_data  (dma_rd_chunk_req_data),
      .dma_rd_tag_grant_valid (dma_rd_tag_grant_valid),
      .dma_rd_tag_grant_entry (dma_rd_tag_grant_entry),
      .dma_rd_tag_grant_last  (dma_rd_tag_grant_last),
      .dma_rd_land_done_valid (dma_rd_land_done_valid),
      .dma_rd_land_done_entry (dma_rd_land_done_entry),
      .dma_rd_land_beat_valid (dma_rd_land_beat_valid),
      .dma_rd_land_beat_entry (dma_rd_land_beat_entry),
      .dma_rd_land_herr_valid (dma_rd_land_herr_valid),
      .dma_rd_land_herr_entry (dma_rd_land_herr_entry),
      .dma_rd_land_bresp_valid(dma_rd_land_bresp_valid),
      .dma_rd_land_bresp_entry(dma_rd_land_bresp_entry),
      .dma_rd_land_bresp_beats(dma_rd_land_bresp_beats),
      .dma_rd_land_bresp_err  (dma_rd_land_bresp_err),
      .dma_rd_chunk_page_flat (dma_rd_chunk_page_flat),
      .dma_rd_chunk_ctx_flat  (dma_rd_chunk_ctx_flat),
      .dma_rd_chunk_busy_any  (dma_rd_chunk_busy_any),
      .dma_rd_ret_valid       (dma_rd_ret_valid),
      .dma_rd_ret_ready       (dma_rd_ret_ready),
      .dma_rd_ret_ctx         (dma_rd_ret_ctx),
      .dma_rd_ret_chunk       (dma_rd_ret_chunk),
      .dma_rd_ret_buf_addr    (dma_rd_ret_buf_addr),
      .dma_rd_ret_fw          (dma_rd_ret_fw),
      .dma_rd_ret_status      (dma_rd_ret_status)
  );

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  logic [3:0] steps_q;

  always_ff @(posedge clk) begin
    if (u_chunk.dma_rd_chunk_load) begin
      steps_q <= 4'd0;
    end else if (u_chunk.dma_rd_split_step && (steps_q != 4'hf)) begin
      steps_q <= steps_q + 4'd1;
    end
  end

  wire last_step = rst_n && u_chunk.dma_rd_split_step && u_chunk.dma_rd_split_chunk_end;

  c_split_two_segments :
  cover property (@(posedge clk) last_step && (steps_q >= 4'd2) &&
      (u_chunk.u_csh_dma_rd_split_props.seg0_len_q != 13'd0) &&
      (u_chunk.u_csh_dma_rd_split_props.seg0_len_q < u_chunk.u_csh_dma_rd_split_props.nbytes_q));

  c_split_full_page :
  cover property (@(posedge clk) last_step && (u_chunk.u_csh_dma_rd_split_props.nbytes_q == 13'd4096));

  c_split_next_chunk :
  cover property (@(posedge clk) rst_n && u_chunk.dma_rd_chunk_load && u_chunk.dma_rd_split_valid_s1);

endmodule
