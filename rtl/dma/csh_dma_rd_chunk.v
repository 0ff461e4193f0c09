// ============================================================================
// csh_dma_rd_chunk.v
// Read chunk tracker, segment splitter and returns
// ============================================================================

module csh_dma_rd_chunk (
  clk,
  rst_n,
  dma_rd_run,
  cmd_ctx_err,
  dma_rd_chunk_valid,
  dma_rd_chunk_ready,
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
  dma_rd_chunk_req_valid,
  dma_rd_chunk_req_ready,
  dma_rd_chunk_req_data,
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
  dma_rd_chunk_page_flat,
  dma_rd_chunk_ctx_flat,
  dma_rd_chunk_busy_any,
  dma_rd_ret_valid,
  dma_rd_ret_ready,
  dma_rd_ret_ctx,
  dma_rd_ret_chunk,
  dma_rd_ret_buf_addr,
  dma_rd_ret_fw,
  dma_rd_ret_status
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_dma_rd_defs.vh"
  `include "csh_clog2.vh"

  parameter NUM_CTX = 256;

  localparam NUM = CSH_DMA_RD_CHUNKS;
  localparam EW = CSH_DMA_RD_ENTRY_W;
  localparam CTX_AW = csh_clog2(NUM_CTX);

  input wire clk;
  input wire rst_n;
  input wire dma_rd_run;
  input wire [NUM_CTX-1:0] cmd_ctx_err;

  input wire dma_rd_chunk_valid;
  output wire dma_rd_chunk_ready;
  input wire [CSH_CTX_W-1:0] dma_rd_chunk_ctx;
  input wire [CSH_CHUNK_W-1:0] dma_rd_chunk_chunk;
  input wire [CSH_BUF_AW-1:0] dma_rd_chunk_buf_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] dma_rd_chunk_nbytes;
  input wire dma_rd_chunk_fw;
  input wire dma_rd_chunk_skip;
  input wire [CSH_STATUS_W-1:0] dma_rd_chunk_status;
  input wire [CSH_HADDR_W-1:0] dma_rd_chunk_seg0_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] dma_rd_chunk_seg0_len;
  input wire [CSH_HADDR_W-1:0] dma_rd_chunk_seg1_addr;

  output wire dma_rd_chunk_req_valid;
  input wire dma_rd_chunk_req_ready;
  output wire [CSH_DMA_RD_REQ_W-1:0] dma_rd_chunk_req_data;

  input wire dma_rd_tag_grant_valid;
  input wire [EW-1:0] dma_rd_tag_grant_entry;
  input wire dma_rd_tag_grant_last;

  input wire dma_rd_land_done_valid;
  input wire [EW-1:0] dma_rd_land_done_entry;
  input wire dma_rd_land_beat_valid;
  input wire [EW-1:0] dma_rd_land_beat_entry;
  input wire dma_rd_land_herr_valid;
  input wire [EW-1:0] dma_rd_land_herr_entry;
  input wire dma_rd_land_bresp_valid;
  input wire [EW-1:0] dma_rd_land_bresp_entry;
  input wire [CSH_DMA_RD_RUN_W:0] dma_rd_land_bresp_beats;
  input wire dma_rd_land_bresp_err;

  output wire [NUM*CSH_DMA_RD_PAGE_HI_W-1:0] dma_rd_chunk_page_flat;
  output wire [NUM*CSH_CTX_W-1:0] dma_rd_chunk_ctx_flat;
  output wire dma_rd_chunk_busy_any;

  output wire dma_rd_ret_valid;
  input wire dma_rd_ret_ready;
  output wire [CSH_CTX_W-1:0] dma_rd_ret_ctx;
  output wire [CSH_CHUNK_W-1:0] dma_rd_ret_chunk;
  output wire [CSH_BUF_AW-1:0] dma_rd_ret_buf_addr;
  output wire dma_rd_ret_fw;
  output wire [CSH_STATUS_W-1:0] dma_rd_ret_status;

  // ----------------------------------------------------------------------------
  // Chunk table views
  // ----------------------------------------------------------------------------
  wire [             NUM-1:0] dma_rd_chunk_busy;
  wire [             NUM-1:0] dma_rd_chunk_done_vec;
  wire [             NUM-1:0] dma_rd_chunk_fw_vec;
  wire [ NUM*CSH_CHUNK_W-1:0] dma_rd_chunk_idx_flat;
  wire [NUM*CSH_STATUS_W-1:0] dma_rd_chunk_status_flat;
  wire [             NUM-1:0] dma_rd_chunk_drop;

  wire [             NUM-1:0] dma_rd_chunk_free_vec = ~dma_rd_chunk_busy;
  wire                        dma_rd_chunk_free_any;
  wire [             NUM-1:0] dma_rd_chunk_free_onehot;
  wire [              EW-1:0] dma_rd_chunk_free_entry;

  csh_ffs #(
    .WIDTH(NUM)
  ) u_free_ffs (
    .ffs_in    (dma_rd_chunk_free_vec),
    .ffs_found (dma_rd_chunk_free_any),
    .ffs_onehot(dma_rd_chunk_free_onehot),
    .ffs_index (dma_rd_chunk_free_entry)
  );

  // ----------------------------------------------------------------------------
  // Intake
  // ----------------------------------------------------------------------------
  reg  dma_rd_split_active_q;

  wire dma_rd_chunk_take = dma_rd_chunk_valid && dma_rd_chunk_ready;
  wire dma_rd_chunk_no_data = dma_rd_chunk_skip || (dma_rd_chunk_nbytes == {CSH_CHUNK_LEN_W{1'b0}});
  wire dma_rd_chunk_load = dma_rd_chunk_take && !dma_rd_chunk_no_data;

  assign dma_rd_chunk_ready = dma_rd_run && dma_rd_chunk_free_any && !dma_rd_split_active_q;

  // ----------------------------------------------------------------------------
  // Segment splitter
  // ----------------------------------------------------------------------------
  reg                             dma_rd_split_seg1_q;
  reg  [         CSH_HADDR_W-1:0] dma_rd_split_addr_q;
  reg  [     CSH_CHUNK_LEN_W-1:0] dma_rd_split_left_q;
  reg  [     CSH_CHUNK_LEN_W-1:0] dma_rd_split_rem1_q;
  reg  [         CSH_HADDR_W-1:0] dma_rd_split_seg1_addr_q;
  reg  [     CSH_CHUNK_LEN_W-1:0] dma_rd_split_xfer_q;
  reg  [                  EW-1:0] dma_rd_split_entry_q;

  reg                             dma_rd_split_valid_s1;
  reg  [         CSH_HADDR_W-1:0] dma_rd_split_addr_s1;
  reg  [CSH_DMA_RD_REQ_LEN_W-1:0] dma_rd_split_len_s1;
  reg  [      CSH_PAGE_OFS_W-1:0] dma_rd_split_xfer_s1;
  reg  [                  EW-1:0] dma_rd_split_entry_s1;
  reg                             dma_rd_split_last_s1;

  wire                            dma_rd_split_take_s1;
  wire                            dma_rd_split_free_s1 = !dma_rd_split_valid_s1 || dma_rd_split_take_s1;
  wire                            dma_rd_split_step = dma_rd_split_active_q && dma_rd_split_free_s1;

  // Later reads start on 512-byte host boundaries, so none crosses a host page
  wire [CSH_DMA_RD_REQ_LEN_W-1:0] dma_rd_split_to_bnd;
  wire [CSH_DMA_RD_REQ_LEN_W-1:0] dma_rd_split_len;
  wire                            dma_rd_split_chunk_end;
  wire [      CSH_PAGE_OFS_W-1:0] dma_rd_split_addr_next;

  assign dma_rd_split_to_bnd = 10'd512 - {1'b0, dma_rd_split_addr_q[CSH_DMA_RD_SPLIT_OFS_W-1:0]};
  wire dma_rd_split_seg_end = (dma_rd_split_left_q <= {3'b000, dma_rd_split_to_bnd});
  assign dma_rd_split_len = dma_rd_split_seg_end ? dma_rd_split_left_q[CSH_DMA_RD_REQ_LEN_W-1:0] : dma_rd_split_to_bnd;
  assign dma_rd_split_chunk_end = dma_rd_split_seg_end &&
                                  (dma_rd_split_seg1_q ||
                                   (dma_rd_split_rem1_q == {CSH_CHUNK_LEN_W{1'b0}}));
  assign dma_rd_split_addr_next = dma_rd_split_addr_q[CSH_PAGE_OFS_W-1:0] + {2'b00, dma_rd_split_len};

  wire dma_rd_seg0_empty = (dma_rd_chunk_seg0_len == {CSH_CHUNK_LEN_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_split_active_q <= 1'b0;
      dma_rd_split_seg1_q   <= 1'b0;
    end else if (dma_rd_chunk_load) begin
      dma_rd_split_active_q <= 1'b1;
      dma_rd_split_seg1_q   <= dma_rd_seg0_empty;
    end else if (dma_rd_split_step && dma_rd_split_seg_end) begin
      dma_rd_split_active_q <= !dma_rd_split_chunk_end;
      dma_rd_split_seg1_q   <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (dma_rd_chunk_load) begin
      dma_rd_split_addr_q      <= dma_rd_seg0_empty ? dma_rd_chunk_seg1_addr : dma_rd_chunk_seg0_addr;
      dma_rd_split_left_q      <= dma_rd_seg0_empty ? dma_rd_chunk_nbytes : dma_rd_chunk_seg0_len;
      dma_rd_split_rem1_q      <= dma_rd_chunk_nbytes - dma_rd_chunk_seg0_len;
      dma_rd_split_seg1_addr_q <= dma_rd_chunk_seg1_addr;
      dma_rd_split_xfer_q      <= {CSH_CHUNK_LEN_W{1'b0}};
      dma_rd_split_entry_q     <= dma_rd_chunk_free_entry;
    end else if (dma_rd_split_step) begin
      dma_rd_split_xfer_q <= dma_rd_split_xfer_q + {3'b000, dma_rd_split_len};
      if (dma_rd_split_seg_end) begin
        dma_rd_split_addr_q <= dma_rd_split_seg1_addr_q;
        dma_rd_split_left_q <= dma_rd_split_rem1_q;
      end else begin
        dma_rd_split_addr_q[CSH_PAGE_OFS_W-1:0] <= dma_rd_split_addr_next;
        dma_rd_split_left_q                     <= dma_rd_split_left_q - {3'b000, dma_rd_split_len};
      end
    end
  end

  // Split step register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_split_valid_s1 <= 1'b0;
    end else if (dma_rd_split_free_s1) begin
      dma_rd_split_valid_s1 <= dma_rd_split_step;
    end
  end

  always @(posedge clk) begin
    if (dma_rd_split_step) begin
      dma_rd_split_addr_s1  <= dma_rd_split_addr_q;
      dma_rd_split_len_s1   <= dma_rd_split_len;
      dma_rd_split_xfer_s1  <= dma_rd_split_xfer_q[CSH_PAGE_OFS_W-1:0];
      dma_rd_split_entry_s1 <= dma_rd_split_entry_q;
      dma_rd_split_last_s1  <= dma_rd_split_chunk_end;
    end
  end

  // ----------------------------------------------------------------------------
  // Request geometry
  // ----------------------------------------------------------------------------
  wire [CSH_DMA_RD_REQ_LEN_W-1:0] dma_rd_req_host_end;
  wire [CSH_DMA_RD_REQ_LEN_W-1:0] dma_rd_req_buf_end;

  assign dma_rd_req_host_end = {5'b00000, dma_rd_split_addr_s1[4:0]} + dma_rd_split_len_s1 - 1'b1;
  assign dma_rd_req_buf_end  = {5'b00000, dma_rd_split_xfer_s1[4:0]} + dma_rd_split_len_s1 - 1'b1;

  wire [     CSH_DMA_RD_ARLEN_W-1:0] dma_rd_req_arlen = dma_rd_req_host_end[8:5];
  wire [      CSH_DMA_RD_NBM1_W-1:0] dma_rd_req_nbm1 = dma_rd_req_buf_end[9:5];
  wire [  CSH_DMA_RD_BYTE_IDX_W-1:0] dma_rd_req_blast = dma_rd_req_buf_end[4:0];
  wire [    CSH_DMA_RD_DW_IDX_W-1:0] dma_rd_req_bfirst = dma_rd_split_xfer_s1[4:2];
  wire [    CSH_DMA_RD_DW_IDX_W-1:0] dma_rd_req_hfirst = dma_rd_split_addr_s1[4:2];
  wire [    CSH_DMA_RD_DW_IDX_W-1:0] dma_rd_req_rot = dma_rd_req_bfirst - dma_rd_req_hfirst;
  wire                               dma_rd_req_neg = (dma_rd_req_bfirst < dma_rd_req_hfirst);
  wire [CSH_DMA_RD_CHUNK_BEAT_W-1:0] dma_rd_req_bbase = dma_rd_split_xfer_s1[CSH_PAGE_OFS_W-1:5];
  wire                               dma_rd_req_flush;

  // A read needs a flush beat when it spans one more buffer beat than it emits
  assign dma_rd_req_flush = ((dma_rd_req_nbm1 + {4'b0000, dma_rd_req_neg}) != {1'b0, dma_rd_req_arlen});

  wire [CSH_DMA_RD_REQ_W-1:0] dma_rd_req_in_data = {
    dma_rd_split_addr_s1,
    dma_rd_req_arlen,
    dma_rd_split_entry_s1,
    dma_rd_req_bbase,
    dma_rd_req_nbm1,
    dma_rd_req_bfirst,
    dma_rd_req_blast,
    dma_rd_req_rot,
    dma_rd_req_neg,
    dma_rd_req_flush,
    dma_rd_split_last_s1
  };

  wire dma_rd_req_in_ready;
  wire [csh_clog2(CSH_DMA_RD_REQ_DEPTH+1)-1:0] dma_rd_req_count;
  wire dma_rd_req_head_valid;
  wire dma_rd_req_head_ready;

  assign dma_rd_split_take_s1 = dma_rd_split_valid_s1 && dma_rd_req_in_ready;

  csh_fifo #(
    .WIDTH(CSH_DMA_RD_REQ_W),
    .DEPTH(CSH_DMA_RD_REQ_DEPTH)
  ) u_req_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (dma_rd_split_valid_s1),
    .in_ready  (dma_rd_req_in_ready),
    .in_data   (dma_rd_req_in_data),
    .out_valid (dma_rd_req_head_valid),
    .out_ready (dma_rd_req_head_ready),
    .out_data  (dma_rd_chunk_req_data),
    .fifo_count(dma_rd_req_count)
  );

  // ----------------------------------------------------------------------------
  // Dropped requests
  // ----------------------------------------------------------------------------
  // A request of a chunk whose context has an error recorded leaves the queue
  // without a tag or AR. Requests wait here for tags, so this check sits at
  // the queue head, and the last one still ends the split.
  wire [EW-1:0] dma_rd_req_head_entry = dma_rd_chunk_req_data[CSH_DMA_RD_REQ_ENTRY_LSB+:EW];
  wire          dma_rd_req_head_last = dma_rd_chunk_req_data[CSH_DMA_RD_REQ_LAST_BIT];
  wire          dma_rd_req_head_drop = dma_rd_chunk_drop[dma_rd_req_head_entry];
  wire          dma_rd_req_discard = dma_rd_req_head_valid && dma_rd_req_head_drop;

  assign dma_rd_chunk_req_valid = dma_rd_req_head_valid && !dma_rd_req_head_drop;
  assign dma_rd_req_head_ready  = dma_rd_chunk_req_ready || dma_rd_req_discard;

  // Flag of an incoming chunk, from its own context
  wire           dma_rd_chunk_in_err = cmd_ctx_err[dma_rd_chunk_ctx[CTX_AW-1:0]];

  // ----------------------------------------------------------------------------
  // Completion check and return
  // ----------------------------------------------------------------------------
  wire           dma_rd_chunk_done_any;
  wire [NUM-1:0] dma_rd_chunk_done_onehot;
  wire [ EW-1:0] dma_rd_chunk_done_entry;

  csh_ffs #(
    .WIDTH(NUM)
  ) u_done_ffs (
    .ffs_in    (dma_rd_chunk_done_vec),
    .ffs_found (dma_rd_chunk_done_any),
    .ffs_onehot(dma_rd_chunk_done_onehot),
    .ffs_index (dma_rd_chunk_done_entry)
  );

  reg                     dma_rd_ret_valid_q;
  reg  [   CSH_CTX_W-1:0] dma_rd_ret_ctx_q;
  reg  [ CSH_CHUNK_W-1:0] dma_rd_ret_chunk_q;
  reg  [  CSH_BUF_AW-1:0] dma_rd_ret_buf_addr_q;
  reg                     dma_rd_ret_fw_q;
  reg  [CSH_STATUS_W-1:0] dma_rd_ret_status_q;

  wire                    dma_rd_ret_load = dma_rd_chunk_done_any && (!dma_rd_ret_valid_q || dma_rd_ret_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_ret_valid_q <= 1'b0;
    end else if (dma_rd_ret_load) begin
      dma_rd_ret_valid_q <= 1'b1;
    end else if (dma_rd_ret_ready) begin
      dma_rd_ret_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dma_rd_ret_load) begin
      dma_rd_ret_ctx_q <= dma_rd_chunk_ctx_flat[dma_rd_chunk_done_entry*CSH_CTX_W+:CSH_CTX_W];
      dma_rd_ret_chunk_q <= dma_rd_chunk_idx_flat[dma_rd_chunk_done_entry*CSH_CHUNK_W+:CSH_CHUNK_W];
      dma_rd_ret_buf_addr_q <= {
        dma_rd_chunk_page_flat[dma_rd_chunk_done_entry*CSH_DMA_RD_PAGE_HI_W+:CSH_DMA_RD_PAGE_HI_W],
        {CSH_PAGE_OFS_W{1'b0}}
      };
      dma_rd_ret_fw_q <= dma_rd_chunk_fw_vec[dma_rd_chunk_done_entry];
      dma_rd_ret_status_q <= dma_rd_chunk_status_flat[dma_rd_chunk_done_entry*CSH_STATUS_W+:CSH_STATUS_W];
    end
  end

  assign dma_rd_ret_valid    = dma_rd_ret_valid_q;
  assign dma_rd_ret_ctx      = dma_rd_ret_ctx_q;
  assign dma_rd_ret_chunk    = dma_rd_ret_chunk_q;
  assign dma_rd_ret_buf_addr = dma_rd_ret_buf_addr_q;
  assign dma_rd_ret_fw       = dma_rd_ret_fw_q;
  assign dma_rd_ret_status   = dma_rd_ret_status_q;

  // ----------------------------------------------------------------------------
  // Table entries
  // ----------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < NUM; g = g + 1) begin : g_entry
      localparam [EW-1:0] ENTRY = g;

      reg dma_rd_busy_q;
      reg dma_rd_split_done_q;
      reg dma_rd_herr_q;
      reg dma_rd_berr_q;
      reg [CSH_DMA_RD_READS_W-1:0] dma_rd_reads_q;
      reg [CSH_DMA_RD_BEATS_W-1:0] dma_rd_beats_q;
      reg [CSH_CTX_W-1:0] dma_rd_ctx_q;
      reg [CSH_CHUNK_W-1:0] dma_rd_idx_q;
      reg [CSH_DMA_RD_PAGE_HI_W-1:0] dma_rd_page_q;
      reg [CSH_STATUS_W-1:0] dma_rd_status_q;
      reg dma_rd_fw_q;
      reg dma_rd_skip_q;
      reg dma_rd_drop_q;

      wire dma_rd_take = dma_rd_chunk_take && dma_rd_chunk_free_onehot[g];
      wire dma_rd_leave = dma_rd_ret_load && dma_rd_chunk_done_onehot[g];
      wire dma_rd_grant = dma_rd_tag_grant_valid && (dma_rd_tag_grant_entry == ENTRY);
      wire dma_rd_done = dma_rd_land_done_valid && (dma_rd_land_done_entry == ENTRY);
      wire dma_rd_beat = dma_rd_land_beat_valid && (dma_rd_land_beat_entry == ENTRY);
      wire dma_rd_bresp = dma_rd_land_bresp_valid && (dma_rd_land_bresp_entry == ENTRY);
      wire dma_rd_discard = dma_rd_req_discard && (dma_rd_req_head_entry == ENTRY);

      wire [CSH_DMA_RD_BEATS_W-1:0] dma_rd_bresp_beats = dma_rd_bresp ?
        {{(CSH_DMA_RD_BEATS_W-CSH_DMA_RD_RUN_W-1){1'b0}}, dma_rd_land_bresp_beats} :
        {CSH_DMA_RD_BEATS_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dma_rd_busy_q       <= 1'b0;
          dma_rd_split_done_q <= 1'b0;
          dma_rd_herr_q       <= 1'b0;
          dma_rd_berr_q       <= 1'b0;
          dma_rd_reads_q      <= {CSH_DMA_RD_READS_W{1'b0}};
          dma_rd_beats_q      <= {CSH_DMA_RD_BEATS_W{1'b0}};
        end else begin
          if (dma_rd_take) begin
            dma_rd_busy_q       <= 1'b1;
            dma_rd_split_done_q <= dma_rd_chunk_no_data;
            dma_rd_herr_q       <= 1'b0;
            dma_rd_berr_q       <= 1'b0;
          end else begin
            if (dma_rd_leave) begin
              dma_rd_busy_q <= 1'b0;
            end
            if ((dma_rd_grant && dma_rd_tag_grant_last) || (dma_rd_discard && dma_rd_req_head_last)) begin
              dma_rd_split_done_q <= 1'b1;
            end
            if (dma_rd_land_herr_valid && (dma_rd_land_herr_entry == ENTRY)) begin
              dma_rd_herr_q <= 1'b1;
            end
            if (dma_rd_bresp && dma_rd_land_bresp_err) begin
              dma_rd_berr_q <= 1'b1;
            end
          end

          dma_rd_reads_q <= dma_rd_reads_q + {{(CSH_DMA_RD_READS_W-1){1'b0}}, dma_rd_grant}
                             - {{(CSH_DMA_RD_READS_W-1){1'b0}}, dma_rd_done};
          dma_rd_beats_q <= dma_rd_beats_q + {{(CSH_DMA_RD_BEATS_W - 1) {1'b0}}, dma_rd_beat} - dma_rd_bresp_beats;
        end
      end

      // Recorded-error flag, sampled every cycle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dma_rd_drop_q <= 1'b0;
        end else begin
          dma_rd_drop_q <= dma_rd_take ? dma_rd_chunk_in_err : cmd_ctx_err[dma_rd_ctx_q[CTX_AW-1:0]];
        end
      end

      always @(posedge clk) begin
        if (dma_rd_take) begin
          dma_rd_ctx_q    <= dma_rd_chunk_ctx;
          dma_rd_idx_q    <= dma_rd_chunk_chunk;
          dma_rd_page_q   <= dma_rd_chunk_buf_addr[CSH_BUF_AW-1:CSH_PAGE_OFS_W];
          dma_rd_status_q <= dma_rd_chunk_status;
          dma_rd_fw_q     <= dma_rd_chunk_fw;
          dma_rd_skip_q   <= dma_rd_chunk_skip;
        end
      end

      assign dma_rd_chunk_busy[g] = dma_rd_busy_q;
      assign dma_rd_chunk_drop[g] = dma_rd_busy_q && dma_rd_drop_q;
      assign dma_rd_chunk_done_vec[g] = dma_rd_busy_q && dma_rd_split_done_q &&
                                 (dma_rd_reads_q == {CSH_DMA_RD_READS_W{1'b0}}) &&
                                 (dma_rd_beats_q == {CSH_DMA_RD_BEATS_W{1'b0}});
      assign dma_rd_chunk_fw_vec[g] = dma_rd_fw_q;

      assign dma_rd_chunk_page_flat[g*CSH_DMA_RD_PAGE_HI_W+:CSH_DMA_RD_PAGE_HI_W] = dma_rd_page_q;
      assign dma_rd_chunk_ctx_flat[g*CSH_CTX_W+:CSH_CTX_W] = dma_rd_ctx_q;
      assign dma_rd_chunk_idx_flat[g*CSH_CHUNK_W+:CSH_CHUNK_W] = dma_rd_idx_q;

      // Return status
      assign dma_rd_chunk_status_flat[g*CSH_STATUS_W +: CSH_STATUS_W] =
        dma_rd_skip_q ? dma_rd_status_q :
        dma_rd_herr_q ? CSH_STS_DATA_XFER_ERROR :
        dma_rd_berr_q ? CSH_STS_INTERNAL_ERROR :
                 CSH_STS_SUCCESS;
    end
  endgenerate

  assign dma_rd_chunk_busy_any = (|dma_rd_chunk_busy) || dma_rd_split_active_q ||
                                 dma_rd_split_valid_s1 || dma_rd_req_head_valid;

endmodule
