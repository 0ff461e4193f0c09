// ============================================================================
// csh_dma_wr_align.v
// Buffer read realigner to host write beats
// ============================================================================

module csh_dma_wr_align (
  clk,
  rst_n,
  align_run,
  m_axi_buf_rvalid,
  m_axi_buf_rready,
  m_axi_buf_rdata,
  m_axi_buf_rresp,
  m_axi_buf_rlast,
  rd_track_push_valid,
  rd_track_push_addr,
  rd_track_push_skip,
  rd_track_push_len,
  rd_track_room,
  seg_valid,
  seg_ready,
  seg_entry,
  seg_last,
  seg_shift,
  seg_prime,
  seg_host_beats_m1,
  seg_buf_beats_m1,
  seg_host_start,
  seg_host_end,
  keep_valid,
  keep_ready,
  keep_go,
  beat_valid,
  beat_ready,
  beat_data,
  beat_strb,
  beat_last,
  buf_err_valid,
  buf_err_entry,
  rd_err_valid,
  rd_err_room,
  rd_err_entry,
  rd_err_addr,
  rd_err_resp,
  align_idle
);

  `include "csh_params.vh"
  `include "csh_dma_wr_defs.vh"
  `include "csh_clog2.vh"

  localparam R_W = CSH_HDATA_W + CSH_RESP_W + 1;
  localparam TRACK_W = CSH_BUF_AW + 1 + CSH_DMA_WR_LEN_W;
  localparam RD_TRACK_CW = csh_clog2(CSH_DMA_WR_RD_TRACK_DEPTH + 1);

  localparam integer RD_TRACK_FULL_INT = CSH_DMA_WR_RD_TRACK_DEPTH;
  localparam [RD_TRACK_CW-1:0] RD_TRACK_FULL = RD_TRACK_FULL_INT[RD_TRACK_CW-1:0];

  input wire clk;
  input wire rst_n;
  input wire align_run;

  input wire m_axi_buf_rvalid;
  output wire m_axi_buf_rready;
  input wire [CSH_HDATA_W-1:0] m_axi_buf_rdata;
  input wire [CSH_RESP_W-1:0] m_axi_buf_rresp;
  input wire m_axi_buf_rlast;

  input wire rd_track_push_valid;
  input wire [CSH_BUF_AW-1:0] rd_track_push_addr;
  input wire rd_track_push_skip;
  input wire [CSH_DMA_WR_LEN_W-1:0] rd_track_push_len;
  output wire rd_track_room;

  input wire seg_valid;
  output wire seg_ready;
  input wire [CSH_DMA_WR_ENTRY_W-1:0] seg_entry;
  input wire seg_last;
  input wire [CSH_DMA_WR_SHIFT_W-1:0] seg_shift;
  input wire seg_prime;
  input wire [CSH_DMA_WR_SEG_BEATS_W-1:0] seg_host_beats_m1;
  input wire [CSH_DMA_WR_SEG_BEATS_W-1:0] seg_buf_beats_m1;
  input wire [CSH_DMA_WR_HOST_START_W-1:0] seg_host_start;
  input wire [CSH_DMA_WR_LANE_W-1:0] seg_host_end;

  input wire keep_valid;
  output wire keep_ready;
  input wire keep_go;

  output wire beat_valid;
  input wire beat_ready;
  output wire [CSH_HDATA_W-1:0] beat_data;
  output wire [CSH_HSTRB_W-1:0] beat_strb;
  output wire beat_last;

  output wire buf_err_valid;
  output wire [CSH_DMA_WR_ENTRY_W-1:0] buf_err_entry;

  output wire rd_err_valid;
  input wire rd_err_room;
  output wire [CSH_DMA_WR_ENTRY_W-1:0] rd_err_entry;
  output wire [CSH_BUF_AW-1:0] rd_err_addr;
  output wire [CSH_RESP_W-1:0] rd_err_resp;

  output wire align_idle;

  // ----------------------------------------------------------------------------
  // Read data skid
  // ----------------------------------------------------------------------------
  wire                   rd_skid_in_ready;
  wire                   rd_skid_valid;
  wire                   rd_skid_pop;
  wire [        R_W-1:0] rd_word;
  wire [CSH_HDATA_W-1:0] rd_skid_data;
  wire [ CSH_RESP_W-1:0] rd_skid_resp;
  wire                   rd_skid_last;

  assign m_axi_buf_rready = align_run && rd_skid_in_ready;

  csh_skid #(
    .WIDTH(R_W)
  ) u_rd_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (m_axi_buf_rvalid && align_run),
    .in_ready (rd_skid_in_ready),
    .in_data  ({m_axi_buf_rdata, m_axi_buf_rresp, m_axi_buf_rlast}),
    .out_valid(rd_skid_valid),
    .out_ready(rd_skid_pop),
    .out_data (rd_word)
  );

  assign {rd_skid_data, rd_skid_resp, rd_skid_last} = rd_word;

  // ----------------------------------------------------------------------------
  // Buffer burst tracker
  // ----------------------------------------------------------------------------
  wire                        rd_track_valid;
  wire                        rd_track_in_ready;
  wire [      CSH_BUF_AW-1:0] rd_track_addr;
  wire                        rd_track_skip;
  wire [CSH_DMA_WR_LEN_W-1:0] rd_track_len;
  wire [     RD_TRACK_CW-1:0] rd_track_count;
  wire                        rd_track_pop;

  assign rd_track_room = (rd_track_count != RD_TRACK_FULL);

  csh_fifo #(
    .WIDTH(TRACK_W),
    .DEPTH(CSH_DMA_WR_RD_TRACK_DEPTH)
  ) u_rd_track_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (rd_track_push_valid && rd_track_in_ready),
    .in_ready  (rd_track_in_ready),
    .in_data   ({rd_track_push_addr, rd_track_push_skip, rd_track_push_len}),
    .out_valid (rd_track_valid),
    .out_ready (rd_track_pop),
    .out_data  ({rd_track_addr, rd_track_skip, rd_track_len}),
    .fifo_count(rd_track_count)
  );

  // ----------------------------------------------------------------------------
  // Empty bursts
  // ----------------------------------------------------------------------------
  // A burst skipped for a recorded error has no R beats. Its beats are stood
  // in for with zero data and an OKAY response, and the skid is left alone.
  reg  [CSH_DMA_WR_LEN_W-1:0] rd_empty_beat_q;

  wire                        rd_empty = rd_track_valid && rd_track_skip;
  wire                        rd_valid = rd_empty || rd_skid_valid;
  wire [     CSH_HDATA_W-1:0] rd_data = rd_empty ? {CSH_HDATA_W{1'b0}} : rd_skid_data;
  wire [      CSH_RESP_W-1:0] rd_resp = rd_empty ? {CSH_RESP_W{1'b0}} : rd_skid_resp;
  wire                        rd_last = rd_empty ? (rd_empty_beat_q == rd_track_len) : rd_skid_last;
  wire                        rd_pop;

  assign rd_skid_pop = rd_pop && !rd_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_empty_beat_q <= {CSH_DMA_WR_LEN_W{1'b0}};
    end else if (rd_pop && rd_empty) begin
      rd_empty_beat_q <= rd_last ? {CSH_DMA_WR_LEN_W{1'b0}} : rd_empty_beat_q + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Step control
  // ----------------------------------------------------------------------------
  // A segment is walked in steps. A step consumes the next buffer beat while
  // any is left and emits one host beat, except the first step of a primed
  // segment, which only loads the carry. An emitting step waits for the
  // decision on its host burst, and the beats of a dropped burst are walked
  // through without being sent.
  reg  [CSH_DMA_WR_SEG_BEATS_W-1:0] align_consumed_q;
  reg  [CSH_DMA_WR_SEG_BEATS_W-1:0] align_emit_q;
  reg                               align_sticky_q;
  reg                               align_reported_q;
  reg                               align_gone_q;
  reg  [           CSH_HDATA_W-1:0] align_carry_q;

  wire                              align_consume = (align_consumed_q <= seg_buf_beats_m1);
  wire                              align_emit = !(seg_prime && (align_consumed_q == {CSH_DMA_WR_SEG_BEATS_W{1'b0}}));
  wire                              align_r_ok = !align_consume || rd_valid;
  wire                              align_err_now = align_consume && rd_resp[CSH_DMA_WR_RESP_ERR_BIT];
  wire                              align_report = align_err_now && !align_reported_q;
  wire                              align_keep_ok = !align_emit || keep_valid;
  wire                              align_send = align_emit && keep_go;
  wire                              align_err_ok = !align_report || rd_err_room;
  wire                              align_step_ok = seg_valid && align_r_ok && align_keep_ok && align_err_ok;
  wire                              align_fire = align_step_ok && (!align_send || beat_ready);
  wire                              align_first = (align_emit_q == {CSH_DMA_WR_SEG_BEATS_W{1'b0}});
  wire                              align_final = (align_emit_q == seg_host_beats_m1);
  wire                              align_seg_end = align_fire && align_emit && align_final;
  wire                              align_take_r = align_fire && align_consume;

  assign rd_pop        = align_take_r;
  assign rd_track_pop  = align_take_r && rd_last;
  assign seg_ready     = align_seg_end;
  assign buf_err_valid = align_fire && align_err_now;
  assign buf_err_entry = seg_entry;
  assign rd_err_valid  = align_fire && align_report;
  assign rd_err_entry  = seg_entry;
  assign rd_err_addr   = rd_track_addr;
  assign rd_err_resp   = rd_resp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_consumed_q <= {CSH_DMA_WR_SEG_BEATS_W{1'b0}};
      align_emit_q     <= {CSH_DMA_WR_SEG_BEATS_W{1'b0}};
    end else if (align_seg_end) begin
      align_consumed_q <= {CSH_DMA_WR_SEG_BEATS_W{1'b0}};
      align_emit_q     <= {CSH_DMA_WR_SEG_BEATS_W{1'b0}};
    end else if (align_fire) begin
      if (align_consume) begin
        align_consumed_q <= align_consumed_q + 1'b1;
      end
      if (align_emit) begin
        align_emit_q <= align_emit_q + 1'b1;
      end
    end
  end

  // Once a buffer beat of a chunk fails, every later beat of that chunk is
  // written with strobes off, so the bursts still complete on the host side.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_sticky_q <= 1'b0;
    end else if (align_seg_end && seg_last) begin
      align_sticky_q <= 1'b0;
    end else if (align_fire && align_err_now) begin
      align_sticky_q <= 1'b1;
    end
  end

  // Once an empty beat is taken, every later beat of the chunk carries no
  // data, and the carry it leaves behind is empty as well
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_gone_q <= 1'b0;
    end else if (align_seg_end && seg_last) begin
      align_gone_q <= 1'b0;
    end else if (align_take_r && rd_empty) begin
      align_gone_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_reported_q <= 1'b0;
    end else if (align_take_r && rd_last) begin
      align_reported_q <= 1'b0;
    end else if (align_fire && align_report) begin
      align_reported_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (align_take_r) begin
      align_carry_q <= rd_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Realigner
  // ----------------------------------------------------------------------------
  wire [2*CSH_HDATA_W-1:0] align_window = {rd_data, align_carry_q};

  assign beat_data = align_window[{1'b0, seg_shift, 5'b00000}+:CSH_HDATA_W];

  // ----------------------------------------------------------------------------
  // Strobes and burst end
  // ----------------------------------------------------------------------------
  wire [CSH_DMA_WR_LANE_W-1:0] align_lo_lane = {seg_host_start[CSH_DMA_WR_SHIFT_W-1:0], 2'b00};
  wire [      CSH_HSTRB_W-1:0] align_ones = {CSH_HSTRB_W{1'b1}};
  wire [      CSH_HSTRB_W-1:0] align_lo_mask;
  wire [      CSH_HSTRB_W-1:0] align_hi_mask;

  assign align_lo_mask = align_first ? (align_ones << align_lo_lane) : align_ones;
  assign align_hi_mask = align_final ? (align_ones >> (~seg_host_end)) : align_ones;

  wire                        align_off = align_sticky_q || align_err_now || align_gone_q;
  wire [CSH_DMA_WR_LEN_W-1:0] align_host_first;
  wire [CSH_DMA_WR_LEN_W-1:0] align_host_beat;

  // Lanes that come from the current buffer beat are cleared when that beat
  // is empty, and the lanes from the carry keep the data of the last burst
  wire [     CSH_HSTRB_W-1:0] align_empty_mask;

  assign align_empty_mask = (align_consume && rd_empty) ? (align_ones >> {seg_shift, 2'b00}) : align_ones;

  assign align_host_first = seg_host_start[CSH_DMA_WR_HOST_START_W-1:CSH_DMA_WR_SHIFT_W];
  assign align_host_beat  = align_host_first + align_emit_q[CSH_DMA_WR_LEN_W-1:0];

  assign beat_valid       = align_step_ok && align_send;
  assign keep_ready       = align_fire && align_emit && beat_last;
  assign beat_strb        = align_off ? {CSH_HSTRB_W{1'b0}} : (align_lo_mask & align_hi_mask & align_empty_mask);
  assign beat_last        = align_final || (align_host_beat == {CSH_DMA_WR_LEN_W{1'b1}});

  assign align_idle       = !rd_skid_valid && !rd_track_valid && !seg_valid;

endmodule
