// ============================================================================
// csh_host_mem.sv
// Host memory AXI4 slave model
// ============================================================================

`timescale 1ns / 1ps

module csh_host_mem
  import csh_tb_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,

  input  logic         awvalid,
  output logic         awready = 1'b0,
  input  logic [4:0]   awid,
  input  logic [63:0]  awaddr,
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
  output logic [4:0]   bid,
  output logic [1:0]   bresp,
  input  logic         arvalid,
  output logic         arready = 1'b0,
  input  logic [4:0]   arid,
  input  logic [63:0]  araddr,
  input  logic [7:0]   arlen,
  input  logic [2:0]   arsize,
  input  logic [1:0]   arburst,
  output logic         rvalid = 1'b0,
  input  logic         rready,
  output logic [4:0]   rid,
  output logic [255:0] rdata,
  output logic [1:0]   rresp,
  output logic         rlast
);

  csh_tb_rng rng = new("host_mem");

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int unsigned read_latency    = 40;
  int unsigned read_jitter     = 0;
  int unsigned write_latency   = 4;
  bit          reorder         = 1;
  bit          interleave      = 1;
  int unsigned ready_gap_pct   = 0;
  int unsigned valid_gap_pct   = 0;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    bit [1:0]        resp;
    bit              on_read;
    bit              on_write;
    longint unsigned hits;
  } err_range_t;

  err_range_t err_ranges[$];

  // Reads that overlap a delay range return that many cycles later
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    int unsigned     cycles;
  } delay_range_t;

  delay_range_t delay_ranges[$];

  // --------------------------------------------------------------------------
  // Storage, shared with the reference model
  // --------------------------------------------------------------------------
  function automatic bit [7:0] read_byte(longint unsigned addr);
    return csh_tb_top.host_store.read_byte(addr);
  endfunction

  function automatic void write_byte(longint unsigned addr, bit [7:0] value);
    csh_tb_top.host_store.write_byte(addr, value);
  endfunction

  function automatic bit [31:0] read_dword(longint unsigned addr);
    return csh_tb_top.host_store.read_dword(addr);
  endfunction

  function automatic void write_dword(longint unsigned addr, bit [31:0] value);
    csh_tb_top.host_store.write_dword(addr, value);
  endfunction

  function automatic bit [63:0] read_qword(longint unsigned addr);
    return csh_tb_top.host_store.read_qword(addr);
  endfunction

  function automatic void write_qword(longint unsigned addr, bit [63:0] value);
    csh_tb_top.host_store.write_qword(addr, value);
  endfunction

  function automatic void fill(longint unsigned addr, int unsigned length, bit [7:0] value);
    csh_tb_top.host_store.fill(addr, length, value);
  endfunction

  function automatic void add_error(longint unsigned low, longint unsigned high, bit [1:0] resp,
                                    bit on_read, bit on_write);
    err_range_t range;
    range.low = low;
    range.high = high;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    range.hits = 0;
    err_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    err_ranges.delete();
  endfunction

  // Removes the ranges added with exactly these bounds and returns how many
  // beats or bursts they failed
  function automatic longint unsigned remove_error(longint unsigned low, longint unsigned high);
    err_range_t kept[$];
    longint unsigned hits;
    hits = 0;
    foreach (err_ranges[i]) begin
      if (err_ranges[i].low == low && err_ranges[i].high == high) hits += err_ranges[i].hits;
      else kept.push_back(err_ranges[i]);
    end
    err_ranges = kept;
    return hits;
  endfunction

  function automatic longint unsigned error_hits(longint unsigned low, longint unsigned high);
    longint unsigned hits;
    hits = 0;
    foreach (err_ranges[i])
      if (err_ranges[i].low == low && err_ranges[i].high == high) hits += err_ranges[i].hits;
    return hits;
  endfunction

  function automatic bit [1:0] error_for(longint unsigned low, longint unsigned high,
                                         bit is_write);
    foreach (err_ranges[i]) begin
      if (low <= err_ranges[i].high && high >= err_ranges[i].low &&
          (is_write ? err_ranges[i].on_write : err_ranges[i].on_read)) begin
        err_ranges[i].hits++;
        return err_ranges[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function automatic void add_delay(longint unsigned low, longint unsigned high, int unsigned cycles);
    delay_range_t range;
    range.low = low;
    range.high = high;
    range.cycles = cycles;
    delay_ranges.push_back(range);
  endfunction

  function automatic void clear_delays();
    delay_ranges.delete();
  endfunction

  function automatic int unsigned delay_for(longint unsigned low, longint unsigned high);
    foreach (delay_ranges[i]) begin
      if (low <= delay_ranges[i].high && high >= delay_ranges[i].low) return delay_ranges[i].cycles;
    end
    return 0;
  endfunction

  longint unsigned write_seq;

  // --------------------------------------------------------------------------
  // Statistics
  // --------------------------------------------------------------------------
  longint unsigned w_bytes;
  longint unsigned r_bytes;
  longint unsigned w_beats;
  longint unsigned r_beats;
  int unsigned     reads_outstanding;
  int unsigned     reads_outstanding_max;

  // --------------------------------------------------------------------------
  // Burst checks
  // --------------------------------------------------------------------------
  function automatic void check_burst(string channel, bit [63:0] addr, bit [7:0] len,
                                      bit [2:0] size, bit [1:0] burst);
    longint unsigned first;
    first = addr & ~64'h1F;
    if (len > 8'd15) tb_error($sformatf("host %s len %0d above 15 at %h", channel, len, addr));
    if (size != 3'd5) tb_error($sformatf("host %s size %0d is not 32 bytes at %h", channel, size, addr));
    if (burst != 2'b01) tb_error($sformatf("host %s burst type %0d is not INCR at %h", channel, burst, addr));
    if ((first & 64'hFFF) + (64'(len) + 1) * 32 > 4096)
      tb_error($sformatf("host %s burst at %h len %0d crosses 4 KiB", channel, addr, len));
  endfunction

  // --------------------------------------------------------------------------
  // Read channel
  // --------------------------------------------------------------------------
  typedef struct {
    bit [63:0]       addr;
    int unsigned     beats;
    int unsigned     next_beat;
    longint unsigned due;
  } rreq_t;

  rreq_t read_queue[32][$];
  longint unsigned bseq;
  int    current_id;

  function automatic void pick_read_beat();
    int candidates[$];
    int id;
    rreq_t req;
    longint unsigned beat_addr;
    bit [1:0] resp;

    rvalid <= 1'b0;
    if (valid_gap_pct != 0 && (rng.next() % 100) < valid_gap_pct) return;

    // Stay on the current burst unless beats may interleave
    if (current_id >= 0 && !interleave) begin
      candidates.push_back(current_id);
    end else begin
      for (int i = 0; i < 32; i++) begin
        if (read_queue[i].size() != 0 && read_queue[i][0].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return;

    if (reorder) begin
      id = candidates[rng.next() % candidates.size()];
    end else begin
      id = candidates[0];
      foreach (candidates[i]) begin
        if (read_queue[candidates[i]][0].due < read_queue[id][0].due) id = candidates[i];
      end
    end

    req = read_queue[id][0];
    beat_addr = (req.addr & ~64'h1F) + 64'(req.next_beat) * 32;
    resp = error_for(beat_addr, beat_addr + 31, 1'b0);
    rdata <= csh_tb_top.host_store.read_beat(beat_addr);
    rvalid <= 1'b1;
    rid <= 5'(id);
    rresp <= resp;
    rlast <= (req.next_beat + 1 == req.beats);
    r_bytes += (req.next_beat == 0) ? 32 - req.addr[4:0] : 32;
    r_beats++;

    read_queue[id][0].next_beat++;
    if (read_queue[id][0].next_beat == req.beats) begin
      void'(read_queue[id].pop_front());
      reads_outstanding--;
      current_id = -1;
    end else begin
      current_id = id;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Write channel
  // --------------------------------------------------------------------------
  typedef struct {
    bit [4:0]        id;
    bit [63:0]       addr;
    int unsigned     beats;
    int unsigned     next_beat;
    bit [1:0]        resp;
    longint unsigned aw_cycle;
    longint unsigned seq;
  } wreq_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0]  strb;
    bit         last;
  } wbeat_t;

  typedef struct {
    bit [4:0]        id;
    bit [1:0]        resp;
    longint unsigned due;
    longint unsigned seq;
  } bresp_t;

  wreq_t  aw_queue[$];
  wbeat_t w_queue[$];
  bresp_t b_queue[$];

  function automatic void drain_write_beats();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      wreq_t  req;
      wbeat_t beat;
      longint unsigned beat_addr;
      req = aw_queue[0];
      beat = w_queue.pop_front();
      beat_addr = (req.addr & ~64'h1F) + 64'(req.next_beat) * 32;

      if (req.next_beat == 0 && req.addr[4:0] != 0 && (beat.strb & ((32'h1 << req.addr[4:0]) - 1)) != 0)
        tb_error($sformatf("host write at %h strobes %h below its unaligned start", req.addr, beat.strb));
      if (beat.last != (req.next_beat + 1 == req.beats))
        tb_error($sformatf("host write at %h WLAST %0d on beat %0d of %0d", req.addr, beat.last,
                           req.next_beat, req.beats));

      if (req.next_beat == 0) begin
        aw_queue[0].resp = error_for(req.addr, (req.addr & ~64'h1F) + 64'(req.beats) * 32 - 1, 1'b1);
        req.resp = aw_queue[0].resp;
        write_seq++;
        aw_queue[0].seq = write_seq;
        req.seq = write_seq;
      end
      if (req.resp == 2'b00) csh_tb_top.host_store.write_beat(beat_addr, beat.data, beat.strb);
      w_bytes += $countones(beat.strb);
      w_beats++;

      // The model sees each beat in posted order, before anyone can poll it
      csh_tb_top.u_ref.observe_host_write(req.seq, beat_addr, beat.data, beat.strb, req.resp,
                                          req.aw_cycle, req.next_beat == 0);

      aw_queue[0].next_beat++;
      if (aw_queue[0].next_beat == req.beats) begin
        bresp_t b;
        b.id = req.id;
        b.resp = req.resp;
        b.due = cycle + write_latency;
        b.seq = req.seq;
        b_queue.push_back(b);
        void'(aw_queue.pop_front());
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stale responses
  // --------------------------------------------------------------------------
  // A bridge that kept a transfer across a reset would send these, with no
  // request behind them
  function automatic void inject_stale_b();
    bresp_t b;
    b.id = 5'd0;
    b.resp = 2'b00;
    b.due = cycle;
    b.seq = 0;
    b_queue.push_back(b);
  endfunction

  function automatic void inject_stale_r(int unsigned id);
    rreq_t req;
    req.addr = HOST_DATA_BASE;
    req.beats = 1;
    req.next_beat = 0;
    req.due = cycle;
    read_queue[id].push_back(req);
    reads_outstanding++;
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
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      foreach (read_queue[i]) read_queue[i].delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      current_id = -1;
      reads_outstanding = 0;
    end else begin

      // Handshakes that end a transfer
      if (rvalid && rready && rlast) csh_tb_top.u_ref.observe_host_rlast(rid);
      if (bvalid && bready) csh_tb_top.u_ref.observe_host_b(bseq);

      // Address and data acceptance
      if (arvalid && arready) begin
        rreq_t req;
        check_burst("AR", araddr, arlen, arsize, arburst);
        if (read_queue[arid].size() != 0)
          tb_error($sformatf("host AR at %h reuses ARID %0d before its RLAST", araddr, arid));
        if (araddr[1:0] != 2'b00) tb_error($sformatf("host AR address %h is not dword aligned", araddr));
        csh_tb_top.u_ref.observe_host_ar(arid, araddr, arlen);
        req.addr = araddr;
        req.beats = int'(arlen) + 1;
        req.next_beat = 0;
        req.due = cycle + read_latency + (read_jitter != 0 ? rng.next() % read_jitter : 0);
        if (delay_ranges.size() != 0)
          req.due += delay_for(araddr & ~64'h1F, (araddr & ~64'h1F) + (64'(arlen) + 1) * 32 - 1);
        // Keep same-ID order even when jitter would reverse it
        if (read_queue[arid].size() != 0 && read_queue[arid][$].due > req.due)
          req.due = read_queue[arid][$].due;
        read_queue[arid].push_back(req);
        reads_outstanding++;
        if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
      end
      if (awvalid && awready) begin
        wreq_t req;
        check_burst("AW", awaddr, awlen, awsize, awburst);
        if (awid != 5'd0) tb_error($sformatf("host AW at %h uses ID %0d, not 0", awaddr, awid));
        if (awaddr[1:0] != 2'b00) tb_error($sformatf("host AW address %h is not dword aligned", awaddr));
        req.id = awid;
        req.addr = awaddr;
        req.beats = int'(awlen) + 1;
        req.next_beat = 0;
        req.resp = 2'b00;
        req.aw_cycle = cycle;
        req.seq = 0;
        aw_queue.push_back(req);
      end
      if (wvalid && wready) begin
        wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
      end
      drain_write_beats();

      // Ready with optional gaps
      awready <= !(ready_gap_pct != 0 && (rng.next() % 100) < ready_gap_pct);
      wready <= !(ready_gap_pct != 0 && (rng.next() % 100) < ready_gap_pct);
      arready <= !(ready_gap_pct != 0 && (rng.next() % 100) < ready_gap_pct);

      // Read data
      if (!rvalid || rready) pick_read_beat();

      // Write responses
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (b_queue.size() != 0 && b_queue[0].due <= cycle &&
            !(valid_gap_pct != 0 && (rng.next() % 100) < valid_gap_pct)) begin
          bresp_t b;
          b = b_queue.pop_front();
          bvalid <= 1'b1;
          bid <= b.id;
          bresp <= b.resp;
          bseq <= b.seq;
        end
      end
    end
  end

endmodule
