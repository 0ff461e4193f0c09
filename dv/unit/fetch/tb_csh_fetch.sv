// ============================================================================
// tb_csh_fetch.sv
// Unit testbench for csh_fetch with a queue model
// ============================================================================

module tb_csh_fetch;

  parameter int NUM_QUEUES = 33;
  parameter int NUM_CTX    = 256;

`include "csh_params.vh"
`include "csh_nvme_defs.vh"
`include "csh_msg.vh"

  localparam int          IO_LIMIT    = NUM_CTX - CSH_ADMIN_RESERVE;
  localparam int          MAX_CYCLES  = 4000000;
  localparam int          STALL_LIMIT = 20000;
  localparam int          PAGE_BYTES  = 4096;
  localparam int          NUM_CLASSES = 5;
  localparam int          CLS_ADMIN   = 4;
  localparam logic [63:0] BASE_TOP    = 64'hC35A_0000_0000_0000;
  localparam int          PRIO_URGENT      = int'(CSH_PRIO_URGENT);
  localparam int          PRIO_HIGH        = int'(CSH_PRIO_HIGH);
  localparam int          PRIO_MEDIUM      = int'(CSH_PRIO_MEDIUM);
  localparam int          PRIO_LOW         = int'(CSH_PRIO_LOW);
  localparam int          QOP_CREATE_SQ    = int'(CSH_QOP_CREATE_SQ);
  localparam int          QOP_DELETE_SQ    = int'(CSH_QOP_DELETE_SQ);
  localparam int          QOP_INVALIDATE   = int'(CSH_QOP_INVALIDATE);
  localparam int          QOP_DELETE_START = int'(CSH_QOP_DELETE_START);

  // A read picked just before a stop condition can still reach the port this
  // many cycles later, through the row read and the read FIFO
  localparam int          STOP_WINDOW = 8;

  // Cycles the sequence output may trail the model
  localparam int          OUT_LAG     = 4;
  localparam int          OUT_AHEAD   = 2;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic                             fetch_qrd_valid;
  logic [CSH_QID_W-1:0]             fetch_qrd_qid;
  logic [NUM_QUEUES-1:0]            fetch_sq_idle;
  logic                             fetch_idle;
  logic                             fetch_fatal;
  logic                             fetch_hrd_valid;
  logic [CSH_HADDR_W-1:0]           fetch_hrd_addr;
  logic [CSH_RD_BEATS_W-1:0]        fetch_hrd_beats;
  logic [CSH_COOKIE_W-1:0]          fetch_hrd_cookie;
  logic                             fetch_cmd_valid;
  logic [CSH_SQE_W-1:0]             fetch_cmd_sqe;
  logic [CSH_QID_W-1:0]             fetch_cmd_sqid;
  logic [CSH_SEQ_W-1:0]             fetch_cmd_seq;
  logic [CSH_QPTR_W-1:0]            fetch_cmd_slot;
  logic                             fetch_sqt_rd_valid;
  logic [CSH_QID_W-1:0]             fetch_sqt_rd_qid;
  logic [CSH_SEQ_W-1:0]             fetch_seq_next;

  logic                             fetch_qrd_ready;
  logic                             qctx_fetch_rd_valid;
  logic [CSH_QROW_W-1:0]            qctx_rd_row;
  logic [NUM_QUEUES-1:0]            qctx_sq_valid;
  logic [NUM_QUEUES-1:0]            qctx_sq_deleting;
  logic                             qctx_evt_valid;
  logic [CSH_QOP_W-1:0]             qctx_evt_op;
  logic [CSH_QID_W-1:0]             qctx_evt_qid;
  logic [CSH_QPTR_W-1:0]            regs_sqt_rd_data;
  logic                             regs_sq_db_valid;
  logic [CSH_QID_W-1:0]             regs_sq_db_qid;
  logic                             regs_fetch_enable;
  logic                             regs_arb_wrr;
  logic                             fetch_hrd_ready;
  logic                             dma_fetch_rsp_valid;
  logic [CSH_COOKIE_W-1:0]          dma_rsp_cookie;
  logic [CSH_BEAT_IDX_W-1:0]        dma_rsp_beat;
  logic [CSH_HDATA_W-1:0]           dma_rsp_data;
  logic                             dma_rsp_err;
  logic                             dma_rsp_last;
  logic [CSH_AB_W-1:0]              fw_arb_burst;
  logic [CSH_WEIGHT_W-1:0]          fw_arb_lpw;
  logic [CSH_WEIGHT_W-1:0]          fw_arb_mpw;
  logic [CSH_WEIGHT_W-1:0]          fw_arb_hpw;
  logic                             cpl_free_valid;
  logic [CSH_CTX_W-1:0]             cpl_free_ctx;
  logic [CSH_QID_W-1:0]             cpl_free_sqid;
  logic                             fetch_cmd_ready;

  csh_fetch #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_CTX   (NUM_CTX)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_qrd_valid    (fetch_qrd_valid),
      .fetch_qrd_qid      (fetch_qrd_qid),
      .fetch_sqt_rd_valid (fetch_sqt_rd_valid),
      .fetch_sqt_rd_qid   (fetch_sqt_rd_qid),
      .fetch_sq_idle      (fetch_sq_idle),
      .fetch_idle         (fetch_idle),
      .fetch_fatal        (fetch_fatal),
      .fetch_hrd_valid    (fetch_hrd_valid),
      .fetch_hrd_addr     (fetch_hrd_addr),
      .fetch_hrd_beats    (fetch_hrd_beats),
      .fetch_hrd_cookie   (fetch_hrd_cookie),
      .fetch_cmd_valid    (fetch_cmd_valid),
      .fetch_cmd_sqe      (fetch_cmd_sqe),
      .fetch_cmd_sqid     (fetch_cmd_sqid),
      .fetch_cmd_seq      (fetch_cmd_seq),
      .fetch_cmd_slot     (fetch_cmd_slot),
      .fetch_seq_next     (fetch_seq_next),
      .fetch_qrd_ready    (fetch_qrd_ready),
      .qctx_fetch_rd_valid(qctx_fetch_rd_valid),
      .qctx_rd_row        (qctx_rd_row),
      .qctx_sq_valid      (qctx_sq_valid),
      .qctx_sq_deleting   (qctx_sq_deleting),
      .qctx_evt_valid     (qctx_evt_valid),
      .qctx_evt_op        (qctx_evt_op),
      .qctx_evt_qid       (qctx_evt_qid),
      .regs_sqt_rd_data   (regs_sqt_rd_data),
      .regs_sq_db_valid   (regs_sq_db_valid),
      .regs_sq_db_qid     (regs_sq_db_qid),
      .regs_fetch_enable  (regs_fetch_enable),
      .regs_arb_wrr       (regs_arb_wrr),
      .fetch_hrd_ready    (fetch_hrd_ready),
      .dma_fetch_rsp_valid(dma_fetch_rsp_valid),
      .dma_rsp_cookie     (dma_rsp_cookie),
      .dma_rsp_beat       (dma_rsp_beat),
      .dma_rsp_data       (dma_rsp_data),
      .dma_rsp_err        (dma_rsp_err),
      .dma_rsp_last       (dma_rsp_last),
      .fw_arb_burst       (fw_arb_burst),
      .fw_arb_lpw         (fw_arb_lpw),
      .fw_arb_mpw         (fw_arb_mpw),
      .fw_arb_hpw         (fw_arb_hpw),
      .cpl_free_valid     (cpl_free_valid),
      .cpl_free_ctx       (cpl_free_ctx),
      .cpl_free_sqid      (cpl_free_sqid),
      .fetch_cmd_ready    (fetch_cmd_ready)
  );

  // ----------------------------------------------------------------------------
  // Test knobs, written by the test control only
  // ----------------------------------------------------------------------------
  string       test_name;
  bit          trace;
  int          max_print;
  int unsigned seed;
  int          pct_hrd_ready;
  int          pct_cmd_ready;
  int          pct_qrd_ready;
  int          pct_rsp;
  int          lat_min;
  int          lat_max;
  int          free_min;
  int          free_max;
  bit          hold_ctx;
  bit          free_in_order;
  int          pct_db;
  int          db_max;
  int          err_read;
  bit          force_ready;
  int          arb_burst;
  bit          arb_wrr;
  int          arb_hpw;
  int          arb_mpw;
  int          arb_lpw;
  bit          fetch_enable;
  int          fatal_clear;
  int          slow_q;
  int          slow_lat;
  bit          q_active[NUM_QUEUES];
  int          q_size[NUM_QUEUES];
  int          q_prio[NUM_QUEUES];
  bit          keep_valid[NUM_QUEUES];
  bit          first_armed;
  int          first_db_q;
  int          first_db_k;
  int          first_create_q;

  // Requests from the test control, taken by the cycle model in order
  typedef struct {
    int op;
    int q;
    int k;
  } evt_t;

  typedef struct {
    int q;
    int k;
  } db_t;

  evt_t evt_req[1024];
  int   evt_wr;
  db_t  db_req[1024];
  int   db_wr;

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // ----------------------------------------------------------------------------
  // Model state, written by the cycle model only
  // ----------------------------------------------------------------------------
  typedef struct {
    int           id;
    int           q;
    int           idx;
    bit           poisoned;
    logic [511:0] sqe;
  } exp_t;

  typedef struct {
    int q;
    int first;
    int n;
    int beats;
    int cookie;
    bit err;
    int sent;
    int due;
    int first_id;
  } read_t;

  typedef struct {
    int ctx;
    int q;
    int due;
  } free_t;

  typedef struct {
    int qid;
    int due;
  } qrd_t;

  logic [511:0] sq_mem[int];
  exp_t         exp_q[$];
  int           landed[int];
  read_t        rd_list[$];
  free_t        free_pool[$];
  int           ctx_pool[$];
  qrd_t         qrd_q[$];
  int           evt_rd;
  int           db_rd;

  bit           q_valid[NUM_QUEUES];
  bit           q_deleting[NUM_QUEUES];
  int           tail[NUM_QUEUES];
  int           fp[NUM_QUEUES];
  int           head[NUM_QUEUES];
  int           outstanding[NUM_QUEUES];
  int           written[NUM_QUEUES] = '{default: 0};
  int           consumed[NUM_QUEUES];
  int           q_reads[NUM_QUEUES] = '{default: 0};
  int           q_issued[NUM_QUEUES] = '{default: 0};
  bit           poison_seen[NUM_QUEUES];
  int           stop_cycle[NUM_QUEUES];
  int           del_tail[NUM_QUEUES];

  int           hist_seq[OUT_LAG];

  int           cycle = 0;
  int           errors = 0;
  int           seq_model;
  int           io_out;
  int           total_out;
  int           max_io = 0;
  int           max_total = 0;
  int           cookie_next;
  int           next_id = 0;
  int           reads_issued = 0;
  int           entries_issued = 0;
  int           entries_consumed = 0;
  int           entries_dropped = 0;
  int           last_progress = 0;
  int           fatal_count = 0;
  int           fatal_last;
  bit           err_sent = 1'b0;
  bit           err_chosen = 1'b0;
  int           enable_off_cycle;
  bit           enable_prev;
  int           hrd_start;
  bit           hrd_pending;
  int           db_delayed_q;
  int           last_qrd_due;
  int           cls_entries[NUM_CLASSES] = '{default: 0};
  int           cls_reads[NUM_CLASSES] = '{default: 0};
  int           count_wrap_end = 0;
  int           count_page_end = 0;
  int           count_full = 0;
  int           count_ooo = 0;
  int           count_slot_wrap = 0;
  int           count_tail_meet = 0;
  int           count_row_meet = 0;
  int           db_at_cycle = -1;
  int           run_q = -1;
  int           run_length = 0;
  int           max_run = 0;
  int           db_at_q;
  int           db_at_k;
  int           last_free_cycle[NUM_QUEUES];
  int           max_n = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= max_print) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ----------------------------------------------------------------------------
  // Queue helpers
  // ----------------------------------------------------------------------------
  function automatic logic [63:0] base_of(int q);
    return BASE_TOP | (64'(q) << 22);
  endfunction

  function automatic int key_of(int q, int idx);
    return q * 4096 + idx;
  endfunction

  function automatic int space_of(int q);
    return q_size[q] - 1 - ((tail[q] - head[q] + q_size[q]) % q_size[q]);
  endfunction

  function automatic int avail_of(int q, int limit);
    return (limit - fp[q] + q_size[q]) % q_size[q];
  endfunction

  function automatic int class_of(int q);
    return (q == 0) ? CLS_ADMIN : q_prio[q];
  endfunction

  function automatic logic [CSH_QROW_W-1:0] row_of(int q);
    logic [CSH_QROW_W-1:0] row;
    logic [63:0]           base;
    for (int w = 0; w < CSH_QROW_W / 32; w++) row[w*32+:32] = $urandom;
    base = base_of(q);
    row[CSH_QROW_SQ_BASE_LSB+:CSH_QROW_SQ_BASE_W] = base[63:12];
    row[CSH_QROW_SQ_SIZE_LSB+:CSH_QPTR_W]         = CSH_QPTR_W'(q_size[q] - 1);
    row[CSH_QROW_SQ_CQID_LSB+:CSH_QID_W]          = CSH_QID_W'(q);
    row[CSH_QROW_SQ_PRIO_LSB+:CSH_QROW_SQ_PRIO_W] = CSH_QROW_SQ_PRIO_W'(q_prio[q]);
    return row;
  endfunction

  function automatic logic [511:0] make_sqe(int q, int idx, int serial);
    logic [511:0] sqe;
    for (int w = 0; w < 16; w++) sqe[w*32+:32] = $urandom;
    sqe[31:16]   = serial[15:0];
    sqe[511:480] = {8'hA5, 2'b00, q[5:0], 4'h0, idx[11:0]};
    return sqe;
  endfunction

  function automatic bit has_live_entries();
    foreach (exp_q[i]) if (!exp_q[i].poisoned) return 1'b1;
    return 1'b0;
  endfunction

  // ----------------------------------------------------------------------------
  // Reset of the environment
  // ----------------------------------------------------------------------------
  // The host bridge, qctx, regs and the context pool are reset with the DUT
  // and keep nothing from before, apart from the valid bits named in keep_valid
  function automatic void reset_model();
    exp_q.delete();
    landed.delete();
    rd_list.delete();
    free_pool.delete();
    qrd_q.delete();
    ctx_pool.delete();
    for (int c = 0; c < NUM_CTX; c++) ctx_pool.push_back(c);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_valid[q]         = keep_valid[q];
      q_deleting[q]      = 1'b0;
      tail[q]            = 0;
      fp[q]              = 0;
      head[q]            = 0;
      outstanding[q]     = 0;
      consumed[q]        = 0;
      poison_seen[q]     = 1'b0;
      stop_cycle[q]      = -1;
      del_tail[q]        = 0;
      last_free_cycle[q] = 0;
    end
    for (int h = 0; h < OUT_LAG; h++) hist_seq[h] = 0;
    evt_rd           = evt_wr;
    db_rd            = db_wr;
    seq_model        = 0;
    io_out           = 0;
    total_out        = 0;
    cookie_next      = -1;
    enable_off_cycle = -1;
    enable_prev      = 1'b0;
    hrd_pending      = 1'b0;
    hrd_start        = 0;
    db_delayed_q     = -1;
    last_qrd_due     = 0;
    fatal_last       = -1;
  endfunction

  // ----------------------------------------------------------------------------
  // Read issue check and scoreboard
  // ----------------------------------------------------------------------------
  function automatic void issue_read();
    logic [63:0] addr;
    int          beats;
    int          cookie;
    int          q;
    int          n;
    int          idx;
    int          page_ofs;
    read_t       rd;
    exp_t        entry;

    addr          = fetch_hrd_addr;
    beats         = int'(fetch_hrd_beats);
    cookie        = int'(fetch_hrd_cookie);
    last_progress = cycle;
    q             = -1;
    for (int i = 0; i < NUM_QUEUES; i++)
      if (q_size[i] > 0 && addr >= base_of(i) && addr < base_of(i) + 64'(q_size[i]) * 64) q = i;
    if (q < 0) begin
      fail($sformatf("read at %h lies in no SQ", addr));
      return;
    end
    if (addr[5:0] != 6'd0 || beats < 2 || beats > 2 * CSH_FETCH_MAX || beats % 2 != 0) begin
      fail($sformatf("SQ %0d read of %0d beats at %h", q, beats, addr));
      return;
    end
    n        = beats / 2;
    idx      = int'((addr - base_of(q)) >> 6);
    page_ofs = int'(addr[11:0]);

    // Who may be fetched
    if (!q_valid[q] || q_deleting[q]) begin
      if (stop_cycle[q] < 0 || hrd_start > stop_cycle[q] + STOP_WINDOW)
        fail($sformatf("SQ %0d read at cycle %0d, but it is %s since cycle %0d", q, hrd_start,
                       q_valid[q] ? "deleting" : "invalid", stop_cycle[q]));
    end
    if (enable_off_cycle >= 0 && hrd_start > enable_off_cycle + STOP_WINDOW)
      fail($sformatf("SQ %0d read at cycle %0d, fetch disabled since cycle %0d", q, hrd_start,
                     enable_off_cycle));

    // Read shape
    if (idx != fp[q]) fail($sformatf("SQ %0d read at entry %0d, fetch pointer is %0d", q, idx, fp[q]));
    if (n > CSH_FETCH_MAX) fail($sformatf("SQ %0d read of %0d entries", q, n));
    if (arb_burst < 7 && n > (1 << arb_burst))
      fail($sformatf("SQ %0d read of %0d entries with AB = %0d", q, n, arb_burst));
    if (idx + n > q_size[q])
      fail($sformatf("SQ %0d read of entries %0d to %0d crosses the end of a %0d-entry queue", q, idx,
                     idx + n - 1, q_size[q]));
    if (page_ofs + 64 * n > PAGE_BYTES)
      fail($sformatf("SQ %0d read of %0d entries at %h crosses 4 KiB", q, n, addr));
    if (n > avail_of(q, tail[q]))
      fail($sformatf("SQ %0d read of %0d entries at %0d, only %0d written (tail %0d)", q, n, idx,
                     avail_of(q, tail[q]), tail[q]));
    if (q_deleting[q] && n > avail_of(q, del_tail[q]))
      fail($sformatf("SQ %0d read of entries written after deletion started (tail then %0d)", q,
                     del_tail[q]));

    // Slots are reserved in issue order
    if (cookie >= CSH_SQE_SLOTS) fail($sformatf("cookie %0d is not a staging slot", cookie));
    else if (cookie_next >= 0 && cookie != cookie_next)
      fail($sformatf("SQ %0d read with first slot %0d, expected %0d", q, cookie, cookie_next));
    cookie_next = (cookie + n) % CSH_SQE_SLOTS;

    // Expected entries in reservation order
    rd.q        = q;
    rd.first    = idx;
    rd.n        = n;
    rd.beats    = beats;
    rd.cookie   = cookie;
    rd.err      = (err_read >= 0 && reads_issued >= err_read && !err_sent && !err_chosen && n >= 3);
    if (rd.err) err_chosen = 1'b1;
    rd.sent     = 0;
    rd.first_id = next_id;
    rd.due      = cycle + ((q == slow_q) ? slow_lat : $urandom_range(lat_max, lat_min));
    for (int i = 0; i < n; i++) begin
      entry.id       = next_id++;
      entry.q        = q;
      entry.idx      = (idx + i) % q_size[q];
      entry.poisoned = rd.err;
      entry.sqe      = sq_mem.exists(key_of(q, entry.idx)) ? sq_mem[key_of(q, entry.idx)] : 'x;
      exp_q.push_back(entry);
      landed[entry.id] = 0;
    end
    rd_list.push_back(rd);
    if (trace)
      $display("TRACE %0d read SQ %0d entries %0d+%0d cookie %0d ids %0d", cycle, q, idx, n, cookie,
               rd.first_id);

    // Pointers, counts and credits
    fp[q] = (idx + n) % q_size[q];
    outstanding[q] += n;
    total_out += n;
    if (q != 0) io_out += n;
    if (total_out > NUM_CTX)
      fail($sformatf("%0d entries in flight, %0d contexts exist", total_out, NUM_CTX));
    if (io_out > IO_LIMIT) fail($sformatf("%0d I/O entries in flight, limit %0d", WATCH_IO, IO_LIMIT));
    if (total_out > max_total) max_total = total_out;
    if (io_out > max_io) max_io = io_out;

    // Statistics and coverage
    reads_issued++;
    entries_issued += n;
    run_length = (q == run_q) ? run_length + 1 : 1;
    run_q      = q;
    if (run_length > max_run) max_run = run_length;
    q_reads[q]++;
    q_issued[q] += n;
    cls_reads[class_of(q)]++;
    cls_entries[class_of(q)] += n;
    if (idx + n == q_size[q]) count_wrap_end++;
    else if (page_ofs + 64 * n == PAGE_BYTES) count_page_end++;
    if (n == CSH_FETCH_MAX) count_full++;
    if (n > max_n) max_n = n;
  endfunction

  // Poisoned entries at the ring head are dropped before the next one leaves
  function automatic void drop_poisoned();
    while (exp_q.size() > 0 && exp_q[0].poisoned && landed[exp_q[0].id] == 3) begin
      poison_seen[exp_q[0].q] = 1'b1;
      landed.delete(exp_q[0].id);
      void'(exp_q.pop_front());
      entries_dropped++;
    end
  endfunction

  function automatic void consume();
    exp_t entry;
    free_t rec;
    last_progress = cycle;
    drop_poisoned();
    if (exp_q.size() == 0) begin
      fail($sformatf("entry of SQ %0d seq %0d with no read behind it", fetch_cmd_sqid, fetch_cmd_seq));
      return;
    end
    entry = exp_q.pop_front();
    if (trace)
      $display("TRACE %0d take SQ %0d seq %0d dw15 %h, expected SQ %0d entry %0d id %0d", cycle,
               fetch_cmd_sqid, fetch_cmd_seq, fetch_cmd_sqe[511:480], entry.q, entry.idx, entry.id);
    if (entry.poisoned) fail($sformatf("entry passed poisoned SQ %0d entry %0d still landing", entry.q,
                                       entry.idx));
    if (landed[entry.id] != 3)
      fail($sformatf("SQ %0d entry %0d left the ring before both halves landed", entry.q, entry.idx));
    landed.delete(entry.id);
    if (int'(fetch_cmd_sqid) != entry.q)
      fail($sformatf("entry from SQ %0d, expected SQ %0d entry %0d", fetch_cmd_sqid, entry.q, entry.idx));
    if (int'(fetch_cmd_seq) != seq_model)
      fail($sformatf("SQ %0d entry %0d with seq %0d, expected %0d", entry.q, entry.idx, fetch_cmd_seq,
                     seq_model));
    if (fetch_cmd_sqe !== entry.sqe)
      fail($sformatf("SQ %0d entry %0d contents differ: got dw0 %h dw15 %h, expected dw0 %h dw15 %h",
                     entry.q, entry.idx, fetch_cmd_sqe[31:0], fetch_cmd_sqe[511:480], entry.sqe[31:0],
                     entry.sqe[511:480]));
    seq_model = (seq_model + 1) % 65536;
    if (int'(fetch_cmd_slot) != entry.idx)
      fail($sformatf("SQ %0d entry %0d offered with slot index %0d", entry.q, entry.idx, fetch_cmd_slot));
    if (entry.idx == q_size[entry.q] - 1 && q_size[entry.q] > 1) count_slot_wrap++;
    head[entry.q] = (head[entry.q] + 1) % q_size[entry.q];
    consumed[entry.q]++;
    entries_consumed++;

    // Context for the entry
    if (ctx_pool.size() == 0) begin
      fail($sformatf("SQ %0d entry %0d delivered with all %0d contexts held", entry.q, entry.idx, NUM_CTX));
      return;
    end
    rec.ctx = ctx_pool.pop_front();
    rec.q   = entry.q;
    rec.due = cycle + $urandom_range(free_max, free_min);
    free_pool.push_back(rec);
  endfunction

  // ----------------------------------------------------------------------------
  // Output checks against the model
  // ----------------------------------------------------------------------------
  function automatic void check_outputs();
    int ahead;
    bit match;

    // Fatal pulses only follow an error response
    if (fetch_fatal === 1'b1) begin
      fatal_count++;
      fatal_last = cycle;
      if (!err_sent) fail("fetch_fatal without an error response");
    end else if (fetch_fatal !== 1'b0) fail("fetch_fatal is X");

    // An idle SQ has nothing in flight
    for (int q = 0; q < NUM_QUEUES; q++)
      if (fetch_sq_idle[q] === 1'b1 && outstanding[q] != 0)
        fail($sformatf("fetch_sq_idle[%0d] with %0d entries in flight", q, outstanding[q]));

    // Idle unit holds no read and no entry
    if (fetch_idle === 1'b1) begin
      if (rd_list.size() != 0) fail($sformatf("fetch_idle with %0d reads outstanding", rd_list.size()));
      else if (has_live_entries()) fail("fetch_idle with entries in the staging ring");
      else drop_poisoned();
    end

    // The next sequence number may trail the model by a few cycles, and may
    // already count up to OUT_AHEAD entries that were numbered on leaving the
    // ring but are still offered on fetch_cmd
    ahead = 0;
    foreach (exp_q[i]) begin
      if (ahead == OUT_AHEAD || fetch_cmd_valid !== 1'b1) break;
      if (exp_q[i].poisoned) continue;
      ahead++;
    end
    match = 1'b0;
    for (int h = 0; h < OUT_LAG; h++) if (int'(fetch_seq_next) == hist_seq[h]) match = 1'b1;
    for (int k = 1; k <= ahead; k++) if (int'(fetch_seq_next) == (seq_model + k) % 65536) match = 1'b1;
    if (!match) fail($sformatf("fetch_seq_next %0d, model %0d", fetch_seq_next, hist_seq[0]));

    // First cycle of each offered read
    if (fetch_hrd_valid === 1'b1 && !hrd_pending) hrd_start = cycle;
    hrd_pending = fetch_hrd_valid && !fetch_hrd_ready;
  endfunction

  // ----------------------------------------------------------------------------
  // Environment drivers
  // ----------------------------------------------------------------------------
  // The tail RAM of csh_regs is written at this edge, so a read of the row in
  // the cycle that just ended has returned the old tail
  function automatic void write_entries(int q, int k);
    if (fetch_sqt_rd_valid === 1'b1 && int'(fetch_sqt_rd_qid) == q) count_tail_meet++;
    for (int i = 0; i < k; i++) begin
      sq_mem[key_of(q, tail[q])] = make_sqe(q, tail[q], written[q]);
      written[q]++;
      tail[q] = (tail[q] + 1) % q_size[q];
    end
  endfunction

  // Host read responder: random latency, reads interleave, beats of one read in order
  function automatic void drive_rsp();
    int           cand[$];
    int           pick;
    int           beat;
    int           idx;
    logic [511:0] sqe;
    dma_fetch_rsp_valid <= 1'b0;
    dma_rsp_cookie      <= CSH_COOKIE_W'($urandom);
    dma_rsp_beat        <= CSH_BEAT_IDX_W'($urandom);
    dma_rsp_data        <= {8{$urandom}};
    dma_rsp_err         <= 1'($urandom);
    dma_rsp_last        <= 1'($urandom);
    foreach (rd_list[i]) if (rd_list[i].due <= cycle) cand.push_back(i);
    if (cand.size() == 0 || !chance(pct_rsp)) return;
    pick = cand[$urandom_range(cand.size() - 1)];
    if (pick != 0) count_ooo++;
    beat = rd_list[pick].sent;
    idx  = rd_list[pick].first + beat / 2;
    sqe  = sq_mem.exists(key_of(rd_list[pick].q, idx)) ? sq_mem[key_of(rd_list[pick].q, idx)] : '0;
    dma_fetch_rsp_valid <= 1'b1;
    dma_rsp_cookie      <= CSH_COOKIE_W'(rd_list[pick].cookie);
    dma_rsp_beat        <= CSH_BEAT_IDX_W'(beat);
    dma_rsp_data        <= rd_list[pick].err ? {8{$urandom}} : sqe[(beat%2)*256+:256];
    dma_rsp_err         <= rd_list[pick].err;
    dma_rsp_last        <= (beat == rd_list[pick].beats - 1);
    landed[rd_list[pick].first_id+beat/2] |= 1 << (beat % 2);
    if (trace)
      $display("TRACE %0d beat cookie %0d beat %0d id %0d", cycle, rd_list[pick].cookie, beat,
               rd_list[pick].first_id + beat / 2);
    rd_list[pick].sent++;
    if (rd_list[pick].sent == rd_list[pick].beats) begin
      // Credits of a failed read come back no later than its last beat
      if (rd_list[pick].err) begin
        err_sent = 1'b1;
        outstanding[rd_list[pick].q] -= rd_list[pick].n;
        total_out -= rd_list[pick].n;
        if (rd_list[pick].q != 0) io_out -= rd_list[pick].n;
      end
      rd_list.delete(pick);
    end
  endfunction

  // Context model: one free per cycle, some time after the entry was taken
  function automatic void drive_free();
    int cand[$];
    int pick;
    cpl_free_valid <= 1'b0;
    cpl_free_ctx   <= CSH_CTX_W'($urandom);
    cpl_free_sqid  <= CSH_QID_W'($urandom);
    if (hold_ctx) return;
    foreach (free_pool[i]) if (free_pool[i].due <= cycle) cand.push_back(i);
    if (cand.size() == 0) return;
    pick = free_in_order ? cand[0] : cand[$urandom_range(cand.size() - 1)];
    cpl_free_valid <= 1'b1;
    cpl_free_ctx   <= CSH_CTX_W'(free_pool[pick].ctx);
    cpl_free_sqid  <= CSH_QID_W'(free_pool[pick].q);
    outstanding[free_pool[pick].q]--;
    total_out--;
    if (free_pool[pick].q != 0) io_out--;
    last_free_cycle[free_pool[pick].q] = cycle;
    ctx_pool.push_back(free_pool[pick].ctx);
    free_pool.delete(pick);
    last_progress = cycle;
  endfunction

  // Queue primitives as qctx broadcasts them
  function automatic bit drive_events();
    evt_t req;
    bit   doorbell;
    doorbell       = 1'b0;
    qctx_evt_valid <= 1'b0;
    qctx_evt_op    <= CSH_QOP_W'($urandom);
    qctx_evt_qid   <= CSH_QID_W'($urandom);
    if (evt_rd != evt_wr && !(evt_req[evt_rd%1024].k > 0 && db_delayed_q >= 0)) begin
      req = evt_req[evt_rd%1024];
      evt_rd++;
      case (req.op)
        QOP_CREATE_SQ: begin
          if (outstanding[req.q] != 0)
            fail($sformatf("testbench created SQ %0d with %0d entries in flight", req.q, outstanding[req.q]));
          q_valid[req.q]     = 1'b1;
          q_deleting[req.q]  = 1'b0;
          tail[req.q]        = 0;
          fp[req.q]          = 0;
          head[req.q]        = 0;
          consumed[req.q]    = 0;
          poison_seen[req.q] = 1'b0;
          stop_cycle[req.q]  = -1;
        end
        QOP_DELETE_START: begin
          q_deleting[req.q] = 1'b1;
          del_tail[req.q]   = tail[req.q];
          stop_cycle[req.q] = cycle + 1;
          if (req.k > 0 && space_of(req.q) >= req.k) begin
            write_entries(req.q, req.k);
            regs_sq_db_valid <= 1'b1;
            regs_sq_db_qid   <= CSH_QID_W'(req.q);
            doorbell = 1'b1;
          end
        end
        QOP_DELETE_SQ: begin
          q_valid[req.q]    = 1'b0;
          q_deleting[req.q] = 1'b0;
        end
        QOP_INVALIDATE: begin
          for (int q = 0; q < NUM_QUEUES; q++) begin
            if (q_valid[q] && !q_deleting[q]) stop_cycle[q] = cycle + 1;
            q_valid[q]    = 1'b0;
            q_deleting[q] = 1'b0;
          end
        end
        default: ;
      endcase
      qctx_evt_valid <= 1'b1;
      qctx_evt_op    <= CSH_QOP_W'(req.op);
      qctx_evt_qid   <= CSH_QID_W'(req.q);
    end
    return doorbell;
  endfunction

  // Host doorbell writes: tail flop first, event in the same or the next cycle
  function automatic void drive_host(bit busy);
    int cand[$];
    int q;
    int k;
    if (!busy) regs_sq_db_valid <= 1'b0;
    if (db_at_cycle >= 0 && cycle >= db_at_cycle && !busy) begin
      if (db_delayed_q >= 0) begin
        regs_sq_db_valid <= 1'b1;
        regs_sq_db_qid   <= CSH_QID_W'(db_delayed_q);
        db_delayed_q = -1;
        return;
      end
      if (space_of(db_at_q) >= db_at_k) write_entries(db_at_q, db_at_k);
      regs_sq_db_valid <= 1'b1;
      regs_sq_db_qid   <= CSH_QID_W'(db_at_q);
      db_at_cycle = -1;
      return;
    end
    if (db_delayed_q >= 0) begin
      regs_sq_db_valid <= 1'b1;
      regs_sq_db_qid   <= CSH_QID_W'(db_delayed_q);
      db_delayed_q = -1;
      return;
    end
    if (busy) return;
    q = -1;
    if (db_rd != db_wr) begin
      if (q_valid[db_req[db_rd%1024].q] && space_of(db_req[db_rd%1024].q) >= db_req[db_rd%1024].k) begin
        q = db_req[db_rd%1024].q;
        k = db_req[db_rd%1024].k;
        db_rd++;
      end
    end else if (chance(pct_db)) begin
      for (int i = 0; i < NUM_QUEUES; i++)
        if (q_active[i] && q_valid[i] && !poison_seen[i] && space_of(i) > 0) cand.push_back(i);
      if (cand.size() > 0) begin
        q = cand[$urandom_range(cand.size() - 1)];
        k = $urandom_range((space_of(q) < db_max) ? space_of(q) : db_max, 1);
      end
    end
    if (q < 0) return;
    write_entries(q, k);
    if (chance(50)) begin
      regs_sq_db_valid <= 1'b1;
      regs_sq_db_qid   <= CSH_QID_W'(q);
    end else begin
      db_delayed_q = q;
    end
  endfunction

  // Queue attribute reads, returned in order after a few cycles
  function automatic void drive_qrd();
    qrd_t req;
    fetch_qrd_ready     <= chance(pct_qrd_ready);
    qctx_fetch_rd_valid <= 1'b0;
    qctx_rd_row         <= {8{$urandom}};
    if (qrd_q.size() > 0 && qrd_q[0].due <= cycle) begin
      req = qrd_q.pop_front();
      qctx_fetch_rd_valid <= 1'b1;
      qctx_rd_row         <= row_of(req.qid);
    end
  endfunction

  function automatic void drive_flat();
    logic [NUM_QUEUES-1:0] valid;
    logic [NUM_QUEUES-1:0] deleting;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      valid[q]    = q_valid[q];
      deleting[q] = q_deleting[q];
    end
    qctx_sq_valid     <= valid;
    qctx_sq_deleting  <= deleting;
  endfunction

  function automatic void drive_config();
    bit enable;
    enable = fetch_enable && (fatal_last <= fatal_clear);
    if (enable_prev && !enable) enable_off_cycle = cycle + 1;
    if (enable) enable_off_cycle = -1;
    enable_prev = enable;
    regs_fetch_enable <= enable;
    regs_arb_wrr      <= arb_wrr;
    fw_arb_burst      <= CSH_AB_W'(arb_burst);
    fw_arb_hpw        <= CSH_WEIGHT_W'(arb_hpw);
    fw_arb_mpw        <= CSH_WEIGHT_W'(arb_mpw);
    fw_arb_lpw        <= CSH_WEIGHT_W'(arb_lpw);
  endfunction

  // ----------------------------------------------------------------------------
  // Cycle model
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Outputs are checked at clock edges only, as the reset edge itself races them
      if (clk === 1'b1 && (fetch_hrd_valid !== 1'b0 || fetch_cmd_valid !== 1'b0 || fetch_qrd_valid !== 1'b0))
        fail("valid output high while in reset");
      reset_model();
      fetch_qrd_ready     <= 1'b0;
      qctx_fetch_rd_valid <= 1'b0;
      qctx_rd_row         <= '0;
      qctx_evt_valid      <= 1'b0;
      qctx_evt_op         <= '0;
      qctx_evt_qid        <= '0;
      regs_sq_db_valid    <= 1'b0;
      regs_sq_db_qid      <= '0;
      fetch_hrd_ready     <= 1'b0;
      dma_fetch_rsp_valid <= 1'b0;
      dma_rsp_cookie      <= '0;
      dma_rsp_beat        <= '0;
      dma_rsp_data        <= '0;
      dma_rsp_err         <= 1'b0;
      dma_rsp_last        <= 1'b0;
      cpl_free_valid      <= 1'b0;
      cpl_free_ctx        <= '0;
      cpl_free_sqid       <= '0;
      fetch_cmd_ready     <= 1'b0;
      regs_sqt_rd_data    <= '0;

      // Stimulus for the first cycle after reset: it is held while rst_n is
      // low and taken at the first clock edge after release
      if (first_armed) begin
        if (first_db_q >= 0) begin
          write_entries(first_db_q, first_db_k);
          regs_sq_db_valid <= 1'b1;
          regs_sq_db_qid   <= CSH_QID_W'(first_db_q);
        end
        if (first_create_q >= 0) begin
          q_valid[first_create_q] = 1'b1;
          qctx_evt_valid <= 1'b1;
          qctx_evt_op    <= CSH_QOP_W'(QOP_CREATE_SQ);
          qctx_evt_qid   <= CSH_QID_W'(first_create_q);
        end
      end
      drive_flat();
      drive_config();
    end else begin
      bit busy;
      cycle++;
      check_outputs();

      // Transfers of the cycle that ended
      if (fetch_qrd_valid && fetch_qrd_ready) begin
        qrd_t req;
        if (int'(fetch_qrd_qid) >= NUM_QUEUES) fail($sformatf("row read of queue %0d", fetch_qrd_qid));
        req.qid = int'(fetch_qrd_qid) % NUM_QUEUES;
        req.due = cycle + $urandom_range(3, 0);
        if (req.due <= last_qrd_due) req.due = last_qrd_due + 1;
        last_qrd_due = req.due;
        qrd_q.push_back(req);
      end
      if (fetch_hrd_valid && fetch_hrd_ready) issue_read();
      if (fetch_cmd_valid && fetch_cmd_ready) consume();
      if (u_dut.fetch_c2_issue && cpl_free_valid && cpl_free_sqid == u_dut.fetch_c1_qid_q) count_row_meet++;

      // SQ tail RAM read port of csh_regs, answered one cycle after the read
      regs_sqt_rd_data <= CSH_QPTR_W'($urandom);
      if (fetch_sqt_rd_valid) begin
        if (int'(fetch_sqt_rd_qid) >= NUM_QUEUES) fail($sformatf("SQ tail read of queue %0d", fetch_sqt_rd_qid));
        else regs_sqt_rd_data <= CSH_QPTR_W'(tail[fetch_sqt_rd_qid]);
      end

      for (int h = OUT_LAG - 1; h > 0; h--) begin
        hist_seq[h] = hist_seq[h-1];
      end
      hist_seq[0] = seq_model;

      // Inputs for the next cycle
      drive_qrd();
      drive_rsp();
      drive_free();
      busy = drive_events();
      drive_host(busy);
      drive_flat();
      drive_config();
      fetch_hrd_ready <= force_ready || chance(pct_hrd_ready);
      fetch_cmd_ready <= chance(pct_cmd_ready);
    end
  end

  // ----------------------------------------------------------------------------
  // Test steps
  // ----------------------------------------------------------------------------
  task automatic step(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic event_req(int op, int q, int k = 0);
    evt_req[evt_wr%1024] = '{op: op, q: q, k: k};
    evt_wr++;
    while (evt_rd != evt_wr) @(posedge clk);
    step(2);
  endtask

  task automatic create_sq(int q, int size, int prio);
    q_size[q] = size;
    q_prio[q] = prio;
    event_req(QOP_CREATE_SQ, q);
  endtask

  task automatic doorbell(int q, int k);
    db_req[db_wr%1024] = '{q: q, k: k};
    db_wr++;
  endtask

  task automatic stop_host();
    for (int q = 0; q < NUM_QUEUES; q++) q_active[q] = 1'b0;
  endtask

  // Every written entry is taken and freed
  function automatic bit drained(bit stopped);
    if (db_rd != db_wr || db_delayed_q >= 0 || db_at_cycle >= 0 || rd_list.size() != 0 || has_live_entries()) return 1'b0;
    if (!hold_ctx && free_pool.size() != 0) return 1'b0;
    if (stopped) return 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++)
      if (q_valid[q] && !q_deleting[q] && !poison_seen[q] && head[q] != tail[q]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain(string what, bit stopped = 1'b0);
    int start;
    int limit;
    limit = 200000;
    stop_host();
    start = cycle;
    while (!drained(stopped)) begin
      @(posedge clk);
      if (cycle - start > limit || cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf("%s: not drained after %0d cycles, %0d reads and %0d entries waiting", what,
                       cycle - start, rd_list.size(), exp_q.size()));
        for (int q = 0; q < NUM_QUEUES; q++)
          if (q_valid[q] && head[q] != tail[q])
            $display("  SQ %0d: tail %0d, fetch pointer %0d, head %0d, in flight %0d", q, tail[q], fp[q],
                     head[q], outstanding[q]);
        return;
      end
    end
    step(40);
  endtask

  // After a drain with contexts returned, the unit is idle and its outputs match
  task automatic idle_check(string what);
    int waited;
    waited = 0;
    while (!(fetch_idle === 1'b1 && (&fetch_sq_idle) === 1'b1) && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    if (fetch_idle !== 1'b1) fail($sformatf("%s: fetch_idle low after the drain", what));
    if ((&fetch_sq_idle) !== 1'b1) fail($sformatf("%s: fetch_sq_idle %b after the drain", what, fetch_sq_idle));
    if (int'(fetch_seq_next) != seq_model)
      fail($sformatf("%s: fetch_seq_next %0d, expected %0d", what, fetch_seq_next, seq_model));
  endtask

  task automatic run_entries(string what, int count);
    int target;
    target = entries_consumed + count;
    while (entries_consumed < target && cycle < MAX_CYCLES) begin
      @(posedge clk);
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf("%s: no progress for %0d cycles at %0d of %0d entries", what, STALL_LIMIT,
                       entries_consumed, target));
        return;
      end
    end
  endtask

  localparam int WATCH_IO    = -1;
  localparam int WATCH_FATAL = -2;

  // Count watched by wait_for: I/O in flight, fatal pulses, or one SQ in flight
  function automatic int watch_value(int which);
    if (which == WATCH_IO) return io_out;
    if (which == WATCH_FATAL) return (fatal_count > 0) ? 1 : 0;
    return outstanding[which];
  endfunction

  task automatic wait_for(string what, int limit, int which, int target);
    int start;
    start = cycle;
    while (watch_value(which) != target && cycle - start < limit) @(posedge clk);
    if (watch_value(which) != target)
      fail($sformatf("%s: %0d after %0d cycles, expected %0d", what, watch_value(which), limit, target));
  endtask

  task automatic set_defaults();
    pct_hrd_ready = 80;
    pct_cmd_ready = 80;
    pct_qrd_ready = 80;
    pct_rsp       = 80;
    lat_min       = 4;
    lat_max       = 40;
    free_min      = 2;
    free_max      = 60;
    hold_ctx      = 1'b0;
    free_in_order = 1'b0;
    pct_db        = 30;
    db_max        = 8;
    force_ready   = 1'b0;
    arb_burst     = 7;
    arb_wrr       = 1'b0;
    arb_hpw       = 0;
    arb_mpw       = 0;
    arb_lpw       = 0;
  endtask

  // ----------------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------------
  task automatic test_basic();
    int counts[6] = '{1, 3, 8, 12, 15, 2};
    int bursts[3] = '{1, 0, 2};
    create_sq(1, 16, PRIO_HIGH);
    create_sq(0, 8, PRIO_URGENT);

    // Single doorbells, then back-to-back ones
    foreach (counts[i]) begin
      doorbell(1, counts[i]);
      drain("single doorbell");
    end
    for (int i = 0; i < 7; i++) doorbell(1, 2);
    drain("back-to-back doorbells");
    idle_check("SQ 1");

    // Burst limits
    foreach (bursts[i]) begin
      arb_burst = bursts[i];
      doorbell(1, 7);
      doorbell(1, 6);
      drain("burst limit");
    end
    arb_burst = 7;

    // Admin queue alone and with SQ 1
    doorbell(0, 5);
    doorbell(0, 7);
    drain("admin");
    q_active[0] = 1'b1;
    q_active[1] = 1'b1;
    pct_db      = 20;
    run_entries("admin and SQ 1", 600);
    drain("admin and SQ 1");
    idle_check("basic");
    if (entries_consumed < 600) fail("fewer than 600 entries");
  endtask

  task automatic test_wrap();
    int sizes[10] = '{2, 2, 3, 5, 7, 9, 65, 130, 100, 4096};
    for (int q = 1; q <= 10; q++) begin
      create_sq(q, sizes[q-1], $urandom_range(3));
      q_active[q] = 1'b1;
    end
    create_sq(0, 2, 0);
    q_active[0]   = 1'b1;
    pct_db        = 60;
    db_max        = 12;
    pct_cmd_ready = 60;
    pct_hrd_ready = 60;
    lat_max       = 60;
    free_min      = 1;
    free_max      = 80;
    run_entries("wrap", 10000);
    drain("wrap");
    idle_check("wrap");
    if (consumed[1] < 100 || consumed[2] < 100 || consumed[0] < 100)
      fail($sformatf("two-entry queues took only %0d, %0d and %0d entries", consumed[0], consumed[1],
                     consumed[2]));
    if (count_wrap_end < 50) fail($sformatf("only %0d reads ended at a queue wrap", count_wrap_end));
    if (count_slot_wrap < 50) fail($sformatf("only %0d entries at the last slot of a queue", count_slot_wrap));
    if (count_page_end < 1) fail("no read ended at a 4 KiB boundary inside a queue");
  endtask

  task automatic test_multi();
    int sizes[12] = '{2, 3, 4, 7, 16, 33, 64, 65, 100, 256, 1000, 4096};
    int window[NUM_QUEUES];
    int total;
    real mean;

    // Random doorbells on all queues
    for (int q = 0; q < NUM_QUEUES; q++) begin
      create_sq(q, sizes[$urandom_range(11)], $urandom_range(3));
      q_active[q] = 1'b1;
    end
    pct_db        = 70;
    db_max        = 16;
    pct_cmd_ready = 70;
    run_entries("multi", 70000);
    drain("multi");
    idle_check("multi");
    for (int q = 0; q < NUM_QUEUES; q++)
      if (consumed[q] != written[q] && !poison_seen[q])
        fail($sformatf("SQ %0d: %0d entries written, %0d taken", q, written[q], consumed[q]));

    // Round robin with every queue backlogged, one entry per pick. All SQs,
    // the admin SQ included, must share the reads equally
    event_req(QOP_INVALIDATE, 0);
    for (int q = 0; q < NUM_QUEUES; q++) create_sq(q, 128, $urandom_range(3));
    arb_burst     = 0;
    pct_db        = 100;
    db_max        = 127;
    pct_cmd_ready = 100;
    pct_hrd_ready = 100;
    free_min      = 1;
    free_max      = 20;
    for (int q = 0; q < NUM_QUEUES; q++) q_active[q] = 1'b1;
    run_entries("round robin warm-up", 2000);
    for (int q = 0; q < NUM_QUEUES; q++) window[q] = q_issued[q];
    run_entries("round robin", 33 * 300);
    total = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      window[q] = q_issued[q] - window[q];
      total += window[q];
    end
    mean = real'(total) / NUM_QUEUES;
    for (int q = 0; q < NUM_QUEUES; q++)
      if (real'(window[q]) < 0.8 * mean || real'(window[q]) > 1.2 * mean)
        fail($sformatf("round robin: SQ %0d got %0d of %0d entries, mean %0.1f, allowed 20%%", q,
                       window[q], total, mean));
    $display("round robin: admin %0d, SQ 1 %0d, SQ 32 %0d entries of %0d", window[0], window[1],
             window[NUM_QUEUES-1], total);
    drain("round robin");
    idle_check("round robin");
  endtask

  task automatic test_credits();
    create_sq(0, 32, 0);
    for (int q = 1; q <= 8; q++) create_sq(q, 64, $urandom_range(3));
    pct_cmd_ready = 100;
    pct_db        = 100;
    db_max        = 63;

    // I/O alone stops at the admin reserve, and the admin SQ takes the rest
    hold_ctx = 1'b1;
    for (int q = 1; q <= 8; q++) q_active[q] = 1'b1;
    wait_for("I/O entries in flight", 20000, WATCH_IO, IO_LIMIT);
    step(300);
    stop_host();
    step(300);
    if (io_out != IO_LIMIT) fail($sformatf("I/O in flight %0d, expected %0d", WATCH_IO, IO_LIMIT));
    doorbell(0, 20);
    wait_for("admin entries in flight", 2000, 0, NUM_CTX - IO_LIMIT);
    step(300);
    if (outstanding[0] != NUM_CTX - IO_LIMIT || total_out != NUM_CTX)
      fail($sformatf("admin %0d and total %0d in flight, expected %0d and %0d", 0, total_out,
                     NUM_CTX - IO_LIMIT, NUM_CTX));
    hold_ctx = 1'b0;
    drain("reserve release");
    idle_check("reserve release");

    // Admin entries held first, then I/O fills what is left
    hold_ctx = 1'b1;
    doorbell(0, 20);
    wait_for("admin entries in flight", 2000, 0, 20);
    for (int q = 1; q <= 8; q++) q_active[q] = 1'b1;
    wait_for("I/O entries in flight", 20000, WATCH_IO, NUM_CTX - 20);
    step(300);
    stop_host();
    step(300);
    if (io_out != NUM_CTX - 20 || total_out != NUM_CTX)
      fail($sformatf("I/O %0d and total %0d in flight, expected %0d and %0d", WATCH_IO, total_out,
                     NUM_CTX - 20, NUM_CTX));

    // Contexts trickle back under load
    for (int q = 0; q <= 8; q++) q_active[q] = 1'b1;
    pct_cmd_ready = 70;
    free_min      = 1;
    free_max      = 400;
    hold_ctx      = 1'b0;
    run_entries("credits under load", 6000);
    drain("credits under load");
    idle_check("credits");
    if (max_io != IO_LIMIT) fail($sformatf("I/O in flight peaked at %0d, expected %0d", max_io, IO_LIMIT));
  endtask

  task automatic test_error();
    int dropped;
    create_sq(0, 32, 0);
    for (int q = 1; q <= 6; q++) create_sq(q, 16 * q, $urandom_range(3));
    for (int q = 0; q <= 6; q++) q_active[q] = 1'b1;
    pct_db        = 60;
    pct_hrd_ready = 100;
    err_read      = 60;

    // A failed read of at least three entries in mid-traffic
    wait_for("fetch_fatal pulses", 40000, WATCH_FATAL, 1);
    stop_host();
    force_ready = 1'b1;
    drain("after the error", 1'b1);
    idle_check("after the error");
    dropped = entries_dropped;
    if (dropped < 3) fail($sformatf("%0d entries dropped, the failed read had at least 3", dropped));
    if (!err_sent) fail("no error response was sent");
    $display("error: %0d entries dropped, %0d fatal pulses", dropped, fatal_count);

    // Disable and enable again: every credit must be back
    event_req(QOP_INVALIDATE, 0);
    err_read    = -1;
    force_ready = 1'b0;
    step(20);
    fatal_clear = cycle;
    create_sq(0, 32, 0);
    for (int q = 1; q <= 8; q++) create_sq(q, 64, $urandom_range(3));
    hold_ctx      = 1'b1;
    pct_cmd_ready = 100;
    pct_db        = 100;
    db_max        = 63;
    for (int q = 1; q <= 8; q++) q_active[q] = 1'b1;
    wait_for("I/O entries in flight after re-enable", 20000, WATCH_IO, IO_LIMIT);
    stop_host();
    doorbell(0, 10);
    wait_for("admin entries in flight after re-enable", 2000, 0, NUM_CTX - IO_LIMIT);
    hold_ctx = 1'b0;
    drain("after re-enable");
    idle_check("after re-enable");
  endtask

  task automatic test_delete();
    int start;
    for (int q = 1; q <= 6; q++) begin
      create_sq(q, 32, $urandom_range(3));
      q_active[q] = 1'b1;
    end
    pct_db   = 50;
    slow_q   = 2;
    slow_lat = 300;
    run_entries("before deletion", 1000);

    // Delete SQ 2 with a read in flight; the host keeps ringing it
    start = cycle;
    while (outstanding[2] == 0 || rd_list.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("SQ 2 never had a read in flight");
        break;
      end
    end
    force_ready = 1'b1;
    step(8);
    $display("delete: SQ 2 has %0d entries in flight and %0d written but not fetched", outstanding[2],
             avail_of(2, tail[2]));
    event_req(QOP_DELETE_START, 2);
    step(400);
    $display("delete: %0d entries written to SQ 2 after its deletion started",
             (tail[2] - del_tail[2] + q_size[2]) % q_size[2]);
    q_active[2] = 1'b0;
    wait_for("SQ 2 entries in flight", 20000, 2, 0);
    start = cycle;
    while (fetch_sq_idle[2] !== 1'b1 && cycle - start < 64) @(posedge clk);
    if (fetch_sq_idle[2] !== 1'b1) fail("fetch_sq_idle[2] low 64 cycles after its last entry was freed");
    event_req(QOP_DELETE_SQ, 2);

    // A doorbell in the cycle the deleting bit rises
    event_req(QOP_DELETE_START, 3, 1);
    step(200);
    q_active[3] = 1'b0;
    wait_for("SQ 3 entries in flight", 20000, 3, 0);
    start = cycle;
    while (fetch_sq_idle[3] !== 1'b1 && cycle - start < 64) @(posedge clk);
    if (fetch_sq_idle[3] !== 1'b1) fail("fetch_sq_idle[3] low 64 cycles after its last entry was freed");
    event_req(QOP_DELETE_SQ, 3);
    force_ready = 1'b0;
    slow_q      = -1;

    // New queues under the same IDs start from entry 0 with new attributes
    create_sq(2, 7, PRIO_LOW);
    create_sq(3, 130, PRIO_URGENT);
    q_active[2] = 1'b1;
    q_active[3] = 1'b1;
    run_entries("after re-creation", 2000);
    drain("after re-creation");
    idle_check("after re-creation");
    if (consumed[2] == 0 || consumed[3] == 0) fail("re-created queues took no entries");
  endtask

  task automatic check_share(string what, int cls, int count, int total, real expected);
    real share;
    share = real'(count) / real'(total);
    $display("%s: class %0d took %0d of %0d entries (%0.3f, expected %0.3f)", what, cls, count, total,
             share, expected);
    if (share < expected * 0.9 - 0.01 || share > expected * 1.1 + 0.01)
      fail($sformatf("%s: class %0d share %0.3f, expected %0.3f within 10%% plus 0.01", what, cls, share,
                     expected));
  endtask

  // Six urgent SQs, then four SQs in each weighted class
  localparam int URGENT_LAST = 6;
  localparam int WRR_FIRST   = 7;
  localparam int WRR_LAST    = 18;

  task automatic run_weights(string what, int burst, int hpw, int mpw, int lpw, int count);
    int  start[NUM_CLASSES];
    int  got[NUM_CLASSES];
    int  total;
    real sum;
    arb_burst = burst;
    arb_hpw   = hpw;
    arb_mpw   = mpw;
    arb_lpw   = lpw;
    for (int q = WRR_FIRST; q <= WRR_LAST; q++) q_active[q] = 1'b1;
    run_entries(what, 1000);
    start = cls_entries;
    run_entries(what, count);
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      got[c] = cls_entries[c] - start[c];
      total += got[c];
    end
    sum = real'(hpw + mpw + lpw + 3);
    check_share(what, PRIO_HIGH, got[PRIO_HIGH], total, real'(hpw + 1) / sum);
    check_share(what, PRIO_MEDIUM, got[PRIO_MEDIUM], total, real'(mpw + 1) / sum);
    check_share(what, PRIO_LOW, got[PRIO_LOW], total, real'(lpw + 1) / sum);
    drain(what);
  endtask

  task automatic test_wrr();
    int start[NUM_CLASSES];
    int got[NUM_CLASSES];
    int total;
    int admin_start;
    int urgent_start[URGENT_LAST];
    create_sq(0, 256, 0);
    for (int q = 1; q <= URGENT_LAST; q++) create_sq(q, 256, PRIO_URGENT);
    for (int q = WRR_FIRST; q <= WRR_LAST; q++) create_sq(q, 256, PRIO_HIGH + (q - WRR_FIRST) / 4);
    arb_wrr       = 1'b1;
    pct_db        = 100;
    db_max        = 255;
    pct_cmd_ready = 100;
    pct_hrd_ready = 100;
    lat_min       = 10;
    lat_max       = 40;
    free_min      = 1;
    free_max      = 20;

    // Weights with one entry per pick, then with bursts of eight
    run_weights("weights 5/2/0, AB 0", 0, 5, 2, 0, 8000);
    run_weights("weights 3/1/0, AB 3", 3, 3, 1, 0, 12000);
    run_weights("weights 0/0/0, AB 7", 7, 0, 0, 0, 8000);
    idle_check("weights");

    // Admin and urgent ahead of the weighted classes
    arb_burst = 0;
    arb_hpw   = 5;
    arb_mpw   = 2;
    arb_lpw   = 0;
    for (int q = 0; q <= WRR_LAST; q++) q_active[q] = 1'b1;
    run_entries("priority warm-up", 1000);
    start       = cls_entries;
    admin_start = q_issued[0];
    for (int q = 1; q <= URGENT_LAST; q++) urgent_start[q-1] = q_issued[q];
    run_entries("priority", 6000);
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      got[c] = cls_entries[c] - start[c];
      total += got[c];
    end
    $display("priority: admin %0d, urgent %0d, high %0d, medium %0d, low %0d", got[CLS_ADMIN],
             got[PRIO_URGENT], got[PRIO_HIGH], got[PRIO_MEDIUM], got[PRIO_LOW]);
    if (got[PRIO_HIGH] + got[PRIO_MEDIUM] + got[PRIO_LOW] > total / 20)
      fail($sformatf("weighted classes took %0d of %0d entries while admin and urgent were backlogged",
                     got[PRIO_HIGH] + got[PRIO_MEDIUM] + got[PRIO_LOW], total));
    for (int q = 1; q <= URGENT_LAST; q++)
      if (q_issued[0] - admin_start < q_issued[q] - urgent_start[q-1])
        fail($sformatf("admin SQ took %0d entries, urgent SQ %0d took %0d", q_issued[0] - admin_start, q,
                       q_issued[q] - urgent_start[q-1]));
    drain("priority");
    idle_check("priority");

    test_wrr_late();
  endtask

  // ----------------------------------------------------------------------------
  // Per-SQ shares with contexts short
  // ----------------------------------------------------------------------------
  // The back end answers after about 3000 cycles, so the context credits
  // limit the fetch rate and every pick meets a nearly empty credit pool.
  localparam int LATE_FREE   = 3000;
  localparam int SHARE_FIRST = 19;
  localparam int SHARE_LAST  = 22;
  localparam int URGENT_SQ   = 23;

  task automatic late_backend();
    pct_db        = 100;
    db_max        = 255;
    pct_cmd_ready = 100;
    pct_hrd_ready = 100;
    lat_min       = 10;
    lat_max       = 40;
    free_min      = LATE_FREE;
    free_max      = LATE_FREE;
    free_in_order = 1'b1;
  endtask

  // Weight of an SQ as the specification defines it: a class gets its weight
  // in entries per round, shared round robin by its backlogged SQs
  function automatic real sq_weight(int q, int first, int last);
    int members;
    int weight;
    if (!arb_wrr) return 1.0;
    members = 0;
    for (int i = first; i <= last; i++) if (q_prio[i] == q_prio[q]) members++;
    case (q_prio[q])
      PRIO_HIGH:   weight = arb_hpw + 1;
      PRIO_MEDIUM: weight = arb_mpw + 1;
      default:     weight = arb_lpw + 1;
    endcase
    return real'(weight) / real'(members);
  endfunction

  task automatic run_sq_shares(string what, int burst, int first, int last, int count, real tolerance,
                               int run_limit = 0);
    int  start[NUM_QUEUES];
    int  got;
    int  total;
    real sum;
    real expected;
    real share;
    arb_burst = burst;
    for (int q = first; q <= last; q++) q_active[q] = 1'b1;
    run_entries(what, 600);
    for (int q = 0; q < NUM_QUEUES; q++) start[q] = q_issued[q];
    max_run = 0;
    run_entries(what, count);
    $display("%s: longest run of reads from one SQ %0d", what, max_run);
    if (run_limit > 0 && max_run > run_limit)
      fail($sformatf("%s: %0d reads in a row from one SQ while %0d SQs were backlogged, at most %0d allowed",
                     what, max_run, last - first + 1, run_limit));
    total = 0;
    sum   = 0.0;
    for (int q = first; q <= last; q++) begin
      total += q_issued[q] - start[q];
      sum += sq_weight(q, first, last);
    end
    for (int q = first; q <= last; q++) begin
      got      = q_issued[q] - start[q];
      share    = real'(got) / real'(total);
      expected = sq_weight(q, first, last) / sum;
      $display("%s: SQ %0d took %0d of %0d entries (%0.3f, expected %0.3f)", what, q, got, total, share,
               expected);
      if (share < expected * (1.0 - tolerance) || share > expected * (1.0 + tolerance))
        fail($sformatf("%s: SQ %0d share %0.3f, expected %0.3f within %0.0f%%", what, q, share, expected,
                       tolerance * 100.0));
    end
    drain(what);
  endtask

  task automatic test_rr_fair();
    create_sq(0, 256, 0);
    for (int q = SHARE_FIRST; q <= SHARE_LAST; q++) create_sq(q, 256, PRIO_MEDIUM);
    late_backend();
    run_sq_shares("round robin, AB 0", 0, SHARE_FIRST, SHARE_LAST, 2000, 0.1, 2);
    run_sq_shares("round robin, AB 2", 2, SHARE_FIRST, SHARE_LAST, 2000, 0.1, 2);
    run_sq_shares("round robin, AB 7", 7, SHARE_FIRST, SHARE_LAST, 2000, 0.1, 2);
    idle_check("round robin");
  endtask

  // Entries of the weighted SQs fetched while an urgent SQ holds 60 entries
  task automatic urgent_hold(string what, int rounds);
    int weighted_start;
    int weighted;
    int urgent_start;
    arb_burst = 0;
    for (int q = SHARE_FIRST; q <= SHARE_LAST; q++) q_active[q] = 1'b1;
    run_entries(what, 600);
    for (int round = 0; round < rounds; round++) begin
      urgent_start = q_issued[URGENT_SQ];
      doorbell(URGENT_SQ, 60);
      while (!(regs_sq_db_valid && int'(regs_sq_db_qid) == URGENT_SQ)) @(posedge clk);
      weighted_start = 0;
      for (int q = SHARE_FIRST; q <= SHARE_LAST; q++) weighted_start += q_issued[q];
      while (q_issued[URGENT_SQ] - urgent_start < 60 && cycle - last_progress < STALL_LIMIT) @(posedge clk);
      weighted = -weighted_start;
      for (int q = SHARE_FIRST; q <= SHARE_LAST; q++) weighted += q_issued[q];
      $display("%s: round %0d, %0d weighted entries fetched while urgent SQ %0d held entries", what, round,
               weighted, URGENT_SQ);
      if (q_issued[URGENT_SQ] - urgent_start != 60)
        fail($sformatf("%s: urgent SQ %0d took %0d of 60 entries", what, URGENT_SQ,
                       q_issued[URGENT_SQ] - urgent_start));
      if (weighted > 3)
        fail($sformatf("%s: %0d weighted entries fetched ahead of urgent entries, at most 3 allowed", what,
                       weighted));
      run_entries(what, 300);
    end
    drain(what);
  endtask

  task automatic test_wrr_late();
    create_sq(URGENT_SQ, 256, PRIO_URGENT);
    create_sq(SHARE_FIRST, 256, PRIO_HIGH);
    create_sq(SHARE_FIRST + 1, 256, PRIO_HIGH);
    create_sq(SHARE_FIRST + 2, 256, PRIO_MEDIUM);
    create_sq(SHARE_FIRST + 3, 256, PRIO_LOW);
    late_backend();
    arb_hpw = 5;
    arb_mpw = 2;
    arb_lpw = 0;
    run_sq_shares("SQ weights 5/2/0, AB 0", 0, SHARE_FIRST, SHARE_LAST, 2000, 0.2);
    arb_hpw = 1;
    arb_mpw = 3;
    arb_lpw = 7;
    run_sq_shares("SQ weights 1/3/7, AB 2", 2, SHARE_FIRST, SHARE_LAST, 2000, 0.2);
    arb_hpw = 5;
    arb_mpw = 2;
    arb_lpw = 0;
    urgent_hold("urgent hold", 3);
    idle_check("late weights");
  endtask

  task automatic test_reset();
    create_sq(0, 16, 0);
    for (int q = 1; q <= 6; q++) create_sq(q, 2 + 11 * (q - 1), $urandom_range(3));
    for (int q = 0; q <= 6; q++) q_active[q] = 1'b1;
    pct_db   = 70;
    free_max = 200;

    // Reset with reads, ring entries and contexts in flight
    run_entries("before reset", 1500);
    while (rd_list.size() == 0 || exp_q.size() == 0) @(posedge clk);
    $display("reset: %0d reads, %0d ring entries and %0d contexts in flight", rd_list.size(), exp_q.size(),
             total_out);
    stop_host();
    @(negedge clk);
    rst_n = 1'b0;
    step(3);

    // SQ 1 keeps its valid bit and rings in the first cycle, SQ 3 is created then
    keep_valid[1]  = 1'b1;
    q_size[3]      = 16;
    q_prio[3]      = PRIO_MEDIUM;
    first_db_q     = 1;
    first_db_k     = 1;
    first_create_q = 3;
    first_armed    = 1'b1;
    step(1);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    first_armed = 1'b0;
    keep_valid[1] = 1'b0;
    if (fetch_idle !== 1'b1 || (&fetch_sq_idle) !== 1'b1 || fetch_seq_next !== '0 ||
        fetch_fatal !== 1'b0)
      fail("outputs not at their reset values after reset");
    doorbell(3, 4);
    drain("first doorbells after reset");
    if (consumed[1] != first_db_k || consumed[3] != 4)
      fail($sformatf("after reset SQ 1 took %0d and SQ 3 %0d entries, expected %0d and 4", consumed[1],
                     consumed[3], first_db_k));
    if (seq_model != first_db_k + 4) fail("sequence numbers did not restart at 0");
    idle_check("after reset");

    // Every credit is back
    for (int q = 4; q <= 8; q++) create_sq(q, 64, $urandom_range(3));
    hold_ctx      = 1'b1;
    pct_cmd_ready = 100;
    pct_db        = 100;
    db_max        = 63;
    for (int q = 4; q <= 8; q++) q_active[q] = 1'b1;
    wait_for("I/O entries in flight after reset", 20000, WATCH_IO, IO_LIMIT);
    stop_host();
    hold_ctx = 1'b0;
    drain("credits after reset");

    // Traffic again, then a second reset while contexts are held
    for (int q = 1; q <= 8; q++) q_active[q] = 1'b1;
    pct_db        = 50;
    pct_cmd_ready = 70;
    run_entries("after reset", 3000);
    hold_ctx = 1'b1;
    step(200);
    stop_host();
    @(negedge clk);
    rst_n = 1'b0;
    step(2);
    @(negedge clk);
    rst_n    = 1'b1;
    hold_ctx = 1'b0;
    step(2);
    create_sq(5, 64, PRIO_HIGH);
    q_active[5] = 1'b1;
    run_entries("after second reset", 500);
    drain("after second reset");
    idle_check("after second reset");
  endtask

  task automatic test_free_burst();
    int run;
    int longest;
    int run_reads;
    int run_entries;
    int reads_during;
    int entries_during;
    create_sq(0, 64, 0);
    for (int q = 1; q <= 8; q++) create_sq(q, 256, $urandom_range(3));
    pct_cmd_ready = 100;
    pct_db        = 100;
    db_max        = 32;
    free_min      = 0;
    free_max      = 3;

    // Hold every I/O context, then let them all fall due while the host goes on
    hold_ctx = 1'b1;
    for (int q = 1; q <= 8; q++) q_active[q] = 1'b1;
    wait_for("I/O entries in flight", 20000, WATCH_IO, IO_LIMIT);
    step(100);
    q_active[0]  = 1'b1;
    hold_ctx     = 1'b0;
    run          = 0;
    longest      = 0;
    reads_during = 0;
    entries_during = 0;
    repeat (3000) begin
      @(posedge clk);
      if (cpl_free_valid === 1'b1) begin
        if (run == 0) begin
          run_reads   = reads_issued;
          run_entries = entries_issued;
        end
        run++;
      end else begin
        run = 0;
      end
      if (run > longest) begin
        longest        = run;
        reads_during   = reads_issued - run_reads;
        entries_during = entries_issued - run_entries;
      end
    end
    $display("free burst: longest run of frees %0d cycles, %0d reads of %0d entries during it", longest,
             reads_during, entries_during);
    if (longest < IO_LIMIT)
      fail($sformatf("longest run of frees was %0d cycles, expected at least %0d", longest, IO_LIMIT));

    // Fetching goes on during the burst. Reads are counted in entries,
    // because each pick holds ring room for a whole burst and reads come
    // out full, and the ring must turn over at least once.
    if (entries_during < CSH_SQE_SLOTS)
      fail($sformatf("only %0d entries in %0d reads issued during the free burst", entries_during, reads_during));
    drain("free burst");
    idle_check("free burst");
  endtask

  task automatic test_db_race();
    int start;
    create_sq(1, 16, PRIO_HIGH);
    create_sq(2, 5, PRIO_LOW);
    pct_cmd_ready = 100;
    pct_hrd_ready = 100;
    pct_qrd_ready = 100;
    lat_min       = 2;
    lat_max       = 6;
    free_min      = 1;
    free_max      = 4;

    // A second doorbell at every offset from the pick, before, at and after the tail read
    for (int offset = 0; offset <= 10; offset++) begin
      for (int q = 1; q <= 2; q++) begin
        doorbell(q, 1);
        start = cycle;
        while (!(fetch_qrd_valid === 1'b1 && fetch_qrd_ready === 1'b1 && int'(fetch_qrd_qid) == q)) begin
          @(posedge clk);
          if (cycle - start > 2000) begin
            fail($sformatf("SQ %0d never picked", q));
            break;
          end
        end
        db_at_q     = q;
        db_at_k     = 1 + offset % 3;
        db_at_cycle = cycle + offset;
        drain("doorbell during a pick");
      end
    end
    idle_check("doorbell during a pick");
    if (consumed[1] != written[1] || consumed[2] != written[2])
      fail($sformatf("SQ 1 took %0d of %0d and SQ 2 %0d of %0d entries", consumed[1], written[1], consumed[2],
                     written[2]));
    if (count_tail_meet == 0) fail("no tail read met a tail write");
  endtask

  task automatic test_row_meet();
    create_sq(1, 64, PRIO_HIGH);
    create_sq(2, 3, PRIO_LOW);
    pct_db        = 100;
    db_max        = 63;
    pct_cmd_ready = 100;
    pct_hrd_ready = 100;
    lat_min       = 1;
    lat_max       = 4;
    free_min      = 0;
    free_max      = 3;
    arb_burst     = 0;
    q_active[1]   = 1'b1;
    q_active[2]   = 1'b1;
    run_entries("frees and issues on one row", 20000);
    drain("frees and issues on one row");
    idle_check("frees and issues on one row");
    if (count_row_meet < 200)
      fail($sformatf("only %0d issues met a free of their own SQ", count_row_meet));
  endtask

  // ----------------------------------------------------------------------------
  // Test control
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "fetch_basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace     = $test$plusargs("TRACE");
    max_print = 40;
    void'($value$plusargs("MAX_PRINT=%d", max_print));
    void'($urandom(seed));

    set_defaults();
    err_read       = -1;
    fetch_enable   = 1'b1;
    fatal_clear    = 0;
    slow_q         = -1;
    slow_lat       = 0;
    first_armed    = 1'b0;
    first_db_q     = -1;
    first_db_k     = 0;
    first_create_q = -1;
    evt_wr         = 0;
    db_wr          = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_active[q]   = 1'b0;
      q_size[q]     = 0;
      q_prio[q]     = 0;
      keep_valid[q] = 1'b0;
    end

    // A falling edge is needed for the asynchronous reset to act
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    step(4);
    @(negedge clk);
    rst_n = 1'b1;
    step(4);

    case (test_name)
      "fetch_basic":   test_basic();
      "fetch_wrap":    test_wrap();
      "fetch_multi":   test_multi();
      "fetch_credits": test_credits();
      "fetch_error":   test_error();
      "fetch_delete":  test_delete();
      "fetch_wrr":     test_wrr();
      "fetch_reset":   test_reset();
      "fetch_free_burst": test_free_burst();
      "fetch_db_race":    test_db_race();
      "fetch_row_meet":   test_row_meet();
      "fetch_rr_fair":    test_rr_fair();
      default: begin
        $display("FAIL %s: unknown test name", test_name);
        $finish;
      end
    endcase
    step(10);

    if (fatal_count != 0 && test_name != "fetch_error") fail($sformatf("%0d fetch_fatal pulses", fatal_count));
    $display("%s: %0d reads, %0d entries taken, %0d dropped, %0d cycles", test_name, reads_issued,
             entries_consumed, entries_dropped, cycle);
    $display("%s: %0d full reads, %0d ending at a queue wrap, %0d at a 4 KiB boundary, largest %0d",
             test_name, count_full, count_wrap_end, count_page_end, max_n);
    $display("%s: peak %0d in flight (%0d I/O), %0d responses out of order", test_name, max_total, max_io,
             count_ooo);
    $display("%s: %0d tail reads met a tail write, %0d issues met a free of their SQ", test_name,
             count_tail_meet, count_row_meet);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  // Hard stop
  initial begin
    #(64'd10 * MAX_CYCLES);
    $display("FAIL %s: cycle limit reached", test_name);
    $finish;
  end

endmodule
