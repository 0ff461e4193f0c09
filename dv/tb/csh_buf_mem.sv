// ============================================================================
// csh_buf_mem.sv
// Buffer SRAM AXI4 slave model
// ============================================================================

`timescale 1ns / 1ps

module csh_buf_mem
  import csh_tb_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,

  input  logic         awvalid,
  output logic         awready = 1'b0,
  input  logic [31:0]  awaddr,
  input  logic [7:0]   awlen,
  input  logic [2:0]   awsize,
  input  logic [1:0]   awburst,
  input  logic         wvalid,
  output logic         wready = 1'b0,
  input  logic [255:0] wdata,
  input  logic [31:0]  wstrb,
  input  logic         wlast,
  output logic         bvalid = 1'b0,
  input  logic         bready,
  output logic [1:0]   bresp,
  input  logic         arvalid,
  output logic         arready = 1'b0,
  input  logic [31:0]  araddr,
  input  logic [7:0]   arlen,
  input  logic [2:0]   arsize,
  input  logic [1:0]   arburst,
  output logic         rvalid = 1'b0,
  input  logic         rready,
  output logic [255:0] rdata,
  output logic [1:0]   rresp,
  output logic         rlast
);

  csh_tb_rng rng = new("buf_mem");

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int unsigned read_latency  = 2;
  int unsigned write_latency = 1;
  int unsigned ready_gap_pct = 0;
  int unsigned valid_gap_pct = 0;

  typedef struct {
    bit [31:0] low;
    bit [31:0] high;
    bit [1:0]  resp;
    bit        on_read;
    bit        on_write;
  } err_range_t;

  err_range_t err_ranges[$];

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  function automatic bit [7:0] read_byte(bit [31:0] addr);
    return csh_tb_top.buf_store.read_byte(addr);
  endfunction

  function automatic void write_byte(bit [31:0] addr, bit [7:0] value);
    csh_tb_top.buf_store.write_byte(addr, value);
  endfunction

  function automatic void add_error(bit [31:0] low, bit [31:0] high, bit [1:0] resp,
                                    bit on_read, bit on_write);
    err_range_t range;
    range.low = low;
    range.high = high;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    err_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    err_ranges.delete();
  endfunction

  function automatic bit [1:0] error_for(bit [31:0] low, bit [31:0] high, bit is_write);
    foreach (err_ranges[i]) begin
      if (low <= err_ranges[i].high && high >= err_ranges[i].low &&
          (is_write ? err_ranges[i].on_write : err_ranges[i].on_read))
        return err_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic void check_burst(string channel, bit [31:0] addr, bit [7:0] len,
                                      bit [2:0] size, bit [1:0] burst);
    if (len > 8'd15) tb_error($sformatf("buffer %s len %0d above 15 at %h", channel, len, addr));
    if (size != 3'd5) tb_error($sformatf("buffer %s size %0d is not 32 bytes at %h", channel, size, addr));
    if (burst != 2'b01) tb_error($sformatf("buffer %s burst type %0d is not INCR at %h", channel, burst, addr));
    if (({20'h0, addr[11:0]} & 32'hFE0) + (32'(len) + 1) * 32 > 4096)
      tb_error($sformatf("buffer %s burst at %h len %0d crosses 4 KiB", channel, addr, len));
  endfunction

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------
  typedef struct {
    bit [31:0]       addr;
    int unsigned     beats;
    int unsigned     next_beat;
    longint unsigned due;
    bit [1:0]        resp;
  } req_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0]  strb;
    bit         last;
  } wbeat_t;

  typedef struct {
    bit [1:0]        resp;
    longint unsigned due;
  } bresp_t;

  req_t   ar_queue[$];
  req_t   aw_queue[$];
  wbeat_t w_queue[$];
  bresp_t b_queue[$];

  longint unsigned w_beats;
  longint unsigned r_beats;

  // Write bursts per 4 KiB page still waiting for their B response
  int unsigned     pending_writes[int unsigned];
  int unsigned     b_pages[$];

  function automatic int unsigned writes_pending(bit [31:0] addr);
    int unsigned page = addr >> 12;
    return pending_writes.exists(page) ? pending_writes[page] : 0;
  endfunction

  function automatic void drain_write_beats();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      req_t   req;
      wbeat_t beat;
      bit [31:0] beat_addr;
      req = aw_queue[0];
      beat = w_queue.pop_front();
      beat_addr = (req.addr & ~32'h1F) + 32'(req.next_beat) * 32;
      if (req.next_beat == 0) begin
        aw_queue[0].resp = error_for(req.addr, (req.addr & ~32'h1F) + 32'(req.beats) * 32 - 1, 1'b1);
        req.resp = aw_queue[0].resp;
      end
      if (beat.last != (req.next_beat + 1 == req.beats))
        tb_error($sformatf("buffer write at %h WLAST %0d on beat %0d of %0d", req.addr, beat.last,
                           req.next_beat, req.beats));
      if (req.resp == 2'b00) csh_tb_top.buf_store.write_beat(beat_addr, beat.data, beat.strb);
      w_beats++;
      aw_queue[0].next_beat++;
      if (aw_queue[0].next_beat == req.beats) begin
        bresp_t b;
        b.resp = req.resp;
        b.due = cycle + write_latency;
        b_queue.push_back(b);
        void'(aw_queue.pop_front());
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Channel process
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      bresp <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      b_pages.delete();
      pending_writes.delete();
    end else begin
      if (bvalid && bready) begin
        int unsigned page;
        page = b_pages.pop_front();
        pending_writes[page]--;
      end
      if (arvalid && arready) begin
        req_t req;
        check_burst("AR", araddr, arlen, arsize, arburst);
        req.addr = araddr;
        req.beats = int'(arlen) + 1;
        req.next_beat = 0;
        req.due = cycle + read_latency;
        req.resp = 2'b00;
        ar_queue.push_back(req);
      end
      if (awvalid && awready) begin
        req_t req;
        check_burst("AW", awaddr, awlen, awsize, awburst);
        req.addr = awaddr;
        req.beats = int'(awlen) + 1;
        req.next_beat = 0;
        req.due = 0;
        req.resp = 2'b00;
        aw_queue.push_back(req);
        if (!pending_writes.exists(awaddr >> 12)) pending_writes[awaddr >> 12] = 0;
        pending_writes[awaddr >> 12]++;
        b_pages.push_back(awaddr >> 12);
      end
      if (wvalid && wready) begin
        wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
      end
      drain_write_beats();

      awready <= !(ready_gap_pct != 0 && (rng.next() % 100) < ready_gap_pct);
      wready <= !(ready_gap_pct != 0 && (rng.next() % 100) < ready_gap_pct);
      arready <= !(ready_gap_pct != 0 && (rng.next() % 100) < ready_gap_pct);

      // Read data, in order
      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        if (ar_queue.size() != 0 && ar_queue[0].due <= cycle &&
            !(valid_gap_pct != 0 && (rng.next() % 100) < valid_gap_pct)) begin
          bit [31:0] beat_addr;
          beat_addr = (ar_queue[0].addr & ~32'h1F) + 32'(ar_queue[0].next_beat) * 32;
          rdata <= csh_tb_top.buf_store.read_beat(beat_addr);
          rresp <= error_for(beat_addr, beat_addr + 31, 1'b0);
          rvalid <= 1'b1;
          rlast <= (ar_queue[0].next_beat + 1 == ar_queue[0].beats);
          r_beats++;
          ar_queue[0].next_beat++;
          if (ar_queue[0].next_beat == ar_queue[0].beats) void'(ar_queue.pop_front());
        end
      end

      // Write responses
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (b_queue.size() != 0 && b_queue[0].due <= cycle &&
            !(valid_gap_pct != 0 && (rng.next() % 100) < valid_gap_pct)) begin
          bresp_t b;
          b = b_queue.pop_front();
          bvalid <= 1'b1;
          bresp <= b.resp;
        end
      end
    end
  end

endmodule
