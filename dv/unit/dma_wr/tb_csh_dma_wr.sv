// ============================================================================
// tb_csh_dma_wr.sv
// Unit testbench for the host write mover
// ============================================================================

module tb_csh_dma_wr;

  localparam logic [63:0] HOST_DATA_BASE = 64'h0000_0001_0000_0000;
  localparam logic [63:0] HOST_CQ_BASE = 64'h0000_0000_2000_0000;
  localparam logic [63:0] HOST_MSIX_BASE = 64'h0000_0000_FEE0_0000;
  localparam logic [31:0] BUF_BASE = 32'h0010_0000;
  localparam int BUF_SLOTS = 64;

  localparam logic [14:0] STS_SUCCESS = 15'h0000;
  localparam logic [14:0] STS_DATA_XFER = 15'h0004;
  localparam logic [14:0] STS_INTERNAL = 15'h0006;

  localparam logic [2:0] ERRK_DATA_WRITE = 3'd3;
  localparam logic [2:0] ERRK_CQ_WRITE = 3'd4;
  localparam logic [2:0] ERRK_MSIX_WRITE = 3'd5;
  localparam logic [2:0] ERRK_BUF_READ = 3'd6;

  localparam int MAX_CHUNKS = 1024;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic         awvalid;
  logic         awready = 1'b0;
  logic [  4:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         wvalid;
  logic         wready = 1'b0;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         bvalid = 1'b0;
  logic         bready;
  logic [  4:0] bid = 5'd0;
  logic [  1:0] bresp = 2'b00;
  logic         arvalid;
  logic         arready = 1'b0;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         rvalid = 1'b0;
  logic         rready;
  logic [255:0] rdata = '0;
  logic [  1:0] rresp = 2'b00;
  logic         rlast = 1'b0;

  logic         chunk_valid = 1'b0;
  logic         chunk_ready;
  logic [  7:0] chunk_ctx = '0;
  logic [  5:0] chunk_chunk = '0;
  logic [ 31:0] chunk_buf = '0;
  logic [ 12:0] chunk_nbytes = '0;
  logic         chunk_fw = 1'b0;
  logic         chunk_skip = 1'b0;
  logic [ 14:0] chunk_status = '0;
  logic [ 63:0] chunk_seg0_addr = '0;
  logic [ 12:0] chunk_seg0_len = '0;
  logic [ 63:0] chunk_seg1_addr = '0;

  logic         ret_valid;
  logic         ret_ready = 1'b0;
  logic [  7:0] ret_ctx;
  logic [  5:0] ret_chunk;
  logic [ 31:0] ret_buf;
  logic         ret_fw;
  logic [ 14:0] ret_status;

  logic         err_valid;
  logic         err_ready = 1'b0;
  logic [  2:0] err_kind;
  logic [ 63:0] err_addr;
  logic [  7:0] err_ctx;
  logic [  1:0] err_resp;

  logic         cqe_valid = 1'b0;
  logic         cqe_ready;
  logic [ 63:0] cqe_addr = '0;
  logic [127:0] cqe_data = '0;
  logic         token_valid = 1'b0;
  logic         token_ready;
  logic [  5:0] token_vector = '0;
  logic         lookup_valid;
  logic [  5:0] lookup_vector;
  logic         lk_valid = 1'b0;
  logic         lk_send = 1'b0;
  logic [ 63:0] lk_addr = '0;
  logic [ 31:0] lk_data = '0;
  logic [  7:0] msix_issued;
  logic [  7:0] msix_done;
  logic         fatal;
  logic         idle;
  logic [255:0] cmd_ctx_err = '0;

  csh_dma_wr u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_ctx_err           (cmd_ctx_err),
      .m_axi_host_awvalid    (awvalid),
      .m_axi_host_awready    (awready),
      .m_axi_host_awid       (awid),
      .m_axi_host_awaddr     (awaddr),
      .m_axi_host_awlen      (awlen),
      .m_axi_host_awsize     (awsize),
      .m_axi_host_awburst    (awburst),
      .m_axi_host_wvalid     (wvalid),
      .m_axi_host_wready     (wready),
      .m_axi_host_wdata      (wdata),
      .m_axi_host_wstrb      (wstrb),
      .m_axi_host_wlast      (wlast),
      .m_axi_host_bvalid     (bvalid),
      .m_axi_host_bready     (bready),
      .m_axi_host_bid        (bid),
      .m_axi_host_bresp      (bresp),
      .m_axi_buf_arvalid     (arvalid),
      .m_axi_buf_arready     (arready),
      .m_axi_buf_araddr      (araddr),
      .m_axi_buf_arlen       (arlen),
      .m_axi_buf_arsize      (arsize),
      .m_axi_buf_arburst     (arburst),
      .m_axi_buf_rvalid      (rvalid),
      .m_axi_buf_rready      (rready),
      .m_axi_buf_rdata       (rdata),
      .m_axi_buf_rresp       (rresp),
      .m_axi_buf_rlast       (rlast),
      .dma_wr_chunk_valid    (chunk_valid),
      .dma_wr_chunk_ready    (chunk_ready),
      .dma_wr_chunk_ctx      (chunk_ctx),
      .dma_wr_chunk_chunk    (chunk_chunk),
      .dma_wr_chunk_buf_addr (chunk_buf),
      .dma_wr_chunk_nbytes   (chunk_nbytes),
      .dma_wr_chunk_fw       (chunk_fw),
      .dma_wr_chunk_skip     (chunk_skip),
      .dma_wr_chunk_status   (chunk_status),
      .dma_wr_chunk_seg0_addr(chunk_seg0_addr),
      .dma_wr_chunk_seg0_len (chunk_seg0_len),
      .dma_wr_chunk_seg1_addr(chunk_seg1_addr),
      .dma_wr_ret_valid      (ret_valid),
      .dma_wr_ret_ready      (ret_ready),
      .dma_wr_ret_ctx        (ret_ctx),
      .dma_wr_ret_chunk      (ret_chunk),
      .dma_wr_ret_buf_addr   (ret_buf),
      .dma_wr_ret_fw         (ret_fw),
      .dma_wr_ret_status     (ret_status),
      .dma_wr_err_valid      (err_valid),
      .dma_wr_err_ready      (err_ready),
      .dma_wr_err_kind       (err_kind),
      .dma_wr_err_addr       (err_addr),
      .dma_wr_err_ctx        (err_ctx),
      .dma_wr_err_resp       (err_resp),
      .cpl_cqe_valid         (cqe_valid),
      .cpl_cqe_ready         (cqe_ready),
      .cpl_cqe_addr          (cqe_addr),
      .cpl_cqe_data          (cqe_data),
      .irq_token_valid       (token_valid),
      .irq_token_ready       (token_ready),
      .irq_token_vector      (token_vector),
      .dma_lookup_valid      (lookup_valid),
      .dma_lookup_vector     (lookup_vector),
      .irq_lookup_valid      (lk_valid),
      .irq_lookup_send       (lk_send),
      .irq_lookup_addr       (lk_addr),
      .irq_lookup_data       (lk_data),
      .dma_msix_issued       (msix_issued),
      .dma_msix_done         (msix_done),
      .dma_fatal             (fatal),
      .dma_wr_idle           (idle)
  );

  // ----------------------------------------------------------------------------
  // Test knobs
  // ----------------------------------------------------------------------------
  string       test_name = "dma_wr_aligned";
  int unsigned seed = 1;
  int          errors = 0;
  longint      cycle = 0;

  int          n_chunks = 32;
  bit          offsets = 0;
  int          skip_pct = 0;
  int          berr_pct = 0;
  int          herr_pct = 0;
  int          misc_err_pct = 0;
  int          n_cqe = 0;
  int          n_tok = 0;
  int          send_pct = 70;
  int          chunk_pct = 100;
  int          aw_pct = 100;
  int          w_pct = 100;
  int          ar_pct = 100;
  int          r_pct = 100;
  int          ret_pct = 100;
  int          errq_pct = 100;
  int          buf_lat_min = 4;
  int          buf_lat_max = 4;
  int          b_lat_min = 10;
  int          b_lat_max = 10;
  int          lookup_lat = 3;
  bit          perf = 0;
  bit          full_size = 0;
  bit          small_size = 0;
  int          flag_pct = 0;
  int          flag_delay_max = 0;
  int          flag_whole = 0;
  int          flag_partial = 0;
  int          flag_count = 0;
  int          fixed_off0 = -1;
  int          flag_split = 0;
  int          flag_late_aws = 0;
  int          first_skip_wait = 0;
  int          err_flag_tail = 0;
  int          err_only_full = 0;
  int          mixed_bursts = 0;

  function automatic void fail(input string reason);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %s: %s at cycle %0d", test_name, reason, cycle);
    end
  endfunction

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Buffer contents are a fixed function of the address
  function automatic logic [7:0] buf_byte(input logic [31:0] addr);
    logic [31:0] mix;
    mix = addr * 32'h9E37_79B1;
    mix = mix ^ (mix >> 15);
    return mix[7:0] ^ addr[15:8];
  endfunction

  // ----------------------------------------------------------------------------
  // Chunk records
  // ----------------------------------------------------------------------------
  typedef struct {
    logic [7:0]  ctx;
    logic [5:0]  idx;
    logic [31:0] buf_addr;
    logic [12:0] nbytes;
    logic        fw;
    logic        skip;
    logic [14:0] status;
    logic [63:0] seg0_addr;
    logic [12:0] seg0_len;
    logic [63:0] seg1_addr;
    logic [31:0] berr_beat;
    bit          berr_inject;
    bit          herr_inject;
    bit          herr_done;
    bit          berr_seen;
    bit          herr_seen;
    bit          sent;
    bit          returned;
    int          aws;
    int          ars;
    longint      flag_at;
    longint      flag_seen;
    int          bs;
    int          written;
    int          ar_first;
  } chunk_t;

  chunk_t chunks              [MAX_CHUNKS];
  int     aw_last_burst       [MAX_CHUNKS][$];
  int     next_chunk = 0;
  int     gen_chunks = 0;
  int     returned_chunks = 0;
  int     stat_berr = 0;
  int     stat_herr = 0;
  int     stat_events = 0;
  int     ctx_owner           [int];
  int     page_owner          [longint];
  int     slot_owner          [int];
  bit     host_written        [longint];

  function automatic void make_chunk(input int k);
    chunk_t c;
    int     off0;
    int     off1;
    int     n1;
    int     pick;
    c          = '{default: '0};
    c.flag_at   = -1;
    c.flag_seen = -1;
    c.ctx      = 8'(k);
    c.idx      = 6'(k);
    c.buf_addr = BUF_BASE + 32'((k % BUF_SLOTS) * 4096);
    c.fw       = chance(20);
    c.skip     = chance(skip_pct);
    pick       = $urandom_range(99);
    if (small_size) begin
      c.nbytes = 13'($urandom_range(1, 640));
    end else if (!offsets || full_size || pick < 50) begin
      c.nbytes = 13'd4096;
    end else if (pick < 70) begin
      c.nbytes = 13'(512 * $urandom_range(1, 8));
    end else begin
      c.nbytes = 13'($urandom_range(1, 4096));
    end
    off0        = offsets ? 4 * $urandom_range(small_size ? 896 : 0, 1023) : 0;
    if (fixed_off0 >= 0) off0 = fixed_off0;
    c.seg0_addr = HOST_DATA_BASE + 64'(k) * 64'h2000 + 64'(off0);
    c.seg0_len  = (32'(c.nbytes) < 4096 - off0) ? c.nbytes : 13'(4096 - off0);
    n1          = int'(c.nbytes) - int'(c.seg0_len);
    off1        = 0;
    if (offsets && !full_size && n1 > 0 && chance(30)) begin
      off1 = 4 * $urandom_range(0, (4096 - n1) / 4);
    end
    c.seg1_addr = HOST_DATA_BASE + 64'(k) * 64'h2000 + 64'h1000 + 64'(off1);
    if (c.skip) begin
      c.status = chance(50) ? 15'h4013 : 15'h0004;
    end
    c.berr_inject = !c.skip && chance(berr_pct);
    c.herr_inject = !c.skip && chance(herr_pct);
    c.berr_beat = (c.buf_addr + 32'($urandom_range(0, int'(c.nbytes) - 1))) & ~32'h1f;
    chunks[k] = c;
  endfunction

  // Chunk byte i of a chunk, looked up by host address; -1 if not in a segment
  function automatic int chunk_byte(input int k, input longint addr);
    longint s0;
    longint s1;
    int     n1;
    s0 = longint'(chunks[k].seg0_addr);
    s1 = longint'(chunks[k].seg1_addr);
    n1 = int'(chunks[k].nbytes) - int'(chunks[k].seg0_len);
    if (addr >= s0 && addr < s0 + longint'(chunks[k].seg0_len)) begin
      return int'(addr - s0);
    end
    if (n1 > 0 && addr >= s1 && addr < s1 + longint'(n1)) begin
      return int'(chunks[k].seg0_len) + int'(addr - s1);
    end
    return -1;
  endfunction

  // ----------------------------------------------------------------------------
  // Burst model
  // ----------------------------------------------------------------------------
  // Buffer bursts start at each segment start and at each 512-byte block of
  // the slot inside a segment. Host bursts start at each segment start and at
  // each 512-byte block of host memory inside a segment. Offsets are chunk
  // bytes.
  function automatic bit host_start(input int k, input int i);
    int     n0;
    int     i1;
    longint ha;
    n0 = int'(chunks[k].seg0_len);
    i1 = i - n0;
    if (i == 0 || i == n0) return 1'b1;
    ha = (i < n0) ? longint'(chunks[k].seg0_addr) + longint'(i) :
        longint'(chunks[k].seg1_addr) + longint'(i1);
    return (ha % 512) == 0;
  endfunction

  // Index, in chunk order, of the buffer burst that holds chunk byte i
  function automatic int buf_burst_of(input int k, input int i);
    int n0;
    int index;
    n0    = int'(chunks[k].seg0_len);
    index = -1;
    for (int o = 0; o <= i; o++) begin
      if (o == 0 || o == n0 || (o % 512) == 0) index++;
    end
    return index;
  endfunction

  // Same as buf_burst_of, without the walk
  function automatic int buf_burst_index(input int k, input int i);
    int n0;
    n0 = int'(chunks[k].seg0_len);
    return i / 512 + int'((n0 % 512) != 0 && i >= n0);
  endfunction

  // Last chunk byte of the host burst that starts at chunk byte i
  function automatic int host_burst_end(input int k, input int i);
    int j;
    j = i + 1;
    while (j < int'(chunks[k].nbytes) && !host_start(k, j)) j++;
    return j - 1;
  endfunction

  // Host bursts of a chunk whose first byte lies in one of its first n buffer
  // bursts
  function automatic int host_bursts_within(input int k, input int n);
    int n0;
    int count;
    int index;
    n0    = int'(chunks[k].seg0_len);
    count = 0;
    index = -1;
    for (int i = 0; i < int'(chunks[k].nbytes); i++) begin
      if (i == 0 || i == n0 || (i % 512) == 0) index++;
      if (host_start(k, i) && index < n) count++;
    end
    return count;
  endfunction

  // ----------------------------------------------------------------------------
  // Misc records
  // ----------------------------------------------------------------------------
  typedef struct {
    bit           token;
    logic [63:0]  addr;
    logic [127:0] data;
    logic [5:0]   vector;
  } misc_t;

  typedef struct {
    logic [5:0]  vector;
    bit          send;
    logic [63:0] addr;
    logic [31:0] data;
  } lookup_t;

  misc_t         misc_acc                 [$];
  misc_t         tok_acc                  [$];
  lookup_t       lookups                  [$];
  int            lookups_asked = 0;
  int            cqe_sent = 0;
  int            tok_sent = 0;
  int            msg_expected = 0;
  logic    [7:0] msix_model_issued = 8'd0;
  int            msg_b = 0;
  int            misc_writes = 0;
  int            fatal_expected = 0;
  int            fatal_seen = 0;

  // ----------------------------------------------------------------------------
  // Host write slave
  // ----------------------------------------------------------------------------
  typedef struct {
    logic [63:0]  addr;
    int           beats;
    int           owner;
    int           kind;
    bit           err;
    logic [127:0] exp_data;
    logic [31:0]  exp_strb;
  } aw_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    longint due;
    bit     err;
    aw_t    aw;
  } bresp_t;

  aw_t    aw_wait         [$];
  wbeat_t w_wait          [$];
  int     w_beat_idx = 0;
  bresp_t b_wait          [$];
  bit     b_active = 1'b0;

  // Error events the DUT must report, matched as a multiset
  typedef struct {
    logic [2:0]  kind;
    logic [63:0] addr;
    logic [7:0]  ctx;
    logic [1:0]  resp;
  } errev_t;

  errev_t err_expect     [$];

  // W throughput
  longint first_w = -1;
  longint last_w = 0;
  longint data_bytes = 0;

  function automatic int popcount32(input logic [31:0] value);
    int count;
    count = 0;
    for (int b = 0; b < 32; b++) begin
      count += int'(value[b]);
    end
    return count;
  endfunction

  function automatic void check_aw();
    aw_t    a;
    longint first;
    longint last;
    a = '{default: '0};
    a.addr = awaddr;
    a.beats = int'(awlen) + 1;
    a.owner = -1;
    if (awid != 5'd0) fail($sformatf("AWID %0d", awid));
    if (awsize != 3'd5) fail($sformatf("AWSIZE %0d", awsize));
    if (awburst != 2'b01) fail($sformatf("AWBURST %0d", awburst));
    if (awaddr[1:0] != 2'b00) fail($sformatf("AWADDR %h not dword aligned", awaddr));
    if (awlen > 8'd15) fail($sformatf("AWLEN %0d", awlen));
    first = longint'(awaddr) & ~longint'(31);
    last  = first + 32 * longint'(awlen);
    if ((first >> 12) != (last >> 12))
      fail($sformatf("write at %h len %0d crosses 4 KiB", awaddr, awlen));

    if (awaddr >= HOST_DATA_BASE) begin
      longint page;
      a.kind = 0;
      page   = longint'(awaddr) >> 12;
      if (!page_owner.exists(page)) begin
        fail($sformatf("data write to unknown page %h", awaddr));
      end else begin
        a.owner = page_owner[page];
        chunks[a.owner].aws++;
        begin
          int first_byte;
          first_byte = chunk_byte(a.owner, longint'(awaddr));
          if (first_byte >= 0) begin
            aw_last_burst[a.owner].push_back(buf_burst_index(a.owner, host_burst_end(a.owner, first_byte)));
          end
        end
        if (chunks[a.owner].herr_inject && !chunks[a.owner].herr_done) begin
          chunks[a.owner].herr_done = 1'b1;
          a.err = 1'b1;
        end
      end
    end else begin
      misc_writes++;
      if (awlen != 8'd0) fail($sformatf("misc write at %h with AWLEN %0d", awaddr, awlen));
      // Tokens answered with send = 0 produce no write
      while (misc_acc.size() > 0 && misc_acc[0].token && lookups.size() > 0 &&
             !lookups[0].send) begin
        void'(misc_acc.pop_front());
        void'(lookups.pop_front());
      end
      if (misc_acc.size() == 0) begin
        fail($sformatf("misc write at %h with nothing queued", awaddr));
      end else if (!misc_acc[0].token) begin
        a.kind     = 1;
        a.exp_data = misc_acc[0].data;
        a.exp_strb = misc_acc[0].addr[4] ? 32'hFFFF_0000 : 32'h0000_FFFF;
        if (awaddr != misc_acc[0].addr) begin
          fail($sformatf("CQ entry write at %h, expected %h", awaddr, misc_acc[0].addr));
        end
        void'(misc_acc.pop_front());
      end else if (lookups.size() == 0) begin
        fail($sformatf("message write at %h before its lookup answer", awaddr));
      end else begin
        a.kind     = 2;
        a.exp_data = {96'h0, lookups[0].data};
        a.exp_strb = 32'h0000_000F << (4 * lookups[0].addr[4:2]);
        if (awaddr != lookups[0].addr) begin
          fail($sformatf("message write at %h, expected %h", awaddr, lookups[0].addr));
        end
        if (lookups[0].vector != misc_acc[0].vector) begin
          fail("lookup vector differs from the token");
        end
        void'(misc_acc.pop_front());
        void'(lookups.pop_front());
        msg_expected++;
      end
      a.err = chance(misc_err_pct);
    end
    aw_wait.push_back(a);
  endfunction

  // W beats are matched to bursts once both have arrived, as W may lead AW
  function automatic void match_w();
    while (aw_wait.size() > 0 && w_wait.size() > 0) begin
      aw_t    a;
      wbeat_t w;
      a = aw_wait[0];
      w = w_wait.pop_front();
      if (w.last != (w_beat_idx == a.beats - 1)) begin
        fail($sformatf("WLAST %b on beat %0d of %0d at %h", w.last, w_beat_idx, a.beats, a.addr));
      end
      if (a.kind == 0) begin
        data_bytes += longint'(popcount32(w.strb));
      end
      if (a.kind == 0 && a.owner >= 0) begin
        longint base;
        base = (longint'(a.addr) & ~longint'(31)) + 32 * w_beat_idx;
        for (int b = 0; b < 32; b++) begin
          if (w.strb[b]) begin
            longint ha;
            int     i;
            ha = base + longint'(b);
            i  = chunk_byte(a.owner, ha);
            if (ha < longint'(a.addr)) begin
              fail($sformatf("strobe below the burst start at %h", ha));
            end else if (i < 0) begin
              fail($sformatf("byte %h outside chunk %0d", ha, a.owner));
            end else begin
              if (host_written.exists(ha)) begin
                fail($sformatf("byte %h written twice", ha));
              end
              host_written[ha] = 1'b1;
              chunks[a.owner].written++;
              if (buf_burst_index(a.owner, i) >= chunks[a.owner].ars) begin
                fail($sformatf("byte %h of chunk %0d strobed, but its buffer burst %0d was not read", ha, a.owner,
                               buf_burst_index(a.owner, i)));
              end
              if (w.data[8*b+:8] != buf_byte(chunks[a.owner].buf_addr + 32'(i))) begin
                fail($sformatf(
                     "byte %h is %h, expected %h",
                     ha,
                     w.data[8*b+:8],
                     buf_byte(
                         chunks[a.owner].buf_addr + 32'(i)
                     )
                     ));
              end
            end
          end
        end
      end else if (a.kind != 0) begin
        if (w.strb != a.exp_strb) begin
          fail($sformatf("misc write at %h strobes %h, expected %h", a.addr, w.strb, a.exp_strb));
        end
        for (int b = 0; b < 32; b++) begin
          if (w.strb[b]) begin
            logic [7:0] want;
            if (a.kind == 1) begin
              want = a.exp_data[8*(b%16)+:8];
            end else begin
              want = a.exp_data[8*(b%4)+:8];
            end
            if (w.data[8*b+:8] != want) begin
              fail($sformatf(
                   "misc write at %h lane %0d is %h, expected %h", a.addr, b, w.data[8*b+:8], want
                   ));
            end
          end
        end
      end
      if (w_beat_idx == a.beats - 1) begin
        bresp_t r;
        r.due = cycle + longint'($urandom_range(b_lat_min, b_lat_max));
        r.err = a.err;
        r.aw  = a;
        b_wait.push_back(r);
        void'(aw_wait.pop_front());
        w_beat_idx = 0;
      end else begin
        w_beat_idx++;
      end
    end
  endfunction

  function automatic void take_b();
    bresp_t r;
    r = b_wait.pop_front();
    if (r.aw.kind == 0 && r.aw.owner >= 0) begin
      chunks[r.aw.owner].bs++;
      if (r.err) begin
        chunks[r.aw.owner].herr_seen = 1'b1;
        err_expect.push_back('{ERRK_DATA_WRITE, r.aw.addr, chunks[r.aw.owner].ctx, bresp});
      end
    end else if (r.aw.kind == 1) begin
      if (r.err) begin
        err_expect.push_back('{ERRK_CQ_WRITE, r.aw.addr, 8'h00, bresp});
        fatal_expected++;
      end
    end else if (r.aw.kind == 2) begin
      msg_b++;
      if (r.err) begin
        err_expect.push_back('{ERRK_MSIX_WRITE, r.aw.addr, 8'h00, bresp});
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Buffer read slave
  // ----------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    int          beats;
    longint      due;
    int          owner;
    bit          err_seen;
  } ar_t;

  ar_t ar_wait         [$];
  int  r_beat_idx = 0;
  bit  r_active = 1'b0;

  function automatic void check_ar();
    ar_t a;
    int  slot;
    if (arsize != 3'd5) fail($sformatf("ARSIZE %0d", arsize));
    if (arburst != 2'b01) fail($sformatf("ARBURST %0d", arburst));
    if (araddr[4:0] != 5'd0) fail($sformatf("ARADDR %h not beat aligned", araddr));
    if (arlen > 8'd15) fail($sformatf("ARLEN %0d", arlen));
    if ((araddr >> 12) != ((araddr + 32 * 32'(arlen)) >> 12)) begin
      fail($sformatf("buffer read at %h len %0d crosses 4 KiB", araddr, arlen));
    end
    a.addr     = araddr;
    a.beats    = int'(arlen) + 1;
    a.due      = cycle + longint'($urandom_range(buf_lat_min, buf_lat_max));
    a.err_seen = 1'b0;
    slot       = int'((araddr - BUF_BASE) >> 12);
    a.owner    = slot_owner.exists(slot) ? slot_owner[slot] : -1;
    if (a.owner >= 0) chunks[a.owner].ars++;
    if (a.owner < 0) begin
      fail($sformatf("buffer read at %h outside every chunk", araddr));
    end else if (araddr + 32 * 32'(arlen) >
                 ((chunks[a.owner].buf_addr + 32'(chunks[a.owner].nbytes) - 1) & ~32'h1f)) begin
      fail($sformatf("buffer read at %h len %0d past the chunk end", araddr, arlen));
    end
    ar_wait.push_back(a);
  endfunction

  function automatic logic [255:0] buf_beat(input logic [31:0] addr);
    logic [255:0] beat;
    for (int b = 0; b < 32; b++) begin
      beat[8*b+:8] = buf_byte(addr + 32'(b));
    end
    return beat;
  endfunction

  // ----------------------------------------------------------------------------
  // Model reset
  // ----------------------------------------------------------------------------
  function automatic void clear_models();
    aw_wait.delete();
    w_wait.delete();
    b_wait.delete();
    ar_wait.delete();
    misc_acc.delete();
    tok_acc.delete();
    lookups.delete();
    err_expect.delete();
    ctx_owner.delete();
    page_owner.delete();
    slot_owner.delete();
    host_written.delete();
    w_beat_idx     = 0;
    r_beat_idx     = 0;
    r_active       = 1'b0;
    b_active       = 1'b0;
    lookups_asked  = 0;
    msg_expected   = 0;
    msg_b          = 0;
    fatal_expected = 0;
    fatal_seen     = 0;
  endfunction

  // ----------------------------------------------------------------------------
  // Monitors
  // ----------------------------------------------------------------------------
  int lookup_due[$];
  bit ar_hold_q = 1'b0;
  bit aw_hold_q = 1'b0;
  lookup_t lookup_pending[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (awvalid || wvalid || bready || arvalid || rready || chunk_ready || ret_valid ||
          err_valid || cqe_ready || token_ready || lookup_valid) begin
        fail("a valid or ready output is high in reset");
      end
      aw_hold_q <= 1'b0;
      ar_hold_q <= 1'b0;
    end else begin
      // Message counters
      if (msix_issued != msix_model_issued) begin
        fail($sformatf("dma_msix_issued %0d, expected %0d", msix_issued, msix_model_issued));
      end
      if (msix_done != 8'(msg_b)) begin
        fail($sformatf("dma_msix_done %0d, expected %0d", msix_done, 8'(msg_b)));
      end

      // Chunk intake
      if (chunk_valid && chunk_ready) begin
        int k;
        k = next_chunk;
        chunks[k].sent = 1'b1;
        if (ctx_owner.exists(int'(chunk_ctx)))
          fail($sformatf("ctx %0d reused in flight", chunk_ctx));
        ctx_owner[int'(chunk_ctx)] = k;
        if (!chunks[k].skip) begin
          page_owner[longint'(chunks[k].seg0_addr)>>12] = k;
          page_owner[longint'(chunks[k].seg1_addr)>>12] = k;
        end
        next_chunk <= next_chunk + 1;
        if (chance(flag_pct)) chunks[k].flag_at = cycle + longint'($urandom_range(0, flag_delay_max));
      end

      // Recorded-error flags, and buffer reads first asserted after them
      foreach (ctx_owner[c]) begin
        int k;
        k = ctx_owner[c];
        if (chunks[k].flag_at >= 0 && cycle >= chunks[k].flag_at && chunks[k].flag_seen < 0) begin
          chunks[k].flag_seen = cycle + 1;
          cmd_ctx_err[c] <= 1'b1;
        end
      end
      // Second segment queued after the flag of its chunk was registered
      if (u_dut.u_seg.seg_push && u_dut.u_seg.intake_sel_q &&
          u_dut.chunk_drop_q[u_dut.u_seg.intake_entry_q]) begin
        flag_split++;
      end
      // The first buffer burst of a chunk is skipped while a host burst of its
      // entry waits in the gate, and the offset the entry kept from its last
      // chunk already lies at or past the start that burst waits for
      if (u_dut.ar_take && u_dut.ar_cand_drop && !u_dut.u_gate.prog_seen_q[u_dut.ar_cand_entry] &&
          u_dut.u_gate.gate_valid_q && (u_dut.u_gate.gate_entry_q == u_dut.ar_cand_entry) &&
          (u_dut.u_gate.prog_ofs_q[u_dut.ar_cand_entry] >= u_dut.u_gate.gate_start_q)) begin
        first_skip_wait++;
      end

      // A data burst is first asserted only after the buffer read that holds
      // its first byte. From r + 8 on, with r one cycle before flag_seen, a
      // flagged chunk sends only bursts whose buffer read started earlier.
      if (awvalid && !aw_hold_q && awaddr >= HOST_DATA_BASE && page_owner.exists(longint'(awaddr) >> 12)) begin
        int k;
        int i;
        int j;
        k = page_owner[longint'(awaddr)>>12];
        i = chunk_byte(k, longint'(awaddr));
        if (i < 0 || !host_start(k, i)) begin
          fail($sformatf("write at %h is no burst start of chunk %0d", awaddr, k));
        end else begin
          j = buf_burst_of(k, i);
          if (j >= chunks[k].ar_first) begin
            fail($sformatf("write at %h of chunk %0d before its buffer burst %0d was read", awaddr, k, j));
          end
          if (chunks[k].flag_seen >= 0 && cycle >= chunks[k].flag_seen + 7) flag_late_aws++;
        end
      end
      aw_hold_q <= awvalid && !awready;

      if (arvalid && !ar_hold_q) begin
        int slot;
        int k;
        slot = int'((araddr - BUF_BASE) >> 12);
        k    = slot_owner.exists(slot) ? slot_owner[slot] : -1;
        if (k >= 0) chunks[k].ar_first++;
        if (k >= 0 && chunks[k].flag_seen >= 0 && cycle >= chunks[k].flag_seen + 2) begin
          fail($sformatf("buffer read of flagged chunk %0d started %0d cycles after its flag", k,
                         cycle - chunks[k].flag_seen));
        end
      end
      ar_hold_q <= arvalid && !arready;

      // Shared queue intake
      if (cqe_valid && cqe_ready && token_valid && token_ready) begin
        fail("CQ entry and token taken in one cycle");
      end
      if (cqe_valid && cqe_ready) begin
        misc_acc.push_back('{1'b0, cqe_addr, cqe_data, 6'd0});
        cqe_sent <= cqe_sent + 1;
      end
      if (token_valid && token_ready) begin
        misc_acc.push_back('{1'b1, 64'd0, 128'd0, token_vector});
        tok_acc.push_back('{1'b1, 64'd0, 128'd0, token_vector});
        tok_sent <= tok_sent + 1;
      end

      // Lookup requests
      if (lookup_valid) begin
        lookup_t l;
        if (tok_acc.size() == 0) begin
          fail("lookup without a token");
        end else begin
          l.vector = lookup_vector;
          if (lookup_vector != tok_acc[0].vector) begin
            fail($sformatf("lookup vector %0d, token %0d", lookup_vector, tok_acc[0].vector));
          end
          void'(tok_acc.pop_front());
          l.send = chance(send_pct);
          l.addr = HOST_MSIX_BASE + 64'(16 * lookup_vector) + 64'(4 * $urandom_range(0, 3)) +
              64'(32 * $urandom_range(0, 7));
          l.data = {16'($urandom_range(0, 65535)), 10'd0, lookup_vector};
          lookup_pending.push_back(l);
          lookup_due.push_back(int'(cycle) + lookup_lat);
        end
        lookups_asked++;
      end
      if (lk_valid) begin
        if (lk_send) begin
          msix_model_issued <= msix_model_issued + 8'd1;
        end
      end

      // Host writes
      if (awvalid && awready) begin
        check_aw();
      end
      if (wvalid && wready) begin
        w_wait.push_back('{wdata, wstrb, wlast});
        if (first_w < 0) first_w = cycle;
        last_w = cycle;
      end
      if (awvalid && awready || wvalid && wready) begin
        match_w();
      end
      if (bvalid && bready) begin
        if (b_wait.size() == 0) begin
          fail("B with no burst waiting");
        end else begin
          take_b();
        end
      end

      // Buffer reads
      if (arvalid && arready) begin
        check_ar();
      end
      if (rvalid && rready) begin
        if (rresp[1] && !ar_wait[0].err_seen) begin
          ar_wait[0].err_seen = 1'b1;
          if (ar_wait[0].owner >= 0) begin
            err_expect.push_back('{ERRK_BUF_READ, 64'(ar_wait[0].addr),
                                 chunks[ar_wait[0].owner].ctx, rresp});
          end
        end
        if (rresp[1] && ar_wait[0].owner >= 0) begin
          chunks[ar_wait[0].owner].berr_seen = 1'b1;
        end
        if (rlast) begin
          void'(ar_wait.pop_front());
        end
      end

      // Chunk returns
      if (ret_valid && ret_ready) begin
        check_ret();
      end

      // Error events
      if (err_valid && err_ready) begin
        int found;
        found = -1;
        for (int e = 0; e < err_expect.size(); e++) begin
          if (found < 0 && err_expect[e].kind == err_kind && err_expect[e].addr == err_addr &&
              err_expect[e].ctx == err_ctx && err_expect[e].resp == err_resp) begin
            found = e;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "unexpected error event kind %0d addr %h ctx %0d resp %0d",
               err_kind,
               err_addr,
               err_ctx,
               err_resp
               ));
        end else begin
          err_expect.delete(found);
          stat_events++;
        end
      end

      if (fatal) fatal_seen++;

    end
  end



  function automatic void check_ret();
    int          k;
    logic [14:0] want;
    if (!ctx_owner.exists(int'(ret_ctx))) begin
      fail($sformatf("return for ctx %0d not in flight", ret_ctx));
      return;
    end
    k = ctx_owner[int'(ret_ctx)];
    ctx_owner.delete(int'(ret_ctx));
    chunks[k].returned = 1'b1;
    returned_chunks++;
    stat_berr += int'(chunks[k].berr_seen);
    stat_herr += int'(chunks[k].herr_seen);
    if (ret_chunk != chunks[k].idx || ret_buf != chunks[k].buf_addr || ret_fw != chunks[k].fw) begin
      fail($sformatf("return of chunk %0d has wrong fields", k));
    end
    // Every host burst whose first byte was read is sent, and no other
    if (!chunks[k].skip && chunks[k].aws != host_bursts_within(k, chunks[k].ars)) begin
      fail($sformatf("chunk %0d sent %0d write bursts after %0d buffer reads, expected %0d", k, chunks[k].aws,
                     chunks[k].ars, host_bursts_within(k, chunks[k].ars)));
    end
    // Issued host bursts that also carry bytes of a skipped buffer burst
    foreach (aw_last_burst[k][b]) begin
      if (aw_last_burst[k][b] >= chunks[k].ars) mixed_bursts++;
    end
    if (chunks[k].berr_seen && chunks[k].flag_seen < 0) err_only_full++;
    if (chunks[k].berr_seen && chunks[k].flag_seen >= 0 &&
        chunks[k].aws < host_bursts_within(k, buf_burst_index(k, int'(chunks[k].nbytes) - 1) + 1)) begin
      err_flag_tail++;
    end
    if (chunks[k].flag_seen >= 0) begin
      // A flagged chunk moves a prefix of its bytes or none, and the bursts it
      // started still end with their responses. Its status is that of its own
      // started bursts.
      cmd_ctx_err[int'(ret_ctx)] <= 1'b0;
      flag_count++;
      if (chunks[k].ars == 0 && chunks[k].aws == 0) flag_whole++;
      else if (chunks[k].written < int'(chunks[k].nbytes)) flag_partial++;
      if (chunks[k].bs != chunks[k].aws) begin
        fail($sformatf("flagged chunk %0d returned with %0d of %0d write responses", k, chunks[k].bs,
                       chunks[k].aws));
      end
      want = chunks[k].berr_seen ? STS_INTERNAL : chunks[k].herr_seen ? STS_DATA_XFER : STS_SUCCESS;
      if (ret_status != want) fail($sformatf("flagged chunk %0d returned status %h, expected %h", k, ret_status, want));
      return;
    end
    if (chunks[k].skip) begin
      want = chunks[k].status;
      if (chunks[k].aws != 0) fail($sformatf("skip chunk %0d moved data", k));
    end else if (chunks[k].berr_seen) begin
      want = STS_INTERNAL;
    end else if (chunks[k].herr_seen) begin
      want = STS_DATA_XFER;
    end else begin
      want = STS_SUCCESS;
    end
    if (ret_status != want) begin
      fail($sformatf("chunk %0d returned status %h, expected %h", k, ret_status, want));
    end
    if (!chunks[k].skip) begin
      if (chunks[k].bs != chunks[k].aws) begin
        fail($sformatf(
             "chunk %0d returned with %0d of %0d write responses", k, chunks[k].bs, chunks[k].aws));
      end
      if (!chunks[k].berr_seen && chunks[k].written != int'(chunks[k].nbytes)) begin
        fail($sformatf("chunk %0d wrote %0d of %0d bytes", k, chunks[k].written, chunks[k].nbytes));
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Drivers
  // ----------------------------------------------------------------------------
  bit chunk_taken_q = 1'b0;
  bit cqe_taken_q = 1'b0;
  bit tok_taken_q = 1'b0;
  bit r_taken_q = 1'b0;
  bit r_taken_last_q = 1'b0;
  bit b_taken_q = 1'b0;
  bit drive_enable = 1'b0;

  always @(posedge clk) begin
    chunk_taken_q  <= chunk_valid && chunk_ready;
    cqe_taken_q    <= cqe_valid && cqe_ready;
    tok_taken_q    <= token_valid && token_ready;
    r_taken_q      <= rvalid && rready;
    r_taken_last_q <= rlast;
    b_taken_q      <= bvalid && bready;
  end

  always @(negedge clk) begin
    if (!rst_n || !drive_enable) begin
      chunk_valid = 1'b0;
      cqe_valid   = 1'b0;
      token_valid = 1'b0;
      rvalid      = 1'b0;
      bvalid      = 1'b0;
      lk_valid    = 1'b0;
      awready     = 1'b0;
      wready      = 1'b0;
      arready     = 1'b0;
      ret_ready   = 1'b0;
      err_ready   = 1'b0;
    end else begin
      // Chunks
      if (chunk_taken_q || !chunk_valid) begin
        chunk_valid = 1'b0;
        if (next_chunk < gen_chunks && chance(chunk_pct)) begin
          chunk_t c;
          c                                           = chunks[next_chunk];
          slot_owner[int'((c.buf_addr-BUF_BASE)>>12)] = next_chunk;
          chunk_valid                                 = 1'b1;
          chunk_ctx                                   = c.ctx;
          chunk_chunk                                 = c.idx;
          chunk_buf                                   = c.buf_addr;
          chunk_nbytes                                = c.nbytes;
          chunk_fw                                    = c.fw;
          chunk_skip                                  = c.skip;
          chunk_status                                = c.status;
          chunk_seg0_addr                             = c.seg0_addr;
          chunk_seg0_len                              = c.seg0_len;
          chunk_seg1_addr                             = c.seg1_addr;
        end
      end

      // CQ entries and tokens
      if (cqe_taken_q || !cqe_valid) begin
        cqe_valid = 1'b0;
        if (cqe_sent < n_cqe && chance(perf ? 100 : 30)) begin
          cqe_valid = 1'b1;
          cqe_addr  = HOST_CQ_BASE + 64'(16 * cqe_sent);
          cqe_data  = {$urandom, $urandom, $urandom, $urandom};
        end
      end
      if (tok_taken_q || !token_valid) begin
        token_valid = 1'b0;
        if (tok_sent < n_tok && tok_sent < cqe_sent && chance(perf ? 100 : 30)) begin
          token_valid  = 1'b1;
          token_vector = 6'($urandom_range(0, 32));
        end
      end

      // Lookup answers a fixed latency after the request
      lk_valid = 1'b0;
      if (lookup_due.size() > 0 && longint'(lookup_due[0]) <= cycle) begin
        lookup_t l;
        l = lookup_pending.pop_front();
        void'(lookup_due.pop_front());
        lk_valid = 1'b1;
        lk_send  = l.send;
        lk_addr  = l.addr;
        lk_data  = l.data;
        lookups.push_back(l);
      end

      // Buffer read data, always from the head burst, which the monitor pops
      if (r_taken_q || !rvalid) begin
        if (r_taken_q) begin
          r_beat_idx = r_taken_last_q ? 0 : r_beat_idx + 1;
        end
        rvalid = 1'b0;
        if (ar_wait.size() > 0 && ar_wait[0].due <= cycle && chance(r_pct)) begin
          logic [31:0] beat_addr;
          int          owner;
          beat_addr = ar_wait[0].addr + 32'(32 * r_beat_idx);
          owner     = ar_wait[0].owner;
          rvalid    = 1'b1;
          rlast     = (r_beat_idx == ar_wait[0].beats - 1);
          if (owner >= 0 && chunks[owner].berr_inject && chunks[owner].berr_beat == beat_addr) begin
            rresp = chance(50) ? 2'b10 : 2'b11;
            rdata = {8{32'hDEAD_BEEF}};
          end else begin
            rresp = 2'b00;
            rdata = buf_beat(beat_addr);
          end
        end
      end

      // Write responses in order, each after its own delay
      if (b_taken_q || !bvalid) begin
        bvalid = 1'b0;
        if (b_wait.size() > 0 && b_wait[0].due <= cycle) begin
          bvalid = 1'b1;
          bresp  = b_wait[0].err ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
        end
      end

      awready   = chance(aw_pct);
      wready    = chance(w_pct);
      arready   = chance(ar_pct);
      ret_ready = chance(ret_pct);
      err_ready = chance(errq_pct);
    end
  end

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------
  task automatic configure();
    case (test_name)
      "dma_wr_aligned": begin
        n_chunks = 96;
        aw_pct = 70;
        w_pct = 75;
        ar_pct = 60;
        r_pct = 80;
        ret_pct = 60;
        chunk_pct = 50;
        buf_lat_min = 2;
        buf_lat_max = 24;
        b_lat_min = 1;
        b_lat_max = 60;
      end
      "dma_wr_offset": begin
        n_chunks = 400;
        offsets = 1;
        skip_pct = 10;
        aw_pct = 60;
        w_pct = 70;
        ar_pct = 70;
        r_pct = 70;
        ret_pct = 50;
        chunk_pct = 60;
        buf_lat_min = 1;
        buf_lat_max = 16;
        b_lat_min = 1;
        b_lat_max = 40;
      end
      "dma_wr_misc": begin
        n_chunks = 150;
        offsets = 1;
        n_cqe = 400;
        n_tok = 350;
        send_pct = 60;
        aw_pct = 60;
        w_pct = 70;
        ar_pct = 70;
        r_pct = 80;
        ret_pct = 70;
        chunk_pct = 40;
        buf_lat_min = 2;
        buf_lat_max = 12;
        b_lat_min = 1;
        b_lat_max = 30;
        lookup_lat = 2;
      end
      "dma_wr_errors": begin
        n_chunks = 300;
        offsets = 1;
        skip_pct = 15;
        berr_pct = 20;
        herr_pct = 20;
        misc_err_pct = 15;
        n_cqe = 200;
        n_tok = 200;
        send_pct = 70;
        aw_pct = 70;
        w_pct = 70;
        ar_pct = 70;
        r_pct = 70;
        ret_pct = 50;
        errq_pct = 30;
        chunk_pct = 60;
        buf_lat_min = 1;
        buf_lat_max = 20;
        b_lat_min = 1;
        b_lat_max = 40;
        lookup_lat = 4;
      end
      "dma_wr_perf": begin
        n_chunks = 64;
        offsets = 0;
        n_cqe = 64;
        n_tok = 64;
        send_pct = 100;
        perf = 1;
        buf_lat_min = 8;
        buf_lat_max = 8;
        b_lat_min = 40;
        b_lat_max = 40;
      end
      "dma_wr_perf_offset": begin
        n_chunks = 64;
        offsets = 1;
        full_size = 1;
        n_cqe = 64;
        n_tok = 64;
        send_pct = 100;
        perf = 1;
        buf_lat_min = 8;
        buf_lat_max = 8;
        b_lat_min = 40;
        b_lat_max = 40;
      end
      "dma_wr_small": begin
        n_chunks = 400;
        offsets = 1;
        small_size = 1;
        skip_pct = 5;
        berr_pct = 5;
        herr_pct = 5;
        n_cqe = 100;
        n_tok = 100;
        send_pct = 50;
        aw_pct = 90;
        w_pct = 90;
        ar_pct = 90;
        r_pct = 90;
        ret_pct = 80;
        chunk_pct = 90;
        buf_lat_min = 1;
        buf_lat_max = 10;
        b_lat_min = 100;
        b_lat_max = 300;
      end
      // Queued chunks whose context gets an error recorded
      "dma_wr_drop": begin
        n_chunks = 240;
        offsets = 1;
        aw_pct = 50;
        w_pct = 40;
        ar_pct = 40;
        r_pct = 70;
        ret_pct = 80;
        buf_lat_min = 2;
        buf_lat_max = 30;
        b_lat_min = 1;
        b_lat_max = 40;
        flag_pct = 40;
        flag_delay_max = 60;
      end
      // Chunks of 3,584 and 512 bytes, flagged between their two segments
      "dma_wr_drop_split": begin
        n_chunks = 400;
        offsets = 1;
        full_size = 1;
        fixed_off0 = 'h200;
        n_cqe = 200;
        aw_pct = 30;
        w_pct = 50;
        ar_pct = 60;
        r_pct = 70;
        ret_pct = 80;
        buf_lat_min = 2;
        buf_lat_max = 20;
        b_lat_min = 1;
        b_lat_max = 40;
        flag_pct = 60;
        flag_delay_max = 150;
      end
      // Flags set soon after intake while buffer ARs wait, so the first buffer
      // burst of a reused entry is often skipped with a host burst in the gate
      "dma_wr_drop_first": begin
        n_chunks = 400;
        offsets = 1;
        aw_pct = 70;
        w_pct = 70;
        ar_pct = 15;
        r_pct = 70;
        ret_pct = 80;
        buf_lat_min = 2;
        buf_lat_max = 20;
        b_lat_min = 1;
        b_lat_max = 30;
        flag_pct = 70;
        flag_delay_max = 12;
      end
      // Buffer read errors and flags in the same chunks, with host and buffer
      // bursts on different boundaries
      "dma_wr_drop_error": begin
        n_chunks = 400;
        offsets = 1;
        full_size = 1;
        berr_pct = 40;
        aw_pct = 60;
        w_pct = 60;
        ar_pct = 40;
        r_pct = 50;
        ret_pct = 80;
        buf_lat_min = 2;
        buf_lat_max = 30;
        b_lat_min = 1;
        b_lat_max = 40;
        flag_pct = 50;
        flag_delay_max = 150;
      end
      "dma_wr_reset": begin
        n_chunks = 80;
        offsets = 1;
        skip_pct = 10;
        n_cqe = 60;
        n_tok = 50;
        aw_pct = 70;
        w_pct = 70;
        ar_pct = 70;
        r_pct = 70;
        ret_pct = 60;
        chunk_pct = 60;
        buf_lat_min = 1;
        buf_lat_max = 16;
        b_lat_min = 1;
        b_lat_max = 30;
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_enable = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_models();
    msix_model_issued = 8'd0;
    cqe_sent = 0;
    tok_sent = 0;
    rst_n = 1'b1;
    drive_enable = 1'b1;
  endtask

  task automatic run_until_done(input longint limit, output bit done);
    longint start;
    start = cycle;
    done  = 1'b0;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (next_chunk == gen_chunks && returned_chunks == gen_chunks - chunk_base &&
          cqe_sent == n_cqe && tok_sent == n_tok && lookup_due.size() == 0 && b_wait.size() == 0 &&
          err_expect.size() == 0 && idle) begin
        done = 1'b1;
        break;
      end
    end
  endtask

  int chunk_base = 0;

  task automatic final_checks(input bit done);
    if (!done) begin
      fail($sformatf(
           "not finished: %0d of %0d chunks sent, %0d returned, %0d CQ, %0d tokens",
           next_chunk,
           gen_chunks,
           returned_chunks,
           cqe_sent,
           tok_sent
           ));
      fail($sformatf("not finished: %0d events left, idle %b", err_expect.size(), idle));
    end
    if (misc_acc.size() != 0) begin
      // Only tokens answered with send = 0 may be left
      foreach (misc_acc[m]) begin
        if (!misc_acc[m].token) fail("CQ entry never written");
      end
      if (lookups.size() != misc_acc.size()) fail("token without a lookup answer");
      foreach (lookups[m]) begin
        if (lookups[m].send) fail("message never written");
      end
    end
    if (msg_b != msg_expected) begin
      fail($sformatf("%0d message responses, expected %0d", msg_b, msg_expected));
    end
    if (fatal_seen != fatal_expected) begin
      fail($sformatf("%0d fatal pulses, expected %0d", fatal_seen, fatal_expected));
    end
    if (host_written.size() > 0 && aw_wait.size() != 0) fail("write bursts left without data");
    if (w_wait.size() != 0) fail($sformatf("%0d write beats left without a burst", w_wait.size()));
  endtask

  initial begin
    bit done;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    configure();

    // Asynchronous reset flops only see reset on its falling edge
    #1 rst_n = 1'b0;
    apply_reset(3);

    if (test_name == "dma_wr_reset") begin
      // Traffic, then a reset with bursts, lookups and returns in flight
      for (int k = 0; k < n_chunks; k++) make_chunk(k);
      gen_chunks = n_chunks;
      repeat (1500) @(posedge clk);
      apply_reset(4);
      returned_chunks = 0;
      chunk_base = 0;
      for (int k = n_chunks; k < 2 * n_chunks; k++) make_chunk(k);
      next_chunk = n_chunks;
      gen_chunks = 2 * n_chunks;
      chunk_base = n_chunks;
      run_until_done(400000, done);
      final_checks(done);
    end else begin
      for (int k = 0; k < n_chunks; k++) make_chunk(k);
      gen_chunks = n_chunks;
      run_until_done(400000, done);
      final_checks(done);
      if (perf) begin
        real rate;
        rate = real'(data_bytes) / real'(last_w - first_w + 1);
        $display("INFO %s: %0d data bytes in %0d cycles, %0.2f bytes per cycle on W", test_name,
                 data_bytes, last_w - first_w + 1, rate);
        if (rate < 29.0) fail($sformatf("W rate %0.2f bytes per cycle is below 29", rate));
      end
    end

    $display("INFO %s: %0d chunks returned, %0d with buffer errors, %0d with host errors",
             test_name, returned_chunks, stat_berr, stat_herr);
    if (flag_pct > 0) begin
      $display("INFO %s: %0d flagged chunks, %0d dropped whole, %0d stopped part way", test_name, flag_count,
               flag_whole, flag_partial);
      if (flag_whole == 0 || flag_partial == 0) fail("no flagged chunk was dropped whole, or none stopped part way");
      $display("INFO %s: %0d write bursts of flagged chunks first asserted at r + 8 or later", test_name,
               flag_late_aws);
      if (test_name == "dma_wr_drop_first") begin
        $display("INFO %s: %0d first buffer bursts skipped with a host burst of the entry in the gate at or below the old offset",
                 test_name, first_skip_wait);
        if (first_skip_wait == 0) fail("no first buffer burst was skipped with a host burst waiting in the gate");
      end
      if (berr_pct > 0) begin
        $display("INFO %s: %0d chunks with a buffer error and a flag dropped their tail host bursts, %0d with a buffer error alone issued all",
                 test_name, err_flag_tail, err_only_full);
        $display("INFO %s: %0d issued host bursts also held bytes of a skipped buffer burst", test_name, mixed_bursts);
        if (err_flag_tail == 0 || err_only_full == 0 || mixed_bursts == 0) begin
          fail("no flagged chunk with a buffer error dropped its tail, none without a flag issued all, or no burst was mixed");
        end
      end
      if (fixed_off0 >= 0) begin
        $display("INFO %s: %0d chunks flagged between their segments", test_name, flag_split);
        if (flag_split == 0) fail("no chunk was flagged between its segments");
        if (flag_late_aws == 0) fail("no write burst of a flagged chunk was first asserted at r + 8 or later");
      end
    end
    $display("INFO %s: %0d data bytes, %0d shared queue writes, %0d error events, %0d lookups",
             test_name, data_bytes, misc_writes, stat_events, lookups_asked);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
