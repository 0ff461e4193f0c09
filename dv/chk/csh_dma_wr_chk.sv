// ============================================================================
// csh_dma_wr_chk.sv
// Checker bound into csh_dma_wr
// ============================================================================

module csh_dma_wr_chk #(
    parameter int NUM        = 8,
    parameter int EW         = 3,
    parameter int RESP_DEPTH   = 8,
    parameter int ERR_DEPTH  = 2,
    parameter int RD_TRACK_DEPTH = 4,
    parameter int ERR_CW     = 2,
    parameter int NUM_CTX    = 256
) (
    input logic              clk,
    input logic              rst_n,
    // Host write port
    input logic              awvalid,
    input logic              awready,
    input logic [       4:0] awid,
    input logic [      63:0] awaddr,
    input logic [       7:0] awlen,
    input logic [       2:0] awsize,
    input logic [       1:0] awburst,
    input logic              wvalid,
    input logic              wready,
    input logic [     255:0] wdata,
    input logic [      31:0] wstrb,
    input logic              wlast,
    input logic              bvalid,
    input logic              bready,
    input logic [       4:0] bid,
    input logic [       1:0] bresp,
    // Buffer read port
    input logic              arvalid,
    input logic              arready,
    input logic [      31:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              rvalid,
    input logic              rready,
    input logic [     255:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast,
    // Chunks and returns
    input logic              chunk_valid,
    input logic              chunk_ready,
    input logic [       7:0] chunk_ctx,
    input logic [       5:0] chunk_chunk,
    input logic [      31:0] chunk_buf_addr,
    input logic [      12:0] chunk_nbytes,
    input logic              chunk_fw,
    input logic              chunk_skip,
    input logic [      14:0] chunk_status,
    input logic [      63:0] chunk_seg0_addr,
    input logic [      12:0] chunk_seg0_len,
    input logic [      63:0] chunk_seg1_addr,
    input logic              ret_valid,
    input logic              ret_ready,
    input logic [      61:0] ret_payload,
    input logic              err_valid,
    input logic              err_ready,
    input logic [      76:0] err_payload,
    // Shared queue and lookup
    input logic              cqe_valid,
    input logic              cqe_ready,
    input logic [     191:0] cqe_payload,
    input logic              token_valid,
    input logic              token_ready,
    input logic [       5:0] token_vector,
    input logic              lookup_valid,
    input logic              answer_valid,
    input logic              answer_send,
    input logic [      63:0] answer_addr,
    input logic [       7:0] msix_issued,
    input logic [       7:0] msix_done,
    input logic              idle,
    // Internal state
    input logic [   NUM-1:0] chunk_busy,
    input logic [   NUM-1:0] chunk_done,
    input logic              intake_take,
    input logic [    EW-1:0] free_entry,
    input logic              wresp_valid,
    input logic              wresp_data,
    input logic              wresp_err,
    input logic [    EW-1:0] wresp_entry,
    input logic              buf_err_valid,
    input logic [    EW-1:0] buf_err_entry,
    input logic              rd_err_valid,
    input logic [ERR_CW-1:0] host_err_count,
    input logic [ERR_CW-1:0] rd_err_count,
    input logic [       1:0] head_state,
    input logic              order_valid,
    input logic              order_head,
    input logic [       2:0] realign_shift,
    input logic              realign_prime,
    input logic              realign_seg_start,
    input logic              seg_two,
    // Recorded-error flags
    input logic [NUM_CTX-1:0] cmd_ctx_err,
    input logic              ar_load,
    input logic [       7:0] ar_load_ctx,
    input logic              ar_empty,
    input logic              intake_drop,
    // Buffer AR loads and host burst picks
    input logic [      26:0] ar_load_beat,
    input logic [       3:0] ar_load_len,
    input logic [    EW-1:0] ar_load_entry,
    input logic              data_pick,
    input logic [      63:0] data_pick_addr,
    input logic [    EW-1:0] data_pick_entry,
    input logic              aw_load,
    input logic [       3:0] aw_load_len
);

  `include "csh_dma_wr_defs.vh"

  // ----------------------------------------------------------------------------
  // Port protocols
  // ----------------------------------------------------------------------------
  csh_axi_chk #(
      .ADDR_W          (64),
      .ID_W            (5),
      .DATA_W          (256),
      .MAX_LEN         (15),
      .MAX_READS       (1),
      .MAX_READS_PER_ID(1)
  ) u_host_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(1'b0),
      .arready(1'b0),
      .arid   (5'd0),
      .araddr (64'd0),
      .arlen  (8'd0),
      .arsize (3'd5),
      .arburst(2'b01),
      .rvalid (1'b0),
      .rready (1'b0),
      .rid    (5'd0),
      .rdata  (256'd0),
      .rresp  (2'b00),
      .rlast  (1'b0)
  );

  csh_axi_chk #(
      .ADDR_W          (32),
      .ID_W            (1),
      .DATA_W          (256),
      .MAX_LEN         (15),
      .MAX_READS       (RD_TRACK_DEPTH),
      .MAX_READS_PER_ID(RD_TRACK_DEPTH)
  ) u_buf_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(1'b0),
      .awready(1'b0),
      .awid   (1'b0),
      .awaddr (32'd0),
      .awlen  (8'd0),
      .awsize (3'd5),
      .awburst(2'b01),
      .wvalid (1'b0),
      .wready (1'b0),
      .wdata  (256'd0),
      .wstrb  (32'd0),
      .wlast  (1'b0),
      .bvalid (1'b0),
      .bready (1'b0),
      .bid    (1'b0),
      .bresp  (2'b00),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (1'b0),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (1'b0),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  csh_vr_chk #(
      .WIDTH(8 + 6 + 32 + 13 + 1 + 1 + 15 + 64 + 13 + 64)
  ) u_chunk_vr_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(chunk_valid),
      .ready(chunk_ready),
      .data({
        chunk_ctx,
        chunk_chunk,
        chunk_buf_addr,
        chunk_nbytes,
        chunk_fw,
        chunk_skip,
        chunk_status,
        chunk_seg0_addr,
        chunk_seg0_len,
        chunk_seg1_addr
      })
  );

  csh_vr_chk #(
      .WIDTH(62)
  ) u_ret_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ret_valid),
      .ready(ret_ready),
      .data (ret_payload)
  );

  csh_vr_chk #(
      .WIDTH(77)
  ) u_err_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(err_valid),
      .ready(err_ready),
      .data (err_payload)
  );

  csh_vr_chk #(
      .WIDTH(192)
  ) u_cqe_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cqe_valid),
      .ready(cqe_ready),
      .data (cqe_payload)
  );

  csh_vr_chk #(
      .WIDTH(6)
  ) u_token_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(token_valid),
      .ready(token_ready),
      .data (token_vector)
  );

  // ----------------------------------------------------------------------------
  // Burst rules beyond the generic AXI checker
  // ----------------------------------------------------------------------------
  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> awid == 5'd0 && awsize == 3'd5 && awaddr[1:0] == 2'b00)
  else $error("csh_dma_wr_chk: AW with ID %0d size %0d addr %h", awid, awsize, awaddr);

  a_ar_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> araddr[4:0] == 5'd0 && arsize == 3'd5)
  else $error("csh_dma_wr_chk: buffer read at %h is not a whole-beat read", araddr);

  // ----------------------------------------------------------------------------
  // Chunk contract
  // ----------------------------------------------------------------------------
  logic        chunk_has1;
  logic [12:0] chunk_seg0_bytes;
  logic [12:0] chunk_seg1_bytes;

  assign chunk_has1       = chunk_seg0_len < chunk_nbytes;
  assign chunk_seg0_bytes = chunk_has1 ? chunk_seg0_len : chunk_nbytes;
  assign chunk_seg1_bytes = chunk_has1 ? chunk_nbytes - chunk_seg0_len : 13'd0;

  a_chunk_moving_status :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_valid && !chunk_skip && chunk_nbytes != 13'd0 |-> chunk_status == 15'd0)
  else $error("csh_dma_wr_chk: chunk that moves data carries status %h", chunk_status);

  a_chunk_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_valid && !chunk_skip |->
                   chunk_nbytes <= 13'd4096 && chunk_buf_addr[1:0] == 2'b00 &&
                   chunk_seg0_addr[1:0] == 2'b00 && (!chunk_has1 || chunk_seg0_len[1:0] == 2'b00) &&
                   (!chunk_has1 || chunk_seg1_addr[1:0] == 2'b00))
  else $error("csh_dma_wr_chk: chunk of %0d bytes is not dword shaped", chunk_nbytes);

  a_chunk_slot_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_valid && !chunk_skip && chunk_nbytes != 13'd0 |-> chunk_buf_addr[11:0] == 12'd0)
  else $error("csh_dma_wr_chk: chunk buffer address %h is not 4 KiB aligned", chunk_buf_addr);

  a_chunk_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_valid && !chunk_skip |->
                   {1'b0, chunk_seg0_addr[11:0]} + chunk_seg0_bytes <= 13'd4096 &&
                   {1'b0, chunk_seg1_addr[11:0]} + chunk_seg1_bytes <= 13'd4096)
  else $error("csh_dma_wr_chk: a segment crosses a host page");

  // ----------------------------------------------------------------------------
  // Chunk table
  // ----------------------------------------------------------------------------
  a_no_double_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) intake_take |-> !chunk_busy[free_entry])
  else $error("csh_dma_wr_chk: entry %0d allocated while busy", free_entry);

  a_done_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (chunk_done & ~chunk_busy) == '0)
  else $error("csh_dma_wr_chk: done entry that is not busy");

  a_bresp_to_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wresp_valid && wresp_data |->
                   chunk_busy[wresp_entry] && !chunk_done[wresp_entry])
  else $error("csh_dma_wr_chk: write response for entry %0d that is free or done", wresp_entry);

  a_buf_err_to_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n) buf_err_valid |-> chunk_busy[buf_err_entry])
  else $error("csh_dma_wr_chk: buffer error for free entry %0d", buf_err_entry);

  // ----------------------------------------------------------------------------
  // Error events are never dropped
  // ----------------------------------------------------------------------------
  a_host_err_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wresp_valid && wresp_err |-> 32'(host_err_count) < ERR_DEPTH)
  else $error("csh_dma_wr_chk: host error with its event queue full");

  a_rd_err_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_err_valid |-> 32'(rd_err_count) < ERR_DEPTH)
  else $error("csh_dma_wr_chk: buffer error with its event queue full");

  // ----------------------------------------------------------------------------
  // MSI-X lookup and counters
  // ----------------------------------------------------------------------------
  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   answer_valid |-> head_state == CSH_DMA_WR_HEAD_LOOKUP)
  else $error("csh_dma_wr_chk: lookup answer with no lookup outstanding");

  a_answer_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   answer_valid && answer_send |-> answer_addr[1:0] == 2'b00)
  else $error("csh_dma_wr_chk: message address %h is not dword aligned", answer_addr);

  a_cqe_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cqe_valid |-> cqe_payload[131:128] == 4'h0)
  else $error("csh_dma_wr_chk: CQ entry address %h is not 16-byte aligned", cqe_payload[191:128]);

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(cqe_ready && token_ready))
  else $error("csh_dma_wr_chk: CQ entry and token may both be pushed in one cycle");

  a_lookup_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |=> !lookup_valid)
  else $error("csh_dma_wr_chk: lookup request longer than one cycle");

  a_lookup_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_valid |-> head_state == CSH_DMA_WR_HEAD_LOOKUP)
  else $error("csh_dma_wr_chk: lookup request outside the wait state");

  a_msix_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(8'(msix_issued - msix_done)) <= RESP_DEPTH + 1)
  else $error("csh_dma_wr_chk: %0d messages issued and %0d done", msix_issued, msix_done);

  logic       past_valid;
  logic [7:0] msix_done_d;
  logic [7:0] msix_issued_d;
  logic       msix_send_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    msix_done_d   <= msix_done;
    msix_issued_d <= msix_issued;
    msix_send_d   <= answer_valid && answer_send;
  end

  a_msix_done_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   past_valid |-> msix_done == msix_done_d || msix_done == msix_done_d + 8'd1)
  else $error("csh_dma_wr_chk: dma_msix_done jumped");

  a_msix_issued_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   past_valid |-> msix_issued == msix_issued_d + 8'(msix_send_d))
  else $error("csh_dma_wr_chk: dma_msix_issued moved without a send answer");

  // ----------------------------------------------------------------------------
  // Write order
  // ----------------------------------------------------------------------------
  a_misc_w_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   order_valid && order_head |-> head_state == CSH_DMA_WR_HEAD_SENT)
  else $error("csh_dma_wr_chk: shared queue burst due on W but not issued");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   idle |-> !awvalid && !wvalid && !arvalid && !ret_valid && !err_valid &&
                   chunk_busy == '0)
  else $error("csh_dma_wr_chk: idle with traffic outstanding");

  // ----------------------------------------------------------------------------
  // Cover points
  // ----------------------------------------------------------------------------
  // ----------------------------------------------------------------------------
  // Recorded-error window
  // ----------------------------------------------------------------------------
  // The flag of a context is seen from cycle r + 1. A buffer AR loaded in
  // cycle g is first asserted at g + 1, which must lie before r + ERR_STOP.
  localparam int ERR_STOP = 8;
  localparam int CTX_AW = $clog2(NUM_CTX);

  logic [3:0] err_age[NUM_CTX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) err_age[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        err_age[c] <= !cmd_ctx_err[c] ? 4'd0 : (err_age[c] == 4'hF) ? 4'hF : err_age[c] + 4'd1;
      end
    end
  end

  wire [CTX_AW-1:0] ar_ctx = ar_load_ctx[CTX_AW-1:0];

  a_ar_in_error_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_load && cmd_ctx_err[ar_ctx] |-> (int'(err_age[ar_ctx]) + 2 < ERR_STOP))
  else $error("csh_dma_wr_chk: buffer AR of context %0d loaded %0d cycles after its error was recorded", ar_ctx,
              int'(err_age[ar_ctx]) + 1);

  // ----------------------------------------------------------------------------
  // Host bursts follow their buffer reads
  // ----------------------------------------------------------------------------
  // A data burst is picked into the AW register only after the buffer AR that
  // holds its first byte was loaded. Every buffer AR of a flagged context is
  // loaded before r + 7 (above), so no host AW of a flagged Read chunk is
  // first asserted at r + 8 or later unless its buffer AR was asserted
  // earlier. Chunk offsets are the low 12 bits of the slot address.
  logic [12:0] ent_seg0_len  [NUM];
  logic [63:0] ent_seg0_addr [NUM];
  logic [63:0] ent_seg1_addr [NUM];
  logic [ 7:0] ent_ar_end    [NUM];
  logic [ 7:0] ent_ctx       [NUM];
  int          ent_out       [NUM];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM; n++) begin
        ent_ar_end[n] <= '0;
        ent_out[n]    <= 0;
      end
    end else begin
      if (intake_take) begin
        ent_seg0_len[free_entry]  <= chunk_has1 ? chunk_seg0_len : chunk_nbytes;
        ent_seg0_addr[free_entry] <= chunk_seg0_addr;
        ent_seg1_addr[free_entry] <= chunk_seg1_addr;
        ent_ctx[free_entry]       <= chunk_ctx;
        ent_ar_end[free_entry]    <= '0;
      end
      if (ar_load) begin
        ent_ar_end[ar_load_entry] <= {1'b0, ar_load_beat[6:0]} + 8'(ar_load_len) + 8'd1;
      end
      for (int n = 0; n < NUM; n++) begin
        ent_out[n] <= ent_out[n] + int'(data_pick && data_pick_entry == EW'(n)) -
            int'(wresp_valid && wresp_data && wresp_entry == EW'(n));
      end
    end
  end

  function automatic logic [12:0] pick_offset(input logic [63:0] addr, input int n);
    logic [12:0] in_seg0;
    in_seg0 = {1'b0, addr[11:0] - ent_seg0_addr[n][11:0]};
    if (addr[63:12] == ent_seg0_addr[n][63:12] && addr[11:0] >= ent_seg0_addr[n][11:0] &&
        in_seg0 < ent_seg0_len[n]) begin
      return in_seg0;
    end
    return ent_seg0_len[n] + {1'b0, addr[11:0] - ent_seg1_addr[n][11:0]};
  endfunction

  logic [12:0] pick_ofs;
  assign pick_ofs = pick_offset(data_pick_addr, int'(data_pick_entry));

  a_aw_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
                   data_pick |-> {3'b000, pick_ofs[12:5]} < {3'b000, ent_ar_end[data_pick_entry]})
  else $error("csh_dma_wr_chk: host burst at %h of entry %0d before the buffer read of its first byte",
              data_pick_addr, data_pick_entry);

  // A chunk is done only once every burst it issued has its write response
  for (genvar n = 0; n < NUM; n++) begin : g_ent
    a_done_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
                     chunk_done[n] |-> ent_out[n] == 0)
    else $error("csh_dma_wr_chk: entry %0d done with %0d host bursts unanswered", n, ent_out[n]);

    a_answer_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wresp_valid && wresp_data && wresp_entry == EW'(n) |-> ent_out[n] > 0)
    else $error("csh_dma_wr_chk: write response for entry %0d with no burst outstanding", n);
  end

  // ----------------------------------------------------------------------------
  // W beats per burst
  // ----------------------------------------------------------------------------
  // Bursts enter the AW register in W order, so each W burst must carry the
  // beat count of the oldest burst picked and not yet written.
  int unsigned w_lens[$];
  int unsigned w_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_lens.delete();
      w_beat <= 0;
    end else begin
      if (wvalid && wready) begin
        w_beat <= wlast ? 0 : w_beat + 1;
        if (wlast && w_lens.size() > 0) void'(w_lens.pop_front());
      end
      if (aw_load) w_lens.push_back(int'(aw_load_len));
    end
  end

  a_w_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> w_lens.size() > 0)
  else $error("csh_dma_wr_chk: W beat with no burst picked");

  a_w_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wvalid && w_lens.size() > 0 |-> wlast == (w_beat == w_lens[0]))
  else $error("csh_dma_wr_chk: WLAST %b on beat %0d of a burst of %0d beats", wlast, w_beat,
              w_lens[0] + 1);

  // Host AW of a flagged chunk first asserted at r + 8 or later
  wire [CTX_AW-1:0] pick_ctx = ent_ctx[data_pick_entry][CTX_AW-1:0];

  c_aw_late :
  cover property (@(posedge clk) disable iff (!rst_n)
                  data_pick && cmd_ctx_err[pick_ctx] && err_age[pick_ctx] >= 4'd6);

  c_empty_burst :
  cover property (@(posedge clk) disable iff (!rst_n) ar_empty);

  c_intake_drop :
  cover property (@(posedge clk) disable iff (!rst_n) intake_drop);

  c_buf_error :
  cover property (@(posedge clk) disable iff (!rst_n) buf_err_valid);
  c_host_data_error :
  cover property (@(posedge clk) disable iff (!rst_n) wresp_valid && wresp_data && wresp_err);
  c_host_misc_error :
  cover property (@(posedge clk) disable iff (!rst_n) wresp_valid && !wresp_data && wresp_err);
  c_msix_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) answer_valid && !answer_send);
  c_msix_sent :
  cover property (@(posedge clk) disable iff (!rst_n) answer_valid && answer_send);
  c_cqe_and_token :
  cover property (@(posedge clk) disable iff (!rst_n) cqe_valid && token_valid);
  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) &chunk_busy);
  c_two_segments :
  cover property (@(posedge clk) disable iff (!rst_n) intake_take && seg_two);
  c_skip_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) chunk_valid && chunk_ready && chunk_skip);
  c_unprimed :
  cover property (@(posedge clk) disable iff (!rst_n) realign_seg_start && !realign_prime);
  c_w_burst_to_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
                  wvalid && wready && wlast ##1 wvalid && wready);
  c_misc_after_data :
  cover property (@(posedge clk) disable iff (!rst_n)
                  wvalid && wready && wlast && wstrb != '0 ##1 order_valid && order_head);
  c_err_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && !err_ready);

  generate
    for (genvar s = 0; s < 8; s++) begin : g_shift
      c_shift :
      cover property (@(posedge clk) disable iff (!rst_n)
                      realign_seg_start && realign_shift == 3'(s));
    end
  endgenerate

endmodule
