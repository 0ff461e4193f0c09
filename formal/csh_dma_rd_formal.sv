// ============================================================================
// csh_dma_rd_formal.sv
// Read tag proof wrapper and environment rules
// ============================================================================

module csh_dma_rd_formal (
    input logic         clk,
    input logic         fetch_hrd_valid,
    input logic [63:0]  fetch_hrd_addr,
    input logic [4:0]   fetch_hrd_beats,
    input logic [9:0]   fetch_hrd_cookie,
    input logic         prp_hrd_valid,
    input logic [63:0]  prp_hrd_addr,
    input logic [4:0]   prp_hrd_beats,
    input logic [9:0]   prp_hrd_cookie,
    input logic         chunk_req_valid,
    input logic [111:0] chunk_req_data,
    input logic         land_free_valid,
    input logic [4:0]   land_free_tag,
    input logic         m_axi_host_arready
);

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  // ----------------------------------------------------------------------------
  // Unit under proof
  // ----------------------------------------------------------------------------
  wire         fetch_hrd_ready;
  wire         prp_hrd_ready;
  wire         chunk_req_ready;
  wire         grant_valid;
  wire [2:0]   grant_entry;
  wire         grant_last;
  wire         row_wen;
  wire [4:0]   row_waddr;
  wire [86:0]  row_wdata;
  wire [95:0]  rot_flat;
  wire [63:0]  dest_flat;
  wire [31:0]  tag_busy;
  wire [5:0]   data_count;
  wire         arvalid;
  wire [4:0]   arid;
  wire [63:0]  araddr;
  wire [7:0]   arlen;
  wire [2:0]   arsize;
  wire [1:0]   arburst;

  csh_dma_rd_tag u_tag (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dma_rd_run            (rst_n),
      .fetch_hrd_valid       (fetch_hrd_valid),
      .fetch_hrd_ready       (fetch_hrd_ready),
      .fetch_hrd_addr        (fetch_hrd_addr),
      .fetch_hrd_beats       (fetch_hrd_beats),
      .fetch_hrd_cookie      (fetch_hrd_cookie),
      .prp_hrd_valid         (prp_hrd_valid),
      .prp_hrd_ready         (prp_hrd_ready),
      .prp_hrd_addr          (prp_hrd_addr),
      .prp_hrd_beats         (prp_hrd_beats),
      .prp_hrd_cookie        (prp_hrd_cookie),
      .dma_rd_chunk_req_valid(chunk_req_valid),
      .dma_rd_chunk_req_ready(chunk_req_ready),
      .dma_rd_chunk_req_data (chunk_req_data),
      .dma_rd_tag_grant_valid(grant_valid),
      .dma_rd_tag_grant_entry(grant_entry),
      .dma_rd_tag_grant_last (grant_last),
      .dma_rd_land_free_valid(land_free_valid),
      .dma_rd_land_free_tag  (land_free_tag),
      .dma_rd_tag_row_wen    (row_wen),
      .dma_rd_tag_row_waddr  (row_waddr),
      .dma_rd_tag_row_wdata  (row_wdata),
      .dma_rd_tag_rot_flat   (rot_flat),
      .dma_rd_tag_dest_flat  (dest_flat),
      .dma_rd_tag_busy       (tag_busy),
      .dma_rd_tag_data_count (data_count),
      .m_axi_host_arvalid    (arvalid),
      .m_axi_host_arready    (m_axi_host_arready),
      .m_axi_host_arid       (arid),
      .m_axi_host_araddr     (araddr),
      .m_axi_host_arlen      (arlen),
      .m_axi_host_arsize     (arsize),
      .m_axi_host_arburst    (arburst)
  );

  // ----------------------------------------------------------------------------
  // Steady stream for the cover task
  // ----------------------------------------------------------------------------
  // The cover task holds data requests valid, adds fetch and PRP reads once
  // 28 data reads are open, keeps AR ready and lands nothing, so it searches
  // one run of about 64 cycles. These rules only narrow the proof
  // environment.
`ifdef CSH_COVER_STREAM
  always_comb begin
    assume (chunk_req_valid);
    assume (fetch_hrd_valid == (data_count == 6'd28));
    assume (prp_hrd_valid == (data_count == 6'd28));
    assume (m_axi_host_arready);
    assume (!land_free_valid);
    assume (fetch_hrd_addr == '0 && fetch_hrd_beats == 5'd2 && fetch_hrd_cookie == '0);
    assume (prp_hrd_addr == '0 && prp_hrd_beats == 5'd2 && prp_hrd_cookie == '0);
    assume (chunk_req_data == '0);
  end
`endif

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  c_data_limit :
  cover property (@(posedge clk) rst_n && (data_count == 6'd28));

  c_all_busy :
  cover property (@(posedge clk) rst_n && (tag_busy == 32'hffff_ffff));

endmodule
