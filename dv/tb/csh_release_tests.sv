// ============================================================================
// csh_release_tests.sv
// Top-level tests of reset readies, aggregation, shutdown and firmware DMA
// ============================================================================

`timescale 1ns / 1ps

module csh_release_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  localparam int unsigned RESET_CYCLES    = 40;
  localparam bit [31:0]   CAP_LO_RESET    = 32'h1403_0FFF;
  localparam int unsigned AGG_TICK_CYCLES = 50;
  localparam int unsigned AGG_TIME_TICKS  = 2;
  localparam int unsigned AGG_THRESHOLD   = 255;
  localparam int unsigned SPACING_LOW     = 97;
  localparam int unsigned SPACING_HIGH    = 110;
  localparam int unsigned ROUND_QUIET     = 2000;
  localparam int unsigned HELD_LATENCY    = 10000000;
  localparam int unsigned ACK_OFFSET_HIGH = 6;
  localparam int unsigned SHN_HOLD        = 3000;
  localparam int unsigned DMA_TOTAL       = 12788;
  localparam int unsigned DMA_CHUNK       = 2;
  localparam bit [31:0]   DMA_REGION      = BUF_FW_BASE + 32'h0010_0000;
  localparam bit [31:0]   DMA_REGION_STEP = 32'h4000;

  // --------------------------------------------------------------------------
  // Port watch
  // --------------------------------------------------------------------------
  // Sampled between edges, where the cycle variable names the cycle whose
  // values are on the ports and a handshake seen there completes on the
  // next edge.
  typedef struct {
    bit [13:0]       addr;
    longint unsigned at;
  } bar_write_t;

  typedef struct {
    bit [31:0]   addr;
    int unsigned beats;
    int unsigned next_beat;
  } buf_aw_t;

  // Host writes on CQ 1 and vector 1
  longint unsigned entry_at[$];
  longint unsigned message_at[$];

  // Back-end descriptors of SQ 1 by CID
  int unsigned     descriptor_ctx[int unsigned];

  // BAR0 write handshakes, the later of AW and W
  bit              bar_aw_seen;
  bit              bar_w_seen;
  bit [13:0]       bar_aw_addr;
  longint unsigned bar_aw_at;
  longint unsigned bar_w_at;
  bar_write_t      bar_writes[$];

  // First access cycle of each APB write to SHN_ACK
  bit              apb_access_prev;
  longint unsigned ack_access_at[$];

  // Buffer write strobes inside and outside the expected range
  bit              buf_watch;
  bit [31:0]       buf_low;
  bit [31:0]       buf_high;
  buf_aw_t         buf_aw[$];
  bit [31:0]       buf_w[$];
  bit              buf_written[bit [31:0]];
  int unsigned     buf_outside;
  int unsigned     buf_twice;

  function automatic void note_buf_beat(bit [31:0] beat_addr, bit [31:0] strb);
    for (int i = 0; i < 32; i++) begin
      bit [31:0] addr;
      if (!strb[i]) continue;
      addr = beat_addr + 32'(i);
      if (addr < buf_low || addr >= buf_high) begin
        if (buf_outside < 4)
          tb_error($sformatf("fw_dma_odd_bytes: buffer byte %h written, outside %h to %h", addr, buf_low,
                             buf_high - 1));
        buf_outside++;
      end else if (buf_written.exists(addr)) begin
        buf_twice++;
      end else begin
        buf_written[addr] = 1'b1;
      end
    end
  endfunction

  // Write data may come ahead of its AW, so beats are paired in order
  function automatic void pair_buf_beats();
    while (buf_aw.size() != 0 && buf_w.size() != 0) begin
      bit [31:0] beat_addr;
      beat_addr = (buf_aw[0].addr & ~32'h1F) + 32'(buf_aw[0].next_beat) * 32;
      if (buf_watch) note_buf_beat(beat_addr, buf_w.pop_front());
      else void'(buf_w.pop_front());
      buf_aw[0].next_beat++;
      if (buf_aw[0].next_beat == buf_aw[0].beats) void'(buf_aw.pop_front());
    end
  endfunction

  always @(negedge csh_tb_top.clk) begin
    if (!csh_tb_top.rst_n) begin
      bar_aw_seen = 1'b0;
      bar_w_seen = 1'b0;
      apb_access_prev = 1'b0;
      buf_aw.delete();
      buf_w.delete();
    end else begin
      if (csh_tb_top.m_axi_host_awvalid && csh_tb_top.m_axi_host_awready) begin
        if (csh_tb_top.m_axi_host_awaddr == msix_address(1)) message_at.push_back(cycle);
        else if (csh_tb_top.u_ref.find_cq(csh_tb_top.m_axi_host_awaddr) == 1) entry_at.push_back(cycle);
      end

      if (csh_tb_top.be_cmd_valid && csh_tb_top.be_cmd_ready && csh_tb_top.be_cmd_sqid == 1)
        descriptor_ctx[csh_tb_top.be_cmd_cid] = csh_tb_top.be_cmd_ctx;

      if (csh_tb_top.s_axil_awvalid && csh_tb_top.s_axil_awready) begin
        bar_aw_seen = 1'b1;
        bar_aw_addr = csh_tb_top.s_axil_awaddr;
        bar_aw_at = cycle;
      end
      if (csh_tb_top.s_axil_wvalid && csh_tb_top.s_axil_wready) begin
        bar_w_seen = 1'b1;
        bar_w_at = cycle;
      end
      if (bar_aw_seen && bar_w_seen) begin
        bar_write_t record;
        record.addr = {bar_aw_addr[13:2], 2'b00};
        record.at = (bar_aw_at > bar_w_at) ? bar_aw_at : bar_w_at;
        bar_writes.push_back(record);
        bar_aw_seen = 1'b0;
        bar_w_seen = 1'b0;
      end

      if (csh_tb_top.apb_psel && csh_tb_top.apb_penable && !apb_access_prev && csh_tb_top.apb_pwrite &&
          {csh_tb_top.apb_paddr[11:2], 2'b00} == CSH_APB_SHN_ACK)
        ack_access_at.push_back(cycle);
      apb_access_prev = csh_tb_top.apb_psel && csh_tb_top.apb_penable;

      if (csh_tb_top.m_axi_buf_awvalid && csh_tb_top.m_axi_buf_awready) begin
        buf_aw_t record;
        record.addr = csh_tb_top.m_axi_buf_awaddr;
        record.beats = int'(csh_tb_top.m_axi_buf_awlen) + 1;
        record.next_beat = 0;
        buf_aw.push_back(record);
      end
      if (csh_tb_top.m_axi_buf_wvalid && csh_tb_top.m_axi_buf_wready) buf_w.push_back(csh_tb_top.m_axi_buf_wstrb);
      pair_buf_beats();
    end
  end

  // ==========================================================================
  // reset_readies_low
  // ==========================================================================
  // Valid and ready outputs of the block that are high now
  function automatic void outputs_high(ref string names[$]);
    names.delete();
    if (csh_tb_top.s_axil_awready) names.push_back("s_axil_awready");
    if (csh_tb_top.s_axil_wready) names.push_back("s_axil_wready");
    if (csh_tb_top.s_axil_bvalid) names.push_back("s_axil_bvalid");
    if (csh_tb_top.s_axil_arready) names.push_back("s_axil_arready");
    if (csh_tb_top.s_axil_rvalid) names.push_back("s_axil_rvalid");
    if (csh_tb_top.m_axi_host_awvalid) names.push_back("m_axi_host_awvalid");
    if (csh_tb_top.m_axi_host_wvalid) names.push_back("m_axi_host_wvalid");
    if (csh_tb_top.m_axi_host_bready) names.push_back("m_axi_host_bready");
    if (csh_tb_top.m_axi_host_arvalid) names.push_back("m_axi_host_arvalid");
    if (csh_tb_top.m_axi_host_rready) names.push_back("m_axi_host_rready");
    if (csh_tb_top.m_axi_buf_awvalid) names.push_back("m_axi_buf_awvalid");
    if (csh_tb_top.m_axi_buf_wvalid) names.push_back("m_axi_buf_wvalid");
    if (csh_tb_top.m_axi_buf_bready) names.push_back("m_axi_buf_bready");
    if (csh_tb_top.m_axi_buf_arvalid) names.push_back("m_axi_buf_arvalid");
    if (csh_tb_top.m_axi_buf_rready) names.push_back("m_axi_buf_rready");
    if (csh_tb_top.apb_pready) names.push_back("apb_pready");
    if (csh_tb_top.be_cmd_valid) names.push_back("be_cmd_valid");
    if (csh_tb_top.be_abort_valid) names.push_back("be_abort_valid");
    if (csh_tb_top.be_slot_ready) names.push_back("be_slot_ready");
    if (csh_tb_top.be_chunk_valid) names.push_back("be_chunk_valid");
    if (csh_tb_top.be_done_ready) names.push_back("be_done_ready");
  endfunction

  function automatic string inputs_high();
    string names;
    names = "";
    if (csh_tb_top.msix_enable || csh_tb_top.msix_fn_mask) names = {names, " msix"};
    if (csh_tb_top.s_axil_awvalid || csh_tb_top.s_axil_awaddr != 0 || csh_tb_top.s_axil_wvalid ||
        csh_tb_top.s_axil_wdata != 0 || csh_tb_top.s_axil_wstrb != 0 || csh_tb_top.s_axil_bready ||
        csh_tb_top.s_axil_arvalid || csh_tb_top.s_axil_araddr != 0 || csh_tb_top.s_axil_rready)
      names = {names, " s_axil"};
    if (csh_tb_top.m_axi_host_awready || csh_tb_top.m_axi_host_wready || csh_tb_top.m_axi_host_bvalid ||
        csh_tb_top.m_axi_host_arready || csh_tb_top.m_axi_host_rvalid)
      names = {names, " m_axi_host"};
    if (csh_tb_top.m_axi_buf_awready || csh_tb_top.m_axi_buf_wready || csh_tb_top.m_axi_buf_bvalid ||
        csh_tb_top.m_axi_buf_arready || csh_tb_top.m_axi_buf_rvalid)
      names = {names, " m_axi_buf"};
    if (csh_tb_top.apb_psel || csh_tb_top.apb_penable || csh_tb_top.apb_pwrite || csh_tb_top.apb_paddr != 0 ||
        csh_tb_top.apb_pwdata != 0)
      names = {names, " apb"};
    if (csh_tb_top.be_cmd_ready || csh_tb_top.be_abort_ready || csh_tb_top.be_slot_valid ||
        csh_tb_top.be_chunk_ready || csh_tb_top.be_done_valid)
      names = {names, " be"};
    return names;
  endfunction

  // Holds rst_n low with every input low, then presents a BAR0 read of CAP
  // and an APB read of ID in the first cycle after the release
  task automatic reset_window(input string when);
    int unsigned bar_ticket;
    int unsigned apb_ticket;
    int unsigned low_cycles;
    longint unsigned release_cycle;
    longint unsigned ar_at;
    longint unsigned apb_done_at;
    int unsigned high_cycles[string];
    string high[$];
    string names;

    @(negedge csh_tb_top.clk);
    csh_tb_top.msix_enable = 1'b0;
    csh_tb_top.msix_fn_mask = 1'b0;
    csh_tb_top.begin_reset();
    csh_tb_top.u_ref.reset_state();
    bar_ticket = csh_tb_top.u_axil.post(1'b0, BAR_CAP_LO, 32'h0);
    apb_ticket = csh_tb_top.u_apb.post(1'b0, CSH_APB_ID, 32'h0);

    low_cycles = 0;
    for (int unsigned n = 0; n < RESET_CYCLES; n++) begin
      @(negedge csh_tb_top.clk);
      if (csh_tb_top.rst_n !== 1'b0) begin
        tb_error($sformatf("%s: rst_n reads %b in cycle %0d of the reset", when, csh_tb_top.rst_n, n));
        continue;
      end
      low_cycles++;
      names = inputs_high();
      if (names != "") tb_error($sformatf("%s: inputs not low in cycle %0d of the reset, the case is not reached:%s",
                                          when, n, names));
      outputs_high(high);
      foreach (high[i]) high_cycles[high[i]] = high_cycles.exists(high[i]) ? high_cycles[high[i]] + 1 : 1;
    end
    if (low_cycles != RESET_CYCLES)
      tb_error($sformatf("%s: %0d of %0d reset cycles checked", when, low_cycles, RESET_CYCLES));
    foreach (high_cycles[name])
      tb_error($sformatf("%s: %s high in %0d of %0d cycles with rst_n low", when, name, high_cycles[name],
                         low_cycles));
    csh_tb_top.rst_n_next = 1'b1;

    // Cycle 1 is the first with rst_n high
    @(negedge csh_tb_top.clk);
    release_cycle = cycle;
    if (!csh_tb_top.rst_n || !csh_tb_top.s_axil_arvalid || !csh_tb_top.apb_psel || csh_tb_top.apb_penable)
      tb_error($sformatf("%s: rst_n %0d, ARVALID %0d, PSEL %0d, PENABLE %0d in the first cycle after the release, the case is not reached",
                         when, csh_tb_top.rst_n, csh_tb_top.s_axil_arvalid, csh_tb_top.apb_psel,
                         csh_tb_top.apb_penable));
    if (csh_tb_top.s_axil_awready || csh_tb_top.s_axil_wready || csh_tb_top.s_axil_arready ||
        csh_tb_top.be_slot_ready || csh_tb_top.be_done_ready)
      tb_error($sformatf("%s: in the first cycle after the release AWREADY %0d, WREADY %0d, ARREADY %0d, be_slot_ready %0d, be_done_ready %0d, expected all 0",
                         when, csh_tb_top.s_axil_awready, csh_tb_top.s_axil_wready, csh_tb_top.s_axil_arready,
                         csh_tb_top.be_slot_ready, csh_tb_top.be_done_ready));

    @(negedge csh_tb_top.clk);
    if (!csh_tb_top.s_axil_awready || !csh_tb_top.s_axil_wready || !csh_tb_top.s_axil_arready ||
        !csh_tb_top.be_slot_ready || !csh_tb_top.be_done_ready)
      tb_error($sformatf("%s: in the second cycle after the release AWREADY %0d, WREADY %0d, ARREADY %0d, be_slot_ready %0d, be_done_ready %0d, expected all 1",
                         when, csh_tb_top.s_axil_awready, csh_tb_top.s_axil_wready, csh_tb_top.s_axil_arready,
                         csh_tb_top.be_slot_ready, csh_tb_top.be_done_ready));

    // Handshake cycles of the two accesses
    ar_at = 0;
    apb_done_at = 0;
    for (int unsigned n = 0; n < 40 && (ar_at == 0 || apb_done_at == 0); n++) begin
      if (ar_at == 0 && csh_tb_top.s_axil_arvalid && csh_tb_top.s_axil_arready) ar_at = cycle - release_cycle + 1;
      if (apb_done_at == 0 && csh_tb_top.apb_psel && csh_tb_top.apb_penable && csh_tb_top.apb_pready)
        apb_done_at = cycle - release_cycle + 1;
      @(negedge csh_tb_top.clk);
    end
    if (ar_at != 2)
      tb_error($sformatf("%s: BAR0 read presented in cycle 1 after the release accepted in cycle %0d, expected 2",
                         when, ar_at));
    if (apb_done_at != 3)
      tb_error($sformatf("%s: APB read presented in cycle 1 after the release ended in cycle %0d, expected 3 (one wait state)",
                         when, apb_done_at));

    while (!csh_tb_top.u_axil.port.done(bar_ticket) || !csh_tb_top.u_apb.port.done(apb_ticket))
      @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_axil.port.resp_code[bar_ticket] != 2'b00 ||
        csh_tb_top.u_axil.port.resp_data[bar_ticket] != CAP_LO_RESET)
      tb_error($sformatf("%s: first BAR0 read of CAP returned %h (response %0d), expected %h", when,
                         csh_tb_top.u_axil.port.resp_data[bar_ticket], csh_tb_top.u_axil.port.resp_code[bar_ticket],
                         CAP_LO_RESET));
    if (csh_tb_top.u_apb.port.resp_code[apb_ticket] != 2'b00 ||
        csh_tb_top.u_apb.port.resp_data[apb_ticket] != CSH_APB_ID_VAL)
      tb_error($sformatf("%s: first APB read of ID returned %h (response %0d), expected %h", when,
                         csh_tb_top.u_apb.port.resp_data[apb_ticket], csh_tb_top.u_apb.port.resp_code[apb_ticket],
                         CSH_APB_ID_VAL));
    tb_info($sformatf("%s: %0d reset cycles checked, BAR0 read accepted in cycle %0d and APB read ended in cycle %0d after the release",
                      when, low_cycles, ar_at, apb_done_at));

    @(negedge csh_tb_top.clk);
    csh_tb_top.msix_enable = 1'b1;
  endtask

  task automatic test_reset_readies_low();
    int unsigned uids[$];

    // Power-up reset, then a reset with reads in flight
    reset_window("power-up reset");
    restart(16);
    csh_tb_top.u_drv.make_pair(1, 32, 0);
    csh_tb_top.u_be.latency = 200;
    stats_begin();
    for (int n = 0; n < 12; n++) begin
      int unsigned uid;
      random_read(1, 1, 15, uid);
    end
    csh_tb_top.u_drv.ring(1);
    wait_cycles(600);
    if (csh_tb_top.u_ref.outstanding() == 0)
      tb_error("reset_readies_low: every read completed before the second reset, the case is not reached");
    tb_info($sformatf("reset_readies_low: %0d reads in flight at the second reset", csh_tb_top.u_ref.outstanding()));
    stop_threads();
    reset_window("reset with reads in flight");

    // The block runs again
    restart(16);
    csh_tb_top.u_drv.make_pair(1, 32, 0);
    for (int n = 0; n < 8; n++) begin
      int unsigned uid;
      random_read(1, 1, 15, uid);
      uids.push_back(uid);
    end
    csh_tb_top.u_drv.ring(1);
    wait_all(uids, 50000, ST_SUCCESS, "reset_readies_low reads after the resets");
    end_test(1'b1);
  endtask

  // ==========================================================================
  // agg_timed_pending_entry
  // ==========================================================================
  task automatic submit_flush(output int unsigned uid, output bit [15:0] cid);
    sqe_t sqe;
    cid = csh_tb_top.u_drv.take_cid(1);
    sqe = csh_tb_top.u_drv.io_sqe(OPC_FLUSH, cid, 32'hFFFF_FFFF, 0, 0, 64'h0, 64'h0);
    csh_tb_top.u_drv.submit_sqe(1, sqe, uid);
  endtask

  task automatic wait_descriptor(input bit [15:0] cid, input string what, output int ctx);
    longint unsigned start;
    start = cycle;
    ctx = -1;
    while (cycle - start < 5000) begin
      if (descriptor_ctx.exists(cid) && csh_tb_top.u_be.commands.exists(descriptor_ctx[cid])) begin
        ctx = descriptor_ctx[cid];
        return;
      end
      @(negedge csh_tb_top.clk);
    end
    tb_error($sformatf("%s: no descriptor for CID %0d within 5000 cycles", what, cid));
  endtask

  // The back end answers a held command from the next edge on
  task automatic release_held(input int ctx, output longint unsigned at);
    @(negedge csh_tb_top.clk);
    csh_tb_top.u_be.commands[ctx].due = cycle;
    at = cycle;
  endtask

  task automatic wait_entry(input int unsigned index, input string what, output bit ok);
    longint unsigned start;
    start = cycle;
    while (entry_at.size() <= index && cycle - start < 5000) @(negedge csh_tb_top.clk);
    ok = entry_at.size() > index;
    if (!ok) tb_error($sformatf("%s: CQ 1 entry %0d not written within 5000 cycles", what, index));
  endtask

  // Entry A is written in cycle t, and B is released so that its entry
  // follows after the spacing, with the lag measured on the last entry. A
  // message written before B was queued before it and signals A alone, so B
  // then needs a message of its own.
  task automatic timed_round(input int unsigned spacing, inout longint unsigned lag, output int actual,
                             output bit pending);
    int unsigned     uid_a;
    int unsigned     uid_b;
    bit [15:0]       cid_a;
    bit [15:0]       cid_b;
    int              ctx_a;
    int              ctx_b;
    int unsigned     e0;
    int unsigned     m0;
    int unsigned     expected;
    longint unsigned ref_entries;
    longint unsigned ref_messages;
    longint unsigned released_a;
    longint unsigned released_b;
    longint unsigned t;
    longint unsigned t_b;
    longint unsigned target;
    bit              ok;
    string           what;

    what = $sformatf("agg_timed_pending_entry spacing %0d", spacing);
    actual = -1;
    pending = 1'b0;
    e0 = entry_at.size();
    m0 = message_at.size();
    ref_entries = csh_tb_top.u_ref.cqs[1].entries;
    ref_messages = csh_tb_top.u_ref.vectors[1].messages;

    submit_flush(uid_a, cid_a);
    submit_flush(uid_b, cid_b);
    csh_tb_top.u_drv.ring(1);
    wait_descriptor(cid_a, what, ctx_a);
    wait_descriptor(cid_b, what, ctx_b);
    if (ctx_a < 0 || ctx_b < 0) return;
    wait_cycles(50);

    release_held(ctx_a, released_a);
    wait_entry(e0, what, ok);
    if (!ok) return;
    t = entry_at[e0];
    if (lag == 0) lag = t - released_a;
    target = t + spacing - lag;
    while (cycle + 1 < target) @(negedge csh_tb_top.clk);
    release_held(ctx_b, released_b);
    wait_entry(e0 + 1, what, ok);
    if (!ok) return;
    t_b = entry_at[e0 + 1];
    actual = int'(t_b - t);
    lag = t_b - released_b;

    // Quiet CQ, so a message of B would show here
    wait_status(uid_a, 5000, ST_SUCCESS, what);
    wait_status(uid_b, 5000, ST_SUCCESS, what);
    wait_cycles(ROUND_QUIET);
    if (csh_tb_top.u_ref.cqs[1].entries - ref_entries != 2 || entry_at.size() - e0 != 2)
      tb_error($sformatf("%s: %0d CQ entries written in the round (reference model %0d), expected 2", what,
                         entry_at.size() - e0, csh_tb_top.u_ref.cqs[1].entries - ref_entries));
    if (csh_tb_top.u_ref.vectors[1].messages - ref_messages != message_at.size() - m0)
      tb_error($sformatf("%s: reference model counts %0d messages of vector 1, the port %0d", what,
                         csh_tb_top.u_ref.vectors[1].messages - ref_messages, message_at.size() - m0));
    if (actual < int'(SPACING_LOW) || actual > int'(SPACING_HIGH)) return;

    tb_info($sformatf("%s: entries at %0d and +%0d, messages of vector 1 at +%s", what, t, actual,
                      offsets(message_at, m0, t)));
    if (message_at.size() == m0) begin
      tb_error($sformatf("%s: no message of vector 1 for the entries at %0d and %0d", what, t, t_b));
      return;
    end
    pending = message_at[m0] > t_b;
    expected = pending ? 1 : 2;
    if (message_at.size() - m0 != expected || message_at[message_at.size() - 1] < t_b)
      tb_error($sformatf("%s: %0d messages of vector 1 at +%s cycles for entries at %0d and +%0d, expected %0d after the second entry",
                         what, message_at.size() - m0, offsets(message_at, m0, t), t, actual, expected));
  endtask

  function automatic string offsets(longint unsigned at[$], int unsigned from, longint unsigned base);
    string text;
    text = "";
    for (int unsigned i = from; i < at.size(); i++) begin
      if (i != from) text = {text, ", +"};
      text = {text, $sformatf("%0d", at[i] - base)};
    end
    return text;
  endfunction

  task automatic test_agg_timed_pending_entry();
    longint unsigned lag;
    bit              covered[int unsigned];
    bit [1:0]        result;
    int              actual;
    bit              pending;
    int unsigned     reached;

    bring_up(16);
    csh_tb_top.u_ref.msix_exact = 1'b0;
    csh_tb_top.u_apb.write(CSH_APB_AGG_TICK, AGG_TICK_CYCLES);
    csh_tb_top.u_drv.make_pair(1, 16, 0);
    csh_tb_top.u_fw.set_aggregation(1, AGG_THRESHOLD, AGG_TIME_TICKS, 1'b0, result);
    if (result != CSH_APB_QOP_OK) tb_error($sformatf("agg_timed_pending_entry: SET_AGG on CQ 1 returned %0d", result));
    csh_tb_top.u_be.latency = HELD_LATENCY;
    stats_begin();

    // A spacing missed by a cycle or two is tried again
    lag = 0;
    reached = 0;
    for (int unsigned spacing = SPACING_LOW; spacing <= SPACING_HIGH; spacing++) begin
      for (int attempt = 0; attempt < 8 && !covered.exists(spacing); attempt++) begin
        timed_round(spacing, lag, actual, pending);
        if (actual >= int'(SPACING_LOW) && actual <= int'(SPACING_HIGH)) begin
          covered[actual] = 1'b1;
          if (pending) reached++;
        end
      end
    end
    for (int unsigned spacing = SPACING_LOW; spacing <= SPACING_HIGH; spacing++)
      if (!covered.exists(spacing))
        tb_error($sformatf("agg_timed_pending_entry: no round with the second entry %0d cycles after the first",
                           spacing));
    if (reached == 0)
      tb_error("agg_timed_pending_entry: no round wrote the message after the second entry, the case is not reached");
    tb_info($sformatf("agg_timed_pending_entry: %0d rounds wrote the message after the second entry", reached));
    csh_tb_top.u_be.latency = 100;
    end_test(1'b1);
  endtask

  // ==========================================================================
  // shutdown_ack_early
  // ==========================================================================
  function automatic longint unsigned last_bar_write(bit [13:0] addr);
    for (int i = bar_writes.size() - 1; i >= 0; i--) if (bar_writes[i].addr == addr) return bar_writes[i].at;
    return 0;
  endfunction

  task automatic read_csts(output bit [31:0] csts);
    csh_tb_top.u_axil.read(BAR_CSTS, csts);
  endtask

  // CSTS must keep RDY 1 and SHST 01b for the given cycles
  task automatic hold_shst(input int unsigned cycles, input string what);
    bit [31:0] csts;
    longint unsigned start;
    start = cycle;
    while (cycle - start < cycles) begin
      read_csts(csts);
      if (csts[0] !== 1'b1 || csts[3:2] != 2'b01) begin
        tb_error($sformatf("%s: CSTS %h at %0d, expected RDY 1 and SHST 01b", what, csts, cycle));
        return;
      end
      wait_cycles(20);
    end
  endtask

  task automatic expect_shn_normal(input bit raised, input string what);
    bit [31:0] events;
    longint unsigned start;
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, events);
    while (events[CSH_APB_EVT_SHN_NORMAL] != raised && cycle - start < 100);
    if (events[CSH_APB_EVT_SHN_NORMAL] != raised)
      tb_error($sformatf("%s: EVT_STATUS %h, SHN_NORMAL %0d expected", what, events, raised));
  endtask

  task automatic wait_mailbox(input int unsigned count, input string what);
    bit [31:0] value;
    longint unsigned start;
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
    while (value[CSH_APB_MBOX_COUNT_LSB+:CSH_APB_MBOX_COUNT_W] != count && cycle - start < 5000);
    if (value[CSH_APB_MBOX_COUNT_LSB+:CSH_APB_MBOX_COUNT_W] != count)
      tb_error($sformatf("%s: mailbox holds %0d entries, expected %0d", what,
                         value[CSH_APB_MBOX_COUNT_LSB+:CSH_APB_MBOX_COUNT_W], count));
  endtask

  task automatic pop_entry(output int unsigned ctx, output bit [31:0] sqe_words[16]);
    bit [31:0] info;
    csh_tb_top.u_apb.read(CSH_APB_MBOX_INFO, info);
    ctx = info[CSH_APB_MBOX_CTX_LSB+:CSH_APB_MBOX_CTX_W];
    for (int i = 0; i < 16; i++) csh_tb_top.u_apb.read(CSH_APB_MBOX_SQE + 12'(4 * i), sqe_words[i]);
    csh_tb_top.u_apb.write(CSH_APB_MBOX_POP, 32'h1 << CSH_APB_MBOX_POP_LSB);
    csh_tb_top.u_ref.observe_mailbox(info[CSH_APB_MBOX_SQID_LSB+:CSH_APB_MBOX_SQID_W], sqe_words);
  endtask

  task automatic fw_complete(input int unsigned ctx, input bit [15:0] cid, input int unsigned requests,
                             input bit [31:0] dw0);
    csh_tb_top.u_ref.observe_fw_completion(0, cid, ST_SUCCESS, dw0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_CTX, ctx);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_STATUS, {17'h0, ST_SUCCESS});
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_DW0, dw0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_DW1, 32'h0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_NDMA, requests);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_CTRL, 32'h1 << CSH_APB_FWCPL_GO_LSB);
  endtask

  // Cycles from queueing a BAR0 write between edges to its AW and W
  // handshake, less the one cycle the master takes to present it
  task automatic bar_write_lag(output longint unsigned lag);
    int unsigned ticket;
    longint unsigned posted;
    @(negedge csh_tb_top.clk);
    posted = cycle;
    ticket = csh_tb_top.u_axil.post(1'b1, BAR_INTMS, 32'h0);
    while (!csh_tb_top.u_axil.port.done(ticket)) @(posedge csh_tb_top.clk);
    lag = last_bar_write(BAR_INTMS) - posted - 1;
  endtask

  task automatic ack_round(input int unsigned offset);
    int unsigned     uid;
    int unsigned     ctx;
    int unsigned     ticket;
    bit [15:0]       cid;
    bit [31:0]       cc;
    bit [31:0]       csts;
    bit [31:0]       sqe_words[16];
    longint unsigned lag;
    longint unsigned predicted;
    longint unsigned cc_at;
    longint unsigned start;
    int unsigned     acks;
    bit              on_time;
    bit              ok;
    sqe_t            sqe;
    string           what;

    what = $sformatf("shutdown_ack_early offset %0d", offset);

    // One Get Features entry that firmware leaves in the mailbox
    cid = csh_tb_top.u_drv.take_cid(0);
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, cid);
    sqe[10] = FID_NUM_QUEUES;
    csh_tb_top.u_drv.submit_sqe(0, sqe, uid);
    csh_tb_top.u_drv.ring(0);
    wait_mailbox(1, what);
    csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, CSH_APB_EVT_W1C_MASK);

    // CC write with SHN = 01b, and SHN_ACK from the chosen cycle after it
    csh_tb_top.u_axil.read(BAR_CC, cc);
    bar_write_lag(lag);
    acks = ack_access_at.size();
    @(negedge csh_tb_top.clk);
    predicted = cycle + 1 + lag;
    ticket = csh_tb_top.u_axil.post(1'b1, BAR_CC, cc | (32'h1 << 14));
    csh_tb_top.u_fw.shn_ack_at(predicted + offset, on_time);
    while (!csh_tb_top.u_axil.port.done(ticket)) @(posedge csh_tb_top.clk);
    cc_at = last_bar_write(BAR_CC);
    if (!on_time || cc_at != predicted || ack_access_at.size() != acks + 1 || ack_access_at[acks] != cc_at + offset) begin
      tb_error($sformatf("%s: CC write handshake at %0d (predicted %0d), SHN_ACK access phase at %0d, the case is not reached",
                         what, cc_at, predicted, (ack_access_at.size() > acks) ? ack_access_at[acks] : 0));
      return;
    end
    tb_info($sformatf("%s: CC write AW and W at %0d, SHN_ACK access phase from %0d", what, cc_at,
                      ack_access_at[acks]));

    // Refused, so SHST stays 01b while the entry waits
    expect_shn_normal(1'b1, $sformatf("%s after the early SHN_ACK", what));
    hold_shst(SHN_HOLD, $sformatf("%s with the entry unpopped", what));

    // Refused again while the entry is still there
    csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, 32'h1 << CSH_APB_EVT_SHN_NORMAL);
    csh_tb_top.u_apb.write(CSH_APB_SHN_ACK, 32'h1 << CSH_APB_SHN_ACK_LSB);
    expect_shn_normal(1'b1, $sformatf("%s after a second SHN_ACK with the entry unpopped", what));
    hold_shst(500, $sformatf("%s after a second SHN_ACK with the entry unpopped", what));

    // Firmware serves the entry, and no acknowledge counts yet
    pop_entry(ctx, sqe_words);
    fw_complete(ctx, cid, 0, 32'h001F_001F);
    wait_status(uid, 20000, ST_SUCCESS, what);
    hold_shst(1000, $sformatf("%s after the entry was served", what));

    // The acknowledge after the pop is taken
    csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, 32'h1 << CSH_APB_EVT_SHN_NORMAL);
    csh_tb_top.u_apb.write(CSH_APB_SHN_ACK, 32'h1 << CSH_APB_SHN_ACK_LSB);
    start = cycle;
    do read_csts(csts);
    while (csts[3:2] != 2'b10 && cycle - start < 20000);
    if (csts[3:2] != 2'b10 || csts[0] !== 1'b1)
      tb_error($sformatf("%s: CSTS %h after SHN_ACK with the mailbox empty, expected RDY 1 and SHST 10b", what, csts));
    expect_shn_normal(1'b0, $sformatf("%s after the accepted SHN_ACK", what));

    // Disabled and enabled again for the next round
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc & ~32'h1);
    csh_tb_top.u_drv.wait_ready(1'b0, 4000, ok);
    if (!ok) tb_error($sformatf("%s: CSTS.RDY did not fall after CC.EN was cleared", what));
    wait_cycles(200);
    csh_tb_top.u_corner_tests.forget_queues();
    csh_tb_top.u_drv.enable(16, 3'b000);
    csh_tb_top.u_axil.read(BAR_CSTS, csts);
    if (csts[3:2] != 2'b00) tb_error($sformatf("%s: CSTS %h after the next enable, expected SHST 00b", what, csts));
  endtask

  task automatic test_shutdown_ack_early();
    bring_up(16);
    csh_tb_top.u_fw.stop();
    stats_begin();
    for (int unsigned offset = 1; offset <= ACK_OFFSET_HIGH; offset++) ack_round(offset);
    end_test(1'b1);
  endtask

  // ==========================================================================
  // fw_dma_odd_bytes
  // ==========================================================================
  function automatic bit [7:0] fill_byte(bit [31:0] addr);
    return 8'(addr * 32'h9D) ^ 8'h5A;
  endfunction

  // One host-to-buffer request for chunk 2 of the command
  task automatic dma_round(input int unsigned uid, input int unsigned ctx, input int unsigned bytes,
                           input bit [31:0] region, input string what);
    bit [31:0]       ctrl;
    bit [31:0]       count;
    bit [31:0]       ret;
    longint unsigned start;
    int unsigned     bad;

    for (bit [31:0] a = region - PAGE_BYTES; a < region + 2 * PAGE_BYTES; a++)
      csh_tb_top.u_buf_mem.write_byte(a, fill_byte(a));
    buf_low = region;
    buf_high = region + bytes;
    buf_written.delete();
    buf_outside = 0;
    buf_twice = 0;
    buf_watch = 1'b1;

    csh_tb_top.u_apb.write(CSH_APB_FWDMA_CTX, ctx);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_TOTAL, DMA_TOTAL);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_CHUNK, DMA_CHUNK);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_BYTES, bytes);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_BUFADDR, region);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_DIR, {31'h0, CSH_APB_DMA_DIR_FROM_HOST});
    csh_tb_top.u_apb.read(CSH_APB_FWDMA_CTRL, ctrl);
    if (ctrl[CSH_APB_FWDMA_GO_LSB]) tb_error($sformatf("%s: FWDMA_CTRL GO reads 1 before the request", what));
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_CTRL, 32'h1 << CSH_APB_FWDMA_GO_LSB);

    // One return with status 0
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_FWDMA_RET_COUNT, count);
    while (count[CSH_APB_FWDMA_RET_COUNT_LSB+:CSH_APB_FWDMA_RET_COUNT_W] == 0 && cycle - start < 20000);
    if (count[CSH_APB_FWDMA_RET_COUNT_LSB+:CSH_APB_FWDMA_RET_COUNT_W] == 0) begin
      tb_error($sformatf("%s: no return within 20000 cycles", what));
      buf_watch = 1'b0;
      return;
    end
    csh_tb_top.u_apb.read(CSH_APB_FWDMA_RET, ret);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_RET_POP, 32'h1 << CSH_APB_FWDMA_RET_POP_LSB);
    if (ret[CSH_APB_FWDMA_RET_CTX_LSB+:CSH_APB_FWDMA_RET_CTX_W] != ctx ||
        ret[CSH_APB_FWDMA_RET_CHUNK_LSB+:CSH_APB_FWDMA_RET_CHUNK_W] != DMA_CHUNK ||
        ret[CSH_APB_FWDMA_RET_STATUS_LSB+:CSH_APB_FWDMA_RET_STATUS_W] != 0)
      tb_error($sformatf("%s: FWDMA_RET %h, expected ctx %0d, chunk %0d, status 0", what, ret, ctx, DMA_CHUNK));
    wait_cycles(300);
    csh_tb_top.u_apb.read(CSH_APB_FWDMA_RET_COUNT, count);
    if (count[CSH_APB_FWDMA_RET_COUNT_LSB+:CSH_APB_FWDMA_RET_COUNT_W] != 0)
      tb_error($sformatf("%s: %0d more returns for one request", what,
                         count[CSH_APB_FWDMA_RET_COUNT_LSB+:CSH_APB_FWDMA_RET_COUNT_W]));
    buf_watch = 1'b0;

    // Strobes only for the bytes of the request, each once
    if (buf_written.size() != bytes || buf_twice != 0)
      tb_error($sformatf("%s: %0d of %0d bytes strobed, %0d strobed twice, %0d strobed outside", what,
                         buf_written.size(), bytes, buf_twice, buf_outside));

    // Host bytes at BUFADDR, guard bytes around them untouched
    bad = 0;
    for (int unsigned i = 0; i < bytes; i++) begin
      bit [7:0] got;
      bit [7:0] want;
      got = csh_tb_top.u_buf_mem.read_byte(region + i);
      want = host_pattern(uid, DMA_CHUNK * CHUNK_BYTES + i);
      if (got != want) begin
        if (bad < 4) tb_error($sformatf("%s: buffer byte %h is %h, host transfer byte %0d is %h", what, region + i,
                                        got, DMA_CHUNK * CHUNK_BYTES + i, want));
        bad++;
      end
    end
    for (bit [31:0] a = region - PAGE_BYTES; a < region + 2 * PAGE_BYTES; a++) begin
      if (a >= region && a < region + bytes) continue;
      if (csh_tb_top.u_buf_mem.read_byte(a) != fill_byte(a)) begin
        if (bad < 8) tb_error($sformatf("%s: buffer byte %h outside the request changed to %h", what, a,
                                        csh_tb_top.u_buf_mem.read_byte(a)));
        bad++;
      end
    end
    tb_info($sformatf("%s: %0d bytes checked at %h, %0d wrong", what, bytes, region, bad));
  endtask

  // A Firmware Image Download of DMA_TOTAL bytes through a PRP list, held
  // by the test as firmware
  task automatic dma_command(input int unsigned prp1_offset, input int unsigned sizes[$],
                             input int unsigned first_region);
    int unsigned uid;
    int unsigned expected;
    int unsigned ctx;
    bit [15:0]   cid;
    bit [63:0]   prp1;
    bit [63:0]   prp2;
    bit [31:0]   sqe_words[16];
    sqe_t        sqe;
    string       what;

    expected = csh_tb_top.u_ref.next_uid;
    cid = csh_tb_top.u_drv.take_cid(0);
    csh_tb_top.u_drv.build_prps(expected, DMA_TOTAL, prp1_offset, 0, prp1, prp2);
    csh_tb_top.u_drv.write_host_data(expected, prp1, prp2, DMA_TOTAL);
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_FW_DOWNLOAD, cid);
    sqe[6] = prp1[31:0];
    sqe[7] = prp1[63:32];
    sqe[8] = prp2[31:0];
    sqe[9] = prp2[63:32];
    sqe[10] = DMA_TOTAL / 4 - 1;
    csh_tb_top.u_drv.submit_sqe(0, sqe, uid);
    if (uid != expected) tb_error($sformatf("fw_dma_odd_bytes: command number %0d, expected %0d", uid, expected));
    csh_tb_top.u_ref.expect_host_pages(uid, prp1, prp2, DMA_TOTAL);
    csh_tb_top.u_drv.ring(0);
    wait_mailbox(1, "fw_dma_odd_bytes");
    pop_entry(ctx, sqe_words);

    foreach (sizes[i]) begin
      what = $sformatf("fw_dma_odd_bytes PRP1 %h, BYTES %0d", prp1, sizes[i]);
      dma_round(uid, ctx, sizes[i], DMA_REGION + 32'(first_region + i) * DMA_REGION_STEP, what);
    end
    fw_complete(ctx, cid, sizes.size(), 32'h0);
    wait_status(uid, 20000, ST_SUCCESS, $sformatf("fw_dma_odd_bytes command with PRP1 %h", prp1));
  endtask

  task automatic test_fw_dma_odd_bytes();
    int unsigned sizes[$];
    bring_up(16);
    csh_tb_top.u_fw.stop();
    csh_tb_top.u_host_mem.read_latency = 60;
    stats_begin();

    sizes = '{1, 6, 17, 499, 4095, 500};
    dma_command(0, sizes, 0);

    // A dword offset in PRP1 splits the chunk across two host pages
    sizes = '{4095};
    dma_command(12'h204, sizes, 8);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "reset_readies_low",
      "agg_timed_pending_entry",
      "shutdown_ack_early",
      "fw_dma_odd_bytes":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      "reset_readies_low":       test_reset_readies_low();
      "agg_timed_pending_entry": test_agg_timed_pending_entry();
      "shutdown_ack_early":      test_shutdown_ack_early();
      "fw_dma_odd_bytes":        test_fw_dma_odd_bytes();
      default: tb_error($sformatf("release test %s has no body", name));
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
