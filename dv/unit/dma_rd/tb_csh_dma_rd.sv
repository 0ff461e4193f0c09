// ============================================================================
// tb_csh_dma_rd.sv
// Unit testbench of the host read mover
// ============================================================================


module tb_csh_dma_rd;

  // ----------------------------------------------------------------------------
  // Address map of the testbench
  // ----------------------------------------------------------------------------
  localparam longint unsigned FETCH_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned PRP_BASE = 64'h0000_0002_0000_0000;
  localparam longint unsigned DATA_BASE = 64'h0000_0040_0000_0000;
  localparam int unsigned BUF_BASE = 32'h1000_0000;
  localparam int BUF_SLOTS = 16;
  localparam int DATA_TAGS = 28;

  localparam logic [14:0] STS_SUCCESS = 15'h0000;
  localparam logic [14:0] STS_XFER_ERR = 15'h0004;
  localparam logic [14:0] STS_INTERNAL = 15'h0006;

  localparam logic [2:0] ERRK_SQ_FETCH = 3'd0;
  localparam logic [2:0] ERRK_PRP_LIST = 3'd1;
  localparam logic [2:0] ERRK_DATA_READ = 3'd2;
  localparam logic [2:0] ERRK_BUF_WRITE = 3'd7;

  localparam int FW_LENGTHS[5] = '{1, 6, 17, 499, 4095};
  localparam int FW_OFFSETS[4] = '{0, 4, 'h104, 'hFF8};

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Reset edge before the first clock edge, so every flop starts from reset
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  logic         m_axi_host_arvalid;
  logic         m_axi_host_arready;
  logic [  4:0] m_axi_host_arid;
  logic [ 63:0] m_axi_host_araddr;
  logic [  7:0] m_axi_host_arlen;
  logic [  2:0] m_axi_host_arsize;
  logic [  1:0] m_axi_host_arburst;
  logic         m_axi_host_rvalid;
  logic         m_axi_host_rready;
  logic [  4:0] m_axi_host_rid;
  logic [255:0] m_axi_host_rdata;
  logic [  1:0] m_axi_host_rresp;
  logic         m_axi_host_rlast;
  logic         m_axi_buf_awvalid;
  logic         m_axi_buf_awready;
  logic [ 31:0] m_axi_buf_awaddr;
  logic [  7:0] m_axi_buf_awlen;
  logic [  2:0] m_axi_buf_awsize;
  logic [  1:0] m_axi_buf_awburst;
  logic         m_axi_buf_wvalid;
  logic         m_axi_buf_wready;
  logic [255:0] m_axi_buf_wdata;
  logic [ 31:0] m_axi_buf_wstrb;
  logic         m_axi_buf_wlast;
  logic         m_axi_buf_bvalid;
  logic         m_axi_buf_bready;
  logic [  1:0] m_axi_buf_bresp;
  logic         fetch_hrd_valid = 1'b0;
  logic         fetch_hrd_ready;
  logic [ 63:0] fetch_hrd_addr;
  logic [  4:0] fetch_hrd_beats;
  logic [  9:0] fetch_hrd_cookie;
  logic         prp_hrd_valid = 1'b0;
  logic         prp_hrd_ready;
  logic [ 63:0] prp_hrd_addr;
  logic [  4:0] prp_hrd_beats;
  logic [  9:0] prp_hrd_cookie;
  logic         dma_fetch_rsp_valid;
  logic         dma_prp_rsp_valid;
  logic [  9:0] dma_rsp_cookie;
  logic [  3:0] dma_rsp_beat;
  logic [255:0] dma_rsp_data;
  logic         dma_rsp_err;
  logic         dma_rsp_last;
  logic         dma_rd_chunk_valid = 1'b0;
  logic         dma_rd_chunk_ready;
  logic [  7:0] dma_rd_chunk_ctx;
  logic [  5:0] dma_rd_chunk_chunk;
  logic [ 31:0] dma_rd_chunk_buf_addr;
  logic [ 12:0] dma_rd_chunk_nbytes;
  logic         dma_rd_chunk_fw;
  logic         dma_rd_chunk_skip;
  logic [ 14:0] dma_rd_chunk_status;
  logic [ 63:0] dma_rd_chunk_seg0_addr;
  logic [ 12:0] dma_rd_chunk_seg0_len;
  logic [ 63:0] dma_rd_chunk_seg1_addr;
  logic         dma_rd_ret_valid;
  logic         dma_rd_ret_ready;
  logic [  7:0] dma_rd_ret_ctx;
  logic [  5:0] dma_rd_ret_chunk;
  logic [ 31:0] dma_rd_ret_buf_addr;
  logic         dma_rd_ret_fw;
  logic [ 14:0] dma_rd_ret_status;
  logic         dma_rd_err_valid;
  logic         dma_rd_err_ready;
  logic [  2:0] dma_rd_err_kind;
  logic [ 63:0] dma_rd_err_addr;
  logic [  7:0] dma_rd_err_ctx;
  logic [  1:0] dma_rd_err_resp;
  logic         dma_rd_idle;
  logic [255:0] cmd_ctx_err = '0;

  csh_dma_rd u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_ctx_err           (cmd_ctx_err),
      .m_axi_host_arvalid    (m_axi_host_arvalid),
      .m_axi_host_arready    (m_axi_host_arready),
      .m_axi_host_arid       (m_axi_host_arid),
      .m_axi_host_araddr     (m_axi_host_araddr),
      .m_axi_host_arlen      (m_axi_host_arlen),
      .m_axi_host_arsize     (m_axi_host_arsize),
      .m_axi_host_arburst    (m_axi_host_arburst),
      .m_axi_host_rvalid     (m_axi_host_rvalid),
      .m_axi_host_rready     (m_axi_host_rready),
      .m_axi_host_rid        (m_axi_host_rid),
      .m_axi_host_rdata      (m_axi_host_rdata),
      .m_axi_host_rresp      (m_axi_host_rresp),
      .m_axi_host_rlast      (m_axi_host_rlast),
      .m_axi_buf_awvalid     (m_axi_buf_awvalid),
      .m_axi_buf_awready     (m_axi_buf_awready),
      .m_axi_buf_awaddr      (m_axi_buf_awaddr),
      .m_axi_buf_awlen       (m_axi_buf_awlen),
      .m_axi_buf_awsize      (m_axi_buf_awsize),
      .m_axi_buf_awburst     (m_axi_buf_awburst),
      .m_axi_buf_wvalid      (m_axi_buf_wvalid),
      .m_axi_buf_wready      (m_axi_buf_wready),
      .m_axi_buf_wdata       (m_axi_buf_wdata),
      .m_axi_buf_wstrb       (m_axi_buf_wstrb),
      .m_axi_buf_wlast       (m_axi_buf_wlast),
      .m_axi_buf_bvalid      (m_axi_buf_bvalid),
      .m_axi_buf_bready      (m_axi_buf_bready),
      .m_axi_buf_bresp       (m_axi_buf_bresp),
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
      .dma_fetch_rsp_valid   (dma_fetch_rsp_valid),
      .dma_prp_rsp_valid     (dma_prp_rsp_valid),
      .dma_rsp_cookie        (dma_rsp_cookie),
      .dma_rsp_beat          (dma_rsp_beat),
      .dma_rsp_data          (dma_rsp_data),
      .dma_rsp_err           (dma_rsp_err),
      .dma_rsp_last          (dma_rsp_last),
      .dma_rd_chunk_valid    (dma_rd_chunk_valid),
      .dma_rd_chunk_ready    (dma_rd_chunk_ready),
      .dma_rd_chunk_ctx      (dma_rd_chunk_ctx),
      .dma_rd_chunk_chunk    (dma_rd_chunk_chunk),
      .dma_rd_chunk_buf_addr (dma_rd_chunk_buf_addr),
      .dma_rd_chunk_nbytes   (dma_rd_chunk_nbytes),
      .dma_rd_chunk_fw       (dma_rd_chunk_fw),
      .dma_rd_chunk_skip     (dma_rd_chunk_skip),
      .dma_rd_chunk_status   (dma_rd_chunk_status),
      .dma_rd_chunk_seg0_addr(dma_rd_chunk_seg0_addr),
      .dma_rd_chunk_seg0_len (dma_rd_chunk_seg0_len),
      .dma_rd_chunk_seg1_addr(dma_rd_chunk_seg1_addr),
      .dma_rd_ret_valid      (dma_rd_ret_valid),
      .dma_rd_ret_ready      (dma_rd_ret_ready),
      .dma_rd_ret_ctx        (dma_rd_ret_ctx),
      .dma_rd_ret_chunk      (dma_rd_ret_chunk),
      .dma_rd_ret_buf_addr   (dma_rd_ret_buf_addr),
      .dma_rd_ret_fw         (dma_rd_ret_fw),
      .dma_rd_ret_status     (dma_rd_ret_status),
      .dma_rd_err_valid      (dma_rd_err_valid),
      .dma_rd_err_ready      (dma_rd_err_ready),
      .dma_rd_err_kind       (dma_rd_err_kind),
      .dma_rd_err_addr       (dma_rd_err_addr),
      .dma_rd_err_ctx        (dma_rd_err_ctx),
      .dma_rd_err_resp       (dma_rd_err_resp),
      .dma_rd_idle           (dma_rd_idle)
  );

  // ----------------------------------------------------------------------------
  // Test state
  // ----------------------------------------------------------------------------
  string       test_name = "dma_rd_random";
  int unsigned seed = 1;
  int          errors = 0;
  longint      cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string reason);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %s: %s at cycle %0d", test_name, reason, cycle);
    end
  endfunction

  // Knobs, set per test
  int unsigned lat_min = 20;
  int unsigned lat_max = 200;
  int unsigned r_gap_pct = 10;
  int unsigned ar_ready_pct = 80;
  int unsigned buf_ready_pct = 80;
  int unsigned b_lat_max = 8;
  int unsigned ret_ready_pct = 70;
  int unsigned err_ready_pct = 60;
  bit          interleave = 1'b1;

  // Drives the AXI inputs, the return and event readies and the list read
  // request high while rst_n is low
  bit          reset_drive_high = 1'b0;

  // ----------------------------------------------------------------------------
  // Host memory contents and error blocks
  // ----------------------------------------------------------------------------
  function automatic logic [7:0] host_byte(longint unsigned addr);
    longint unsigned mixed;
    mixed = (addr + 64'h1234_5678) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ mixed[31:24];
  endfunction

  logic [1:0] host_err_blk[longint unsigned];
  bit         buf_err_blk [int unsigned];

  function automatic logic [1:0] host_blk_resp(longint unsigned addr);
    longint unsigned blk = addr >> 5;
    if (host_err_blk.exists(blk)) return host_err_blk[blk];
    return 2'b00;
  endfunction

  // ----------------------------------------------------------------------------
  // Host read slave
  // ----------------------------------------------------------------------------
  typedef struct {
    bit              busy;
    longint unsigned addr;
    int              beats;
    int              next;
    longint          due;
    bit              is_data;
  } hread_t;

  hread_t hreads             [32];
  int     cur_id = -1;
  int     data_out = 0;
  int     data_out_max = 0;
  longint r_first_cycle = -1;
  longint r_last_cycle = 0;
  int     tag_limit_hits = 0;
  int     small_at_limit = 0;

  task automatic host_reset();
    for (int i = 0; i < 32; i++) hreads[i].busy = 1'b0;
    cur_id   = -1;
    data_out = 0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_host_arready <= reset_drive_high;
      m_axi_host_rvalid  <= reset_drive_high;
      m_axi_host_rid     <= 5'd0;
      m_axi_host_rresp   <= 2'b00;
      m_axi_host_rlast   <= reset_drive_high;
      host_reset();
    end else begin
      // AR acceptance and checks
      if (m_axi_host_arvalid && m_axi_host_arready) begin
        longint unsigned first;
        first = m_axi_host_araddr & ~64'h1F;
        if (m_axi_host_arsize != 3'd5) fail($sformatf("arsize %0d", m_axi_host_arsize));
        if (m_axi_host_arburst != 2'b01) fail("arburst not INCR");
        if (m_axi_host_arlen > 8'd15) fail($sformatf("arlen %0d", m_axi_host_arlen));
        if ((first & 64'hFFF) + (longint'(m_axi_host_arlen) + 1) * 32 > 4096) begin
          fail($sformatf("AR at %h len %0d crosses 4 KiB", m_axi_host_araddr, m_axi_host_arlen));
        end
        if (hreads[m_axi_host_arid].busy)
          fail($sformatf("ARID %0d reused while busy", m_axi_host_arid));
        hreads[m_axi_host_arid].busy = 1'b1;
        hreads[m_axi_host_arid].addr = m_axi_host_araddr;
        hreads[m_axi_host_arid].beats = int'(m_axi_host_arlen) + 1;
        hreads[m_axi_host_arid].next = 0;
        hreads[m_axi_host_arid].due     = cycle + longint'(lat_min) + ((lat_max > lat_min) ? longint'($urandom_range(
            lat_max - lat_min)) : 64'd0);
        hreads[m_axi_host_arid].is_data = (m_axi_host_araddr >= DATA_BASE);
        if (!hreads[m_axi_host_arid].is_data && data_out == DATA_TAGS) small_at_limit++;
        if (hreads[m_axi_host_arid].is_data) begin
          data_out++;
          if (data_out > data_out_max) data_out_max = data_out;
          if (data_out == DATA_TAGS) tag_limit_hits++;
          if (data_out > DATA_TAGS) fail($sformatf("%0d data reads outstanding", data_out));
          if (r_first_cycle < 0) r_first_cycle = cycle;
        end
      end
      m_axi_host_arready <= ($urandom_range(99) < ar_ready_pct);

      // R beats
      if (!m_axi_host_rvalid || m_axi_host_rready) begin
        int cands[$];
        int id;
        cands.delete();
        m_axi_host_rvalid <= 1'b0;
        if (cur_id >= 0 && !interleave) begin
          cands.push_back(cur_id);
        end else begin
          for (int i = 0; i < 32; i++) begin
            if (hreads[i].busy && hreads[i].due <= cycle) cands.push_back(i);
          end
        end
        if (cands.size() != 0 && $urandom_range(99) >= r_gap_pct) begin
          longint unsigned beat_addr;
          logic [255:0]    data;
          id = cands[$urandom_range(cands.size()-1)];
          beat_addr = (hreads[id].addr & ~64'h1F) + 64'(hreads[id].next) * 32;
          for (int b = 0; b < 32; b++) data[8*b+:8] = host_byte(beat_addr + 64'(b));
          m_axi_host_rvalid <= 1'b1;
          m_axi_host_rid    <= 5'(id);
          m_axi_host_rdata  <= data;
          m_axi_host_rresp  <= host_blk_resp(beat_addr);
          m_axi_host_rlast  <= (hreads[id].next + 1 == hreads[id].beats);
          if (hreads[id].is_data) begin
            r_last_cycle = cycle;
          end
          hreads[id].next++;
          if (hreads[id].next == hreads[id].beats) begin
            hreads[id].busy = 1'b0;
            if (hreads[id].is_data) data_out--;
            cur_id = -1;
          end else begin
            cur_id = id;
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Buffer memory slave
  // ----------------------------------------------------------------------------
  typedef struct {
    int unsigned addr;
    int          beats;
    int          next;
    bit          err;
  } bburst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    bit           last;
  } wbeat_t;

  logic    [7:0] buf_mem  [int unsigned];
  bburst_t       aw_q     [        $];
  wbeat_t        w_q      [        $];
  longint        b_due_q  [        $];
  bit            b_err_q  [        $];
  int            buf_owner[BUF_SLOTS];
  int            buf_len  [BUF_SLOTS];
  int            strb_count[int unsigned];

  function automatic void buf_write_byte(int unsigned addr, logic [7:0] value);
    int slot;
    int ofs;
    slot = int'((addr - BUF_BASE) >> 12);
    ofs  = int'(addr & 32'hFFF);
    if (addr < BUF_BASE || slot >= BUF_SLOTS) begin
      fail($sformatf("buffer write at %h outside the slots", addr));
      return;
    end
    if (buf_owner[slot] < 0 || ofs >= buf_len[slot]) begin
      fail($sformatf("buffer write at %h outside a chunk in flight", addr));
      return;
    end
    if (buf_mem.exists(addr)) fail($sformatf("buffer byte %h written twice", addr));
    buf_mem[addr] = value;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_buf_awready <= reset_drive_high;
      m_axi_buf_wready  <= reset_drive_high;
      m_axi_buf_bvalid  <= reset_drive_high;
      m_axi_buf_bresp   <= 2'b00;
      aw_q.delete();
      w_q.delete();
      b_due_q.delete();
      b_err_q.delete();
    end else begin
      if (m_axi_buf_awvalid && m_axi_buf_awready) begin
        bburst_t burst;
        if (m_axi_buf_awsize != 3'd5) fail("awsize not 32 bytes");
        if (m_axi_buf_awburst != 2'b01) fail("awburst not INCR");
        if (m_axi_buf_awlen > 8'd15) fail($sformatf("awlen %0d", m_axi_buf_awlen));
        if (m_axi_buf_awaddr[4:0] != 5'd0) fail("buffer AW not beat aligned");
        if ((m_axi_buf_awaddr & 32'hFFF) + (int'(m_axi_buf_awlen) + 1) * 32 > 4096)
          fail("buffer AW crosses 4 KiB");
        burst.addr  = m_axi_buf_awaddr;
        burst.beats = int'(m_axi_buf_awlen) + 1;
        burst.next  = 0;
        burst.err   = 1'b0;
        for (int b = 0; b < burst.beats; b++) begin
          if (buf_err_blk.exists((burst.addr >> 5) + b)) burst.err = 1'b1;
        end
        aw_q.push_back(burst);
      end
      if (m_axi_buf_wvalid && m_axi_buf_wready) begin
        wbeat_t beat;
        beat.data = m_axi_buf_wdata;
        beat.strb = m_axi_buf_wstrb;
        beat.last = m_axi_buf_wlast;
        w_q.push_back(beat);
      end
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        wbeat_t      beat;
        int unsigned beat_addr;
        beat = w_q.pop_front();
        beat_addr = aw_q[0].addr + 32 * aw_q[0].next;
        if (beat.last != (aw_q[0].next + 1 == aw_q[0].beats)) fail("WLAST does not match AWLEN");
        if (beat.strb == 32'h0) fail("buffer beat with no strobe");
        for (int b = 0; b < 32; b++) begin
          if (beat.strb[b]) begin
            if (strb_count.exists(beat_addr + b)) strb_count[beat_addr+b]++;
            else strb_count[beat_addr+b] = 1;
          end
        end
        if (!aw_q[0].err) begin
          for (int b = 0; b < 32; b++) begin
            if (beat.strb[b]) buf_write_byte(beat_addr + b, beat.data[8*b+:8]);
          end
        end
        aw_q[0].next++;
        if (aw_q[0].next == aw_q[0].beats) begin
          b_due_q.push_back(cycle + 1 + longint'($urandom_range(b_lat_max)));
          b_err_q.push_back(aw_q[0].err);
          void'(aw_q.pop_front());
        end
      end
      m_axi_buf_awready <= ($urandom_range(99) < buf_ready_pct);
      m_axi_buf_wready  <= ($urandom_range(99) < buf_ready_pct);
      if (!m_axi_buf_bvalid || m_axi_buf_bready) begin
        m_axi_buf_bvalid <= 1'b0;
        if (b_due_q.size() != 0 && b_due_q[0] <= cycle) begin
          void'(b_due_q.pop_front());
          m_axi_buf_bvalid <= 1'b1;
          m_axi_buf_bresp  <= b_err_q.pop_front() ? 2'b10 : 2'b00;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Chunks: generation, driver and return checks
  // ----------------------------------------------------------------------------
  typedef struct {
    logic [7:0]      ctx;
    logic [5:0]      chunk;
    int              slot;
    int              nbytes;
    bit              fw;
    bit              skip;
    logic [14:0]     status;
    longint unsigned seg0;
    int              seg0_len;
    longint unsigned seg1;
    bit              herr;
    bit              berr;
    int              herr_events;
    int              berr_events;
  } chunk_t;

  chunk_t chunk_q             [$];
  chunk_t chunk_live          [int];
  chunk_t chunk_done          [int];
  int     chunks_returned = 0;
  int     chunks_to_send = 0;
  int     next_ctx = 0;
  int     host_err_pct = 4;
  int     buf_err_pct = 3;
  int     skip_pct = 8;
  longint data_bytes = 0;

  // Firmware requests of any byte length in the random mix
  bit     fw_any_len = 1'b0;

  // Recorded-error flags: a chunk picked when it is taken gets its flag set a
  // few cycles later, and its reads granted from then on are counted
  int     flag_pct = 0;
  int     flag_delay_max = 0;
  longint flag_at[int];
  longint flag_seen[int];
  int     reads_granted[int];
  int     flag_dropped = 0;
  int     flag_whole = 0;
  int     flag_clear[$];

  function automatic longint unsigned xfer_host_addr(chunk_t c, int i);
    if (i < c.seg0_len) return c.seg0 + 64'(i);
    return c.seg1 + 64'(i - c.seg0_len);
  endfunction

  function automatic void chunk_expect(ref chunk_t c);
    c.herr = 1'b0;
    c.berr = 1'b0;
    if (c.skip) return;
    for (int i = 0; i < c.nbytes; i += 4) begin
      if (host_blk_resp(xfer_host_addr(c, i)) != 2'b00) c.herr = 1'b1;
      if (buf_err_blk.exists((BUF_BASE + 32'(c.slot) * 4096 + 32'(i)) >> 5)) c.berr = 1'b1;
    end
  endfunction

  // One chunk with random size and host segments
  function automatic chunk_t make_chunk(int slot);
    chunk_t          c;
    int              ofs0;
    int              len1;
    longint unsigned page;
    c.ctx    = 8'(next_ctx);
    next_ctx = (next_ctx + 1) % 256;
    c.chunk  = 6'($urandom);
    c.slot   = slot;
    c.fw     = fw_any_len ? ($urandom_range(1) == 0) : ($urandom_range(9) == 0);
    case ($urandom_range(
        3
    ))
      0:       c.nbytes = 512 * (1 + $urandom_range(7));
      1:       c.nbytes = 4 * (1 + $urandom_range(1023));
      default: c.nbytes = 4096;
    endcase
    if (c.fw && fw_any_len) c.nbytes = 1 + $urandom_range(4095);
    case ($urandom_range(
        3
    ))
      0:       ofs0 = 0;
      1:       ofs0 = 4096 - 4 * (1 + $urandom_range(15));
      default: ofs0 = 4 * $urandom_range(1023);
    endcase
    page = DATA_BASE + 64'($urandom_range(1 << 20)) * 4096;
    c.seg0 = page + 64'(ofs0);
    c.seg0_len = (c.nbytes < 4096 - ofs0) ? c.nbytes : 4096 - ofs0;
    len1 = c.nbytes - c.seg0_len;
    page = DATA_BASE + 64'($urandom_range(1 << 20)) * 4096;
    if (len1 != 0 && len1 < 4096 && $urandom_range(3) == 0) begin
      c.seg1 = page + 64'(4 * $urandom_range((4096 - len1) / 4));
    end else begin
      c.seg1 = page;
    end
    c.skip = ($urandom_range(99) < skip_pct);
    c.status = c.skip ? 15'($urandom) : 15'h0;
    c.herr_events = 0;
    c.berr_events = 0;
    if (!c.skip && $urandom_range(99) < host_err_pct) begin
      longint unsigned bad;
      bad = xfer_host_addr(c, 4 * $urandom_range((c.nbytes - 1) / 4));
      host_err_blk[bad>>5] = ($urandom_range(1) != 0) ? 2'b10 : 2'b11;
    end
    return c;
  endfunction

  // Sequential transfer: chunk k starts at PRP1 + 4096 k in contiguous pages
  function automatic chunk_t make_seq_chunk(int slot, int k, int ofs0);
    chunk_t c;
    c.ctx         = 8'(next_ctx);
    next_ctx      = (next_ctx + 1) % 256;
    c.chunk       = 6'(k);
    c.slot        = slot;
    c.fw          = 1'b0;
    c.nbytes      = 4096;
    c.seg0        = DATA_BASE + 64'h10_0000 + 64'(k) * 4096 + 64'(ofs0);
    c.seg0_len    = 4096 - ofs0;
    c.seg1        = DATA_BASE + 64'h10_0000 + 64'(k + 1) * 4096;
    c.skip        = 1'b0;
    c.status      = 15'h0;
    c.herr_events = 0;
    c.berr_events = 0;
    return c;
  endfunction

  // Firmware request of a given length at a given PRP offset, in fresh pages
  int fixed_nbytes[$];
  int fixed_ofs   [$];

  function automatic chunk_t make_fixed_chunk(int slot);
    chunk_t c;
    int     ofs0;
    c.ctx         = 8'(next_ctx);
    next_ctx      = (next_ctx + 1) % 256;
    c.chunk       = 6'($urandom);
    c.slot        = slot;
    c.fw          = 1'b1;
    c.nbytes      = fixed_nbytes.pop_front();
    ofs0          = fixed_ofs.pop_front();
    c.seg0        = DATA_BASE + 64'h20_0000 + 64'(chunks_made) * 8192 + 64'(ofs0);
    c.seg0_len    = (c.nbytes < 4096 - ofs0) ? c.nbytes : 4096 - ofs0;
    c.seg1        = DATA_BASE + 64'h20_0000 + 64'(chunks_made) * 8192 + 64'h1000;
    c.skip        = 1'b0;
    c.status      = 15'h0;
    c.herr_events = 0;
    c.berr_events = 0;
    return c;
  endfunction

  int free_slots[$];

  task automatic chunks_reset();
    free_slots.delete();
    for (int s = 0; s < BUF_SLOTS; s++) begin
      free_slots.push_back(s);
      buf_owner[s] = -1;
      buf_len[s]   = 0;
    end
    chunk_q.delete();
    chunk_live.delete();
    buf_mem.delete();
    buf_err_blk.delete();
    strb_count.delete();
  endtask

  int seq_index = 0;
  int seq_ofs = 0;
  bit seq_mode = 1'b0;
  int chunks_made = 0;
  bit prime_chunk = 1'b0;

  function automatic void queue_new_chunk();
    chunk_t c;
    int     slot;
    slot = free_slots.pop_front();
    if (seq_mode) begin
      c = make_seq_chunk(slot, seq_index, seq_ofs);
      seq_index++;
    end else if (fixed_nbytes.size() != 0) begin
      c = make_fixed_chunk(slot);
    end else begin
      c = make_chunk(slot);
    end
    buf_owner[slot] = int'(c.ctx);
    buf_len[slot]   = c.skip ? 0 : c.nbytes;
    if (!c.skip && $urandom_range(99) < buf_err_pct) begin
      buf_err_blk[(BUF_BASE+32'(slot)*4096+32'(4*$urandom_range((c.nbytes-1)/4)))>>5] = 1'b1;
    end
    chunk_expect(c);
    chunk_q.push_back(c);
    chunks_made++;
  endfunction

  // Chunk driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && !prime_chunk) begin
      dma_rd_chunk_valid <= 1'b0;
    end else begin
      if (rst_n && dma_rd_chunk_valid && dma_rd_chunk_ready) begin
        chunk_t c;
        c = chunk_q.pop_front();
        chunk_live[int'(c.ctx)] = c;
        reads_granted[int'(c.ctx)] = 0;
        if ($urandom_range(99) < flag_pct) flag_at[int'(c.ctx)] = cycle + longint'($urandom_range(flag_delay_max));
      end
      if (chunk_q.size() == 0 && free_slots.size() != 0 && chunks_made < chunks_to_send) begin
        queue_new_chunk();
      end
      if (chunk_q.size() != 0 && (!dma_rd_chunk_valid || dma_rd_chunk_ready)) begin
        dma_rd_chunk_valid     <= 1'b1;
        dma_rd_chunk_ctx       <= chunk_q[0].ctx;
        dma_rd_chunk_chunk     <= chunk_q[0].chunk;
        dma_rd_chunk_buf_addr  <= BUF_BASE + 32'(chunk_q[0].slot) * 4096;
        dma_rd_chunk_nbytes    <= 13'(chunk_q[0].nbytes);
        dma_rd_chunk_fw        <= chunk_q[0].fw;
        dma_rd_chunk_skip      <= chunk_q[0].skip;
        dma_rd_chunk_status    <= chunk_q[0].status;
        dma_rd_chunk_seg0_addr <= chunk_q[0].seg0;
        dma_rd_chunk_seg0_len  <= 13'(chunk_q[0].seg0_len);
        dma_rd_chunk_seg1_addr <= chunk_q[0].seg1;
      end else if (dma_rd_chunk_valid && dma_rd_chunk_ready) begin
        dma_rd_chunk_valid <= 1'b0;
      end
    end
  end

  // Return checks against the host memory contents
  task automatic check_return();
    chunk_t        c;
    logic   [14:0] expect_status;
    int            key;
    key = int'(dma_rd_ret_ctx);
    if (!chunk_live.exists(key)) begin
      fail($sformatf("return for ctx %0d not in flight", key));
      return;
    end
    c = chunk_live[key];
    chunk_live.delete(key);
    chunks_returned++;
    if (flag_seen.exists(key)) begin
      // A flagged chunk may stop part way, so only the bytes written are checked
      if (reads_granted[key] == 0) flag_whole++;
      flag_dropped++;
      for (int i = 0; i < c.nbytes; i++) begin
        int unsigned baddr;
        baddr = BUF_BASE + 32'(c.slot) * 4096 + 32'(i);
        if (buf_mem.exists(baddr) && (buf_mem[baddr] != host_byte(xfer_host_addr(c, i)))) begin
          fail($sformatf("flagged ctx %0d byte %0d written wrong", key, i));
          break;
        end
      end
      c.skip = 1'b1;
      c.status = STS_SUCCESS;
      flag_seen.delete(key);
      flag_clear.push_back(key);
    end
    if (dma_rd_ret_chunk != c.chunk)
      fail($sformatf("ctx %0d chunk %0d, expected %0d", key, dma_rd_ret_chunk, c.chunk));
    if (dma_rd_ret_fw != c.fw) fail($sformatf("ctx %0d fw flag wrong", key));
    if (dma_rd_ret_buf_addr != BUF_BASE + 32'(c.slot) * 4096)
      fail($sformatf("ctx %0d buffer address wrong", key));
    expect_status = c.skip ? c.status : c.herr ? STS_XFER_ERR : c.berr ? STS_INTERNAL : STS_SUCCESS;
    if (dma_rd_ret_status != expect_status) begin
      fail($sformatf("ctx %0d status %h, expected %h", key, dma_rd_ret_status, expect_status));
    end
    if (!c.skip && !c.herr && !c.berr) begin
      for (int i = 0; i < c.nbytes; i++) begin
        int unsigned     baddr;
        longint unsigned haddr;
        baddr = BUF_BASE + 32'(c.slot) * 4096 + 32'(i);
        haddr = xfer_host_addr(c, i);
        if (!buf_mem.exists(baddr)) begin
          fail($sformatf("ctx %0d byte %0d never written", key, i));
          break;
        end else if (buf_mem[baddr] != host_byte(haddr)) begin
          fail($sformatf(
               "ctx %0d byte %0d is %h, host %h has %h",
               key,
               i,
               buf_mem[baddr],
               haddr,
               host_byte(
                   haddr
               )
               ));
          break;
        end
      end
    end
    // Every byte of the chunk strobed once, and none past its end
    if (!c.skip && !c.herr && !c.berr) begin
      for (int i = 0; i < 4096; i++) begin
        int unsigned baddr;
        int          want;
        int          seen;
        baddr = BUF_BASE + 32'(c.slot) * 4096 + 32'(i);
        want  = (i < c.nbytes) ? 1 : 0;
        seen  = strb_count.exists(baddr) ? strb_count[baddr] : 0;
        if (seen != want) begin
          fail($sformatf("ctx %0d of %0d bytes: byte %0d strobed %0d times", key, c.nbytes, i, seen));
          break;
        end
      end
    end
    if (!c.skip) data_bytes += longint'(c.nbytes);
    for (int i = 0; i < 4096; i++) begin
      int unsigned baddr;
      baddr = BUF_BASE + 32'(c.slot) * 4096 + 32'(i);
      if (buf_mem.exists(baddr)) buf_mem.delete(baddr);
      if (strb_count.exists(baddr)) strb_count.delete(baddr);
      if (buf_err_blk.exists(baddr >> 5)) buf_err_blk.delete(baddr >> 5);
    end
    buf_owner[c.slot] = -1;
    buf_len[c.slot]   = 0;
    free_slots.push_back(c.slot);
    chunk_done[key] = c;
  endtask

  // Flags and the reads granted after them
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (flag_clear[i]) cmd_ctx_err[flag_clear[i]] <= 1'b0;
      flag_clear.delete();
      foreach (flag_at[k]) begin
        if (cycle >= flag_at[k]) begin
          cmd_ctx_err[k] <= 1'b1;
          flag_seen[k] = cycle + 1;
          flag_at.delete(k);
        end
      end
      if (u_dut.dma_rd_tag_grant_valid) begin
        int g_ctx;
        g_ctx = int'(u_dut.dma_rd_chunk_ctx_flat[u_dut.dma_rd_tag_grant_entry*8+:8]);
        if (reads_granted.exists(g_ctx)) reads_granted[g_ctx]++;
        if (flag_seen.exists(g_ctx) && (cycle >= flag_seen[g_ctx] + 1)) begin
          fail($sformatf("data read of ctx %0d granted %0d cycles after its flag", g_ctx, cycle - flag_seen[g_ctx]));
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_ret_ready <= reset_drive_high;
    end else begin
      if (dma_rd_ret_valid && dma_rd_ret_ready) check_return();
      dma_rd_ret_ready <= ($urandom_range(99) < ret_ready_pct);
    end
  end

  // ----------------------------------------------------------------------------
  // Fetch and PRP list reads
  // ----------------------------------------------------------------------------
  typedef struct {
    longint unsigned addr;
    int              beats;
    int              next;
    bit              prp;
    logic [1:0]      first_err;
  } small_t;

  small_t small_live              [int];
  small_t fetch_q                 [$];
  small_t prp_q                   [$];
  int     small_to_send = 0;
  int     small_sent = 0;
  int     small_done = 0;
  int     small_cookie = 0;
  int     small_err_pct = 5;
  int     small_rate_pct = 5;
  int     err_events_fetch = 0;
  int     err_events_prp = 0;
  int     expect_fetch_events = 0;
  int     expect_prp_events = 0;

  function automatic small_t make_small(bit prp);
    small_t s;
    int     n;
    s.prp  = prp;
    s.next = 0;
    if (prp) begin
      s.addr  = PRP_BASE + 64'($urandom_range(1 << 16)) * 4096 + 64'(8 * $urandom_range(503));
      s.beats = int'(((s.addr & 64'h1F) + 64 + 31) >> 5);
    end else begin
      n = 1 + $urandom_range(7);
      s.addr = FETCH_BASE + 64'($urandom_range(1 << 16)) * 4096 + 64'(64 * $urandom_range(64 - n));
      s.beats = 2 * n;
    end
    // One or two failing beats, so a read with several must still raise one event
    if ($urandom_range(99) < small_err_pct) begin
      int first_bad;
      first_bad = $urandom_range(s.beats - 1);
      for (int b = first_bad; b < s.beats && b < first_bad + 2; b++) begin
        host_err_blk[(s.addr>>5)+64'(b)] = ($urandom_range(1) != 0) ? 2'b10 : 2'b11;
      end
    end
    s.first_err = 2'b00;
    for (int b = 0; b < s.beats; b++) begin
      if (s.first_err == 2'b00) s.first_err = host_blk_resp((s.addr & ~64'h1F) + 64'(b) * 32);
    end
    return s;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_hrd_valid <= 1'b0;
      prp_hrd_valid   <= reset_drive_high;
      prp_hrd_addr    <= PRP_BASE;
      prp_hrd_beats   <= 5'd2;
      prp_hrd_cookie  <= 10'd0;
    end else begin
      if (fetch_hrd_valid && fetch_hrd_ready) begin
        small_live[int'(fetch_hrd_cookie)] = fetch_q.pop_front();
        small_sent++;
      end
      if (prp_hrd_valid && prp_hrd_ready) begin
        small_live[int'(prp_hrd_cookie)+256] = prp_q.pop_front();
        small_sent++;
      end
      if (small_sent + fetch_q.size() + prp_q.size() < small_to_send && $urandom_range(
              99
          ) < small_rate_pct) begin
        small_t s;
        bit     prp;
        // List reads carry a context in their cookie, which the flag test keeps clear
        prp = ($urandom_range(1) != 0) && (flag_pct == 0);
        if (prp ? (prp_q.size() == 0) : (fetch_q.size() == 0)) begin
          s = make_small(prp);
          if (s.first_err != 2'b00) begin
            if (prp) expect_prp_events++;
            else expect_fetch_events++;
          end
          if (prp) prp_q.push_back(s);
          else fetch_q.push_back(s);
        end
      end
      if (fetch_q.size() != 0 && (!fetch_hrd_valid || fetch_hrd_ready)) begin
        while (small_live.exists(
            small_cookie % 256
        ) || small_live.exists(
            small_cookie % 256 + 256
        )) begin
          small_cookie++;
        end
        fetch_hrd_valid  <= 1'b1;
        fetch_hrd_addr   <= fetch_q[0].addr;
        fetch_hrd_beats  <= 5'(fetch_q[0].beats);
        fetch_hrd_cookie <= 10'(small_cookie % 256);
        small_cookie++;
      end else if (fetch_hrd_valid && fetch_hrd_ready) begin
        fetch_hrd_valid <= 1'b0;
      end
      if (prp_q.size() != 0 && (!prp_hrd_valid || prp_hrd_ready)) begin
        while (small_live.exists(
            small_cookie % 256
        ) || small_live.exists(
            small_cookie % 256 + 256
        )) begin
          small_cookie++;
        end
        prp_hrd_valid  <= 1'b1;
        prp_hrd_addr   <= prp_q[0].addr;
        prp_hrd_beats  <= 5'(prp_q[0].beats);
        prp_hrd_cookie <= 10'(small_cookie % 256);
        small_cookie++;
      end else if (prp_hrd_valid && prp_hrd_ready) begin
        prp_hrd_valid <= 1'b0;
      end
    end
  end

  // Response bus checks
  always @(posedge clk) begin
    if (rst_n && (dma_fetch_rsp_valid || dma_prp_rsp_valid)) begin
      int key;
      if (dma_fetch_rsp_valid && dma_prp_rsp_valid) fail("fetch and PRP responses in one cycle");
      key = int'(dma_rsp_cookie) + (dma_prp_rsp_valid ? 256 : 0);
      if (!small_live.exists(key)) begin
        fail($sformatf("response for cookie %0d not outstanding", dma_rsp_cookie));
      end else begin
        longint unsigned beat_addr;
        logic [255:0]    data;
        beat_addr = (small_live[key].addr & ~64'h1F) + 64'(small_live[key].next) * 32;
        for (int b = 0; b < 32; b++) data[8*b+:8] = host_byte(beat_addr + 64'(b));
        if (int'(dma_rsp_beat) != small_live[key].next)
          fail($sformatf(
               "cookie %0d beat %0d, expected %0d",
               dma_rsp_cookie,
               dma_rsp_beat,
               small_live[key].next
               ));
        if (dma_rsp_err != (host_blk_resp(beat_addr) != 2'b00))
          fail($sformatf("cookie %0d err flag wrong", dma_rsp_cookie));
        if (!dma_rsp_err && dma_rsp_data != data)
          fail($sformatf("cookie %0d beat %0d data wrong", dma_rsp_cookie, dma_rsp_beat));
        if (dma_rsp_last != (small_live[key].next + 1 == small_live[key].beats))
          fail($sformatf("cookie %0d last flag wrong", dma_rsp_cookie));
        small_live[key].next++;
        if (small_live[key].next == small_live[key].beats) begin
          small_live.delete(key);
          small_done++;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Error events
  // ----------------------------------------------------------------------------
  int err_events = 0;

  task automatic check_event();
    int key;
    key = int'(dma_rd_err_ctx);
    err_events++;
    case (dma_rd_err_kind)
      ERRK_DATA_READ: begin
        chunk_t c;
        bit     found;
        found = 1'b0;
        if (chunk_live.exists(key)) c = chunk_live[key];
        else if (chunk_done.exists(key)) c = chunk_done[key];
        else begin
          fail($sformatf("data read event for unknown ctx %0d", key));
          return;
        end
        for (int i = 0; i < c.nbytes; i += 4) begin
          if (xfer_host_addr(c, i) == dma_rd_err_addr) found = 1'b1;
        end
        if (!found)
          fail($sformatf("data read event address %h not in ctx %0d", dma_rd_err_addr, key));
        if (!c.herr) fail($sformatf("data read event for ctx %0d without a host error", key));
        if (dma_rd_err_resp[1] != 1'b1) fail("data read event with an OKAY response");
        if (chunk_live.exists(key)) chunk_live[key].herr_events++;
        else chunk_done[key].herr_events++;
      end
      ERRK_BUF_WRITE: begin
        chunk_t c;
        if (chunk_live.exists(key)) c = chunk_live[key];
        else if (chunk_done.exists(key)) c = chunk_done[key];
        else begin
          fail($sformatf("buffer write event for unknown ctx %0d", key));
          return;
        end
        if (!c.berr) fail($sformatf("buffer write event for ctx %0d without a buffer error", key));
        if (dma_rd_err_addr != 64'(BUF_BASE + 32'(c.slot) * 4096))
          fail("buffer write event address wrong");
        if (chunk_live.exists(key)) chunk_live[key].berr_events++;
        else chunk_done[key].berr_events++;
      end
      ERRK_SQ_FETCH: begin
        if (dma_rd_err_ctx != 8'd0) fail("fetch event with a nonzero ctx");
        if (dma_rd_err_addr < FETCH_BASE || dma_rd_err_addr >= PRP_BASE)
          fail("fetch event address wrong");
        err_events_fetch++;
      end
      ERRK_PRP_LIST: begin
        if (dma_rd_err_addr < PRP_BASE || dma_rd_err_addr >= DATA_BASE)
          fail("PRP event address wrong");
        err_events_prp++;
      end
      default: fail($sformatf("unexpected event kind %0d", dma_rd_err_kind));
    endcase
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_err_ready <= reset_drive_high;
    end else begin
      if (dma_rd_err_valid && dma_rd_err_ready) check_event();
      dma_rd_err_ready <= ($urandom_range(99) < err_ready_pct);
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs in reset
  // ----------------------------------------------------------------------------
  int reset_cycles = 0;

  function automatic string high_outputs();
    string names = "";
    if (m_axi_host_arvalid) names = {names, " m_axi_host_arvalid"};
    if (m_axi_host_rready) names = {names, " m_axi_host_rready"};
    if (m_axi_buf_awvalid) names = {names, " m_axi_buf_awvalid"};
    if (m_axi_buf_wvalid) names = {names, " m_axi_buf_wvalid"};
    if (m_axi_buf_bready) names = {names, " m_axi_buf_bready"};
    if (fetch_hrd_ready) names = {names, " fetch_hrd_ready"};
    if (prp_hrd_ready) names = {names, " prp_hrd_ready"};
    if (dma_fetch_rsp_valid) names = {names, " dma_fetch_rsp_valid"};
    if (dma_prp_rsp_valid) names = {names, " dma_prp_rsp_valid"};
    if (dma_rd_chunk_ready) names = {names, " dma_rd_chunk_ready"};
    if (dma_rd_ret_valid) names = {names, " dma_rd_ret_valid"};
    if (dma_rd_err_valid) names = {names, " dma_rd_err_valid"};
    return names;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      string names;
      reset_cycles++;
      names = high_outputs();
      if (names != "") fail($sformatf("high in reset:%s", names));
    end
  end

  // ----------------------------------------------------------------------------
  // Sequences
  // ----------------------------------------------------------------------------
  // With prime set, a chunk is offered from the last cycle of reset on. The
  // readies rise in the second cycle after release, so it is taken then. With
  // drive_high set, the inputs are high for all but the last cycle of reset.
  task automatic apply_reset(input int cycles, input bit prime = 1'b0, input bit drive_high = 1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    reset_drive_high = drive_high;
    repeat (cycles) @(negedge clk);
    if (drive_high) begin
      reset_drive_high = 1'b0;
      @(negedge clk);
    end
    chunks_to_send = 0;
    chunks_made = 0;
    chunks_returned = 0;
    small_to_send = 0;
    small_sent = 0;
    small_done = 0;
    chunk_done.delete();
    expect_fetch_events = 0;
    expect_prp_events = 0;
    err_events_fetch = 0;
    err_events_prp = 0;
    chunks_reset();
    small_live.delete();
    fetch_q.delete();
    prp_q.delete();
    if (prime) begin
      chunks_to_send++;
      queue_new_chunk();
      prime_chunk = 1'b1;
      @(negedge clk);
    end
    rst_n = 1'b1;
    prime_chunk = 1'b0;
    #1;
    if (high_outputs() != "") fail($sformatf("high in the first cycle after reset:%s", high_outputs()));
    if (prime) begin
      @(negedge clk);
      if (!(dma_rd_chunk_valid && dma_rd_chunk_ready))
        fail("chunk offered in the first cycle after reset not taken in the second");
    end
  endtask

  task automatic run_until_done(input longint limit);
    longint start;
    start = cycle;
    while ((chunks_returned < chunks_to_send || small_done < small_to_send) && cycle - start < limit) begin
      @(posedge clk);
    end
    if (chunks_returned < chunks_to_send) begin
      fail($sformatf("%0d of %0d chunks returned", chunks_returned, chunks_to_send));
    end
    if (small_done < small_to_send) begin
      fail($sformatf("%0d of %0d fetch and PRP reads answered", small_done, small_to_send));
    end
    repeat (20) @(posedge clk);
    if (!dma_rd_idle) fail("not idle after the traffic ended");
  endtask

  task automatic summary();
    int herr = 0;
    int berr = 0;
    int skip = 0;
    foreach (chunk_done[k]) begin
      if (chunk_done[k].skip) skip++;
      else if (chunk_done[k].herr) herr++;
      else if (chunk_done[k].berr) berr++;
    end
    $display(
        "INFO %s: %0d chunks (%0d skipped, %0d host errors, %0d buffer errors), %0d fetch and PRP reads, %0d events, data tags at most %0d, %0d cycles",
        test_name, chunks_returned, skip, herr, berr, small_done, err_events, data_out_max, cycle);
  endtask

  task automatic check_event_counts();
    summary();
    foreach (chunk_done[k]) begin
      if (chunk_done[k].herr && chunk_done[k].herr_events == 0)
        fail($sformatf("ctx %0d host error without an event", k));
      if (chunk_done[k].berr && chunk_done[k].berr_events == 0)
        fail($sformatf("ctx %0d buffer error without an event", k));
    end
    if (err_events_fetch != expect_fetch_events)
      fail($sformatf("%0d fetch events, expected %0d", err_events_fetch, expect_fetch_events));
    if (err_events_prp != expect_prp_events)
      fail($sformatf("%0d PRP events, expected %0d", err_events_prp, expect_prp_events));
  endtask

  task automatic start_traffic(input int chunks, input int smalls);
    chunks_to_send += chunks;
    small_to_send += smalls;
  endtask

  task automatic measure(input longint unsigned bytes_needed);
    real rate;
    longint span;
    span = r_last_cycle - r_first_cycle + 1;
    rate = real'(data_bytes) / real'(span);
    $display("INFO %s: %0d data bytes in %0d cycles, %0.2f bytes per cycle, data tags at most %0d",
             test_name, data_bytes, span, rate, data_out_max);
    if (rate < 22.0) fail($sformatf("R channel averaged %0.2f bytes per cycle, below 22", rate));
    if (data_bytes < bytes_needed) fail($sformatf("only %0d data bytes moved", data_bytes));
  endtask

  // ----------------------------------------------------------------------------
  // Debug trace (+DEBUG)
  // ----------------------------------------------------------------------------
  bit debug = 1'b0;

  always @(posedge clk) begin
    if (debug && rst_n) begin
      if (m_axi_host_arvalid && m_axi_host_arready)
        $display(
            "%0d AR id %0d addr %h len %0d",
            cycle,
            m_axi_host_arid,
            m_axi_host_araddr,
            m_axi_host_arlen
        );
      if (m_axi_host_rvalid && m_axi_host_rready)
        $display("%0d R id %0d last %0d", cycle, m_axi_host_rid, m_axi_host_rlast);
      if (m_axi_buf_awvalid && m_axi_buf_awready)
        $display("%0d AW addr %h len %0d", cycle, m_axi_buf_awaddr, m_axi_buf_awlen);
      if (m_axi_buf_wvalid && m_axi_buf_wready)
        $display("%0d W strb %h last %0d", cycle, m_axi_buf_wstrb, m_axi_buf_wlast);
      if (u_dut.dma_rd_land_free_valid)
        $display("%0d free tag %0d", cycle, u_dut.dma_rd_land_free_tag);
    end
  end

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    debug = $test$plusargs("DEBUG");
    void'($urandom(seed));

    chunks_reset();
    apply_reset(4);

    case (test_name)
      "dma_rd_random", "dma_rd_random_b": begin
        start_traffic(600, 400);
        run_until_done(400000);
        check_event_counts();
      end

      "dma_rd_inorder": begin
        interleave = 1'b0;
        lat_min = 1;
        lat_max = 30;
        r_gap_pct = 0;
        buf_ready_pct = 100;
        start_traffic(300, 200);
        run_until_done(200000);
        check_event_counts();
      end

      "dma_rd_reset": begin
        start_traffic(200, 150);
        repeat (3000) @(posedge clk);
        apply_reset(3, 1'b1);
        start_traffic(200, 150);
        run_until_done(300000);
        check_event_counts();
      end

      "dma_rd_tag_limit": begin
        lat_min = 600;
        lat_max = 800;
        r_gap_pct = 0;
        host_err_pct = 0;
        buf_err_pct = 0;
        skip_pct = 0;
        small_rate_pct = 2;
        start_traffic(120, 300);
        run_until_done(400000);
        if (tag_limit_hits == 0) fail("data reads never reached the tag limit");
        if (small_at_limit == 0)
          fail("no fetch or PRP read was issued while data held its tag limit");
        $display("INFO %s: %0d fetch and PRP reads issued at the data tag limit", test_name,
                 small_at_limit);
        check_event_counts();
      end

      "dma_rd_perf_aligned", "dma_rd_perf_offset": begin
        seq_mode = 1'b1;
        seq_ofs = (test_name == "dma_rd_perf_offset") ? 32'h104 : 0;
        lat_min = 320;
        lat_max = 320;
        r_gap_pct = 0;
        ar_ready_pct = 100;
        buf_ready_pct = 100;
        b_lat_max = 4;
        ret_ready_pct = 100;
        err_ready_pct = 100;
        host_err_pct = 0;
        buf_err_pct = 0;
        skip_pct = 0;
        small_err_pct = 0;
        start_traffic(32, 0);
        run_until_done(100000);
        measure(128 * 1024);
      end

      // Queued chunks whose context gets an error recorded
      "dma_rd_drop": begin
        lat_min = 200;
        lat_max = 400;
        host_err_pct = 0;
        buf_err_pct = 0;
        skip_pct = 0;
        flag_pct = 40;
        flag_delay_max = 30;
        start_traffic(300, 100);
        run_until_done(400000);
        check_event_counts();
        $display("INFO %s: %0d flagged chunks returned, %0d of them with no read granted at all", test_name,
                 flag_dropped, flag_whole);
        if (flag_whole == 0) fail("no flagged chunk was stopped before its reads");
      end

      // Reset held with every input low, then with the inputs high and a
      // chunk offered, then traffic
      "dma_rd_reset_quiet": begin
        apply_reset(40);
        apply_reset(40, 1'b1, 1'b1);
        start_traffic(100, 60);
        run_until_done(200000);
        check_event_counts();
        if (reset_cycles < 80) fail($sformatf("only %0d cycles checked in reset", reset_cycles));
      end

      // Firmware requests that end inside a dword, at PRP offsets 0, 4, 104h
      // and FF8h, the last two spilling into segment 1 when long enough
      "dma_rd_fw_bytes": begin
        host_err_pct = 0;
        buf_err_pct  = 0;
        skip_pct     = 0;
        for (int pass = 0; pass < 2; pass++) begin
          foreach (FW_LENGTHS[n]) begin
            foreach (FW_OFFSETS[o]) begin
              fixed_nbytes.push_back(FW_LENGTHS[n]);
              fixed_ofs.push_back(FW_OFFSETS[o]);
            end
          end
        end
        start_traffic(fixed_nbytes.size(), 40);
        run_until_done(200000);
        check_event_counts();
      end

      "dma_rd_fw_random": begin
        fw_any_len = 1'b1;
        start_traffic(600, 300);
        run_until_done(400000);
        check_event_counts();
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
