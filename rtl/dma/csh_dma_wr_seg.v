// ============================================================================
// csh_dma_wr_seg.v
// Chunk split into buffer, host and realigner segments
// ============================================================================

module csh_dma_wr_seg (
  clk,
  rst_n,
  intake_take,
  intake_entry,
  dma_wr_chunk_buf_addr,
  dma_wr_chunk_nbytes,
  dma_wr_chunk_seg0_addr,
  dma_wr_chunk_seg0_len,
  dma_wr_chunk_seg1_addr,
  intake_valid,
  chunk_drop,
  intake_drop,
  intake_drop_entry,
  ar_seg_valid,
  ar_seg_ready,
  ar_seg_out,
  aw_seg_valid,
  aw_seg_ready,
  aw_seg_out,
  realign_seg_valid,
  realign_seg_ready,
  realign_seg_out
);

  `include "csh_params.vh"
  `include "csh_dma_wr_defs.vh"
  `include "csh_clog2.vh"

  localparam EW = CSH_DMA_WR_ENTRY_W;
  localparam SEG_CW = csh_clog2(CSH_DMA_WR_SEG_DEPTH + 1);
  localparam NUM = CSH_DMA_WR_CHUNKS;
  localparam OW = CSH_DMA_WR_OFS_W;
  localparam AR_SEG_W = CSH_DMA_WR_BEAT_AW + CSH_DMA_WR_SEG_BEATS_W + CSH_DMA_WR_LEN_W + EW + CSH_DMA_WR_LANE_W;
  localparam AW_SEG_W = CSH_HADDR_W + CSH_CHUNK_LEN_W + CSH_DMA_WR_LEN_W + EW + 1 + 2 * OW;
  localparam REALIGN_SEG_W = EW + 1 + CSH_DMA_WR_SHIFT_W + 1 + 2 * CSH_DMA_WR_SEG_BEATS_W +
                        CSH_DMA_WR_HOST_START_W + CSH_DMA_WR_LANE_W;

  localparam integer SEG_FULL_INT = CSH_DMA_WR_SEG_DEPTH;
  localparam [SEG_CW-1:0] SEG_FULL = SEG_FULL_INT[SEG_CW-1:0];

  input wire clk;
  input wire rst_n;
  input wire intake_take;
  input wire [EW-1:0] intake_entry;
  input wire [CSH_BUF_AW-1:0] dma_wr_chunk_buf_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] dma_wr_chunk_nbytes;
  input wire [CSH_HADDR_W-1:0] dma_wr_chunk_seg0_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] dma_wr_chunk_seg0_len;
  input wire [CSH_HADDR_W-1:0] dma_wr_chunk_seg1_addr;
  output wire intake_valid;
  input wire [NUM-1:0] chunk_drop;
  output wire intake_drop;
  output wire [EW-1:0] intake_drop_entry;
  output wire ar_seg_valid;
  input wire ar_seg_ready;
  output wire [AR_SEG_W-1:0] ar_seg_out;
  output wire aw_seg_valid;
  input wire aw_seg_ready;
  output wire [AW_SEG_W-1:0] aw_seg_out;
  output wire realign_seg_valid;
  input wire realign_seg_ready;
  output wire [REALIGN_SEG_W-1:0] realign_seg_out;

  // ----------------------------------------------------------------------------
  // Intake register
  // ----------------------------------------------------------------------------
  reg                        intake_valid_q;
  reg                        intake_pushed_q;
  reg                        intake_sel_q;
  reg                        intake_has1_q;
  reg  [             EW-1:0] intake_entry_q;
  reg  [    CSH_HADDR_W-1:0] intake_host0_q;
  reg  [    CSH_HADDR_W-1:0] intake_host1_q;
  reg  [CSH_CHUNK_LEN_W-1:0] intake_len0_m1_q;
  reg  [CSH_CHUNK_LEN_W-1:0] intake_len1_m1_q;
  reg  [     CSH_BUF_AW-1:0] intake_buf0_q;
  reg  [     CSH_BUF_AW-1:0] intake_buf1_q;

  wire [     CSH_BUF_AW-1:0] intake_seg0_ext;
  wire                       intake_has1 = dma_wr_chunk_seg0_len < dma_wr_chunk_nbytes;
  wire [CSH_CHUNK_LEN_W-1:0] intake_seg0_m1 = dma_wr_chunk_seg0_len - 1'b1;
  wire [CSH_CHUNK_LEN_W-1:0] intake_all_m1 = dma_wr_chunk_nbytes - 1'b1;
  wire [CSH_CHUNK_LEN_W-1:0] intake_len1_m1 = dma_wr_chunk_nbytes + ~dma_wr_chunk_seg0_len;
  wire [     CSH_BUF_AW-1:0] intake_buf1 = dma_wr_chunk_buf_addr + intake_seg0_ext;

  assign intake_seg0_ext = {{(CSH_BUF_AW - CSH_CHUNK_LEN_W) {1'b0}}, dma_wr_chunk_seg0_len};
  assign intake_valid    = intake_valid_q;

  // ----------------------------------------------------------------------------
  // Segment emitter
  // ----------------------------------------------------------------------------
  wire [SEG_CW-1:0] ar_seg_count;
  wire [SEG_CW-1:0] aw_seg_count;
  wire [SEG_CW-1:0] realign_seg_count;
  wire seg_room = (ar_seg_count != SEG_FULL) && (aw_seg_count != SEG_FULL) && (realign_seg_count != SEG_FULL);
  wire seg_drop;
  wire seg_push = intake_valid_q && seg_room && !seg_drop;
  wire seg_last = intake_sel_q || !intake_has1_q;

  wire [CSH_HADDR_W-1:0] seg_host = intake_sel_q ? intake_host1_q : intake_host0_q;
  wire [CSH_CHUNK_LEN_W-1:0] seg_len_m1 = intake_sel_q ? intake_len1_m1_q : intake_len0_m1_q;
  wire [CSH_BUF_AW-1:0] seg_buf = intake_sel_q ? intake_buf1_q : intake_buf0_q;

  // Last byte of the segment, counted from its first beat and from its first
  // 512-byte block, for the host and the buffer side
  wire [CSH_CHUNK_LEN_W-1:0] seg_host_beat_ofs = {{(CSH_CHUNK_LEN_W - 5) {1'b0}}, seg_host[4:0]};
  wire [CSH_CHUNK_LEN_W-1:0] seg_buf_beat_ofs = {{(CSH_CHUNK_LEN_W - 5) {1'b0}}, seg_buf[4:0]};
  wire [CSH_CHUNK_LEN_W-1:0] seg_host_block_ofs = {{(CSH_CHUNK_LEN_W - 9) {1'b0}}, seg_host[8:0]};
  wire [CSH_CHUNK_LEN_W-1:0] seg_buf_block_ofs = {{(CSH_CHUNK_LEN_W - 9) {1'b0}}, seg_buf[8:0]};
  wire [CSH_CHUNK_LEN_W-1:0] seg_host_last = seg_host_beat_ofs + seg_len_m1;
  wire [CSH_CHUNK_LEN_W-1:0] seg_buf_last = seg_buf_beat_ofs + seg_len_m1;
  wire [CSH_CHUNK_LEN_W-1:0] seg_host_block_last = seg_host_block_ofs + seg_len_m1;
  wire [CSH_CHUNK_LEN_W-1:0] seg_buf_block_last = seg_buf_block_ofs + seg_len_m1;

  wire [CSH_DMA_WR_SEG_BEATS_W-1:0] seg_host_beats_m1 = seg_host_last[CSH_CHUNK_LEN_W-1:5];
  wire [CSH_DMA_WR_SEG_BEATS_W-1:0] seg_buf_beats_m1 = seg_buf_last[CSH_CHUNK_LEN_W-1:5];
  wire [CSH_DMA_WR_SHIFT_W-1:0] seg_shift = seg_buf[4:2] - seg_host[4:2];
  wire seg_prime = (seg_buf[4:2] >= seg_host[4:2]);

  wire [AR_SEG_W-1:0] ar_seg_in;
  wire [AW_SEG_W-1:0] aw_seg_in;
  wire [REALIGN_SEG_W-1:0] realign_seg_in;

  // Chunk offset of the segment in the slot, which is 4 KiB aligned, and the
  // key that turns a host page offset of the segment into a chunk offset
  wire [OW-1:0] seg_base = seg_buf[OW-1:0];
  wire [OW-1:0] seg_key = seg_host[OW-1:0] - seg_base;

  assign ar_seg_in = {seg_buf[CSH_BUF_AW-1:5], seg_buf_beats_m1, seg_buf_block_last[8:5], intake_entry_q, seg_buf[4:0]};
  assign aw_seg_in = {seg_host, seg_len_m1, seg_host_block_last[8:5], seg_base, seg_key, intake_entry_q, seg_last};
  assign realign_seg_in = {
    intake_entry_q,
    seg_last,
    seg_shift,
    seg_prime,
    seg_host_beats_m1,
    seg_buf_beats_m1,
    seg_host[8:2],
    seg_host_last[4:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_q <= 1'b0;
      intake_sel_q   <= 1'b0;
      intake_has1_q  <= 1'b0;
      intake_entry_q <= {EW{1'b0}};
    end else if (intake_take) begin
      intake_valid_q <= 1'b1;
      intake_sel_q   <= (dma_wr_chunk_seg0_len == {CSH_CHUNK_LEN_W{1'b0}});
      intake_has1_q  <= intake_has1;
      intake_entry_q <= intake_entry;
    end else if (seg_drop) begin
      intake_valid_q <= 1'b0;
    end else if (seg_push) begin
      if (seg_last) begin
        intake_valid_q <= 1'b0;
      end else begin
        intake_sel_q <= 1'b1;
      end
    end
  end

  // A chunk whose context has an error recorded before its first segment is
  // queued is dropped whole. Once a segment is queued, the rest go as well,
  // so the three segment streams stay in step.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_pushed_q <= 1'b0;
    end else if (intake_take) begin
      intake_pushed_q <= 1'b0;
    end else if (seg_push) begin
      intake_pushed_q <= 1'b1;
    end
  end

  assign seg_drop          = intake_valid_q && !intake_pushed_q && chunk_drop[intake_entry_q];
  assign intake_drop       = seg_drop;
  assign intake_drop_entry = intake_entry_q;

  always @(posedge clk) begin
    if (intake_take) begin
      intake_host0_q   <= dma_wr_chunk_seg0_addr;
      intake_host1_q   <= dma_wr_chunk_seg1_addr;
      intake_len0_m1_q <= intake_has1 ? intake_seg0_m1 : intake_all_m1;
      intake_len1_m1_q <= intake_len1_m1;
      intake_buf0_q    <= dma_wr_chunk_buf_addr;
      intake_buf1_q    <= intake_buf1;
    end
  end

  // ----------------------------------------------------------------------------
  // Segment queues
  // ----------------------------------------------------------------------------
  wire ar_seg_in_ready;
  wire aw_seg_in_ready;
  wire realign_seg_in_ready;

  csh_fifo #(
    .WIDTH(AR_SEG_W),
    .DEPTH(CSH_DMA_WR_SEG_DEPTH)
  ) u_ar_seg_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (seg_push && ar_seg_in_ready),
    .in_ready  (ar_seg_in_ready),
    .in_data   (ar_seg_in),
    .out_valid (ar_seg_valid),
    .out_ready (ar_seg_ready),
    .out_data  (ar_seg_out),
    .fifo_count(ar_seg_count)
  );

  csh_fifo #(
    .WIDTH(AW_SEG_W),
    .DEPTH(CSH_DMA_WR_SEG_DEPTH)
  ) u_aw_seg_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (seg_push && aw_seg_in_ready),
    .in_ready  (aw_seg_in_ready),
    .in_data   (aw_seg_in),
    .out_valid (aw_seg_valid),
    .out_ready (aw_seg_ready),
    .out_data  (aw_seg_out),
    .fifo_count(aw_seg_count)
  );

  csh_fifo #(
    .WIDTH(REALIGN_SEG_W),
    .DEPTH(CSH_DMA_WR_SEG_DEPTH)
  ) u_realign_seg_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (seg_push && realign_seg_in_ready),
    .in_ready  (realign_seg_in_ready),
    .in_data   (realign_seg_in),
    .out_valid (realign_seg_valid),
    .out_ready (realign_seg_ready),
    .out_data  (realign_seg_out),
    .fifo_count(realign_seg_count)
  );

endmodule
