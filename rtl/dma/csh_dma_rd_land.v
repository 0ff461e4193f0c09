// ============================================================================
// csh_dma_rd_land.v
// Host read landing, residue merge and buffer writes
// ============================================================================

module csh_dma_rd_land (
  clk,
  rst_n,
  dma_rd_run,
  m_axi_host_rvalid,
  m_axi_host_rready,
  m_axi_host_rid,
  m_axi_host_rdata,
  m_axi_host_rresp,
  m_axi_host_rlast,
  dma_rd_tag_rot_flat,
  dma_rd_tag_dest_flat,
  dma_rd_row_ren,
  dma_rd_row_raddr,
  dma_rd_row_rdata,
  dma_rd_chunk_page_flat,
  dma_rd_chunk_ctx_flat,
  dma_rd_land_free_valid,
  dma_rd_land_free_tag,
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
  dma_rd_land_busy,
  dma_fetch_rsp_valid,
  dma_prp_rsp_valid,
  dma_rsp_cookie,
  dma_rsp_beat,
  dma_rsp_data,
  dma_rsp_err,
  dma_rsp_last,
  m_axi_buf_awvalid,
  m_axi_buf_awready,
  m_axi_buf_awaddr,
  m_axi_buf_awlen,
  m_axi_buf_awsize,
  m_axi_buf_awburst,
  m_axi_buf_wvalid,
  m_axi_buf_wready,
  m_axi_buf_wdata,
  m_axi_buf_wstrb,
  m_axi_buf_wlast,
  m_axi_buf_bvalid,
  m_axi_buf_bready,
  m_axi_buf_bresp,
  dma_rd_err_valid,
  dma_rd_err_ready,
  dma_rd_err_kind,
  dma_rd_err_addr,
  dma_rd_err_ctx,
  dma_rd_err_resp
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_dma_rd_defs.vh"
  `include "csh_clog2.vh"

  localparam TW = CSH_DMA_RD_TAG_W;
  localparam NT = CSH_NUM_TAGS;
  localparam EW = CSH_DMA_RD_ENTRY_W;
  localparam NC = CSH_DMA_RD_CHUNKS;
  localparam DWI = CSH_DMA_RD_DW_IDX_W;
  localparam BYI = CSH_DMA_RD_BYTE_IDX_W;
  localparam RW = CSH_DMA_RD_RES_W;
  localparam BAW = CSH_DMA_RD_BEAT_AW;
  localparam RUNW = CSH_DMA_RD_RUN_W;
  localparam WF_W = CSH_HDATA_W + CSH_HSTRB_W + 1;
  localparam AWF_W = BAW + RUNW + EW;
  localparam BO_W = EW + RUNW + 1;
  localparam ERR_W = CSH_ERRK_W + CSH_HADDR_W + CSH_CTX_W + CSH_RESP_W;
  localparam WCNT_W = csh_clog2(CSH_DMA_RD_WFIFO_DEPTH + 1);
  localparam AWCNT_W = csh_clog2(CSH_DMA_RD_AWFIFO_DEPTH + 1);
  localparam BOCNT_W = csh_clog2(CSH_DMA_RD_BORD_DEPTH + 1);
  localparam ECNT_W = csh_clog2(CSH_DMA_RD_ERR_DEPTH + 1);

  localparam [WCNT_W-1:0] W_CREDIT_MAX = CSH_DMA_RD_WFIFO_DEPTH - CSH_DMA_RD_CREDIT;
  localparam [AWCNT_W-1:0] AW_CREDIT_MAX = CSH_DMA_RD_AWFIFO_DEPTH - CSH_DMA_RD_CREDIT;
  localparam [ECNT_W-1:0] ERR_CREDIT_MAX = CSH_DMA_RD_ERR_DEPTH - CSH_DMA_RD_CREDIT;
  localparam [BOCNT_W-1:0] BORD_FULL = CSH_DMA_RD_BORD_DEPTH;
  localparam [CSH_DMA_RD_FLUSH_WAIT_W-1:0] FLUSH_URGENT = CSH_DMA_RD_FLUSH_WAIT;
  localparam integer RUN_LAST_INT = CSH_DMA_RD_RUN_MAX - 1;
  localparam [RUNW-1:0] RUN_LAST = RUN_LAST_INT[RUNW-1:0];

  input wire clk;
  input wire rst_n;
  input wire dma_rd_run;

  input wire m_axi_host_rvalid;
  output wire m_axi_host_rready;
  input wire [CSH_HID_W-1:0] m_axi_host_rid;
  input wire [CSH_HDATA_W-1:0] m_axi_host_rdata;
  input wire [CSH_RESP_W-1:0] m_axi_host_rresp;
  input wire m_axi_host_rlast;

  input wire [NT*DWI-1:0] dma_rd_tag_rot_flat;
  input wire [NT*CSH_DMA_RD_DEST_W-1:0] dma_rd_tag_dest_flat;
  output wire dma_rd_row_ren;
  output wire [TW-1:0] dma_rd_row_raddr;
  input wire [CSH_DMA_RD_ROW_W-1:0] dma_rd_row_rdata;
  input wire [NC*CSH_DMA_RD_PAGE_HI_W-1:0] dma_rd_chunk_page_flat;
  input wire [NC*CSH_CTX_W-1:0] dma_rd_chunk_ctx_flat;

  output wire dma_rd_land_free_valid;
  output wire [TW-1:0] dma_rd_land_free_tag;
  output wire dma_rd_land_done_valid;
  output wire [EW-1:0] dma_rd_land_done_entry;
  output wire dma_rd_land_beat_valid;
  output wire [EW-1:0] dma_rd_land_beat_entry;
  output wire dma_rd_land_herr_valid;
  output wire [EW-1:0] dma_rd_land_herr_entry;
  output wire dma_rd_land_bresp_valid;
  output wire [EW-1:0] dma_rd_land_bresp_entry;
  output wire [RUNW:0] dma_rd_land_bresp_beats;
  output wire dma_rd_land_bresp_err;
  output wire dma_rd_land_busy;

  output wire dma_fetch_rsp_valid;
  output wire dma_prp_rsp_valid;
  output wire [CSH_COOKIE_W-1:0] dma_rsp_cookie;
  output wire [CSH_BEAT_IDX_W-1:0] dma_rsp_beat;
  output wire [CSH_HDATA_W-1:0] dma_rsp_data;
  output wire dma_rsp_err;
  output wire dma_rsp_last;

  output wire m_axi_buf_awvalid;
  input wire m_axi_buf_awready;
  output wire [CSH_BUF_AW-1:0] m_axi_buf_awaddr;
  output wire [CSH_AXLEN_W-1:0] m_axi_buf_awlen;
  output wire [CSH_AXSIZE_W-1:0] m_axi_buf_awsize;
  output wire [CSH_AXBURST_W-1:0] m_axi_buf_awburst;
  output wire m_axi_buf_wvalid;
  input wire m_axi_buf_wready;
  output wire [CSH_HDATA_W-1:0] m_axi_buf_wdata;
  output wire [CSH_HSTRB_W-1:0] m_axi_buf_wstrb;
  output wire m_axi_buf_wlast;
  input wire m_axi_buf_bvalid;
  output wire m_axi_buf_bready;
  input wire [CSH_RESP_W-1:0] m_axi_buf_bresp;

  output wire dma_rd_err_valid;
  input wire dma_rd_err_ready;
  output wire [CSH_ERRK_W-1:0] dma_rd_err_kind;
  output wire [CSH_HADDR_W-1:0] dma_rd_err_addr;
  output wire [CSH_CTX_W-1:0] dma_rd_err_ctx;
  output wire [CSH_RESP_W-1:0] dma_rd_err_resp;

  // Rotate dwords up by amount: output dword (j + amount) mod 8 takes input dword j
  function [CSH_HDATA_W-1:0] rotate_dwords;
    input [CSH_HDATA_W-1:0] value;
    input [DWI-1:0] amount;
    begin
      case (amount)
        3'd0:    rotate_dwords = value;
        3'd1:    rotate_dwords = {value[223:0], value[255:224]};
        3'd2:    rotate_dwords = {value[191:0], value[255:192]};
        3'd3:    rotate_dwords = {value[159:0], value[255:160]};
        3'd4:    rotate_dwords = {value[127:0], value[255:128]};
        3'd5:    rotate_dwords = {value[95:0], value[255:96]};
        3'd6:    rotate_dwords = {value[63:0], value[255:64]};
        default: rotate_dwords = {value[31:0], value[255:32]};
      endcase
    end
  endfunction

  // ----------------------------------------------------------------------------
  // FIFO levels and R credit
  // ----------------------------------------------------------------------------
  wire [WCNT_W-1:0] dma_rd_wfifo_count;
  wire [AWCNT_W-1:0] dma_rd_awfifo_count;
  wire [BOCNT_W-1:0] dma_rd_bord_count;
  wire [ECNT_W-1:0] dma_rd_err_count;

  // Every beat past the accept point pushes without stalling, so R is only
  // taken while the FIFOs have room for the beats already in the pipe.
  wire dma_rd_credit_ok = (dma_rd_wfifo_count <= W_CREDIT_MAX) &&
                   (dma_rd_awfifo_count <= AW_CREDIT_MAX) &&
                   (dma_rd_err_count <= ERR_CREDIT_MAX);

  // ----------------------------------------------------------------------------
  // Flush slots
  // ----------------------------------------------------------------------------
  wire [NT-1:0] dma_rd_flush_pend_vec;
  reg [CSH_DMA_RD_FLUSH_WAIT_W-1:0] dma_rd_flush_wait_q;

  wire dma_rd_flush_any;
  wire [NT-1:0] dma_rd_flush_onehot;
  wire [TW-1:0] dma_rd_flush_tag;

  csh_ffs #(
    .WIDTH(NT)
  ) u_flush_ffs (
    .ffs_in    (dma_rd_flush_pend_vec),
    .ffs_found (dma_rd_flush_any),
    .ffs_onehot(dma_rd_flush_onehot),
    .ffs_index (dma_rd_flush_tag)
  );

  // A flush takes an idle R cycle, or R is held one cycle once it has waited
  wire dma_rd_flush_urgent = (dma_rd_flush_wait_q == FLUSH_URGENT);

  assign m_axi_host_rready = dma_rd_run && dma_rd_credit_ok && !(dma_rd_flush_any && dma_rd_flush_urgent);

  wire          dma_rd_r_take = m_axi_host_rvalid && m_axi_host_rready;
  wire          dma_rd_slot_flush = dma_rd_flush_any && dma_rd_credit_ok && (dma_rd_flush_urgent || !m_axi_host_rvalid);
  wire          dma_rd_slot_valid = dma_rd_r_take || dma_rd_slot_flush;
  wire [TW-1:0] dma_rd_slot_tag = dma_rd_r_take ? m_axi_host_rid : dma_rd_flush_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_flush_wait_q <= {CSH_DMA_RD_FLUSH_WAIT_W{1'b0}};
    end else if (!dma_rd_flush_any || dma_rd_slot_flush) begin
      dma_rd_flush_wait_q <= {CSH_DMA_RD_FLUSH_WAIT_W{1'b0}};
    end else if (!dma_rd_flush_urgent) begin
      dma_rd_flush_wait_q <= dma_rd_flush_wait_q + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Accept stage
  // ----------------------------------------------------------------------------
  wire [NT*CSH_BEAT_IDX_W-1:0] dma_rd_beat_cnt_flat;
  wire [   CSH_BEAT_IDX_W-1:0] dma_rd_slot_beat;

  assign dma_rd_slot_beat = dma_rd_beat_cnt_flat[m_axi_host_rid*CSH_BEAT_IDX_W+:CSH_BEAT_IDX_W];

  assign dma_rd_row_ren   = dma_rd_slot_valid;
  assign dma_rd_row_raddr = dma_rd_slot_tag;

  reg                         dma_rd_valid_s1;
  reg                         dma_rd_flush_s1;
  reg [               TW-1:0] dma_rd_tag_s1;
  reg [      CSH_HDATA_W-1:0] dma_rd_data_s1;
  reg [       CSH_RESP_W-1:0] dma_rd_resp_s1;
  reg                         dma_rd_last_s1;
  reg [   CSH_BEAT_IDX_W-1:0] dma_rd_beat_s1;
  reg [              DWI-1:0] dma_rd_rot_s1;
  reg [CSH_DMA_RD_DEST_W-1:0] dma_rd_dest_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_valid_s1 <= 1'b0;
      dma_rd_flush_s1 <= 1'b0;
    end else begin
      dma_rd_valid_s1 <= dma_rd_slot_valid;
      dma_rd_flush_s1 <= dma_rd_slot_flush && !dma_rd_r_take;
    end
  end

  always @(posedge clk) begin
    if (dma_rd_slot_valid) begin
      dma_rd_tag_s1  <= dma_rd_slot_tag;
      dma_rd_rot_s1  <= dma_rd_tag_rot_flat[dma_rd_slot_tag*DWI+:DWI];
      dma_rd_dest_s1 <= dma_rd_tag_dest_flat[dma_rd_slot_tag*CSH_DMA_RD_DEST_W+:CSH_DMA_RD_DEST_W];
    end
    if (dma_rd_r_take) begin
      dma_rd_data_s1 <= m_axi_host_rdata;
      dma_rd_resp_s1 <= m_axi_host_rresp;
      dma_rd_last_s1 <= m_axi_host_rlast;
      dma_rd_beat_s1 <= dma_rd_slot_beat;
    end
  end

  // ----------------------------------------------------------------------------
  // Tag row fields
  // ----------------------------------------------------------------------------
  wire [CSH_DMA_RD_ROW_REF_W-1:0] dma_rd_row_ref;
  wire [   CSH_DMA_RD_NBM1_W-1:0] dma_rd_row_nbm1;

  assign dma_rd_row_ref  = dma_rd_row_rdata[CSH_DMA_RD_ROW_REF_LSB+:CSH_DMA_RD_ROW_REF_W];
  assign dma_rd_row_nbm1 = dma_rd_row_rdata[CSH_DMA_RD_ROW_NBM1_LSB+:CSH_DMA_RD_NBM1_W];

  wire [DWI-1:0] dma_rd_row_bfirst = dma_rd_row_rdata[CSH_DMA_RD_ROW_BFIRST_LSB+:DWI];
  wire [BYI-1:0] dma_rd_row_blast = dma_rd_row_rdata[CSH_DMA_RD_ROW_BLAST_LSB+:BYI];
  wire dma_rd_row_neg = dma_rd_row_rdata[CSH_DMA_RD_ROW_NEG_BIT];
  wire dma_rd_row_flush = dma_rd_row_rdata[CSH_DMA_RD_ROW_FLUSH_BIT];
  wire [CSH_HADDR_W-1:0] dma_rd_row_haddr = {dma_rd_row_rdata[CSH_DMA_RD_ROW_HADDR_LSB+:CSH_DMA_RD_ROW_HADDR_W], 2'b00};
  wire [EW-1:0] dma_rd_row_entry = dma_rd_row_ref[CSH_DMA_RD_ROW_REF_W-1-:EW];
  wire [CSH_DMA_RD_CHUNK_BEAT_W-1:0] dma_rd_row_bbase = dma_rd_row_ref[CSH_DMA_RD_CHUNK_BEAT_W-1:0];
  wire [CSH_COOKIE_W-1:0] dma_rd_row_cookie = dma_rd_row_ref[CSH_COOKIE_W-1:0];

  wire dma_rd_data_dest_s1 = (dma_rd_dest_s1 == CSH_DMA_RD_DEST_DATA);
  wire dma_rd_beat_valid_s1 = dma_rd_valid_s1 && !dma_rd_flush_s1;

  // ----------------------------------------------------------------------------
  // Residue store and merge
  // ----------------------------------------------------------------------------
  wire [RW-1:0] dma_rd_res_rdata;
  reg dma_rd_byp_valid_q;
  reg [TW-1:0] dma_rd_byp_tag_q;
  reg [RW-1:0] dma_rd_byp_res_q;

  wire [CSH_HDATA_W-1:0] dma_rd_rotated_s1 = rotate_dwords(dma_rd_data_s1, dma_rd_rot_s1);
  wire [RW-1:0] dma_rd_res_new_s1 = dma_rd_rotated_s1[RW-1:0];
  wire dma_rd_res_wen = dma_rd_beat_valid_s1 && dma_rd_data_dest_s1;

  // The row written by the previous beat is not yet readable, so take it from
  // the bypass register when the same tag follows at once.
  wire dma_rd_byp_hit_s1 = dma_rd_byp_valid_q && (dma_rd_byp_tag_q == dma_rd_tag_s1);
  wire [RW-1:0] dma_rd_res_old_s1 = dma_rd_byp_hit_s1 ? dma_rd_byp_res_q : dma_rd_res_rdata;

  csh_ram_1r1w #(
    .DEPTH(NT),
    .WIDTH(RW),
    .SHAPE(CSH_SHAPE_RF_32X46)
  ) u_residue_ram (
    .clk      (clk),
    .ram_ren  (dma_rd_slot_valid),
    .ram_raddr(dma_rd_slot_tag),
    .ram_rdata(dma_rd_res_rdata),
    .ram_wen  (dma_rd_res_wen),
    .ram_waddr(dma_rd_tag_s1),
    .ram_wdata(dma_rd_res_new_s1),
    .ram_wmask({RW{1'b1}})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_byp_valid_q <= 1'b0;
    end else begin
      dma_rd_byp_valid_q <= dma_rd_res_wen;
    end
  end

  always @(posedge clk) begin
    if (dma_rd_res_wen) begin
      dma_rd_byp_tag_q <= dma_rd_tag_s1;
      dma_rd_byp_res_q <= dma_rd_res_new_s1;
    end
  end

  wire [CSH_HDATA_W-1:0] dma_rd_merged_s1;

  genvar g;
  generate
    for (g = 0; g < CSH_DMA_RD_RES_DWORDS; g = g + 1) begin : g_merge
      localparam [DWI-1:0] LANE = g;

      assign dma_rd_merged_s1[g*32 +: 32] = (LANE < dma_rd_rot_s1) ? dma_rd_res_old_s1[g*32 +: 32] :
                                                                     dma_rd_rotated_s1[g*32 +: 32];
    end
  endgenerate

  assign dma_rd_merged_s1[CSH_HDATA_W-1-:32] = dma_rd_rotated_s1[CSH_HDATA_W-1-:32];

  // ----------------------------------------------------------------------------
  // Buffer beat position and strobes
  // ----------------------------------------------------------------------------
  wire [CSH_DMA_RD_NBM1_W-1:0] dma_rd_host_beat_s1 = {1'b0, dma_rd_beat_s1};
  wire [CSH_DMA_RD_NBM1_W-1:0] dma_rd_shift_s1 = dma_rd_host_beat_s1 - {4'b0000, dma_rd_row_neg};
  wire [CSH_DMA_RD_NBM1_W-1:0] dma_rd_bidx_s1 = dma_rd_flush_s1 ? dma_rd_row_nbm1 : dma_rd_shift_s1;
  // When the buffer offset is below the host offset, the first host beat only
  // fills the residue, and every later beat closes the buffer beat before it.
  wire dma_rd_lead_skip_s1 = dma_rd_row_neg && !dma_rd_flush_s1 && (dma_rd_beat_s1 == {CSH_BEAT_IDX_W{1'b0}});
  wire dma_rd_emit_s1 = dma_rd_valid_s1 && dma_rd_data_dest_s1 && !dma_rd_lead_skip_s1;
  wire dma_rd_first_s1 = (dma_rd_bidx_s1 == {CSH_DMA_RD_NBM1_W{1'b0}});
  wire dma_rd_final_s1 = (dma_rd_bidx_s1 == dma_rd_row_nbm1);
  wire [DWI-1:0] dma_rd_lo_s1 = dma_rd_first_s1 ? dma_rd_row_bfirst : {DWI{1'b0}};
  wire [BYI-1:0] dma_rd_hi_s1 = dma_rd_final_s1 ? dma_rd_row_blast : {BYI{1'b1}};

  // Requests start on a dword, and only the last one of a chunk may end
  // inside a dword, so the low bound is in dwords and the high bound in bytes
  wire [CSH_DMA_RD_DWORDS-1:0] dma_rd_lo_mask_s1 = {CSH_DMA_RD_DWORDS{1'b1}} << dma_rd_lo_s1;
  wire [CSH_HSTRB_W-1:0] dma_rd_hi_strb_s1 = {CSH_HSTRB_W{1'b1}} >> (~dma_rd_hi_s1);
  wire [CSH_HSTRB_W-1:0] dma_rd_lo_strb_s1;
  wire [CSH_HSTRB_W-1:0] dma_rd_strb_s1 = dma_rd_lo_strb_s1 & dma_rd_hi_strb_s1;

  generate
    for (g = 0; g < CSH_DMA_RD_DWORDS; g = g + 1) begin : g_strb
      assign dma_rd_lo_strb_s1[g*4+:4] = {4{dma_rd_lo_mask_s1[g]}};
    end
  endgenerate

  wire [CSH_DMA_RD_CHUNK_BEAT_W-1:0] dma_rd_chunk_beat_s1;
  wire [   CSH_DMA_RD_PAGE_HI_W-1:0] dma_rd_page_s1;
  wire [                    BAW-1:0] dma_rd_beat_addr_s1;

  assign dma_rd_chunk_beat_s1 = dma_rd_row_bbase + {2'b00, dma_rd_bidx_s1};
  assign dma_rd_page_s1       = dma_rd_chunk_page_flat[dma_rd_row_entry*CSH_DMA_RD_PAGE_HI_W+:CSH_DMA_RD_PAGE_HI_W];
  assign dma_rd_beat_addr_s1  = {dma_rd_page_s1, dma_rd_chunk_beat_s1};

  // ----------------------------------------------------------------------------
  // Tag release and chunk updates
  // ----------------------------------------------------------------------------
  wire [NT-1:0] dma_rd_herr_seen_vec;

  wire          dma_rd_wait_flush_s1 = dma_rd_data_dest_s1 && dma_rd_row_flush;
  wire          dma_rd_free_s1 = dma_rd_valid_s1 && (dma_rd_flush_s1 || (dma_rd_last_s1 && !dma_rd_wait_flush_s1));
  wire          dma_rd_set_pend_s1 = dma_rd_beat_valid_s1 && dma_rd_last_s1 && dma_rd_wait_flush_s1;
  wire          dma_rd_err_s1 = dma_rd_beat_valid_s1 && dma_rd_resp_s1[CSH_DMA_RD_RESP_ERR_BIT];
  wire          dma_rd_err_evt_s1 = dma_rd_err_s1 && !dma_rd_herr_seen_vec[dma_rd_tag_s1];

  // Per-tag beat count, flush request and error flag
  generate
    for (g = 0; g < NT; g = g + 1) begin : g_tag
      localparam [TW-1:0] TAG = g;

      reg  [CSH_BEAT_IDX_W-1:0] dma_rd_beat_cnt_q;
      reg                       dma_rd_flush_pend_q;
      reg                       dma_rd_herr_seen_q;

      wire                      dma_rd_r_here = dma_rd_r_take && (m_axi_host_rid == TAG);
      wire                      dma_rd_here_s1 = dma_rd_valid_s1 && (dma_rd_tag_s1 == TAG);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dma_rd_beat_cnt_q   <= {CSH_BEAT_IDX_W{1'b0}};
          dma_rd_flush_pend_q <= 1'b0;
          dma_rd_herr_seen_q  <= 1'b0;
        end else begin
          if (dma_rd_r_here) begin
            dma_rd_beat_cnt_q <= m_axi_host_rlast ? {CSH_BEAT_IDX_W{1'b0}} : dma_rd_beat_cnt_q + 1'b1;
          end

          if (dma_rd_here_s1 && dma_rd_set_pend_s1) begin
            dma_rd_flush_pend_q <= 1'b1;
          end else if (dma_rd_slot_flush && !dma_rd_r_take && dma_rd_flush_onehot[g]) begin
            dma_rd_flush_pend_q <= 1'b0;
          end

          if (dma_rd_here_s1 && dma_rd_free_s1) begin
            dma_rd_herr_seen_q <= 1'b0;
          end else if (dma_rd_here_s1 && dma_rd_err_evt_s1) begin
            dma_rd_herr_seen_q <= 1'b1;
          end
        end
      end

      assign dma_rd_beat_cnt_flat[g*CSH_BEAT_IDX_W+:CSH_BEAT_IDX_W] = dma_rd_beat_cnt_q;
      assign dma_rd_flush_pend_vec[g]                               = dma_rd_flush_pend_q;
      assign dma_rd_herr_seen_vec[g]                                = dma_rd_herr_seen_q;
    end
  endgenerate

  assign dma_rd_land_free_valid = dma_rd_free_s1;
  assign dma_rd_land_free_tag   = dma_rd_tag_s1;
  assign dma_rd_land_done_valid = dma_rd_free_s1 && dma_rd_data_dest_s1;
  assign dma_rd_land_done_entry = dma_rd_row_entry;
  assign dma_rd_land_beat_valid = dma_rd_emit_s1;
  assign dma_rd_land_beat_entry = dma_rd_row_entry;
  assign dma_rd_land_herr_valid = dma_rd_err_evt_s1 && dma_rd_data_dest_s1;
  assign dma_rd_land_herr_entry = dma_rd_row_entry;

  // ----------------------------------------------------------------------------
  // Fetch and PRP responses
  // ----------------------------------------------------------------------------
  assign dma_fetch_rsp_valid    = dma_rd_beat_valid_s1 && (dma_rd_dest_s1 == CSH_DMA_RD_DEST_FETCH);
  assign dma_prp_rsp_valid      = dma_rd_beat_valid_s1 && (dma_rd_dest_s1 == CSH_DMA_RD_DEST_PRP);
  assign dma_rsp_cookie         = dma_rd_row_cookie;
  assign dma_rsp_beat           = dma_rd_beat_s1;
  assign dma_rsp_data           = dma_rd_data_s1;
  assign dma_rsp_err            = dma_rd_resp_s1[CSH_DMA_RD_RESP_ERR_BIT];
  assign dma_rsp_last           = dma_rd_last_s1;

  // ----------------------------------------------------------------------------
  // Buffer bursts
  // ----------------------------------------------------------------------------
  reg dma_rd_run_open_q;
  reg [RUNW-1:0] dma_rd_run_cnt_q;
  reg [BAW-1:0] dma_rd_run_addr_q;

  // A burst grows while the next accepted beat is the same tag, so beats of
  // interleaved reads go out as separate bursts.
  wire dma_rd_next_same = dma_rd_r_take && (m_axi_host_rid == dma_rd_tag_s1);
  wire [RUNW-1:0] dma_rd_run_idx = dma_rd_run_open_q ? dma_rd_run_cnt_q : {RUNW{1'b0}};
  wire [BAW-1:0] dma_rd_run_start = dma_rd_run_open_q ? dma_rd_run_addr_q : dma_rd_beat_addr_s1;
  wire dma_rd_run_page_end = (dma_rd_chunk_beat_s1 == CSH_DMA_RD_CHUNK_LAST_BEAT);
  wire dma_rd_wlast_s1 = !dma_rd_next_same || dma_rd_final_s1 || (dma_rd_run_idx == RUN_LAST) || dma_rd_run_page_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_run_open_q <= 1'b0;
      dma_rd_run_cnt_q  <= {RUNW{1'b0}};
    end else if (dma_rd_emit_s1) begin
      dma_rd_run_open_q <= !dma_rd_wlast_s1;
      dma_rd_run_cnt_q  <= dma_rd_wlast_s1 ? {RUNW{1'b0}} : dma_rd_run_idx + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (dma_rd_emit_s1 && !dma_rd_run_open_q) begin
      dma_rd_run_addr_q <= dma_rd_beat_addr_s1;
    end
  end

  // W data
  wire            dma_rd_wfifo_in_ready;
  wire [WF_W-1:0] dma_rd_wfifo_out_data;

  csh_fifo #(
    .WIDTH(WF_W),
    .DEPTH(CSH_DMA_RD_WFIFO_DEPTH)
  ) u_wfifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (dma_rd_emit_s1),
    .in_ready  (dma_rd_wfifo_in_ready),
    .in_data   ({dma_rd_wlast_s1, dma_rd_strb_s1, dma_rd_merged_s1}),
    .out_valid (m_axi_buf_wvalid),
    .out_ready (m_axi_buf_wready),
    .out_data  (dma_rd_wfifo_out_data),
    .fifo_count(dma_rd_wfifo_count)
  );

  assign {m_axi_buf_wlast, m_axi_buf_wstrb, m_axi_buf_wdata} = dma_rd_wfifo_out_data;

  // AW requests
  wire             dma_rd_awfifo_in_ready;
  wire             dma_rd_awfifo_out_valid;
  wire             dma_rd_awfifo_out_ready;
  wire [AWF_W-1:0] dma_rd_awfifo_out_data;
  wire [  BAW-1:0] dma_rd_aw_beat_addr;
  wire [ RUNW-1:0] dma_rd_aw_len;
  wire [   EW-1:0] dma_rd_aw_entry;
  wire             dma_rd_bord_full = (dma_rd_bord_count == BORD_FULL);

  csh_fifo #(
    .WIDTH(AWF_W),
    .DEPTH(CSH_DMA_RD_AWFIFO_DEPTH)
  ) u_awfifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (dma_rd_emit_s1 && dma_rd_wlast_s1),
    .in_ready  (dma_rd_awfifo_in_ready),
    .in_data   ({dma_rd_run_start, dma_rd_run_idx, dma_rd_row_entry}),
    .out_valid (dma_rd_awfifo_out_valid),
    .out_ready (dma_rd_awfifo_out_ready),
    .out_data  (dma_rd_awfifo_out_data),
    .fifo_count(dma_rd_awfifo_count)
  );

  assign {dma_rd_aw_beat_addr, dma_rd_aw_len, dma_rd_aw_entry} = dma_rd_awfifo_out_data;

  assign m_axi_buf_awvalid                                     = dma_rd_awfifo_out_valid && !dma_rd_bord_full;
  assign dma_rd_awfifo_out_ready                               = m_axi_buf_awready && !dma_rd_bord_full;
  assign m_axi_buf_awaddr                                      = {dma_rd_aw_beat_addr, {CSH_BEAT_SHIFT{1'b0}}};
  assign m_axi_buf_awlen                                       = {{(CSH_AXLEN_W - RUNW) {1'b0}}, dma_rd_aw_len};
  assign m_axi_buf_awsize                                      = CSH_DMA_RD_AXSIZE_BEAT;
  assign m_axi_buf_awburst                                     = CSH_DMA_RD_AXBURST_INCR;

  // ----------------------------------------------------------------------------
  // B responses in burst order
  // ----------------------------------------------------------------------------
  wire            dma_rd_aw_take = m_axi_buf_awvalid && m_axi_buf_awready;
  wire            dma_rd_bord_in_ready;
  wire            dma_rd_bord_out_valid;
  wire [BO_W-1:0] dma_rd_bord_out_data;
  reg             dma_rd_berr_pend_q;

  assign m_axi_buf_bready = dma_rd_run && !dma_rd_berr_pend_q;

  wire dma_rd_b_take = m_axi_buf_bvalid && m_axi_buf_bready;

  csh_fifo #(
    .WIDTH(BO_W),
    .DEPTH(CSH_DMA_RD_BORD_DEPTH)
  ) u_bord_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (dma_rd_aw_take),
    .in_ready  (dma_rd_bord_in_ready),
    .in_data   ({dma_rd_aw_entry, {1'b0, dma_rd_aw_len} + 1'b1}),
    .out_valid (dma_rd_bord_out_valid),
    .out_ready (dma_rd_b_take),
    .out_data  (dma_rd_bord_out_data),
    .fifo_count(dma_rd_bord_count)
  );

  assign dma_rd_land_bresp_valid                            = dma_rd_b_take;
  assign {dma_rd_land_bresp_entry, dma_rd_land_bresp_beats} = dma_rd_bord_out_data;
  assign dma_rd_land_bresp_err                              = m_axi_buf_bresp[CSH_DMA_RD_RESP_ERR_BIT];

  // ----------------------------------------------------------------------------
  // Error events
  // ----------------------------------------------------------------------------
  reg [CSH_ERRK_W-1:0] dma_rd_err_kind_s1;
  reg [ CSH_CTX_W-1:0] dma_rd_err_ctx_s1;

  always @(*) begin
    case (dma_rd_dest_s1)
      CSH_DMA_RD_DEST_DATA: begin
        dma_rd_err_kind_s1 = CSH_ERRK_DATA_READ;
        dma_rd_err_ctx_s1  = dma_rd_chunk_ctx_flat[dma_rd_row_entry*CSH_CTX_W+:CSH_CTX_W];
      end
      CSH_DMA_RD_DEST_PRP: begin
        dma_rd_err_kind_s1 = CSH_ERRK_PRP_LIST;
        dma_rd_err_ctx_s1  = dma_rd_row_cookie[CSH_CTX_W-1:0];
      end
      default: begin
        dma_rd_err_kind_s1 = CSH_ERRK_SQ_FETCH;
        dma_rd_err_ctx_s1  = {CSH_CTX_W{1'b0}};
      end
    endcase
  end

  reg [ERR_W-1:0] dma_rd_berr_data_q;

  wire [ERR_W-1:0] dma_rd_berr_data_next = {
    CSH_ERRK_BUF_WRITE,
    {(CSH_HADDR_W - CSH_BUF_AW) {1'b0}},
    dma_rd_chunk_page_flat[dma_rd_land_bresp_entry*CSH_DMA_RD_PAGE_HI_W+:CSH_DMA_RD_PAGE_HI_W],
    {CSH_PAGE_OFS_W{1'b0}},
    dma_rd_chunk_ctx_flat[dma_rd_land_bresp_entry*CSH_CTX_W+:CSH_CTX_W],
    m_axi_buf_bresp
  };

  wire dma_rd_berr_push = dma_rd_berr_pend_q && !dma_rd_err_evt_s1 && (dma_rd_err_count < ERR_CREDIT_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_berr_pend_q <= 1'b0;
    end else if (dma_rd_b_take && dma_rd_land_bresp_err) begin
      dma_rd_berr_pend_q <= 1'b1;
    end else if (dma_rd_berr_push) begin
      dma_rd_berr_pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dma_rd_b_take && dma_rd_land_bresp_err) begin
      dma_rd_berr_data_q <= dma_rd_berr_data_next;
    end
  end

  wire             dma_rd_err_in_valid = dma_rd_err_evt_s1 || dma_rd_berr_push;
  wire             dma_rd_err_in_ready;
  wire [ERR_W-1:0] dma_rd_rerr_data_s1;
  wire [ERR_W-1:0] dma_rd_err_in_data;

  assign dma_rd_rerr_data_s1 = {dma_rd_err_kind_s1, dma_rd_row_haddr, dma_rd_err_ctx_s1, dma_rd_resp_s1};
  assign dma_rd_err_in_data  = dma_rd_err_evt_s1 ? dma_rd_rerr_data_s1 : dma_rd_berr_data_q;
  wire [ERR_W-1:0] dma_rd_err_out_data;

  csh_fifo #(
    .WIDTH(ERR_W),
    .DEPTH(CSH_DMA_RD_ERR_DEPTH)
  ) u_err_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (dma_rd_err_in_valid),
    .in_ready  (dma_rd_err_in_ready),
    .in_data   (dma_rd_err_in_data),
    .out_valid (dma_rd_err_valid),
    .out_ready (dma_rd_err_ready),
    .out_data  (dma_rd_err_out_data),
    .fifo_count(dma_rd_err_count)
  );

  assign {dma_rd_err_kind, dma_rd_err_addr, dma_rd_err_ctx, dma_rd_err_resp} = dma_rd_err_out_data;

  // ----------------------------------------------------------------------------
  // Activity
  // ----------------------------------------------------------------------------
  assign dma_rd_land_busy = dma_rd_valid_s1 || dma_rd_flush_any || dma_rd_run_open_q ||
                            dma_rd_berr_pend_q || m_axi_buf_wvalid || dma_rd_awfifo_out_valid ||
                            dma_rd_bord_out_valid || dma_rd_err_valid;

endmodule
