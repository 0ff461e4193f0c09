// ============================================================================
// csh_dma_rd_tag.v
// Host read tags and AR arbitration
// ============================================================================

module csh_dma_rd_tag (
  clk,
  rst_n,
  dma_rd_run,
  fetch_hrd_valid,
  fetch_hrd_ready,
  fetch_hrd_addr,
  fetch_hrd_beats,
  fetch_hrd_cookie,
  prp_hrd_valid,
  prp_hrd_ready,
  prp_hrd_addr,
  prp_hrd_beats,
  prp_hrd_cookie,
  dma_rd_chunk_req_valid,
  dma_rd_chunk_req_ready,
  dma_rd_chunk_req_data,
  dma_rd_tag_grant_valid,
  dma_rd_tag_grant_entry,
  dma_rd_tag_grant_last,
  dma_rd_land_free_valid,
  dma_rd_land_free_tag,
  dma_rd_tag_row_wen,
  dma_rd_tag_row_waddr,
  dma_rd_tag_row_wdata,
  dma_rd_tag_rot_flat,
  dma_rd_tag_dest_flat,
  dma_rd_tag_busy,
  dma_rd_tag_data_count,
  m_axi_host_arvalid,
  m_axi_host_arready,
  m_axi_host_arid,
  m_axi_host_araddr,
  m_axi_host_arlen,
  m_axi_host_arsize,
  m_axi_host_arburst
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_dma_rd_defs.vh"

  localparam TW = CSH_DMA_RD_TAG_W;
  localparam NT = CSH_NUM_TAGS;

  input wire clk;
  input wire rst_n;
  input wire dma_rd_run;

  input wire fetch_hrd_valid;
  output wire fetch_hrd_ready;
  input wire [CSH_HADDR_W-1:0] fetch_hrd_addr;
  input wire [CSH_RD_BEATS_W-1:0] fetch_hrd_beats;
  input wire [CSH_COOKIE_W-1:0] fetch_hrd_cookie;
  input wire prp_hrd_valid;
  output wire prp_hrd_ready;
  input wire [CSH_HADDR_W-1:0] prp_hrd_addr;
  input wire [CSH_RD_BEATS_W-1:0] prp_hrd_beats;
  input wire [CSH_COOKIE_W-1:0] prp_hrd_cookie;

  input wire dma_rd_chunk_req_valid;
  output wire dma_rd_chunk_req_ready;
  input wire [CSH_DMA_RD_REQ_W-1:0] dma_rd_chunk_req_data;

  output wire dma_rd_tag_grant_valid;
  output wire [CSH_DMA_RD_ENTRY_W-1:0] dma_rd_tag_grant_entry;
  output wire dma_rd_tag_grant_last;

  input wire dma_rd_land_free_valid;
  input wire [TW-1:0] dma_rd_land_free_tag;

  output wire dma_rd_tag_row_wen;
  output wire [TW-1:0] dma_rd_tag_row_waddr;
  output wire [CSH_DMA_RD_ROW_W-1:0] dma_rd_tag_row_wdata;
  output wire [NT*CSH_DMA_RD_DW_IDX_W-1:0] dma_rd_tag_rot_flat;
  output wire [NT*CSH_DMA_RD_DEST_W-1:0] dma_rd_tag_dest_flat;
  output wire [NT-1:0] dma_rd_tag_busy;
  output wire [CSH_DMA_RD_TAG_CNT_W-1:0] dma_rd_tag_data_count;

  output wire m_axi_host_arvalid;
  input wire m_axi_host_arready;
  output wire [CSH_HID_W-1:0] m_axi_host_arid;
  output wire [CSH_HADDR_W-1:0] m_axi_host_araddr;
  output wire [CSH_AXLEN_W-1:0] m_axi_host_arlen;
  output wire [CSH_AXSIZE_W-1:0] m_axi_host_arsize;
  output wire [CSH_AXBURST_W-1:0] m_axi_host_arburst;

  // ----------------------------------------------------------------------------
  // Data request fields
  // ----------------------------------------------------------------------------
  wire [            CSH_HADDR_W-1:0] dma_rd_req_addr;
  wire [     CSH_DMA_RD_ARLEN_W-1:0] dma_rd_req_arlen;
  wire [     CSH_DMA_RD_ENTRY_W-1:0] dma_rd_req_entry;
  wire [CSH_DMA_RD_CHUNK_BEAT_W-1:0] dma_rd_req_bbase;
  wire [      CSH_DMA_RD_NBM1_W-1:0] dma_rd_req_nbm1;
  wire [    CSH_DMA_RD_DW_IDX_W-1:0] dma_rd_req_bfirst;
  wire [  CSH_DMA_RD_BYTE_IDX_W-1:0] dma_rd_req_blast;
  wire [    CSH_DMA_RD_DW_IDX_W-1:0] dma_rd_req_rot;
  wire                               dma_rd_req_neg;
  wire                               dma_rd_req_flush;
  wire                               dma_rd_req_last;

  assign {dma_rd_req_addr,
          dma_rd_req_arlen,
          dma_rd_req_entry,
          dma_rd_req_bbase,
          dma_rd_req_nbm1,
          dma_rd_req_bfirst,
          dma_rd_req_blast,
          dma_rd_req_rot,
          dma_rd_req_neg,
          dma_rd_req_flush,
          dma_rd_req_last} = dma_rd_chunk_req_data;

  // ----------------------------------------------------------------------------
  // Tag state
  // ----------------------------------------------------------------------------
  wire [                  NT-1:0] dma_rd_tag_busy_vec;
  wire [                  NT-1:0] dma_rd_tag_data_vec;
  reg  [CSH_DMA_RD_TAG_CNT_W-1:0] dma_rd_tag_data_count_q;

  wire [                  NT-1:0] dma_rd_tag_free_vec = ~dma_rd_tag_busy_vec;
  wire                            dma_rd_tag_free_any;
  wire [                  NT-1:0] dma_rd_tag_free_onehot;
  wire [                  TW-1:0] dma_rd_tag_free_idx;

  csh_ffs #(
    .WIDTH(NT)
  ) u_tag_ffs (
    .ffs_in    (dma_rd_tag_free_vec),
    .ffs_found (dma_rd_tag_free_any),
    .ffs_onehot(dma_rd_tag_free_onehot),
    .ffs_index (dma_rd_tag_free_idx)
  );

  // ----------------------------------------------------------------------------
  // AR arbitration
  // ----------------------------------------------------------------------------
  reg                          dma_rd_ar_valid_q;
  reg [                TW-1:0] dma_rd_ar_id_q;
  reg [       CSH_HADDR_W-1:0] dma_rd_ar_addr_q;
  reg [CSH_DMA_RD_ARLEN_W-1:0] dma_rd_ar_len_q;

  localparam ARB_FETCH = 0;
  localparam ARB_PRP = 1;
  localparam ARB_DATA = 2;

  // One AR every other cycle is plenty for reads of up to 16 beats, so the AR
  // register has no skid entry.
  wire dma_rd_ar_slot = dma_rd_run && !dma_rd_ar_valid_q && dma_rd_tag_free_any;
  wire dma_rd_data_room = (dma_rd_tag_data_count_q < CSH_DATA_TAGS[CSH_DMA_RD_TAG_CNT_W-1:0]);
  wire [2:0] dma_rd_arb_req    = {dma_rd_chunk_req_valid && dma_rd_data_room,
                                  prp_hrd_valid,
                                  fetch_hrd_valid} & {3{dma_rd_ar_slot}};
  wire [2:0] dma_rd_arb_grant;
  wire dma_rd_arb_take = |dma_rd_arb_req;

  csh_rr_arb #(
    .NUM(3)
  ) u_ar_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (dma_rd_arb_req),
    .arb_grant (dma_rd_arb_grant),
    .arb_accept(dma_rd_arb_take)
  );

  assign fetch_hrd_ready        = dma_rd_arb_grant[ARB_FETCH];
  assign prp_hrd_ready          = dma_rd_arb_grant[ARB_PRP];
  assign dma_rd_chunk_req_ready = dma_rd_arb_grant[ARB_DATA];

  assign dma_rd_tag_grant_valid = dma_rd_arb_grant[ARB_DATA];
  assign dma_rd_tag_grant_entry = dma_rd_req_entry;
  assign dma_rd_tag_grant_last  = dma_rd_req_last;

  // ----------------------------------------------------------------------------
  // Winner fields and tag row
  // ----------------------------------------------------------------------------
  reg  [        CSH_HADDR_W-1:0] dma_rd_win_addr;
  reg  [ CSH_DMA_RD_ARLEN_W-1:0] dma_rd_win_len;
  reg  [  CSH_DMA_RD_DEST_W-1:0] dma_rd_win_dest;
  reg  [CSH_DMA_RD_DW_IDX_W-1:0] dma_rd_win_rot;
  reg  [   CSH_DMA_RD_ROW_W-1:0] dma_rd_win_row;

  wire [     CSH_RD_BEATS_W-1:0] dma_rd_fetch_len = fetch_hrd_beats - 1'b1;
  wire [     CSH_RD_BEATS_W-1:0] dma_rd_prp_len = prp_hrd_beats - 1'b1;

  always @(*) begin
    dma_rd_win_row = {CSH_DMA_RD_ROW_W{1'b0}};
    if (dma_rd_arb_grant[ARB_DATA]) begin
      dma_rd_win_addr                                                 = dma_rd_req_addr;
      dma_rd_win_len                                                  = dma_rd_req_arlen;
      dma_rd_win_dest                                                 = CSH_DMA_RD_DEST_DATA;
      dma_rd_win_rot                                                  = dma_rd_req_rot;
      dma_rd_win_row[CSH_DMA_RD_ROW_REF_LSB+:CSH_DMA_RD_ROW_REF_W]    = {dma_rd_req_entry, dma_rd_req_bbase};
      dma_rd_win_row[CSH_DMA_RD_ROW_NBM1_LSB+:CSH_DMA_RD_NBM1_W]      = dma_rd_req_nbm1;
      dma_rd_win_row[CSH_DMA_RD_ROW_BFIRST_LSB+:CSH_DMA_RD_DW_IDX_W]  = dma_rd_req_bfirst;
      dma_rd_win_row[CSH_DMA_RD_ROW_BLAST_LSB+:CSH_DMA_RD_BYTE_IDX_W] = dma_rd_req_blast;
      dma_rd_win_row[CSH_DMA_RD_ROW_NEG_BIT]                          = dma_rd_req_neg;
      dma_rd_win_row[CSH_DMA_RD_ROW_FLUSH_BIT]                        = dma_rd_req_flush;
    end else if (dma_rd_arb_grant[ARB_PRP]) begin
      dma_rd_win_addr                                              = prp_hrd_addr;
      dma_rd_win_len                                               = dma_rd_prp_len[CSH_DMA_RD_ARLEN_W-1:0];
      dma_rd_win_dest                                              = CSH_DMA_RD_DEST_PRP;
      dma_rd_win_rot                                               = {CSH_DMA_RD_DW_IDX_W{1'b0}};
      dma_rd_win_row[CSH_DMA_RD_ROW_REF_LSB+:CSH_DMA_RD_ROW_REF_W] = prp_hrd_cookie;
    end else begin
      dma_rd_win_addr                                              = fetch_hrd_addr;
      dma_rd_win_len                                               = dma_rd_fetch_len[CSH_DMA_RD_ARLEN_W-1:0];
      dma_rd_win_dest                                              = CSH_DMA_RD_DEST_FETCH;
      dma_rd_win_rot                                               = {CSH_DMA_RD_DW_IDX_W{1'b0}};
      dma_rd_win_row[CSH_DMA_RD_ROW_REF_LSB+:CSH_DMA_RD_ROW_REF_W] = fetch_hrd_cookie;
    end
    dma_rd_win_row[CSH_DMA_RD_ROW_HADDR_LSB+:CSH_DMA_RD_ROW_HADDR_W] = dma_rd_win_addr[CSH_HADDR_W-1:2];
  end

  assign dma_rd_tag_row_wen   = dma_rd_arb_take;
  assign dma_rd_tag_row_waddr = dma_rd_tag_free_idx;
  assign dma_rd_tag_row_wdata = dma_rd_win_row;

  // ----------------------------------------------------------------------------
  // AR register
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_ar_valid_q <= 1'b0;
    end else if (dma_rd_arb_take) begin
      dma_rd_ar_valid_q <= 1'b1;
    end else if (m_axi_host_arready) begin
      dma_rd_ar_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dma_rd_arb_take) begin
      dma_rd_ar_id_q   <= dma_rd_tag_free_idx;
      dma_rd_ar_addr_q <= dma_rd_win_addr;
      dma_rd_ar_len_q  <= dma_rd_win_len;
    end
  end

  assign m_axi_host_arvalid = dma_rd_ar_valid_q;
  assign m_axi_host_arid    = dma_rd_ar_id_q;
  assign m_axi_host_araddr  = dma_rd_ar_addr_q;
  assign m_axi_host_arlen   = {{(CSH_AXLEN_W - CSH_DMA_RD_ARLEN_W) {1'b0}}, dma_rd_ar_len_q};
  assign m_axi_host_arsize  = CSH_DMA_RD_AXSIZE_BEAT;
  assign m_axi_host_arburst = CSH_DMA_RD_AXBURST_INCR;

  // ----------------------------------------------------------------------------
  // Allocation and release
  // ----------------------------------------------------------------------------
  wire dma_rd_free_is_data = dma_rd_land_free_valid && dma_rd_tag_data_vec[dma_rd_land_free_tag];
  wire dma_rd_take_is_data = dma_rd_arb_grant[ARB_DATA];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_tag_data_count_q <= {CSH_DMA_RD_TAG_CNT_W{1'b0}};
    end else begin
      dma_rd_tag_data_count_q <= dma_rd_tag_data_count_q
                          + {{(CSH_DMA_RD_TAG_CNT_W-1){1'b0}}, dma_rd_take_is_data}
                          - {{(CSH_DMA_RD_TAG_CNT_W-1){1'b0}}, dma_rd_free_is_data};
    end
  end

  genvar g;
  generate
    for (g = 0; g < NT; g = g + 1) begin : g_tag
      localparam [TW-1:0] TAG = g;

      reg                            dma_rd_busy_q;
      reg                            dma_rd_data_q;
      reg  [CSH_DMA_RD_DW_IDX_W-1:0] dma_rd_rot_q;
      reg  [  CSH_DMA_RD_DEST_W-1:0] dma_rd_dest_q;

      wire                           dma_rd_take = dma_rd_arb_take && dma_rd_tag_free_onehot[g];
      wire                           dma_rd_release_tag = dma_rd_land_free_valid && (dma_rd_land_free_tag == TAG);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dma_rd_busy_q <= 1'b0;
          dma_rd_data_q <= 1'b0;
          dma_rd_rot_q  <= {CSH_DMA_RD_DW_IDX_W{1'b0}};
          dma_rd_dest_q <= CSH_DMA_RD_DEST_FETCH;
        end else if (dma_rd_take) begin
          dma_rd_busy_q <= 1'b1;
          dma_rd_data_q <= dma_rd_take_is_data;
          dma_rd_rot_q  <= dma_rd_win_rot;
          dma_rd_dest_q <= dma_rd_win_dest;
        end else if (dma_rd_release_tag) begin
          dma_rd_busy_q <= 1'b0;
          dma_rd_data_q <= 1'b0;
        end
      end

      assign dma_rd_tag_busy_vec[g]                                          = dma_rd_busy_q;
      assign dma_rd_tag_data_vec[g]                                          = dma_rd_data_q;
      assign dma_rd_tag_rot_flat[g*CSH_DMA_RD_DW_IDX_W+:CSH_DMA_RD_DW_IDX_W] = dma_rd_rot_q;
      assign dma_rd_tag_dest_flat[g*CSH_DMA_RD_DEST_W+:CSH_DMA_RD_DEST_W]    = dma_rd_dest_q;
    end
  endgenerate

  assign dma_rd_tag_busy       = dma_rd_tag_busy_vec;
  assign dma_rd_tag_data_count = dma_rd_tag_data_count_q;

endmodule
