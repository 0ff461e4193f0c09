// ============================================================================
// csh_feature_tests.sv
// Top-level feature tests
// ============================================================================

`timescale 1ns / 1ps

module csh_feature_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  localparam int              FETCH_MAX   = 8;
  localparam int              SQE_BYTES   = 64;
  localparam int              AB_NO_LIMIT = 7;
  localparam longint unsigned WRITE_LBA   = 64'h2_0000;

  // --------------------------------------------------------------------------
  // Host port monitor
  // --------------------------------------------------------------------------
  typedef struct {
    longint unsigned at;
    int unsigned     qid;
    int unsigned     slot;
    int unsigned     entries;
  } fetch_t;

  bit              monitor_on;
  bit              trace;
  longint unsigned empty_cycles[NUM_QUEUES];
  fetch_t          fetches[$];
  longint unsigned fetched[NUM_QUEUES];
  int unsigned     fetch_pointer[NUM_QUEUES];
  longint unsigned fetch_base[NUM_QUEUES];
  int unsigned     fetch_cap = 1;
  int unsigned     fetch_sizes[FETCH_MAX + 1];
  int unsigned     cuts_wrap;
  int unsigned     cuts_page;
  int unsigned     stops_tail;

  longint unsigned entries[NUM_QUEUES];
  longint unsigned entry_at[NUM_QUEUES][$];
  longint unsigned messages[NUM_VECTORS];
  longint unsigned message_at[NUM_VECTORS][$];
  longint unsigned entries_then[NUM_VECTORS][$];

  function automatic int sq_of(longint unsigned addr);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (csh_tb_top.u_drv.sqs[q].valid && addr >= csh_tb_top.u_drv.sqs[q].base &&
          addr < csh_tb_top.u_drv.sqs[q].base + 64'(csh_tb_top.u_drv.sqs[q].size) * SQE_BYTES)
        return q;
    end
    return -1;
  endfunction

  // Available entries come from the host's own rung tail, which is set before
  // the doorbell write, so they bound what the block can have seen
  function automatic void check_fetch(longint unsigned addr, int unsigned len);
    int q;
    int unsigned size;
    int unsigned slot;
    int unsigned count;
    int unsigned available;
    longint unsigned base;
    longint unsigned page_end;
    fetch_t record;

    q = sq_of(addr);
    if (q < 0) return;
    base = csh_tb_top.u_drv.sqs[q].base;
    size = csh_tb_top.u_drv.sqs[q].size;
    if (fetch_base[q] != base) begin
      fetch_base[q] = base;
      fetch_pointer[q] = 0;
    end
    slot = (addr - base) / SQE_BYTES;
    count = (len + 1) / 2;
    available = (csh_tb_top.u_drv.sqs[q].rung_tail + size - fetch_pointer[q]) % size;
    page_end = (addr & 64'hFFF) + 64'(count) * SQE_BYTES;

    if ((addr - base) % SQE_BYTES != 0 || len % 2 != 1)
      tb_error($sformatf("SQ %0d fetch at %h with ARLEN %0d is not whole entries", q, addr, len));
    if (slot != fetch_pointer[q])
      tb_error($sformatf("SQ %0d fetch at slot %0d, expected slot %0d", q, slot, fetch_pointer[q]));
    if (count > FETCH_MAX || count > fetch_cap)
      tb_error($sformatf("SQ %0d fetch of %0d entries at slot %0d, limit %0d", q, count, slot, fetch_cap));
    if (count > available)
      tb_error($sformatf("SQ %0d fetch of %0d entries at slot %0d with %0d available below tail %0d", q, count,
                         slot, available, csh_tb_top.u_drv.sqs[q].rung_tail));
    if (slot + count > size)
      tb_error($sformatf("SQ %0d fetch of %0d entries at slot %0d runs past the queue end (%0d entries)", q,
                         count, slot, size));
    if (page_end > PAGE_BYTES)
      tb_error($sformatf("SQ %0d fetch of %0d entries at %h crosses 4 KiB", q, count, addr));

    if (count <= FETCH_MAX) fetch_sizes[count]++;
    if (count < available && count < fetch_cap) begin
      if (slot + count == size) cuts_wrap++;
      else if (page_end == PAGE_BYTES) cuts_page++;
    end
    if (count == available) stops_tail++;

    if (trace) $display("TRACE [%0d] fetch SQ %0d slot %0d, %0d entries", cycle, q, slot, count);
    record.at = cycle;
    record.qid = q;
    record.slot = slot;
    record.entries = count;
    fetches.push_back(record);
    fetched[q] += count;
    fetch_pointer[q] = (slot + count) % size;
  endfunction

  // Vector v is programmed at HOST_MSIX_BASE + 16v, and CQ q uses vector q
  function automatic void note_write(longint unsigned addr);
    int q;
    if (addr >= HOST_MSIX_BASE && addr < HOST_MSIX_BASE + HOST_MSIX_SPAN) begin
      int unsigned vector;
      vector = (addr - HOST_MSIX_BASE) / 16;
      if (vector >= NUM_VECTORS) return;
      messages[vector]++;
      if (trace) $display("TRACE [%0d] message on vector %0d", cycle, vector);
      message_at[vector].push_back(cycle);
      entries_then[vector].push_back((vector < NUM_QUEUES) ? entries[vector] : 0);
      return;
    end
    q = csh_tb_top.u_ref.find_cq(addr);
    if (q >= 0) begin
      entries[q]++;
      if (trace) $display("TRACE [%0d] entry on CQ %0d", cycle, q);
      entry_at[q].push_back(cycle);
    end
  endfunction

  always @(posedge csh_tb_top.clk) begin
    if (monitor_on && csh_tb_top.rst_n) begin
      if (csh_tb_top.m_axi_host_arvalid && csh_tb_top.m_axi_host_arready)
        check_fetch(csh_tb_top.m_axi_host_araddr, csh_tb_top.m_axi_host_arlen);
      if (csh_tb_top.m_axi_host_awvalid && csh_tb_top.m_axi_host_awready)
        note_write(csh_tb_top.m_axi_host_awaddr);
      for (int q = 1; q < NUM_QUEUES; q++) begin
        if (csh_tb_top.u_drv.sqs[q].valid && csh_tb_top.u_drv.sqs[q].base == fetch_base[q] &&
            csh_tb_top.u_drv.sqs[q].rung_tail == fetch_pointer[q])
          empty_cycles[q]++;
      end
      if (trace && csh_tb_top.s_axil_awvalid && csh_tb_top.s_axil_awready)
        $display("TRACE [%0d] BAR0 AW %h", cycle, csh_tb_top.s_axil_awaddr);
      if (trace && csh_tb_top.s_axil_wvalid && csh_tb_top.s_axil_wready)
        $display("TRACE [%0d] BAR0 W %h", cycle, csh_tb_top.s_axil_wdata);
    end
  end

  initial trace = $test$plusargs("FEATURE_TRACE");

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------
  bit          feed_stop;
  int unsigned feeders;
  int unsigned streams;

  task automatic bring_up_ams(input int unsigned admin_size, input bit [2:0] ams);
    csh_tb_top.apply_reset(10);
    start_threads();
    csh_tb_top.u_fw.check_id();
    csh_tb_top.u_fw.enable_events(32'h0000_3FFF);
    setup_namespaces();
    csh_tb_top.u_drv.program_vector(0, 1'b0);
    csh_tb_top.u_drv.enable(admin_size, ams);
  endtask

  task automatic set_backpressure(input int unsigned pct);
    csh_tb_top.u_host_mem.ready_gap_pct = pct;
    csh_tb_top.u_host_mem.valid_gap_pct = pct;
    csh_tb_top.u_buf_mem.ready_gap_pct = pct;
    csh_tb_top.u_buf_mem.valid_gap_pct = pct;
    csh_tb_top.u_be.cmd_gap_pct = pct;
    csh_tb_top.u_be.chunk_gap_pct = pct;
    csh_tb_top.u_be.slot_gap_pct = pct;
    csh_tb_top.u_axil.resp_gap_pct = pct;
    csh_tb_top.u_apb.idle_gap_pct = pct;
  endtask

  task automatic submit_flush(input int unsigned qid, output int unsigned uid);
    sqe_t sqe;
    sqe = csh_tb_top.u_drv.io_sqe(OPC_FLUSH, csh_tb_top.u_drv.take_cid(qid), 32'hFFFF_FFFF, 0, 0, 64'h0,
                                  64'h0);
    csh_tb_top.u_drv.submit_sqe(qid, sqe, uid);
  endtask

  // A Flush or a Read of up to 2 KiB
  task automatic submit_small(input int unsigned qid, input int unsigned read_pct, output int unsigned uid);
    if ($urandom % 100 < read_pct)
      csh_tb_top.u_corner_tests.submit(qid, OPC_READ, 1, 64'($urandom % 4096), $urandom % 4, 0, 0, uid);
    else
      submit_flush(qid, uid);
  endtask

  // Submits and rings one at a time, so two-entry queues work too
  task automatic ios(input int unsigned qid, input int unsigned count, input string what);
    int unsigned uids[$];
    bit ok;
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned uid;
      submit_small(qid, 50, uid);
      uids.push_back(uid);
      csh_tb_top.u_drv.ring(qid);
    end
    foreach (uids[i]) begin
      csh_tb_top.u_drv.wait_done(uids[i], 100000, ok);
      if (ok) expect_status(uids[i], ST_SUCCESS, $sformatf("%s, SQ %0d command %0d", what, qid, i));
    end
  endtask

  // Keeps an SQ as full as the host's view of its head allows
  task automatic feed(input int unsigned qid, input int unsigned read_pct, input int unsigned batch);
    feeders++;
    while (!feed_stop) begin
      int unsigned room;
      int unsigned sent;
      room = csh_tb_top.u_drv.sq_free(qid);
      if (room > batch) room = batch;
      sent = 0;
      for (int unsigned i = 0; i < room && !feed_stop; i++) begin
        int unsigned uid;
        submit_small(qid, read_pct, uid);
        sent++;
      end
      if (sent != 0) csh_tb_top.u_drv.ring(qid);
      wait_cycles(4);
    end
    feeders--;
  endtask

  task automatic start_feeders(input int unsigned first, input int unsigned last, input int unsigned read_pct);
    feed_stop = 1'b0;
    for (int unsigned q = first; q <= last; q++) begin
      fork
        automatic int unsigned qid = q;
        feed(qid, read_pct, 16);
      join_none
    end
    wait_cycles(1);
  endtask

  task automatic stop_feeders();
    feed_stop = 1'b1;
    while (feeders != 0) @(posedge csh_tb_top.clk);
    feed_stop = 1'b0;
  endtask

  task automatic wait_streams();
    wait_cycles(1);
    while (streams != 0) @(posedge csh_tb_top.clk);
  endtask

  // Set Features Arbitration, which firmware copies into ARB
  task automatic set_arbitration(input int unsigned burst, input int unsigned hpw, input int unsigned mpw,
                                 input int unsigned lpw);
    sqe_t sqe;
    bit [14:0] status;
    bit [31:0] dw0;
    int unsigned cap;
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_SET_FEATURES, 0);
    sqe[10] = FID_ARBITRATION;
    sqe[11] = {8'(hpw), 8'(mpw), 8'(lpw), 5'h0, 3'(burst)};
    cap = (burst == AB_NO_LIMIT || burst >= 3) ? FETCH_MAX : (1 << burst);

    // The new value applies from the next decision, so either limit may be seen until then
    if (cap > fetch_cap) fetch_cap = cap;
    csh_tb_top.u_corner_tests.admin(sqe, status, dw0);
    if (status != ST_SUCCESS) tb_error($sformatf("Set Features Arbitration failed with %s", status_name(status)));
    fetch_cap = cap;
    tb_info($sformatf("arbitration burst %0d, weights high %0d, medium %0d, low %0d", burst, hpw + 1, mpw + 1,
                      lpw + 1));
  endtask

  task automatic set_agg(input int unsigned qid, input int unsigned threshold, input int unsigned ticks,
                         input bit coalescing_off, input bit [1:0] expected);
    bit [1:0] result;
    csh_tb_top.u_fw.set_aggregation(qid, threshold, ticks, coalescing_off, result);
    if (result != expected)
      tb_error($sformatf("SET_AGG on CQ %0d returned %0d, expected %0d", qid, result, expected));
  endtask

  task automatic program_vector(input int unsigned vector, input bit masked);
    csh_tb_top.u_drv.program_vector(vector, masked);
  endtask

  task automatic read_pba(output bit [31:0] low, output bit [31:0] high);
    csh_tb_top.u_axil.read(BAR_PBA, low);
    csh_tb_top.u_axil.read(BAR_PBA + 14'h4, high);
  endtask

  task automatic expect_pba(input bit [31:0] low, input bit [31:0] high, input string what);
    bit [31:0] seen_low;
    bit [31:0] seen_high;
    read_pba(seen_low, seen_high);
    if (seen_low != low || seen_high != high)
      tb_error($sformatf("%s: PBA %h_%h, expected %h_%h", what, seen_high, seen_low, high, low));
  endtask

  task automatic expect_messages(input int unsigned vector, input longint unsigned count, input string what);
    if (messages[vector] != count)
      tb_error($sformatf("%s: %0d messages on vector %0d, expected %0d", what, messages[vector], vector, count));
  endtask

  task automatic wait_messages(input int unsigned vector, input longint unsigned count,
                               input int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (messages[vector] < count && cycle - start < limit) @(posedge csh_tb_top.clk);
  endtask

  function automatic longint unsigned all_messages();
    longint unsigned total;
    total = 0;
    foreach (messages[v]) total += messages[v];
    return total;
  endfunction

  task automatic set_fn_mask(input bit value);
    @(negedge csh_tb_top.clk);
    csh_tb_top.msix_fn_mask = value;
  endtask

  task automatic set_msix_enable(input bit value);
    @(negedge csh_tb_top.clk);
    csh_tb_top.msix_enable = value;
  endtask

  task automatic get_features();
    sqe_t sqe;
    bit [14:0] status;
    bit [31:0] dw0;
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, 0);
    sqe[10] = FID_NUM_QUEUES;
    csh_tb_top.u_corner_tests.admin(sqe, status, dw0);
    if (status != ST_SUCCESS) tb_error($sformatf("Get Features failed with %s", status_name(status)));
  endtask

  task automatic create_pair(input int unsigned qid, input int unsigned cq_size, input int unsigned sq_size,
                             input int unsigned cqid, input int unsigned vector, input bit ien,
                             input int unsigned prio);
    bit [14:0] status;
    if (cqid == qid) begin
      csh_tb_top.u_corner_tests.create_cq(qid, cq_size, vector, ien, status);
      if (status != ST_SUCCESS)
        tb_error($sformatf("Create I/O CQ %0d failed with %s", qid, status_name(status)));
    end
    csh_tb_top.u_corner_tests.create_sq(qid, sq_size, cqid, prio, status);
    if (status != ST_SUCCESS)
      tb_error($sformatf("Create I/O SQ %0d failed with %s", qid, status_name(status)));
  endtask

  // --------------------------------------------------------------------------
  // Arbitration checks
  // --------------------------------------------------------------------------
  function automatic void check_shares(input string what, input int unsigned qids[$],
                                       input int unsigned weights[$], input longint unsigned counts[$],
                                       input int unsigned tolerance_pct);
    longint unsigned total;
    int unsigned weight_sum;
    total = 0;
    weight_sum = 0;
    foreach (counts[i]) total += counts[i];
    foreach (weights[i]) weight_sum += weights[i];
    if (total == 0) begin
      tb_error($sformatf("%s: no entries fetched in the window", what));
      return;
    end
    foreach (qids[i]) begin
      real expected;
      real low;
      real high;
      expected = real'(total) * real'(weights[i]) / real'(weight_sum);
      low = expected * (100.0 - real'(tolerance_pct)) / 100.0;
      high = expected * (100.0 + real'(tolerance_pct)) / 100.0;
      tb_info($sformatf("%s: SQ %0d fetched %0d of %0d entries, expected %0.1f", what, qids[i], counts[i],
                        total, expected));
      if (real'(counts[i]) < low || real'(counts[i]) > high)
        tb_error($sformatf("%s: SQ %0d fetched %0d of %0d entries, outside %0.1f to %0.1f", what, qids[i],
                           counts[i], total, low, high));
    end
  endfunction

  // Counts the fetches of one window per SQ
  // A share means something only while every SQ has entries waiting, so an
  // SQ that the host let run dry for 1% of the window fails the measurement
  task automatic measure(input int unsigned qids[$], input int unsigned window, output longint unsigned counts[$]);
    longint unsigned earlier[$];
    longint unsigned dry[$];
    foreach (qids[i]) begin
      earlier.push_back(fetched[qids[i]]);
      dry.push_back(empty_cycles[qids[i]]);
    end
    wait_cycles(window);
    counts.delete();
    foreach (qids[i]) begin
      counts.push_back(fetched[qids[i]] - earlier[i]);
      tb_info($sformatf("SQ %0d had no entries waiting for %0d cycles of the window", qids[i],
                        empty_cycles[qids[i]] - dry[i]));
      if (empty_cycles[qids[i]] - dry[i] > window / 100)
        tb_error($sformatf("SQ %0d had no entries waiting for %0d of %0d cycles of the window", qids[i],
                           empty_cycles[qids[i]] - dry[i], window));
    end
  endtask

  // Submits a batch to one SQ while the others are busy and counts the
  // fetches of other SQs until the whole batch has been fetched
  task automatic batch_first(input int unsigned qid, input int unsigned count, input int unsigned allowed,
                             input string what);
    longint unsigned target;
    longint unsigned reached;
    longint unsigned start;
    int unsigned mark;
    int unsigned others;
    int unsigned uids[$];
    bit ok;

    target = fetched[qid] + count;
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned uid;
      if (qid == 0) begin
        sqe_t sqe;
        sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, csh_tb_top.u_drv.take_cid(0));
        sqe[10] = FID_NUM_QUEUES;
        csh_tb_top.u_drv.submit_sqe(0, sqe, uid);
      end else begin
        submit_flush(qid, uid);
      end
      uids.push_back(uid);
    end
    csh_tb_top.u_drv.ring(qid);

    // Picks made before the tail was stored may still issue
    wait_cycles(8);
    mark = fetches.size();
    reached = fetched[qid];
    start = cycle;
    while (fetched[qid] < target && cycle - start < 200000) @(posedge csh_tb_top.clk);
    if (fetched[qid] < target) begin
      tb_error($sformatf("%s: %0d of %0d entries of SQ %0d fetched", what, fetched[qid] - (target - count), count,
                         qid));
      return;
    end

    others = 0;
    for (int unsigned i = mark; i < fetches.size() && reached < target; i++) begin
      if (fetches[i].qid == qid) reached += fetches[i].entries;
      else others++;
    end
    tb_info($sformatf("%s: %0d entries of SQ %0d fetched with %0d fetches of other SQs in between", what, count,
                      qid, others));
    if (others > allowed)
      tb_error($sformatf("%s: %0d fetches of other SQs while SQ %0d had entries, at most %0d allowed", what,
                         others, qid, allowed));
    foreach (uids[i]) begin
      csh_tb_top.u_drv.wait_done(uids[i], 200000, ok);
      if (ok) expect_status(uids[i], ST_SUCCESS, $sformatf("%s command %0d", what, i));
    end
  endtask

  // --------------------------------------------------------------------------
  // arb_rr
  // --------------------------------------------------------------------------
  // The back end holds each command for 3000 cycles, so context credits and
  // not the host decide the fetch rate and every pick is an arbitration.
  task automatic test_arb_rr();
    int unsigned qids[$];
    int unsigned weights[$];
    longint unsigned counts[$];

    for (int unsigned q = 1; q <= 4; q++) begin
      csh_tb_top.u_corner_tests.make_pair(q, 256, 0);
      qids.push_back(q);
      weights.push_back(1);
    end
    set_backpressure(10);
    csh_tb_top.u_be.latency = 3000;
    csh_tb_top.u_be.latency_jitter = 400;
    stats_begin();

    // One entry per pick at the reset burst
    start_feeders(1, 4, 20);
    wait_cycles(8000);
    measure(qids, 30000, counts);
    check_shares("arb_rr burst 1", qids, weights, counts, 10);

    // The admin SQ takes its turn like any other
    batch_first(0, 6, 6 * 4 + 4, "arb_rr admin batch");

    // Bursts of up to four entries keep the shares equal
    set_arbitration(2, 0, 0, 0);
    wait_cycles(4000);
    measure(qids, 30000, counts);
    check_shares("arb_rr burst 4", qids, weights, counts, 15);
    tb_info($sformatf("arb_rr: fetch sizes 1:%0d 2:%0d 3:%0d 4:%0d", fetch_sizes[1], fetch_sizes[2],
                      fetch_sizes[3], fetch_sizes[4]));

    stop_feeders();
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // arb_wrr
  // --------------------------------------------------------------------------
  task automatic test_arb_wrr();
    int unsigned qids[$];
    int unsigned weights[$];
    longint unsigned counts[$];
    bit [31:0] cc;

    csh_tb_top.u_axil.read(BAR_CC, cc);
    if (cc[13:11] != 3'b001) tb_error($sformatf("arb_wrr: CC.AMS reads %b after enabling with 001b", cc[13:11]));

    // High, high, medium and low, then one urgent SQ
    csh_tb_top.u_corner_tests.make_pair(1, 256, CSH_APB_QPRIO_HIGH);
    csh_tb_top.u_corner_tests.make_pair(2, 256, CSH_APB_QPRIO_HIGH);
    csh_tb_top.u_corner_tests.make_pair(3, 256, CSH_APB_QPRIO_MEDIUM);
    csh_tb_top.u_corner_tests.make_pair(4, 256, CSH_APB_QPRIO_LOW);
    csh_tb_top.u_corner_tests.make_pair(5, 256, CSH_APB_QPRIO_URGENT);
    qids = '{1, 2, 3, 4};
    set_backpressure(10);
    csh_tb_top.u_be.latency = 3000;
    csh_tb_top.u_be.latency_jitter = 400;
    stats_begin();

    // Weights 6, 3 and 1, the two high SQs sharing their class
    set_arbitration(0, 5, 2, 0);
    start_feeders(1, 4, 20);
    wait_cycles(8000);
    weights = '{3, 3, 3, 1};
    measure(qids, 40000, counts);
    check_shares("arb_wrr weights 6:3:1", qids, weights, counts, 20);

    // Weights 2, 4 and 8 with bursts of up to four entries
    set_arbitration(2, 1, 3, 7);
    wait_cycles(6000);
    weights = '{1, 1, 4, 8};
    measure(qids, 40000, counts);
    check_shares("arb_wrr weights 2:4:8 burst 4", qids, weights, counts, 20);
    tb_info($sformatf("arb_wrr: fetch sizes 1:%0d 2:%0d 3:%0d 4:%0d", fetch_sizes[1], fetch_sizes[2],
                      fetch_sizes[3], fetch_sizes[4]));

    // The urgent class goes before every weighted class, and the admin SQ first of all
    batch_first(5, 60, 3, "arb_wrr urgent batch");
    batch_first(0, 6, 3, "arb_wrr admin batch");
    set_arbitration(0, 5, 2, 0);
    wait_cycles(2000);
    batch_first(5, 40, 3, "arb_wrr urgent batch at burst 1");

    stop_feeders();
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // fetch_width
  // --------------------------------------------------------------------------
  task automatic width_traffic(input int unsigned qid, input int unsigned count);
    int unsigned sent;
    streams++;
    sent = 0;
    while (sent < count) begin
      int unsigned room;
      int unsigned batch;
      room = csh_tb_top.u_drv.sq_free(qid);
      if (room == 0) begin
        @(posedge csh_tb_top.clk);
        continue;
      end
      batch = 1 + $urandom % 20;
      if (batch > room) batch = room;
      if (batch > count - sent) batch = count - sent;
      for (int unsigned i = 0; i < batch; i++) begin
        int unsigned uid;
        submit_small(qid, 30, uid);
      end
      csh_tb_top.u_drv.ring(qid);
      sent += batch;
      wait_cycles($urandom % 200);
    end
    streams--;
  endtask

  task automatic test_fetch_width();
    int unsigned sizes[5];
    int unsigned bursts[4];
    sizes = '{100, 70, 130, 2, 3};
    bursts = '{AB_NO_LIMIT, 3, 2, 0};

    // Bases are page aligned, so a page ends every 64 entries
    for (int unsigned q = 1; q <= 5; q++) csh_tb_top.u_corner_tests.make_pair(q, sizes[q-1], 0);
    set_backpressure(10);
    csh_tb_top.u_be.latency = 60;
    csh_tb_top.u_be.latency_jitter = 120;
    stats_begin();

    foreach (bursts[b]) begin
      int unsigned cap;
      set_arbitration(bursts[b], 0, 0, 0);
      cap = fetch_cap;
      foreach (fetch_sizes[i]) fetch_sizes[i] = 0;
      for (int unsigned q = 1; q <= 5; q++) begin
        fork
          automatic int unsigned qid = q;
          width_traffic(qid, (qid <= 3) ? 160 : 40);
        join_none
      end
      wait_streams();
      drain(200000);
      tb_info($sformatf("fetch_width burst %0d: fetch sizes 1:%0d 2:%0d 3:%0d 4:%0d 5:%0d 6:%0d 7:%0d 8:%0d",
                        bursts[b], fetch_sizes[1], fetch_sizes[2], fetch_sizes[3], fetch_sizes[4],
                        fetch_sizes[5], fetch_sizes[6], fetch_sizes[7], fetch_sizes[8]));
      if (fetch_sizes[cap] == 0)
        tb_error($sformatf("fetch_width: no fetch of %0d entries at arbitration burst %0d", cap, bursts[b]));
    end
    tb_info($sformatf("fetch_width: %0d fetches cut at a queue wrap, %0d at a page end, %0d ended at the tail",
                      cuts_wrap, cuts_page, stops_tail));
    if (cuts_wrap == 0) tb_error("fetch_width: no fetch was cut short at a queue wrap");
    if (cuts_page == 0) tb_error("fetch_width: no fetch was cut short at a page end");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // agg_threshold
  // --------------------------------------------------------------------------
  task automatic agg_stream(input int unsigned qid, input int unsigned count);
    int unsigned sent;
    streams++;
    sent = 0;
    while (sent < count) begin
      int unsigned uid;
      if (csh_tb_top.u_drv.live_per_sq[qid] >= 16 || csh_tb_top.u_drv.sq_free(qid) == 0) begin
        @(posedge csh_tb_top.clk);
        continue;
      end
      submit_small(qid, 25, uid);
      csh_tb_top.u_drv.ring(qid);
      sent++;
      wait_cycles($urandom % 8);
    end
    streams--;
  endtask

  // The tick is stopped, so only the threshold, CD and TIME = 0 raise messages
  task automatic test_agg_threshold();
    int unsigned thresholds[5];
    int unsigned times[5];
    bit          disables[5];
    int unsigned counts[5];
    longint unsigned admin_before;

    thresholds = '{0, 3, 255, 7, 7};
    times = '{255, 255, 255, 0, 200};
    disables = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1};
    counts = '{20, 42, 519, 20, 20};
    csh_tb_top.u_ref.msix_exact = 1'b0;
    csh_tb_top.u_apb.write(CSH_APB_AGG_TICK, 32'd0);
    for (int unsigned q = 1; q <= 5; q++) begin
      csh_tb_top.u_corner_tests.make_pair(q, 64, 0);
      set_agg(q, thresholds[q-1], times[q-1], disables[q-1], CSH_APB_QOP_OK);
    end
    set_backpressure(10);
    csh_tb_top.u_be.latency = 100;
    csh_tb_top.u_be.latency_jitter = 200;
    stats_begin();

    for (int unsigned q = 1; q <= 5; q++) begin
      fork
        automatic int unsigned qid = q;
        agg_stream(qid, counts[qid-1]);
      join_none
    end
    wait_streams();
    drain(200000);
    wait_cycles(3000);

    for (int unsigned q = 1; q <= 5; q++) begin
      longint unsigned expected;
      bit every;
      every = disables[q-1] || times[q-1] == 0;
      expected = every ? counts[q-1] : counts[q-1] / (thresholds[q-1] + 1);
      if (entries[q] != counts[q-1])
        tb_error($sformatf("agg_threshold: %0d entries on CQ %0d, expected %0d", entries[q], q, counts[q-1]));
      expect_messages(q, expected, $sformatf("agg_threshold THR %0d TIME %0d CD %0d", thresholds[q-1],
                                             times[q-1], disables[q-1]));
      for (int k = 0; k < entries_then[q].size(); k++) begin
        longint unsigned needed;
        needed = every ? k + 1 : (k + 1) * (thresholds[q-1] + 1);
        if (entries_then[q][k] < needed)
          tb_error($sformatf("agg_threshold: message %0d of vector %0d after %0d entries, expected at least %0d",
                             k + 1, q, entries_then[q][k], needed));
      end
    end

    // The admin CQ is never aggregated, and SET_AGG does not take QID 0
    set_agg(0, 3, 10, 1'b0, CSH_APB_QOP_BAD_QID);
    admin_before = messages[0];
    for (int i = 0; i < 4; i++) get_features();
    wait_cycles(500);
    expect_messages(0, admin_before + 4, "agg_threshold admin CQ");

    // Nothing more while the tick is stopped, then one timed message for each remainder
    wait_cycles(10000);
    for (int unsigned q = 1; q <= 5; q++) begin
      longint unsigned expected;
      expected = (disables[q-1] || times[q-1] == 0) ? counts[q-1] : counts[q-1] / (thresholds[q-1] + 1);
      expect_messages(q, expected, $sformatf("agg_threshold CQ %0d with the tick stopped", q));
    end
    csh_tb_top.u_apb.write(CSH_APB_AGG_TICK, 32'd50);
    wait_messages(3, counts[2] / 256 + 1, 255 * 50 + 4000);
    wait_messages(2, counts[1] / 4 + 1, 4000);
    wait_cycles(2000);
    expect_messages(1, counts[0], "agg_threshold CQ 1 after the tick restarted");
    expect_messages(2, counts[1] / 4 + 1, "agg_threshold CQ 2 remainder");
    expect_messages(3, counts[2] / 256 + 1, "agg_threshold CQ 3 remainder");
    expect_messages(4, counts[3], "agg_threshold CQ 4 after the tick restarted");
    expect_messages(5, counts[4], "agg_threshold CQ 5 after the tick restarted");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // agg_time
  // --------------------------------------------------------------------------
  // The timer runs from the first unsignalled entry, and its message is due
  // between (TIME - 1) and TIME ticks later. The bounds below allow 100 cycles
  // from queueing an entry to its AW and 100 from the request to the message AW.
  task automatic timed_round(input int unsigned qid, input int unsigned count, input int unsigned tick,
                             input int unsigned threshold, input int unsigned ticks);
    longint unsigned first_entry;
    longint unsigned message;
    longint unsigned low;
    longint unsigned high;
    longint unsigned start;
    int unsigned e0;
    int unsigned m0;
    string what;

    what = $sformatf("agg_time CQ %0d, %0d entries, THR %0d TIME %0d tick %0d", qid, count, threshold, ticks, tick);
    e0 = entries[qid];
    m0 = messages[qid];
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned uid;
      submit_flush(qid, uid);
      csh_tb_top.u_drv.ring(qid);
      if (i + 1 < count) wait_cycles(30);
    end
    start = cycle;
    while (entries[qid] < e0 + count && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (entries[qid] < e0 + count) begin
      tb_error($sformatf("%s: %0d entries written", what, entries[qid] - e0));
      return;
    end
    first_entry = entry_at[qid][e0];

    if (count > threshold) begin
      wait_messages(qid, m0 + 1, 3000);
      if (messages[qid] == m0) begin
        tb_error($sformatf("%s: no message after the threshold", what));
        return;
      end
      message = message_at[qid][m0];
      if (message - entry_at[qid][e0 + threshold] > 400)
        tb_error($sformatf("%s: threshold message %0d cycles after its entry", what,
                           message - entry_at[qid][e0 + threshold]));
    end else begin
      wait_messages(qid, m0 + 1, ticks * tick + 3000);
      if (messages[qid] == m0) begin
        tb_error($sformatf("%s: no timed message", what));
        return;
      end
      message = message_at[qid][m0];
      low = (ticks - 1) * tick;
      low = (low > 100) ? low - 100 : 0;
      high = ticks * tick + 100;
      tb_info($sformatf("%s: message %0d cycles after the first entry, window %0d to %0d", what,
                        message - first_entry, low, high));
      if (message < first_entry + low || message > first_entry + high)
        tb_error($sformatf("%s: message %0d cycles after the first entry, outside %0d to %0d", what,
                           message - first_entry, low, high));
    end

    // One message for the whole round
    wait_cycles(tick + 600);
    if (messages[qid] != m0 + 1)
      tb_error($sformatf("%s: %0d messages for the round, expected 1", what, messages[qid] - m0));
  endtask

  task automatic time_rounds(input int unsigned qid, input int unsigned tick);
    streams++;
    case (qid)
      1: begin
        timed_round(1, 1, tick, 255, 1);
        timed_round(1, 1, tick, 255, 1);
        timed_round(1, 1, tick, 255, 1);
      end
      2: begin
        timed_round(2, 1, tick, 255, 4);
        timed_round(2, 3, tick, 255, 4);
        timed_round(2, 1, tick, 255, 4);
      end
      3: begin
        timed_round(3, 3, tick, 255, 255);
      end
      default: begin
        timed_round(4, 1, tick, 1, 3);
        timed_round(4, 2, tick, 1, 3);
        timed_round(4, 1, tick, 1, 3);
      end
    endcase
    streams--;
  endtask

  task automatic test_agg_time();
    csh_tb_top.u_ref.msix_exact = 1'b0;
    csh_tb_top.u_apb.write(CSH_APB_AGG_TICK, 32'd200);
    for (int unsigned q = 1; q <= 4; q++) csh_tb_top.u_corner_tests.make_pair(q, 16, 0);
    set_agg(1, 255, 1, 1'b0, CSH_APB_QOP_OK);
    set_agg(2, 255, 4, 1'b0, CSH_APB_QOP_OK);
    set_agg(3, 255, 255, 1'b0, CSH_APB_QOP_OK);
    set_agg(4, 1, 3, 1'b0, CSH_APB_QOP_OK);
    set_backpressure(10);
    csh_tb_top.u_be.latency = 60;
    csh_tb_top.u_be.latency_jitter = 40;
    stats_begin();

    for (int unsigned q = 1; q <= 4; q++) begin
      fork
        automatic int unsigned qid = q;
        time_rounds(qid, 200);
      join_none
    end
    wait_streams();

    // The longest tick
    set_agg(1, 255, 2, 1'b0, CSH_APB_QOP_OK);
    csh_tb_top.u_apb.write(CSH_APB_AGG_TICK, 32'd65535);
    timed_round(1, 1, 65535, 255, 2);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // msix_mask_pba
  // --------------------------------------------------------------------------
  task automatic test_msix_mask_pba();
    bit [31:0] value;
    longint unsigned earlier[NUM_VECTORS];

    // Reset clears every pending bit, and only vector 0 is unmasked yet
    expect_pba(32'h0, 32'h0, "msix_mask_pba after reset");
    for (int unsigned q = 1; q <= 3; q++) csh_tb_top.u_corner_tests.make_pair(q, 16, 0);
    program_vector(32, 1'b1);
    create_pair(4, 16, 16, 4, 32, 1'b1, 0);
    csh_tb_top.u_ref.msix_exact = 1'b0;
    set_backpressure(10);
    stats_begin();
    expect_pba(32'h0, 32'h0, "msix_mask_pba after setup");

    // Masked vectors collect pending bits and send nothing
    csh_tb_top.u_drv.set_vector_mask(1, 1'b1);
    csh_tb_top.u_drv.set_vector_mask(3, 1'b1);
    csh_tb_top.u_axil.read(BAR_MSIX + 14'h1C, value);
    if (value != 32'h1) tb_error($sformatf("msix_mask_pba: vector 1 control reads %h after masking", value));
    foreach (messages[v]) earlier[v] = messages[v];
    ios(1, 4, "msix_mask_pba masked vector 1");
    ios(2, 3, "msix_mask_pba unmasked vector 2");
    ios(4, 2, "msix_mask_pba masked vector 32");
    wait_cycles(500);
    expect_messages(1, earlier[1], "msix_mask_pba masked vector 1");
    expect_messages(2, earlier[2] + 3, "msix_mask_pba vector 2");
    expect_messages(3, earlier[3], "msix_mask_pba masked vector 3 without entries");
    expect_messages(32, earlier[32], "msix_mask_pba masked vector 32");
    expect_pba(32'h0000_0002, 32'h0000_0001, "msix_mask_pba with vectors 1 and 32 pending");

    // Unmasking a vector with nothing pending sends nothing
    csh_tb_top.u_drv.set_vector_mask(3, 1'b0);
    wait_cycles(2000);
    expect_messages(3, earlier[3], "msix_mask_pba vector 3 unmasked with nothing pending");

    // Unmasking a pending vector sends one message and clears its bit
    csh_tb_top.u_drv.set_vector_mask(1, 1'b0);
    wait_messages(1, earlier[1] + 1, 2000);
    wait_cycles(1000);
    expect_messages(1, earlier[1] + 1, "msix_mask_pba vector 1 unmasked");
    expect_pba(32'h0, 32'h0000_0001, "msix_mask_pba after unmasking vector 1");
    csh_tb_top.u_drv.set_vector_mask(32, 1'b0);
    wait_messages(32, earlier[32] + 1, 2000);
    wait_cycles(1000);
    expect_messages(32, earlier[32] + 1, "msix_mask_pba vector 32 unmasked");
    expect_pba(32'h0, 32'h0, "msix_mask_pba after unmasking vector 32");

    // Entries after the unmask are signalled one by one again
    ios(1, 3, "msix_mask_pba vector 1 after the unmask");
    wait_cycles(500);
    expect_messages(1, earlier[1] + 4, "msix_mask_pba vector 1 after the unmask");

    // A second masked period gives one more message
    csh_tb_top.u_drv.set_vector_mask(2, 1'b1);
    ios(2, 5, "msix_mask_pba masked vector 2");
    wait_cycles(500);
    expect_messages(2, earlier[2] + 3, "msix_mask_pba masked vector 2");
    expect_pba(32'h0000_0004, 32'h0, "msix_mask_pba with vector 2 pending");
    csh_tb_top.u_drv.set_vector_mask(2, 1'b0);
    wait_messages(2, earlier[2] + 4, 2000);
    wait_cycles(1000);
    expect_messages(2, earlier[2] + 4, "msix_mask_pba vector 2 unmasked");
    expect_pba(32'h0, 32'h0, "msix_mask_pba at the end");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // msix_fn_mask
  // --------------------------------------------------------------------------
  task automatic test_msix_fn_mask();
    longint unsigned earlier[NUM_VECTORS];

    for (int unsigned q = 1; q <= 2; q++) csh_tb_top.u_corner_tests.make_pair(q, 16, 0);
    csh_tb_top.u_ref.msix_exact = 1'b0;
    set_backpressure(10);
    stats_begin();

    // Function Mask holds every vector, the admin one included
    csh_tb_top.u_drv.set_vector_mask(2, 1'b1);
    set_fn_mask(1'b1);
    foreach (messages[v]) earlier[v] = messages[v];
    ios(1, 3, "msix_fn_mask vector 1");
    ios(2, 2, "msix_fn_mask vector 2");
    get_features();
    wait_cycles(500);
    if (all_messages() != earlier[0] + earlier[1] + earlier[2])
      tb_error($sformatf("msix_fn_mask: %0d messages while Function Mask is set",
                         all_messages() - earlier[0] - earlier[1] - earlier[2]));
    expect_pba(32'h0000_0007, 32'h0, "msix_fn_mask with Function Mask set");

    // Its fall sends one message per pending vector that is not masked itself
    set_fn_mask(1'b0);
    wait_messages(0, earlier[0] + 1, 2000);
    wait_messages(1, earlier[1] + 1, 2000);
    wait_cycles(1000);
    expect_messages(0, earlier[0] + 1, "msix_fn_mask admin vector after the fall");
    expect_messages(1, earlier[1] + 1, "msix_fn_mask vector 1 after the fall");
    expect_messages(2, earlier[2], "msix_fn_mask masked vector 2 after the fall");
    expect_pba(32'h0000_0004, 32'h0, "msix_fn_mask after the fall");
    csh_tb_top.u_drv.set_vector_mask(2, 1'b0);
    wait_messages(2, earlier[2] + 1, 2000);
    wait_cycles(1000);
    expect_messages(2, earlier[2] + 1, "msix_fn_mask vector 2 unmasked");
    expect_pba(32'h0, 32'h0, "msix_fn_mask after unmasking vector 2");

    // A pulse of Function Mask with nothing pending sends nothing
    foreach (messages[v]) earlier[v] = messages[v];
    set_fn_mask(1'b1);
    wait_cycles(200);
    set_fn_mask(1'b0);
    wait_cycles(2000);
    if (all_messages() != earlier[0] + earlier[1] + earlier[2])
      tb_error("msix_fn_mask: messages after a Function Mask pulse with nothing pending");
    ios(1, 2, "msix_fn_mask vector 1 at the end");
    wait_cycles(500);
    expect_messages(1, earlier[1] + 2, "msix_fn_mask vector 1 at the end");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // msix_disabled
  // --------------------------------------------------------------------------
  task automatic test_msix_disabled();
    longint unsigned total;
    longint unsigned earlier[NUM_VECTORS];

    csh_tb_top.u_corner_tests.make_pair(1, 16, 0);
    set_backpressure(10);
    stats_begin();

    // Nothing is written and nothing is made pending
    set_msix_enable(1'b0);
    total = all_messages();
    ios(1, 4, "msix_disabled vector 1");
    get_features();
    csh_tb_top.u_drv.set_vector_mask(1, 1'b1);
    ios(1, 2, "msix_disabled masked vector 1");
    wait_cycles(500);
    if (all_messages() != total)
      tb_error($sformatf("msix_disabled: %0d messages while MSI-X is disabled", all_messages() - total));
    expect_pba(32'h0, 32'h0, "msix_disabled");

    // The dropped messages are not owed when MSI-X comes back
    csh_tb_top.u_ref.vectors[0].owed = 0;
    csh_tb_top.u_ref.vectors[1].owed = 0;
    set_msix_enable(1'b1);
    wait_cycles(2000);
    csh_tb_top.u_drv.set_vector_mask(1, 1'b0);
    wait_cycles(2000);
    if (all_messages() != total)
      tb_error($sformatf("msix_disabled: %0d messages after MSI-X was enabled and vector 1 unmasked",
                         all_messages() - total));

    // Back to one message per entry
    foreach (messages[v]) earlier[v] = messages[v];
    ios(1, 3, "msix_disabled vector 1 after enabling");
    get_features();
    wait_cycles(500);
    expect_messages(1, earlier[1] + 3, "msix_disabled vector 1 after enabling");
    expect_messages(0, earlier[0] + 1, "msix_disabled admin vector after enabling");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // cq_ien_clear
  // --------------------------------------------------------------------------
  task automatic test_cq_ien_clear();
    program_vector(1, 1'b0);
    program_vector(2, 1'b0);
    create_pair(1, 16, 16, 1, 1, 1'b0, 0);
    create_pair(2, 16, 16, 2, 2, 1'b1, 0);
    create_pair(3, 16, 16, 3, 2, 1'b0, 0);
    set_backpressure(10);
    stats_begin();

    // CQs 1 and 3 have IEN clear, CQ 3 on the vector of CQ 2
    fork
      ios(1, 6, "cq_ien_clear CQ 1");
      ios(2, 4, "cq_ien_clear CQ 2");
      ios(3, 5, "cq_ien_clear CQ 3");
    join
    wait_cycles(500);
    expect_messages(1, 0, "cq_ien_clear vector 1");
    expect_messages(2, 4, "cq_ien_clear vector 2");
    expect_pba(32'h0, 32'h0, "cq_ien_clear");

    // Nor is anything made pending under a mask
    csh_tb_top.u_drv.set_vector_mask(1, 1'b1);
    ios(1, 3, "cq_ien_clear CQ 1 masked");
    wait_cycles(500);
    expect_pba(32'h0, 32'h0, "cq_ien_clear with vector 1 masked");
    csh_tb_top.u_drv.set_vector_mask(1, 1'b0);
    wait_cycles(1000);
    expect_messages(1, 0, "cq_ien_clear vector 1 unmasked");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // doorbell_errors
  // --------------------------------------------------------------------------
  function automatic int unsigned dberr_mark();
    return csh_tb_top.u_fw.dberr_info_log.size();
  endfunction

  task automatic expect_dberr(input int unsigned mark, input int unsigned qid, input bit sq_doorbell,
                              input bit [1:0] reason, input bit [31:0] value, input string what);
    longint unsigned start;
    bit [31:0] info;
    bit [31:0] expected;
    start = cycle;
    while (csh_tb_top.u_fw.dberr_info_log.size() <= mark && cycle - start < 5000) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_fw.dberr_info_log.size() <= mark) begin
      tb_error($sformatf("%s: no DB_ERR event", what));
      return;
    end
    info = csh_tb_top.u_fw.dberr_info_log[mark];
    expected = (32'(qid) << CSH_APB_DBERR_QID_LSB) | (32'(sq_doorbell) << CSH_APB_DBERR_SQ_LSB) |
               (32'(reason) << CSH_APB_DBERR_REASON_LSB);
    if (info != expected)
      tb_error($sformatf("%s: DBERR_INFO %h, expected %h", what, info, expected));
    if (csh_tb_top.u_fw.dberr_value_log[mark] != value)
      tb_error($sformatf("%s: DBERR_VALUE %h, expected %h", what, csh_tb_top.u_fw.dberr_value_log[mark], value));
    wait_cycles(300);
    if (csh_tb_top.u_fw.dberr_info_log.size() != mark + 1)
      tb_error($sformatf("%s: %0d DB_ERR captures, expected 1", what, csh_tb_top.u_fw.dberr_info_log.size() - mark));
  endtask

  task automatic expect_no_dberr(input int unsigned mark, input string what);
    wait_cycles(2500);
    if (csh_tb_top.u_fw.dberr_info_log.size() != mark)
      tb_error($sformatf("%s: DB_ERR raised (DBERR_INFO %h)", what, csh_tb_top.u_fw.dberr_info_log[mark]));
  endtask

  task automatic bad_doorbell(input bit [13:0] addr, input bit [31:0] value, input int unsigned qid,
                              input bit [1:0] reason, input string what);
    int unsigned mark;
    mark = dberr_mark();
    csh_tb_top.u_axil.write(addr, value);
    expect_dberr(mark, qid, addr[2] == 1'b0, reason, value, what);
  endtask

  task automatic test_doorbell_errors();
    int unsigned mark;
    int unsigned uids[$];
    int unsigned uid;
    int unsigned head;
    longint unsigned e0;
    longint unsigned fetched_before;
    longint unsigned start;
    bit [31:0] cc;
    bit [31:0] csts;
    bit ok;

    csh_tb_top.u_corner_tests.make_pair(1, 16, 0);
    program_vector(2, 1'b0);
    create_pair(2, 8, 16, 2, 2, 1'b1, 0);
    set_backpressure(10);
    stats_begin();
    ios(1, 4, "doorbell_errors before");
    ios(2, 2, "doorbell_errors before");

    // Queues that do not exist
    bad_doorbell(sq_tail_doorbell(5), 32'd3, 5, CSH_APB_DBERR_ABSENT, "SQ 5 tail");
    bad_doorbell(cq_head_doorbell(5), 32'd1, 5, CSH_APB_DBERR_ABSENT, "CQ 5 head");
    bad_doorbell(sq_tail_doorbell(32), 32'd0, 32, CSH_APB_DBERR_ABSENT, "SQ 32 tail");
    bad_doorbell(cq_head_doorbell(32), 32'd2, 32, CSH_APB_DBERR_ABSENT, "CQ 32 head");

    // Above the last queue pair the addresses are unmapped
    mark = dberr_mark();
    csh_tb_top.u_axil.write(BAR_DOORBELL + 14'h108, 32'd1);
    csh_tb_top.u_axil.write(BAR_DOORBELL + 14'h10C, 32'd1);
    expect_no_dberr(mark, "doorbell addresses 1108h and 110Ch");

    // Head values not below the queue size
    bad_doorbell(cq_head_doorbell(1), 32'd16, 1, CSH_APB_DBERR_SIZE, "CQ 1 head 16");
    bad_doorbell(cq_head_doorbell(2), 32'd8, 2, CSH_APB_DBERR_SIZE, "CQ 2 head 8");
    ios(1, 6, "doorbell_errors after SIZE");
    ios(2, 3, "doorbell_errors after SIZE");

    // A CQ head beyond the posted entries. CQ 2 has 8 slots, so with five
    // entries unconsumed only two more fit whatever the bad doorbells said.
    csh_tb_top.u_drv.hold_cq(2, 1'b1);
    head = csh_tb_top.u_drv.cqs[2].head;
    e0 = entries[2];
    for (int i = 0; i < 5; i++) begin
      submit_flush(2, uid);
      uids.push_back(uid);
    end
    csh_tb_top.u_drv.ring(2);
    start = cycle;
    while (entries[2] < e0 + 5 && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (entries[2] != e0 + 5) tb_error($sformatf("doorbell_errors: %0d of 5 entries on CQ 2", entries[2] - e0));
    bad_doorbell(cq_head_doorbell(2), (head + 6) % 8, 2, CSH_APB_DBERR_BEYOND, "CQ 2 head 6 past");
    bad_doorbell(cq_head_doorbell(2), (head + 7) % 8, 2, CSH_APB_DBERR_BEYOND, "CQ 2 head 7 past");
    mark = dberr_mark();
    csh_tb_top.u_axil.write(cq_head_doorbell(2), head);
    expect_no_dberr(mark, "CQ 2 head rewritten unchanged");
    for (int i = 0; i < 3; i++) begin
      submit_flush(2, uid);
      uids.push_back(uid);
    end
    csh_tb_top.u_drv.ring(2);
    wait_cycles(4000);
    if (entries[2] != e0 + 7)
      tb_error($sformatf("doorbell_errors: %0d entries on CQ 2 of 8 slots with none consumed, expected 7",
                         entries[2] - e0));
    csh_tb_top.u_drv.hold_cq(2, 1'b0);
    foreach (uids[i]) begin
      csh_tb_top.u_drv.wait_done(uids[i], 100000, ok);
      if (ok) expect_status(uids[i], ST_SUCCESS, $sformatf("doorbell_errors CQ 2 command %0d", i));
    end
    ios(2, 10, "doorbell_errors after BEYOND");
    ios(1, 3, "doorbell_errors after BEYOND");

    // After a shutdown request a tail doorbell fails, a head doorbell does not
    drain(100000);
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc | (32'h1 << 14));
    start = cycle;
    do begin
      wait_cycles(50);
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
    end while (csts[3:2] != 2'b10 && cycle - start < 50000);
    if (csts[3:2] != 2'b10) tb_error($sformatf("doorbell_errors: CSTS %h after the shutdown request", csts));
    fetched_before = fetched[1];
    mark = dberr_mark();
    submit_flush(1, uid);
    csh_tb_top.u_drv.ring(1);
    expect_dberr(mark, 1, 1'b1, CSH_APB_DBERR_NOT_READY, csh_tb_top.u_drv.sqs[1].tail,
                 "SQ 1 tail after the shutdown");
    mark = dberr_mark();
    csh_tb_top.u_axil.write(cq_head_doorbell(1), csh_tb_top.u_drv.cqs[1].head);
    expect_no_dberr(mark, "CQ 1 head after the shutdown");
    if (fetched[1] != fetched_before) tb_error("doorbell_errors: SQ 1 fetched after the shutdown request");
    csh_tb_top.u_corner_tests.forget_command(uid);

    // Disabled, every queue is absent
    csh_tb_top.u_corner_tests.clear_enable("doorbell_errors", csts);
    bad_doorbell(sq_tail_doorbell(1), 32'd2, 1, CSH_APB_DBERR_ABSENT, "SQ 1 tail while disabled");
    bad_doorbell(sq_tail_doorbell(0), 32'd1, 0, CSH_APB_DBERR_ABSENT, "admin SQ tail while disabled");
    csh_tb_top.u_corner_tests.forget_queues();
    csh_tb_top.u_corner_tests.reenable(16);
    csh_tb_top.u_corner_tests.make_pair(1, 16, 0);
    ios(1, 8, "doorbell_errors after the enable");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // doorbell_sq_size
  // --------------------------------------------------------------------------
  task automatic test_doorbell_sq_size();
    csh_tb_top.u_corner_tests.make_pair(1, 16, 0);
    set_backpressure(10);
    stats_begin();
    ios(1, 4, "doorbell_sq_size before");

    // The fetch pointer sits at slot 4, so a stored 16 would read as 12 new entries
    bad_doorbell(sq_tail_doorbell(1), 32'd16, 1, CSH_APB_DBERR_SIZE, "SQ 1 tail 16");
    wait_cycles(2000);
    ios(1, 6, "doorbell_sq_size after tail 16");
    bad_doorbell(sq_tail_doorbell(1), 32'd4095, 1, CSH_APB_DBERR_SIZE, "SQ 1 tail 4095");
    wait_cycles(2000);
    ios(1, 6, "doorbell_sq_size after tail 4095");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // queue_primitives
  // --------------------------------------------------------------------------
  task automatic queue_operation(input bit [2:0] operation, input int unsigned qid, input int unsigned cqid,
                           input bit [1:0] expected, input string what);
    bit [1:0] result;
    csh_tb_top.u_fw.queue_op(operation, qid, 64'h0000_0009_0000_0000, 15,
                             32'(cqid) << CSH_APB_QOP_CQID_LSB, result);
    if (result != expected) tb_error($sformatf("queue_primitives: %s returned %0d, expected %0d", what, result, expected));
  endtask

  task automatic mixed_traffic(input int unsigned qid, input int unsigned count);
    streams++;
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned uid;
      bit [7:0] opcode;
      longint unsigned slba;
      while (csh_tb_top.u_drv.sq_free(qid) == 0 || csh_tb_top.u_drv.live_per_sq[qid] >= 12)
        @(posedge csh_tb_top.clk);
      case ($urandom % 4)
        0: begin
          submit_flush(qid, uid);
        end
        1: begin
          slba = WRITE_LBA + 64'(qid) * 64'h1000 + 64'(n) * 8;
          csh_tb_top.u_corner_tests.submit(qid, OPC_WRITE, 2, slba, $urandom % 8, -1, -1, uid);
        end
        default: begin
          csh_tb_top.u_corner_tests.submit(qid, OPC_READ, 2, 64'($urandom % 4096), $urandom % 8, -1, -1, uid);
        end
      endcase
      csh_tb_top.u_drv.ring(qid);
      wait_cycles($urandom % 30);
    end
    streams--;
  endtask

  task automatic traffic_on(input int unsigned qids[$], input int unsigned count);
    foreach (qids[i]) begin
      fork
        automatic int unsigned qid = qids[i];
        mixed_traffic(qid, count);
      join_none
    end
    wait_streams();
    drain(200000);
  endtask

  task automatic test_queue_primitives();
    bit [14:0] status;
    int unsigned queues[$];

    // Sizes 2 to 4096 on all four priorities, two SQs on CQ 3
    for (int unsigned v = 1; v <= 3; v++) program_vector(v, 1'b0);
    create_pair(1, 2, 2, 1, 1, 1'b1, CSH_APB_QPRIO_URGENT);
    create_pair(2, 4096, 4096, 2, 2, 1'b1, CSH_APB_QPRIO_HIGH);
    create_pair(3, 3, 100, 3, 3, 1'b1, CSH_APB_QPRIO_MEDIUM);
    create_pair(4, 3, 37, 3, 3, 1'b1, CSH_APB_QPRIO_LOW);
    set_backpressure(10);
    csh_tb_top.u_be.latency = 80;
    csh_tb_top.u_be.latency_jitter = 160;
    stats_begin();
    queues = '{1, 2, 3, 4};
    traffic_on(queues, 40);

    // Refused and bad primitives change nothing
    csh_tb_top.u_corner_tests.delete_sq(9, status);
    if (status == ST_SUCCESS) tb_error("queue_primitives: Delete I/O SQ 9 of no queue succeeded");
    queue_operation(CSH_APB_QOP_DELETE_CQ, 3, 0, CSH_APB_QOP_REFUSED, "DELETE_CQ 3 with SQs 3 and 4 on it");
    queue_operation(CSH_APB_QOP_SET_AGG, 0, 0, CSH_APB_QOP_BAD_QID, "SET_AGG QID 0");
    queue_operation(CSH_APB_QOP_CREATE_CQ, 33, 0, CSH_APB_QOP_BAD_QID, "CREATE_CQ QID 33");
    queue_operation(CSH_APB_QOP_DELETE_SQ, 40, 0, CSH_APB_QOP_BAD_QID, "DELETE_SQ QID 40");
    queue_operation(CSH_APB_QOP_CREATE_SQ, 0, 1, CSH_APB_QOP_BAD_QID, "CREATE_SQ QID 0");
    queue_operation(3'd5, 1, 0, CSH_APB_QOP_REFUSED, "operation 5");
    queue_operation(3'd6, 1, 0, CSH_APB_QOP_REFUSED, "operation 6");
    queue_operation(3'd7, 1, 0, CSH_APB_QOP_REFUSED, "operation 7");
    queue_operation(CSH_APB_QOP_CREATE_SQ, 9, 10, CSH_APB_QOP_REFUSED, "CREATE_SQ 9 on absent CQ 10");
    queue_operation(CSH_APB_QOP_CREATE_SQ, 1, 1, CSH_APB_QOP_REFUSED, "CREATE_SQ of valid SQ 1");
    queue_operation(CSH_APB_QOP_CREATE_CQ, 2, 0, CSH_APB_QOP_REFUSED, "CREATE_CQ of valid CQ 2");
    queue_operation(CSH_APB_QOP_DELETE_SQ, 9, 0, CSH_APB_QOP_REFUSED, "DELETE_SQ of absent SQ 9");
    queue_operation(CSH_APB_QOP_DELETE_CQ, 9, 0, CSH_APB_QOP_REFUSED, "DELETE_CQ of absent CQ 9");
    queue_operation(CSH_APB_QOP_SET_AGG, 9, 0, CSH_APB_QOP_REFUSED, "SET_AGG on absent CQ 9");
    bad_doorbell(sq_tail_doorbell(9), 32'd1, 9, CSH_APB_DBERR_ABSENT, "SQ 9 tail after the refused create");
    traffic_on(queues, 20);

    // CQ 3 can go only after both its SQs
    csh_tb_top.u_corner_tests.delete_sq(3, status);
    if (status != ST_SUCCESS) tb_error($sformatf("queue_primitives: Delete I/O SQ 3 failed with %s", status_name(status)));
    csh_tb_top.u_drv.delete_cq(3, status);
    if (status != ST_INVALID_QDEL)
      tb_error($sformatf("queue_primitives: Delete I/O CQ 3 with SQ 4 on it gave %04h, expected %04h", status,
                         ST_INVALID_QDEL));
    queues = '{1, 2, 4};
    traffic_on(queues, 20);
    csh_tb_top.u_corner_tests.delete_sq(4, status);
    if (status != ST_SUCCESS) tb_error($sformatf("queue_primitives: Delete I/O SQ 4 failed with %s", status_name(status)));
    csh_tb_top.u_drv.delete_cq(3, status);
    if (status != ST_SUCCESS) tb_error($sformatf("queue_primitives: Delete I/O CQ 3 failed with %s", status_name(status)));
    bad_doorbell(sq_tail_doorbell(3), 32'd1, 3, CSH_APB_DBERR_ABSENT, "SQ 3 tail after its deletion");
    bad_doorbell(sq_tail_doorbell(4), 32'd1, 4, CSH_APB_DBERR_ABSENT, "SQ 4 tail after its deletion");
    bad_doorbell(cq_head_doorbell(3), 32'd1, 3, CSH_APB_DBERR_ABSENT, "CQ 3 head after its deletion");

    // The freed QIDs come back with other sizes, and SQ 4 on another CQ
    create_pair(3, 8, 16, 3, 3, 1'b1, CSH_APB_QPRIO_LOW);
    create_pair(4, 8, 5, 1, 1, 1'b1, CSH_APB_QPRIO_HIGH);
    queues = '{1, 2, 3, 4};
    traffic_on(queues, 30);

    // The large pair goes and returns small
    csh_tb_top.u_corner_tests.delete_sq(2, status);
    if (status != ST_SUCCESS) tb_error($sformatf("queue_primitives: Delete I/O SQ 2 failed with %s", status_name(status)));
    csh_tb_top.u_drv.delete_cq(2, status);
    if (status != ST_SUCCESS) tb_error($sformatf("queue_primitives: Delete I/O CQ 2 failed with %s", status_name(status)));
    create_pair(2, 2, 3, 2, 2, 1'b1, CSH_APB_QPRIO_MEDIUM);
    traffic_on(queues, 30);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // arb_rr_ring_limit, arb_wrr_ring_limit
  // --------------------------------------------------------------------------
  // The SQs hold Flushes only, and the back end takes about one descriptor in
  // ten cycles and answers within a few hundred. The parser then waits on its
  // output, and the staging ring, not the contexts, decides when a pick may
  // go. Entries fetched and not yet completed are sampled at the ports to
  // show that contexts never become the limit. Every pick fetches, so the
  // shares are exact but for the reads cut by the window edges, a few
  // entries per SQ, and the tolerance is 2%.
  localparam int unsigned RING_SHARE_PCT = 2;
  task automatic ring_limit_setup();
    set_backpressure(10);
    csh_tb_top.u_be.cmd_gap_pct = 90;
    csh_tb_top.u_be.latency = 200;
    csh_tb_top.u_be.latency_jitter = 100;
    stats_begin();
  endtask

  task automatic ring_limit_window(input int unsigned qids[$], input int unsigned weights[$],
                                   input int unsigned window, input int unsigned tolerance_pct,
                                   input string what);
    longint unsigned counts[$];
    longint unsigned total;
    longint unsigned most;
    most = 0;
    fork
      measure(qids, window, counts);
      repeat (window / 50) begin
        longint unsigned open;
        wait_cycles(50);
        open = 0;
        foreach (qids[i]) open += fetched[qids[i]] - entries[qids[i]];
        if (open > most) most = open;
      end
    join
    total = 0;
    foreach (counts[i]) total += counts[i];
    tb_info($sformatf("%s: %0d entries fetched in %0d cycles, at most %0d in flight", what, total,
                      window, most));
    if (most >= 200)
      tb_error($sformatf("%s: %0d entries in flight, so contexts and not the ring were the limit", what, most));
    check_shares(what, qids, weights, counts, tolerance_pct);
  endtask

  task automatic test_arb_rr_ring_limit();
    int unsigned qids[$];
    int unsigned weights[$];

    for (int unsigned q = 1; q <= 4; q++) begin
      csh_tb_top.u_corner_tests.make_pair(q, 256, 0);
      qids.push_back(q);
      weights.push_back(1);
    end
    ring_limit_setup();
    start_feeders(1, 4, 0);

    wait_cycles(8000);
    ring_limit_window(qids, weights, 30000, RING_SHARE_PCT, "arb_rr_ring_limit burst 1");

    set_arbitration(2, 0, 0, 0);
    wait_cycles(4000);
    ring_limit_window(qids, weights, 30000, RING_SHARE_PCT, "arb_rr_ring_limit burst 4");

    set_arbitration(AB_NO_LIMIT, 0, 0, 0);
    wait_cycles(4000);
    ring_limit_window(qids, weights, 30000, RING_SHARE_PCT, "arb_rr_ring_limit burst 8");
    tb_info($sformatf("arb_rr_ring_limit: fetch sizes 1:%0d 2:%0d 4:%0d 8:%0d", fetch_sizes[1], fetch_sizes[2],
                      fetch_sizes[4], fetch_sizes[8]));

    stop_feeders();
    end_test(1'b1);
  endtask

  task automatic test_arb_wrr_ring_limit();
    int unsigned qids[$];
    int unsigned weights[$];

    csh_tb_top.u_corner_tests.make_pair(1, 256, CSH_APB_QPRIO_HIGH);
    csh_tb_top.u_corner_tests.make_pair(2, 256, CSH_APB_QPRIO_HIGH);
    csh_tb_top.u_corner_tests.make_pair(3, 256, CSH_APB_QPRIO_MEDIUM);
    csh_tb_top.u_corner_tests.make_pair(4, 256, CSH_APB_QPRIO_LOW);
    qids = '{1, 2, 3, 4};
    ring_limit_setup();

    // Weights 6, 3 and 1 with bursts of one entry
    set_arbitration(0, 5, 2, 0);
    start_feeders(1, 4, 0);
    wait_cycles(8000);
    weights = '{3, 3, 3, 1};
    ring_limit_window(qids, weights, 40000, RING_SHARE_PCT, "arb_wrr_ring_limit weights 6:3:1");

    // Weights 2, 4 and 8 with bursts of up to eight entries
    set_arbitration(AB_NO_LIMIT, 1, 3, 7);
    wait_cycles(6000);
    weights = '{1, 1, 4, 8};
    ring_limit_window(qids, weights, 40000, RING_SHARE_PCT, "arb_wrr_ring_limit weights 2:4:8 burst 8");
    tb_info($sformatf("arb_wrr_ring_limit: fetch sizes 1:%0d 2:%0d 4:%0d 8:%0d", fetch_sizes[1], fetch_sizes[2],
                      fetch_sizes[4], fetch_sizes[8]));

    stop_feeders();
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // doorbell_reserved_bits
  // --------------------------------------------------------------------------
  // Bits 31:16 of a doorbell value are reserved and ignored. Bits 15:0 are
  // the value, so one with bits 15:12 set lies outside every queue.
  task automatic test_doorbell_reserved_bits();
    int unsigned mark;

    csh_tb_top.u_corner_tests.make_pair(1, 16, 0);
    program_vector(2, 1'b0);
    create_pair(2, 8, 16, 2, 2, 1'b1, 0);
    set_backpressure(10);
    stats_begin();

    // Every tail and head doorbell of the host carries reserved bits
    mark = dberr_mark();
    csh_tb_top.u_drv.doorbell_reserved = 16'hA5C3;
    ios(1, 40, "doorbell_reserved_bits A5C3h");
    ios(2, 20, "doorbell_reserved_bits A5C3h");
    csh_tb_top.u_drv.doorbell_reserved = 16'hFFFF;
    ios(1, 20, "doorbell_reserved_bits FFFFh");
    ios(2, 20, "doorbell_reserved_bits FFFFh");
    expect_no_dberr(mark, "doorbells with reserved bits set");
    csh_tb_top.u_drv.doorbell_reserved = 16'h0;

    // Bits 15:12 belong to the value
    bad_doorbell(sq_tail_doorbell(1), 32'hFFFF_1000 | csh_tb_top.u_drv.sqs[1].tail, 1, CSH_APB_DBERR_SIZE,
                 "SQ 1 tail with bit 12 set");
    bad_doorbell(cq_head_doorbell(1), 32'h0000_8000 | csh_tb_top.u_drv.cqs[1].head, 1, CSH_APB_DBERR_SIZE,
                 "CQ 1 head with bit 15 set");
    bad_doorbell(sq_tail_doorbell(2), 32'h8000_0010, 2, CSH_APB_DBERR_SIZE, "SQ 2 tail 16 with bit 31 set");
    ios(1, 6, "doorbell_reserved_bits after SIZE");
    ios(2, 6, "doorbell_reserved_bits after SIZE");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "arb_rr", "arb_wrr", "fetch_width", "agg_threshold", "agg_time", "msix_mask_pba", "msix_fn_mask",
      "msix_disabled", "cq_ien_clear", "doorbell_errors", "doorbell_sq_size", "queue_primitives",
      "arb_rr_ring_limit", "arb_wrr_ring_limit", "doorbell_reserved_bits":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    monitor_on = 1'b1;
    bring_up_ams(16, (name == "arb_wrr" || name == "arb_wrr_ring_limit") ? 3'b001 : 3'b000);
    case (name)
      "arb_rr":           fork test_arb_rr(); join
      "arb_wrr":          fork test_arb_wrr(); join
      "fetch_width":      fork test_fetch_width(); join
      "agg_threshold":    fork test_agg_threshold(); join
      "agg_time":         fork test_agg_time(); join
      "msix_mask_pba":    fork test_msix_mask_pba(); join
      "msix_fn_mask":     fork test_msix_fn_mask(); join
      "msix_disabled":    fork test_msix_disabled(); join
      "cq_ien_clear":     fork test_cq_ien_clear(); join
      "doorbell_errors":  fork test_doorbell_errors(); join
      "doorbell_sq_size": fork test_doorbell_sq_size(); join
      "queue_primitives": fork test_queue_primitives(); join
      "arb_rr_ring_limit":      fork test_arb_rr_ring_limit(); join
      "arb_wrr_ring_limit":     fork test_arb_wrr_ring_limit(); join
      "doorbell_reserved_bits": fork test_doorbell_reserved_bits(); join
      default: tb_error($sformatf("feature test %s has no body", name));
    endcase
  endtask

  initial begin
    string name;
    if ($value$plusargs("TEST=%s", name) && owns(name)) begin
      void'($value$plusargs("SEED=%d", seed));
      void'($urandom(seed));
      run_test(name);
    end
  end

endmodule
