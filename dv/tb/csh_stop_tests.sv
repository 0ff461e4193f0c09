// ============================================================================
// csh_stop_tests.sv
// Top-level tests of stops and recorded statuses
// ============================================================================

`timescale 1ns / 1ps

module csh_stop_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  // --------------------------------------------------------------------------
  // Port watch
  // --------------------------------------------------------------------------
  // Cycle r of a stop lies STOP_DELAY cycles after the later of the AW and W
  // handshakes of the BAR0 write that starts it
  localparam int unsigned STOP_DELAY    = 3;
  localparam int unsigned HELD_RETURNS  = 4;
  localparam int unsigned BURST_WINDOW  = 8;
  localparam int unsigned MAX_RECORDS   = 4096;

  typedef struct {
    longint unsigned at;
    int unsigned     ctx;
    int unsigned     chunk;
    bit [31:0]       addr;
    bit [15:0]       seq;
    bit              err;
  } record_t;

  bit              watch;
  longint unsigned cc_aw_at;
  longint unsigned last_w_at;
  longint unsigned abort_all_at;
  bit [15:0]       abort_all_seq;
  longint unsigned sq_lo;
  longint unsigned sq_hi;
  longint unsigned sq_ar_at;
  int              sq_ar_id;
  longint unsigned sq_rlast_at;
  longint unsigned quiet_from;
  int unsigned     quiet_hits;
  record_t         cmds[$];
  record_t         slots[$];
  record_t         returns[$];
  record_t         dones[$];
  record_t         buf_reads[$];
  record_t         buf_writes[$];

  // AR first asserted, by channel
  typedef struct {
    longint unsigned at;
    longint unsigned addr;
  } start_t;

  start_t          buf_ar_starts[$];
  start_t          host_ar_starts[$];
  // Host writes of CQ entries and MSI-X messages, by AW handshake
  start_t          posts[$];
  // Aborts of kind 1, by SQID
  longint unsigned abort_sq_at[int unsigned];
  bit              buf_ar_held;
  bit              host_ar_held;

  function automatic void watch_start();
    cc_aw_at = 0;
    last_w_at = 0;
    abort_all_at = 0;
    abort_all_seq = 0;
    sq_ar_at = 0;
    sq_ar_id = -1;
    sq_rlast_at = 0;
    quiet_from = 0;
    quiet_hits = 0;
    cmds.delete();
    slots.delete();
    returns.delete();
    dones.delete();
    buf_reads.delete();
    buf_writes.delete();
    buf_ar_starts.delete();
    host_ar_starts.delete();
    posts.delete();
    abort_sq_at.delete();
    watch = 1'b1;
  endfunction

  function automatic record_t note(int unsigned ctx, int unsigned chunk, bit [31:0] addr, bit [15:0] seq, bit err);
    record_t entry;
    entry.at = cycle;
    entry.ctx = ctx;
    entry.chunk = chunk;
    entry.addr = addr;
    entry.seq = seq;
    entry.err = err;
    return entry;
  endfunction

  function automatic start_t began(longint unsigned addr);
    start_t entry;
    entry.at = cycle;
    entry.addr = addr;
    return entry;
  endfunction

  always @(posedge csh_tb_top.clk) begin
    if (watch && csh_tb_top.rst_n) begin
      // BAR0 accesses are issued one at a time, so the W before a B is its own
      if (csh_tb_top.s_axil_awvalid && csh_tb_top.s_axil_awready && csh_tb_top.s_axil_awaddr == BAR_CC)
        cc_aw_at = cycle;
      if (csh_tb_top.s_axil_wvalid && csh_tb_top.s_axil_wready) last_w_at = cycle;

      if (csh_tb_top.be_abort_valid && csh_tb_top.be_abort_ready && csh_tb_top.be_abort_kind == 2'd2) begin
        abort_all_at = cycle;
        abort_all_seq = csh_tb_top.be_abort_seq;
      end
      if (csh_tb_top.be_abort_valid && csh_tb_top.be_abort_ready && csh_tb_top.be_abort_kind == 2'd1 &&
          !abort_sq_at.exists(csh_tb_top.be_abort_sqid))
        abort_sq_at[csh_tb_top.be_abort_sqid] = cycle;
      if (csh_tb_top.m_axi_host_awvalid && csh_tb_top.m_axi_host_awready && posts.size() < MAX_RECORDS &&
          ((csh_tb_top.m_axi_host_awaddr >= HOST_MSIX_BASE &&
            csh_tb_top.m_axi_host_awaddr < HOST_MSIX_BASE + HOST_MSIX_SPAN) ||
           csh_tb_top.u_ref.find_cq(csh_tb_top.m_axi_host_awaddr) >= 0))
        posts.push_back(began(csh_tb_top.m_axi_host_awaddr));
      if (csh_tb_top.be_cmd_valid && csh_tb_top.be_cmd_ready && cmds.size() < MAX_RECORDS)
        cmds.push_back(note(csh_tb_top.be_cmd_ctx, csh_tb_top.be_cmd_cid, 32'(csh_tb_top.be_cmd_sqid),
                            csh_tb_top.be_cmd_seq, 1'b0));
      if (csh_tb_top.be_slot_valid && csh_tb_top.be_slot_ready && slots.size() < MAX_RECORDS)
        slots.push_back(note(csh_tb_top.be_slot_ctx, csh_tb_top.be_slot_chunk, csh_tb_top.be_slot_addr, 16'h0,
                             csh_tb_top.be_slot_err));
      if (csh_tb_top.be_chunk_valid && csh_tb_top.be_chunk_ready && returns.size() < MAX_RECORDS)
        returns.push_back(note(csh_tb_top.be_chunk_ctx, csh_tb_top.be_chunk_chunk, csh_tb_top.be_chunk_addr, 16'h0,
                               csh_tb_top.be_chunk_err));
      if (csh_tb_top.be_done_valid && csh_tb_top.be_done_ready && dones.size() < MAX_RECORDS)
        dones.push_back(note(csh_tb_top.be_done_ctx, 0, 32'h0, 16'h0, 1'b0));
      if (csh_tb_top.m_axi_buf_arvalid && csh_tb_top.m_axi_buf_arready && buf_reads.size() < MAX_RECORDS)
        buf_reads.push_back(note(0, 0, csh_tb_top.m_axi_buf_araddr, 16'h0, 1'b0));
      if (csh_tb_top.m_axi_buf_awvalid && csh_tb_top.m_axi_buf_awready && buf_writes.size() < MAX_RECORDS)
        buf_writes.push_back(note(0, 0, csh_tb_top.m_axi_buf_awaddr, 16'h0, 1'b0));

      // An AR held from the cycle before is the same request
      if (csh_tb_top.m_axi_buf_arvalid && !buf_ar_held && buf_ar_starts.size() < MAX_RECORDS)
        buf_ar_starts.push_back(began(64'(csh_tb_top.m_axi_buf_araddr)));
      if (csh_tb_top.m_axi_host_arvalid && !host_ar_held && host_ar_starts.size() < MAX_RECORDS)
        host_ar_starts.push_back(began(csh_tb_top.m_axi_host_araddr));
      buf_ar_held = csh_tb_top.m_axi_buf_arvalid && !csh_tb_top.m_axi_buf_arready;
      host_ar_held = csh_tb_top.m_axi_host_arvalid && !csh_tb_top.m_axi_host_arready;

      // The SQ read under test
      if (csh_tb_top.m_axi_host_arvalid && csh_tb_top.m_axi_host_arready && sq_ar_at == 0 &&
          csh_tb_top.m_axi_host_araddr >= sq_lo && csh_tb_top.m_axi_host_araddr < sq_hi) begin
        sq_ar_at = cycle;
        sq_ar_id = csh_tb_top.m_axi_host_arid;
      end
      if (csh_tb_top.m_axi_host_rvalid && csh_tb_top.m_axi_host_rready && csh_tb_top.m_axi_host_rlast &&
          sq_ar_at != 0 && sq_rlast_at == 0 && int'(csh_tb_top.m_axi_host_rid) == sq_ar_id)
        sq_rlast_at = cycle;

      // No host access once CSTS has been read as stopped
      if (quiet_from != 0 && cycle > quiet_from &&
          ((csh_tb_top.m_axi_host_arvalid && csh_tb_top.m_axi_host_arready) ||
           (csh_tb_top.m_axi_host_awvalid && csh_tb_top.m_axi_host_awready))) begin
        quiet_hits++;
        if (quiet_hits <= 4)
          tb_error($sformatf("host access at %h, %0d cycles after CSTS was read as stopped",
                             csh_tb_top.m_axi_host_arvalid ? csh_tb_top.m_axi_host_araddr :
                                                             csh_tb_top.m_axi_host_awaddr, cycle - quiet_from));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------
  function automatic bit seq_older(bit [15:0] reference, bit [15:0] candidate);
    bit [15:0] distance;
    distance = reference - candidate;
    return distance >= 1 && distance <= 16'd32767;
  endfunction

  // Writes CC and returns the cycle of its later handshake
  task automatic write_cc(input bit [31:0] value, output longint unsigned at);
    csh_tb_top.u_axil.write(BAR_CC, value);
    at = (cc_aw_at > last_w_at) ? cc_aw_at : last_w_at;
  endtask

  // Clears CC.EN, or sets CC.SHN to 10b, in the CC value read before
  task automatic start_stop(input bit [31:0] cc, input bit shutdown, output longint unsigned cc_at,
                            output longint unsigned r);
    if (shutdown) write_cc(cc | (32'h2 << 14), cc_at);
    else write_cc(cc & ~32'h1, cc_at);
    r = cc_at + STOP_DELAY;
  endtask

  task automatic poll_csts(input bit [31:0] mask, input bit [31:0] value, input longint unsigned limit,
                           input string what, output longint unsigned at);
    bit [31:0] csts;
    longint unsigned start;
    start = cycle;
    at = 0;
    do begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if ((csts & mask) == value) at = cycle;
    end while (at == 0 && cycle - start < limit);
    if (at == 0) tb_error($sformatf("%s: CSTS %h, not %h under mask %h after %0d cycles", what, csts, value, mask, limit));
  endtask

  task automatic poll_stopped(input bit shutdown, input string what, output longint unsigned at);
    if (shutdown) poll_csts(32'hC, 32'h8, 200000, what, at);
    else poll_csts(32'h1, 32'h0, 200000, what, at);
  endtask

  // A shutdown is left through DISABLED
  task automatic leave_shutdown(input bit shutdown, input string what);
    bit [31:0] cc;
    longint unsigned at;
    if (!shutdown) return;
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc & ~32'h1);
    poll_csts(32'h1, 32'h0, 200000, what, at);
  endtask

  // The controller still works after the stop
  task automatic run_after_stop(input longint unsigned slba);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    for (int n = 0; n < 8; n++) begin
      int unsigned uid;
      csh_tb_top.u_drv.submit_io(1, (n % 2) ? OPC_READ : OPC_WRITE, 2, slba + 64'(n) * 4, 3, 0, 0, uid);
    end
    csh_tb_top.u_drv.ring(1);
    end_test(1'b1);
  endtask

  // Each rule of a stop at the back-end and buffer ports, from cycle r
  task automatic check_stop_ports(input longint unsigned r, input string what, output int unsigned late_slots,
                                  output int unsigned clean_after);
    late_slots = 0;
    clean_after = 0;
    if (abort_all_at == 0) begin
      tb_error($sformatf("%s: no abort of kind 2 after the stop at %0d", what, r));
      return;
    end

    // Every descriptor taken after the stop is hit by its abort
    foreach (cmds[i]) begin
      if (cmds[i].at >= r && !seq_older(abort_all_seq, cmds[i].seq))
        tb_error($sformatf("%s: descriptor ctx %0d seq %0d taken at %0d, after the stop at %0d, is not hit by the abort with seq %0d",
                           what, cmds[i].ctx, cmds[i].seq, cmds[i].at, r, abort_all_seq));
    end

    // A slot taken from r on moves nothing and comes back flagged
    foreach (slots[i]) begin
      bit back;
      if (slots[i].at < r) continue;
      late_slots++;
      back = 1'b0;
      foreach (returns[j]) begin
        if (returns[j].at > slots[i].at && returns[j].addr == slots[i].addr) begin
          back = 1'b1;
          if (!returns[j].err)
            tb_error($sformatf("%s: slot of ctx %0d chunk %0d taken at %0d, after the stop at %0d, came back at %0d without be_chunk_err",
                               what, slots[i].ctx, slots[i].chunk, slots[i].at, r, returns[j].at));
          break;
        end
      end
      if (!back) tb_error($sformatf("%s: slot of ctx %0d chunk %0d taken at %0d never came back", what, slots[i].ctx,
                                    slots[i].chunk, slots[i].at));
      foreach (buf_reads[j])
        if (buf_reads[j].at > slots[i].at && buf_reads[j].addr[31:12] == slots[i].addr[31:12])
          tb_error($sformatf("%s: buffer read at %h at %0d, of a slot taken after the stop", what, buf_reads[j].addr,
                             buf_reads[j].at));
      foreach (buf_writes[j])
        if (buf_writes[j].at > slots[i].at && buf_writes[j].addr[31:12] == slots[i].addr[31:12])
          tb_error($sformatf("%s: buffer write at %h at %0d, of a slot taken after the stop", what, buf_writes[j].addr,
                             buf_writes[j].at));
    end

    // Only returns formed before r may still come back clean
    foreach (returns[i]) if (returns[i].at >= r && !returns[i].err) clean_after++;
    if (clean_after > HELD_RETURNS)
      tb_error($sformatf("%s: %0d chunks came back without be_chunk_err after the stop at %0d, at most %0d allowed", what,
                         clean_after, r, HELD_RETURNS));
  endtask

  // --------------------------------------------------------------------------
  // dr43_stop_fetch_landing
  // --------------------------------------------------------------------------
  // An SQ read of eight Writes is the only transfer outstanding when CC.EN
  // is cleared, or CC.SHN set to 10b, and its data lands at a swept distance
  // from the stop: long after it, within a few cycles on either side, and
  // early enough that some Writes reach the back end first. The back end keeps
  // sending the slots of aborted commands. No descriptor may escape the
  // abort, no slot taken after r may move data or come back clean, and the
  // controller may report the drain only once the landed entries are freed.
  localparam int unsigned LAND_DELAY   = 600;
  localparam int unsigned LAND_ENTRIES = 8;
  localparam int          LAND_SWEEP[10] = '{400, 24, 10, 4, 1, 0, -3, -8, -30, -90};

  task automatic land_round(input int distance, input bit shutdown, input int unsigned rlast_after_ar,
                            output longint unsigned measured);
    int unsigned uids[$];
    longint unsigned post_at;
    longint unsigned cc_at;
    longint unsigned r;
    longint unsigned drained_at;
    longint unsigned cqes_before;
    longint unsigned start;
    longint          target;
    int unsigned late_slots;
    int unsigned clean_after;
    int unsigned reached;
    bit [31:0] cc;
    string kind;
    string what;

    kind = shutdown ? "shutdown" : "disable";
    what = $sformatf("dr43 %s, data %0d cycles after r", kind, distance);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    sq_lo = csh_tb_top.u_ref.sqs[1].base;
    sq_hi = sq_lo + 64 * 64;
    csh_tb_top.u_host_mem.clear_delays();
    csh_tb_top.u_host_mem.add_delay(sq_lo, sq_hi - 1, LAND_DELAY);
    watch_start();

    for (int n = 0; n < LAND_ENTRIES; n++) begin
      int unsigned uid;
      csh_tb_top.u_drv.submit_io(1, OPC_WRITE, 2, 64'h1_0000 + 64'(n) * 4, 3, 0, 0, uid);
      uids.push_back(uid);
    end
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_drv.ring(1);
    start = cycle;
    while (sq_ar_at == 0 && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (sq_ar_at == 0) begin
      tb_error($sformatf("%s: no read of SQ 1 within 20000 cycles", what));
      return;
    end

    // The CC write is timed from the SQ read, so its data land the given
    // distance after r
    csh_tb_top.u_ref.allow_implicit_all();
    cqes_before = csh_tb_top.u_ref.completions;
    target = longint'(sq_ar_at) + longint'(rlast_after_ar) - longint'(STOP_DELAY) - 1 - longint'(distance);
    post_at = (target > longint'(sq_ar_at)) ? longint'(target) : sq_ar_at + 1;
    while (cycle < post_at) @(posedge csh_tb_top.clk);
    start_stop(cc, shutdown, cc_at, r);

    poll_stopped(shutdown, what, drained_at);
    quiet_from = drained_at;
    while (sq_rlast_at == 0 && cycle - drained_at < 4000) @(posedge csh_tb_top.clk);
    measured = sq_rlast_at - sq_ar_at;
    if (sq_rlast_at == 0 || drained_at <= sq_rlast_at)
      tb_error($sformatf("%s: drain reported at %0d, before the SQ data landed at %0d", what, drained_at,
                         sq_rlast_at));
    wait_cycles(2000);
    quiet_from = 0;

    check_stop_ports(r, what, late_slots, clean_after);
    reached = 0;
    foreach (uids[i]) if (csh_tb_top.u_ref.commands[uids[i]].be_seen) reached++;
    tb_info($sformatf("%s: CC write at %0d, r %0d, SQ AR %0d, data at %0d (r %s %0d), abort seq %0d at %0d, %0d of %0d Writes at the back end, %0d slots after r, %0d clean returns after r, %0d CQ entries, drain read at %0d",
                      what, cc_at, r, sq_ar_at, sq_rlast_at, sq_rlast_at >= r ? "+" : "-",
                      sq_rlast_at >= r ? sq_rlast_at - r : r - sq_rlast_at, abort_all_seq, abort_all_at, reached,
                      LAND_ENTRIES, late_slots, clean_after, csh_tb_top.u_ref.completions - cqes_before, drained_at));
    if (sq_rlast_at >= r && reached != 0)
      tb_error($sformatf("%s: %0d Writes fetched after the stop reached the back end", what, reached));
    watch = 1'b0;

    // Back to DISABLED, then enabled again
    leave_shutdown(shutdown, what);
    wait_cycles(500);
    csh_tb_top.u_host_mem.clear_delays();
    csh_tb_top.u_corner_tests.forget_queues();
    csh_tb_top.u_drv.enable(16, 3'b000);
  endtask

  task automatic test_stop_fetch_landing();
    longint unsigned measured;
    int unsigned rlast_after_ar;

    bring_up(16);
    csh_tb_top.u_be.latency = 20;
    csh_tb_top.u_be.shuffle = 1'b0;
    csh_tb_top.u_be.slots_after_abort = 1'b1;

    // The first round lands long after the stop and measures the read
    rlast_after_ar = LAND_DELAY;
    for (int i = 0; i < $size(LAND_SWEEP); i++) begin
      land_round(LAND_SWEEP[i], 1'b0, rlast_after_ar, measured);
      if (i == 0) rlast_after_ar = measured;
    end
    land_round(4, 1'b1, rlast_after_ar, measured);
    land_round(-8, 1'b1, rlast_after_ar, measured);
    csh_tb_top.u_be.slots_after_abort = 1'b0;

    // The controller still works
    run_after_stop(64'h2_0000);
  endtask

  // --------------------------------------------------------------------------
  // dr45_stop_held_returns
  // --------------------------------------------------------------------------
  // The back end holds be_chunk_ready low while Reads finish, so returns
  // formed before the stop wait in the block. CC.EN is cleared and the back
  // end takes returns again 40 cycles after r. At most four returns may come
  // back clean after r, each with its data moved in full, and every later
  // return carries be_chunk_err.
  task automatic test_stop_held_returns();
    longint unsigned cc_at;
    longint unsigned r;
    longint unsigned drained_at;
    longint unsigned first_flagged;
    int unsigned late_slots;
    int unsigned clean_after;
    int unsigned flagged_after;
    bit [31:0] cc;
    string what;

    what = "dr45_stop_held_returns";
    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    csh_tb_top.u_be.latency = 10;
    csh_tb_top.u_be.shuffle = 1'b0;
    csh_tb_top.u_be.chunk_gap_pct = 100;
    sq_lo = 0;
    sq_hi = 0;
    watch_start();

    for (int n = 0; n < 12; n++) begin
      int unsigned uid;
      csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, 64'h100 + 64'(n) * 8, 3, 0, 0, uid);
    end
    csh_tb_top.u_drv.ring(1);
    wait_cycles(4000);
    if (!csh_tb_top.be_chunk_valid) tb_error($sformatf("%s: no chunk return waits at the port", what));

    csh_tb_top.u_ref.allow_implicit_all();
    csh_tb_top.u_axil.read(BAR_CC, cc);
    start_stop(cc, 1'b0, cc_at, r);
    while (cycle < r + 40) @(posedge csh_tb_top.clk);
    csh_tb_top.u_be.chunk_gap_pct = 0;
    poll_csts(32'h1, 32'h0, 200000, what, drained_at);
    quiet_from = drained_at;
    wait_cycles(2000);
    quiet_from = 0;

    check_stop_ports(r, what, late_slots, clean_after);
    flagged_after = 0;
    first_flagged = 0;
    foreach (returns[i]) begin
      if (returns[i].at < r) continue;
      if (returns[i].err) begin
        flagged_after++;
        if (first_flagged == 0) first_flagged = returns[i].at;
      end else if (first_flagged != 0) begin
        tb_error($sformatf("%s: clean return of ctx %0d chunk %0d at %0d follows a flagged one at %0d", what,
                           returns[i].ctx, returns[i].chunk, returns[i].at, first_flagged));
      end
    end
    if (clean_after == 0 || flagged_after == 0)
      tb_error($sformatf("%s: %0d clean and %0d flagged returns after r, the case is not reached", what, clean_after,
                         flagged_after));
    tb_info($sformatf("%s: CC write at %0d, r %0d, %0d clean returns after r, %0d flagged from %0d, %0d slots after r, drain read at %0d",
                      what, cc_at, r, clean_after, flagged_after, first_flagged, late_slots, drained_at));
    watch = 1'b0;
    wait_cycles(500);
    csh_tb_top.u_corner_tests.forget_queues();
    csh_tb_top.u_drv.enable(16, 3'b000);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr46_status_not_recorded
  // --------------------------------------------------------------------------
  // A done status and a firmware completion status are not recorded errors.
  // First the back end sends be_done with 0281h for an 8 KiB Read as soon as
  // it presents slot 1, while slow buffer reads leave most bursts of chunk 1
  // to start later. Then firmware writes its completion with Invalid Field
  // while its Identify DMA still has buffer reads to start. In both cases the
  // data must move in full and come back clean, and the CQ entry carries the
  // status.
  localparam int unsigned DONE_SLBA = 64'h3000;

  task automatic done_status_case();
    int unsigned uid;
    int unsigned ctx;
    int unsigned cid;
    longint unsigned done_at;
    bit [31:0] slot1;
    int unsigned later;
    string what;

    what = "dr46 done status 0281h";
    csh_tb_top.u_be.latency = 10;
    csh_tb_top.u_be.shuffle = 1'b0;
    csh_tb_top.u_be.early_done_pct = 100;
    csh_tb_top.u_buf_mem.ready_gap_pct = 90;
    watch_start();
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, DONE_SLBA, 1, 0, 0, uid);
    cid = csh_tb_top.u_drv.results[uid].cid;
    csh_tb_top.u_be.inject_status[csh_tb_top.u_be.command_key(1, cid)] = ST_UNRECOVERED;
    csh_tb_top.u_ref.expect_status(uid, ST_UNRECOVERED);
    csh_tb_top.u_drv.ring(1);
    wait_status(uid, 100000, ST_UNRECOVERED, what);
    watch = 1'b0;

    ctx = csh_tb_top.u_ref.commands[uid].be_ctx;
    done_at = 0;
    foreach (dones[i]) if (dones[i].ctx == ctx) done_at = dones[i].at;
    slot1 = 0;
    foreach (slots[i]) if (slots[i].ctx == ctx && slots[i].chunk == 1) slot1 = slots[i].addr;
    later = 0;
    foreach (buf_reads[i])
      if (slot1 != 0 && buf_reads[i].addr[31:12] == slot1[31:12] && buf_reads[i].at >= done_at + BURST_WINDOW) later++;
    foreach (returns[i])
      if (returns[i].ctx == ctx && returns[i].err)
        tb_error($sformatf("%s: chunk %0d came back with be_chunk_err at %0d", what, returns[i].chunk, returns[i].at));
    if (done_at == 0 || later == 0)
      tb_error($sformatf("%s: done at %0d and no buffer read of chunk 1 from %0d cycles later, the case is not reached",
                         what, done_at, BURST_WINDOW));
    tb_info($sformatf("%s: done at %0d, %0d buffer reads of chunk 1 started %0d or more cycles later", what, done_at,
                      later, BURST_WINDOW));
    csh_tb_top.u_be.early_done_pct = 0;
  endtask

  task automatic fw_status_case();
    int unsigned uid;
    bit [63:0] prp1;
    bit [63:0] prp2;
    bit [31:0] sqe_words[16];
    bit [31:0] value;
    bit [31:0] buffer;
    bit [31:0] ret;
    sqe_t sqe;
    int unsigned ctx;
    int unsigned cid;
    int unsigned later;
    int unsigned bad;
    longint unsigned cpl_at;
    longint unsigned start;
    bit ok;
    string what;

    what = "dr46 firmware status before its DMA ends";
    csh_tb_top.u_fw.stop();
    csh_tb_top.u_buf_mem.ready_gap_pct = 95;
    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 4096, 0, 0, prp1, prp2);
    cid = csh_tb_top.u_drv.take_cid(0);
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_IDENTIFY, 16'(cid));
    sqe[6] = prp1[31:0];
    sqe[7] = prp1[63:32];
    sqe[8] = prp2[31:0];
    sqe[9] = prp2[63:32];
    sqe[10] = 1;
    csh_tb_top.u_drv.submit_sqe(0, sqe, uid);
    csh_tb_top.u_ref.expect_identify(uid, 1, prp1, prp2);
    csh_tb_top.u_drv.ring(0);

    // Firmware takes the entry by hand
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
    while (value[CSH_APB_MBOX_COUNT_LSB+:CSH_APB_MBOX_COUNT_W] == 0 && cycle - start < 20000);
    csh_tb_top.u_apb.read(CSH_APB_MBOX_INFO, value);
    ctx = value[CSH_APB_MBOX_CTX_LSB+:CSH_APB_MBOX_CTX_W];
    for (int i = 0; i < 16; i++) csh_tb_top.u_apb.read(CSH_APB_MBOX_SQE + 12'(4 * i), sqe_words[i]);
    csh_tb_top.u_apb.write(CSH_APB_MBOX_POP, 32'h1 << CSH_APB_MBOX_POP_LSB);
    csh_tb_top.u_ref.observe_mailbox(0, sqe_words);
    buffer = BUF_FW_BASE + 32'(ctx) * PAGE_BYTES;
    for (int unsigned i = 0; i < PAGE_BYTES; i++)
      csh_tb_top.u_buf_mem.write_byte(buffer + i, identify_byte(1, 0, i));

    // DMA request, then the completion at once
    watch_start();
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_CTX, ctx);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_TOTAL, PAGE_BYTES);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_CHUNK, 0);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_BYTES, PAGE_BYTES);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_BUFADDR, buffer);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_DIR, {31'h0, CSH_APB_DMA_DIR_TO_HOST});
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_CTRL, 32'h1 << CSH_APB_FWDMA_GO_LSB);
    csh_tb_top.u_ref.observe_fw_completion(0, cid, ST_INVALID_FIELD, 32'h0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_CTX, ctx);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_STATUS, {17'h0, ST_INVALID_FIELD});
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_DW0, 32'h0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_DW1, 32'h0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_NDMA, 1);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_CTRL, 32'h1 << CSH_APB_FWCPL_GO_LSB);
    cpl_at = cycle;

    // The request returns once, with the bytes moved
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_FWDMA_RET_COUNT, value);
    while (value[CSH_APB_FWDMA_RET_COUNT_LSB+:CSH_APB_FWDMA_RET_COUNT_W] == 0 && cycle - start < 20000);
    csh_tb_top.u_apb.read(CSH_APB_FWDMA_RET, ret);
    csh_tb_top.u_apb.write(CSH_APB_FWDMA_RET_POP, 32'h1 << CSH_APB_FWDMA_RET_POP_LSB);
    if (ret[CSH_APB_FWDMA_RET_CTX_LSB+:CSH_APB_FWDMA_RET_CTX_W] != ctx ||
        ret[CSH_APB_FWDMA_RET_STATUS_LSB+:CSH_APB_FWDMA_RET_STATUS_W] != 0)
      tb_error($sformatf("%s: DMA return %h, expected ctx %0d with status 0", what, ret, ctx));
    csh_tb_top.u_drv.wait_done(uid, 100000, ok);
    if (ok) expect_status(uid, ST_INVALID_FIELD, what);
    watch = 1'b0;

    later = 0;
    foreach (buf_reads[i]) if (buf_reads[i].addr[31:12] == buffer[31:12] && buf_reads[i].at >= cpl_at + BURST_WINDOW) later++;
    if (later == 0)
      tb_error($sformatf("%s: no buffer read of the DMA from %0d cycles after the completion at %0d, the case is not reached",
                         what, BURST_WINDOW, cpl_at));
    bad = 0;
    for (int unsigned i = 0; i < PAGE_BYTES; i++)
      if (csh_tb_top.u_host_mem.read_byte(prp1 + i) != identify_byte(1, 0, i)) bad++;
    if (bad != 0) tb_error($sformatf("%s: %0d bytes of the Identify data missing in host memory", what, bad));
    tb_info($sformatf("%s: completion written at %0d, %0d buffer reads of the DMA started %0d or more cycles later",
                      what, cpl_at, later, BURST_WINDOW));

    csh_tb_top.u_buf_mem.ready_gap_pct = 0;
    csh_tb_top.u_fw.halted = 1'b0;
    fork
      csh_tb_top.u_fw.run();
    join_none
  endtask

  task automatic test_status_not_recorded();
    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    sq_lo = 0;
    sq_hi = 0;
    done_status_case();
    fw_status_case();
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // stop_chunks_moving
  // --------------------------------------------------------------------------
  // Sixteen single-chunk Reads or Writes are moving their data when CC.EN is
  // cleared, or CC.SHN set to 10b. The back end sends be_done with each slot,
  // so the chunk return is the last checkpoint of every command and the one at
  // which it reaches its completion point. Slow buffer reads stretch a Read
  // chunk, and a 300-cycle host read latency with 28 data read tags stretches
  // the Write chunks. No burst may start from r + 8 on, and at most four of the
  // chunks that come back after r may do so without be_chunk_err.
  localparam int unsigned MOVING_CMDS      = 16;
  localparam int unsigned MOVING_BACK      = 2;
  localparam int unsigned MOVING_READ_GAP  = 85;
  localparam int unsigned MOVING_WRITE_LAT = 300;
  localparam int unsigned MOVING_MIN_LATE  = 5;

  task automatic moving_round(input bit [7:0] opcode, input bit shutdown, input longint unsigned slba);
    int unsigned uids[$];
    longint unsigned pages[longint unsigned];
    longint unsigned cc_at;
    longint unsigned r;
    longint unsigned drained_at;
    longint unsigned start;
    longint unsigned read_latency;
    int unsigned late_slots;
    int unsigned clean_after;
    int unsigned back_after;
    int unsigned moved_before;
    int unsigned late_starts;
    bit [31:0] cc;
    string what;

    what = $sformatf("stop_chunks_moving %s, %s", (opcode == OPC_READ) ? "Reads" : "Writes",
                     shutdown ? "abrupt shutdown" : "disable");
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    read_latency = csh_tb_top.u_host_mem.read_latency;
    if (opcode == OPC_READ) csh_tb_top.u_buf_mem.ready_gap_pct = MOVING_READ_GAP;
    else csh_tb_top.u_host_mem.read_latency = MOVING_WRITE_LAT;
    sq_lo = 0;
    sq_hi = 0;
    watch_start();

    for (int n = 0; n < MOVING_CMDS; n++) begin
      int unsigned uid;
      csh_tb_top.u_drv.submit_io(1, opcode, 2, slba + 64'(n), 0, 0, 0, uid);
      uids.push_back(uid);
      for (int i = 0; i < csh_tb_top.u_drv.cmd_pages[uid].size(); i++) pages[csh_tb_top.u_drv.cmd_pages[uid][i]] = uid;
    end
    csh_tb_top.u_drv.ring(1);

    // Stop once a few chunks are back and the rest are under way
    start = cycle;
    while (returns.size() < MOVING_BACK && cycle - start < 40000) @(posedge csh_tb_top.clk);
    if (returns.size() < MOVING_BACK) begin
      tb_error($sformatf("%s: %0d chunks back within 40000 cycles", what, returns.size()));
      return;
    end
    csh_tb_top.u_ref.allow_implicit_all();
    csh_tb_top.u_axil.read(BAR_CC, cc);
    start_stop(cc, shutdown, cc_at, r);

    poll_stopped(shutdown, what, drained_at);
    quiet_from = drained_at;
    wait_cycles(2000);
    quiet_from = 0;
    check_stop_ports(r, what, late_slots, clean_after);

    // No burst starts from r + 8 on
    late_starts = 0;
    foreach (buf_ar_starts[i]) begin
      if (buf_ar_starts[i].at < r + BURST_WINDOW) continue;
      late_starts++;
      if (late_starts <= 4)
        tb_error($sformatf("%s: buffer AR at %h first asserted at %0d, %0d cycles after r", what,
                           buf_ar_starts[i].addr, buf_ar_starts[i].at, buf_ar_starts[i].at - r));
    end
    foreach (host_ar_starts[i]) begin
      if (host_ar_starts[i].at < r + BURST_WINDOW || !pages.exists({host_ar_starts[i].addr[63:12], 12'h0}))
        continue;
      late_starts++;
      if (late_starts <= 4)
        tb_error($sformatf("%s: host AR at %h for command %0d first asserted at %0d, %0d cycles after r", what,
                           host_ar_starts[i].addr, pages[{host_ar_starts[i].addr[63:12], 12'h0}],
                           host_ar_starts[i].at, host_ar_starts[i].at - r));
    end

    // The case needs chunks that were moving at r and came back after it
    back_after = 0;
    moved_before = 0;
    foreach (returns[i]) begin
      if (returns[i].at < r) continue;
      back_after++;
      foreach (slots[j]) begin
        if (slots[j].addr != returns[i].addr || slots[j].at >= r || slots[j].at > returns[i].at) continue;
        if (opcode == OPC_READ) begin
          foreach (buf_ar_starts[k])
            if (buf_ar_starts[k].addr[31:12] == slots[j].addr[31:12] && buf_ar_starts[k].at > slots[j].at &&
                buf_ar_starts[k].at < r) begin
              moved_before++;
              break;
            end
        end else begin
          foreach (buf_writes[k])
            if (buf_writes[k].addr[31:12] == slots[j].addr[31:12] && buf_writes[k].at > slots[j].at &&
                buf_writes[k].at < r) begin
              moved_before++;
              break;
            end
        end
      end
    end
    if (back_after < MOVING_MIN_LATE || moved_before == 0)
      tb_error($sformatf("%s: %0d chunks back after r, %0d of them moving before r, the case is not reached", what,
                         back_after, moved_before));
    tb_info($sformatf("%s: CC write at %0d, r %0d, %0d chunks back after r (%0d clean, %0d moving before r), %0d late burst starts, %0d slots after r, drain read at %0d",
                      what, cc_at, r, back_after, clean_after, moved_before, late_starts, late_slots, drained_at));
    watch = 1'b0;

    // Back to DISABLED, then enabled again
    leave_shutdown(shutdown, what);
    csh_tb_top.u_buf_mem.ready_gap_pct = 0;
    csh_tb_top.u_host_mem.read_latency = read_latency;
    if (opcode == OPC_WRITE) foreach (uids[i]) csh_tb_top.u_ref.mark_flash_unknown(uids[i]);
    wait_cycles(500);
    csh_tb_top.u_corner_tests.forget_queues();
    csh_tb_top.u_drv.enable(16, 3'b000);
  endtask

  task automatic test_stop_chunks_moving();
    bring_up(16);
    csh_tb_top.u_be.latency = 10;
    csh_tb_top.u_be.shuffle = 1'b0;
    csh_tb_top.u_be.early_done_pct = 100;

    moving_round(OPC_READ, 1'b0, 64'h2000);
    moving_round(OPC_WRITE, 1'b0, 64'h2100);
    moving_round(OPC_READ, 1'b1, 64'h2200);
    moving_round(OPC_WRITE, 1'b1, 64'h2300);
    csh_tb_top.u_be.early_done_pct = 0;

    // The controller still works
    run_after_stop(64'h2400);
  endtask

  // --------------------------------------------------------------------------
  // stop_fetch_drop_reenable
  // --------------------------------------------------------------------------
  // Four SQ reads of eight Reads each are outstanding when CC.EN is cleared,
  // and CC.EN is set again at once, so the enable starts as soon as the disable
  // ends. Every read gets SLVERR. The read of SQ 1, issued first, lands 100
  // cycles after the others, so the entries of SQ 2 to 4 wait in the staging
  // ring behind it and are dropped only after the last read has ended. The
  // disable must wait for them, so the controller comes up again with CSTS.CFS
  // clear.
  localparam int unsigned DROP_QUEUES     = 4;
  localparam int unsigned DROP_ENTRIES    = 8;
  localparam int unsigned DROP_SQ_SIZE    = 16;
  localparam int unsigned DROP_HEAD_DELAY = 700;
  localparam int unsigned DROP_TAIL_DELAY = 600;

  task automatic test_stop_fetch_drop_reenable();
    longint unsigned bases[DROP_QUEUES];
    longint unsigned issued_at[DROP_QUEUES];
    longint unsigned landed_at[DROP_QUEUES];
    int              read_ids[DROP_QUEUES];
    longint unsigned cc_at;
    longint unsigned r;
    longint unsigned start;
    longint unsigned enabled_before;
    int unsigned issued;
    int unsigned landed;
    bit [31:0] cc;
    bit [31:0] csts;
    bit ok;
    string what;

    what = "stop_fetch_drop_reenable";
    bring_up(16);
    csh_tb_top.u_be.latency = 20;
    for (int q = 0; q < DROP_QUEUES; q++) begin
      csh_tb_top.u_drv.make_pair(q + 1, DROP_SQ_SIZE, 0);
      bases[q] = csh_tb_top.u_ref.sqs[q + 1].base;
      issued_at[q] = 0;
      landed_at[q] = 0;
      read_ids[q] = -1;
      csh_tb_top.u_host_mem.add_error(bases[q], bases[q] + DROP_SQ_SIZE * 64 - 1, 2'b10, 1'b1, 1'b0);
      csh_tb_top.u_host_mem.add_delay(bases[q], bases[q] + DROP_SQ_SIZE * 64 - 1,
                                      (q == 0) ? DROP_HEAD_DELAY : DROP_TAIL_DELAY);
    end
    sq_lo = 0;
    sq_hi = 0;
    issued = 0;
    landed = 0;
    watch_start();

    // SQ reads and their last beats
    fork
      begin
        while (watch && (issued < DROP_QUEUES || landed < DROP_QUEUES)) begin
          @(posedge csh_tb_top.clk);
          for (int q = 0; q < DROP_QUEUES; q++) begin
            if (csh_tb_top.m_axi_host_arvalid && csh_tb_top.m_axi_host_arready && read_ids[q] < 0 &&
                csh_tb_top.m_axi_host_araddr >= bases[q] && csh_tb_top.m_axi_host_araddr < bases[q] + DROP_SQ_SIZE * 64) begin
              issued_at[q] = cycle;
              read_ids[q] = int'(csh_tb_top.m_axi_host_arid);
              issued++;
            end
            if (csh_tb_top.m_axi_host_rvalid && csh_tb_top.m_axi_host_rready && csh_tb_top.m_axi_host_rlast &&
                read_ids[q] >= 0 && landed_at[q] == 0 && int'(csh_tb_top.m_axi_host_rid) == read_ids[q]) begin
              landed_at[q] = cycle;
              landed++;
            end
          end
        end
      end
    join_none

    for (int q = 0; q < DROP_QUEUES; q++) begin
      for (int n = 0; n < DROP_ENTRIES; n++) begin
        int unsigned uid;
        csh_tb_top.u_drv.submit_io(q + 1, OPC_READ, 2, 64'h4000 + 64'(q * DROP_ENTRIES + n), 0, 0, 0, uid);
      end
    end
    for (int q = 0; q < DROP_QUEUES; q++) csh_tb_top.u_drv.ring(q + 1);
    start = cycle;
    while (issued < DROP_QUEUES && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (issued < DROP_QUEUES) begin
      tb_error($sformatf("%s: %0d of %0d SQ reads issued within 20000 cycles", what, issued, DROP_QUEUES));
      watch = 1'b0;
      return;
    end

    // Disable, then enable again before the disable has ended
    csh_tb_top.u_ref.allow_implicit_all();
    enabled_before = csh_tb_top.u_fw.events_seen[CSH_APB_EVT_ENABLED];
    csh_tb_top.u_axil.read(BAR_CC, cc);
    start_stop(cc, 1'b0, cc_at, r);
    csh_tb_top.u_axil.write(BAR_CC, cc);

    start = cycle;
    while (csh_tb_top.u_fw.events_seen[CSH_APB_EVT_ENABLED] == enabled_before && cycle - start < 200000)
      @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_fw.events_seen[CSH_APB_EVT_ENABLED] == enabled_before)
      tb_error($sformatf("%s: no ENABLED event within 200000 cycles of the CC writes", what));
    csh_tb_top.u_axil.read(BAR_CSTS, csts);
    if (csts[1:0] != 2'b01)
      tb_error($sformatf("%s: CSTS %h once enabled again, expected RDY 1 and CFS 0", what, csts));
    wait_cycles(1000);
    csh_tb_top.u_axil.read(BAR_CSTS, csts);
    if (csts[1:0] != 2'b01)
      tb_error($sformatf("%s: CSTS %h 1000 cycles after the enable, expected RDY 1 and CFS 0", what, csts));

    // The case needs every read out at r and the one of SQ 1 landing last
    for (int q = 0; q < DROP_QUEUES; q++) begin
      if (issued_at[q] == 0 || issued_at[q] >= r || landed_at[q] <= r || issued_at[q] < issued_at[0] ||
          (q != 0 && landed_at[q] >= landed_at[0]))
        tb_error($sformatf("%s: SQ %0d read issued at %0d and landed at %0d, SQ 1 at %0d and %0d, r %0d, the case is not reached",
                           what, q + 1, issued_at[q], landed_at[q], issued_at[0], landed_at[0], r));
    end
    tb_info($sformatf("%s: CC writes at %0d, r %0d, SQ reads issued at %0d %0d %0d %0d and landed at %0d %0d %0d %0d, CSTS %h",
                      what, cc_at, r, issued_at[0], issued_at[1], issued_at[2], issued_at[3], landed_at[0],
                      landed_at[1], landed_at[2], landed_at[3], csts));
    watch = 1'b0;

    // A clean enable for the last commands
    csh_tb_top.u_host_mem.clear_errors();
    csh_tb_top.u_host_mem.clear_delays();
    csh_tb_top.u_drv.disable_controller(ok);
    wait_cycles(500);
    csh_tb_top.u_corner_tests.forget_queues();
    csh_tb_top.u_drv.enable(16, 3'b000);
    run_after_stop(64'h4100);
  endtask

  // --------------------------------------------------------------------------
  // shutdown_mailbox_full
  // --------------------------------------------------------------------------
  // Firmware leaves sixteen admin entries in the mailbox, so a seventeenth,
  // fetched and parsed, waits for room when CC.SHN is set to 01b. SHN_ACK is
  // written as soon as SHN_NORMAL is seen, with the mailbox full, so it is
  // refused and SHN_NORMAL is raised again. CSTS.SHST must stay 01b while the
  // waiting entry has neither reached the mailbox nor completed. Firmware then
  // pops and completes every entry, SHST stays 01b until a second SHN_ACK with
  // the mailbox empty, and becomes 10b after it.
  localparam int unsigned MBOX_FULL_CMDS   = CSH_APB_MBOX_DEPTH + 1;
  localparam int unsigned MBOX_FULL_SETTLE = 3000;
  localparam int unsigned MBOX_FULL_HOLD   = 20000;
  localparam int unsigned MBOX_FULL_NO_ACK = 2000;

  // One mailbox entry as firmware took it
  typedef struct {
    int unsigned     cid;
    int unsigned     ctx;
    int unsigned     sqid;
    bit [15:0]       seq;
    longint unsigned at;
  } served_t;

  task automatic mailbox_serve_entry(output served_t served);
    bit [31:0] info;
    bit [31:0] sqe_words[16];
    int unsigned cid;

    csh_tb_top.u_apb.read(CSH_APB_MBOX_INFO, info);
    served.ctx = info[CSH_APB_MBOX_CTX_LSB+:CSH_APB_MBOX_CTX_W];
    served.sqid = info[CSH_APB_MBOX_SQID_LSB+:CSH_APB_MBOX_SQID_W];
    served.seq = info[CSH_APB_MBOX_SEQ_LSB+:CSH_APB_MBOX_SEQ_W];
    for (int i = 0; i < 16; i++) csh_tb_top.u_apb.read(CSH_APB_MBOX_SQE + 12'(4 * i), sqe_words[i]);
    csh_tb_top.u_apb.write(CSH_APB_MBOX_POP, 32'h1 << CSH_APB_MBOX_POP_LSB);
    served.at = cycle;
    csh_tb_top.u_ref.observe_mailbox(served.sqid, sqe_words);
    cid = sqe_words[0][31:16];
    served.cid = cid;

    // DW0 carries the CID, so every CQ entry is told apart
    csh_tb_top.u_ref.observe_fw_completion(served.sqid, cid, ST_SUCCESS, 32'(cid));
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_CTX, served.ctx);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_STATUS, {17'h0, ST_SUCCESS});
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_DW0, 32'(cid));
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_DW1, 32'h0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_NDMA, 0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_CTRL, 32'h1 << CSH_APB_FWCPL_GO_LSB);
  endtask

  task automatic mailbox_serve_head(output int unsigned cid);
    served_t served;
    mailbox_serve_entry(served);
    cid = served.cid;
  endtask

  function automatic int unsigned mailbox_count(input bit [31:0] value);
    return value[CSH_APB_MBOX_COUNT_LSB+:CSH_APB_MBOX_COUNT_W];
  endfunction

  task automatic test_shutdown_mailbox_full();
    int unsigned uids[$];
    int unsigned cids[$];
    longint unsigned cc_at;
    longint unsigned acked_at;
    longint unsigned hold_end;
    longint unsigned early_shst_at;
    longint unsigned pop_at;
    longint unsigned delivered_at;
    longint unsigned last_cqe_at;
    longint unsigned shst_at;
    longint unsigned reacked_at;
    longint unsigned start;
    int unsigned waiting_uid;
    int unsigned cid;
    int unsigned drained;
    bit [31:0] cc;
    bit [31:0] csts;
    bit [31:0] value;
    string what;

    what = "shutdown_mailbox_full";
    bring_up(64);
    csh_tb_top.u_fw.stop();

    // Sixteen entries fill the mailbox and the last one waits
    fill_mailbox(0, what, uids, cids);
    waiting_uid = uids[MBOX_FULL_CMDS - 1];

    // Normal shutdown, acknowledged as soon as it has started
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc | (32'h1 << 14));
    cc_at = cycle;
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, value);
    while (!value[CSH_APB_EVT_SHN_NORMAL] && cycle - start < 2000);
    if (!value[CSH_APB_EVT_SHN_NORMAL])
      tb_error($sformatf("%s: no SHN_NORMAL event within 2000 cycles of the CC write at %0d", what, cc_at));
    csh_tb_top.u_axil.read(BAR_CSTS, csts);
    if (csts[0] !== 1'b1 || csts[3:2] != 2'b01)
      tb_error($sformatf("%s: CSTS %h once the shutdown started, expected RDY 1 and SHST 01b", what, csts));

    // The event is cleared before the acknowledge, so the SHN_NORMAL seen
    // after it is the one raised by the refusal
    csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, 32'h1 << CSH_APB_EVT_SHN_NORMAL);
    csh_tb_top.u_apb.write(CSH_APB_SHN_ACK, 32'h1 << CSH_APB_SHN_ACK_LSB);
    acked_at = cycle;
    csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, value);
    if (!value[CSH_APB_EVT_SHN_NORMAL])
      tb_error($sformatf("%s: SHN_ACK at %0d with the mailbox full was not answered by SHN_NORMAL", what, acked_at));
    csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, 32'h1 << CSH_APB_EVT_SHN_NORMAL);

    // Nothing is popped, so the waiting entry cannot reach the mailbox
    early_shst_at = 0;
    start = cycle;
    while (cycle - start < MBOX_FULL_HOLD) begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[0] !== 1'b1) begin
        tb_error($sformatf("%s: CSTS.RDY reads 0 during the shutdown (CSTS %h)", what, csts));
        break;
      end
      if (csts[3:2] == 2'b10) begin
        early_shst_at = cycle;
        break;
      end
    end
    hold_end = cycle;
    csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
    if (early_shst_at != 0)
      tb_error($sformatf("%s: CSTS.SHST reads 10b at %0d with CID %0d fetched, neither in the mailbox (%0d entries) nor completed (shutdown at %0d, SHN_ACK at %0d)",
                         what, early_shst_at, cids[MBOX_FULL_CMDS - 1], mailbox_count(value), cc_at, acked_at));
    if (mailbox_count(value) != CSH_APB_MBOX_DEPTH || csh_tb_top.u_drv.results[waiting_uid].done)
      tb_error($sformatf("%s: mailbox holds %0d entries and CID %0d done %0d at %0d, the case is not reached", what,
                         mailbox_count(value), cids[MBOX_FULL_CMDS - 1],
                         csh_tb_top.u_drv.results[waiting_uid].done, cycle));

    // One pop makes room. CSTS is read ahead of MBOX_COUNT, so 10b followed
    // by a count that still lacks the entry was seen before its delivery.
    mailbox_serve_head(cid);
    pop_at = cycle;
    if (cid != cids[0]) tb_error($sformatf("%s: mailbox head CID %0d, expected %0d", what, cid, cids[0]));
    delivered_at = 0;
    start = cycle;
    while (delivered_at == 0 && cycle - start < 20000) begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
      if (mailbox_count(value) == CSH_APB_MBOX_DEPTH) delivered_at = cycle;
      else if (csts[3:2] == 2'b10 && early_shst_at == 0) begin
        early_shst_at = cycle;
        tb_error($sformatf("%s: CSTS.SHST reads 10b before %0d with CID %0d not yet in the mailbox (%0d entries)",
                           what, cycle, cids[MBOX_FULL_CMDS - 1], mailbox_count(value)));
      end
    end
    if (delivered_at == 0)
      tb_error($sformatf("%s: CID %0d not in the mailbox 20000 cycles after the pop at %0d", what,
                         cids[MBOX_FULL_CMDS - 1], pop_at));

    // Firmware serves the rest in dispatch order
    drained = 1;
    for (int n = 1; n < MBOX_FULL_CMDS; n++) begin
      csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
      if (mailbox_count(value) == 0) break;
      mailbox_serve_head(cid);
      drained++;
      if (cid != cids[n]) tb_error($sformatf("%s: mailbox entry %0d has CID %0d, expected %0d", what, n, cid, cids[n]));
    end
    if (drained != MBOX_FULL_CMDS)
      tb_error($sformatf("%s: firmware popped %0d of %0d entries", what, drained, MBOX_FULL_CMDS));

    last_cqe_at = 0;
    foreach (uids[i]) begin
      wait_status(uids[i], 100000, ST_SUCCESS, what);
      if (csh_tb_top.u_drv.results[uids[i]].done_cycle > last_cqe_at)
        last_cqe_at = csh_tb_top.u_drv.results[uids[i]].done_cycle;
    end

    // The refused acknowledge does not count, so SHST stays 01b
    start = cycle;
    while (cycle - start < MBOX_FULL_NO_ACK) begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[3:2] != 2'b01) begin
        tb_error($sformatf("%s: CSTS %h at %0d with no SHN_ACK accepted, expected SHST 01b", what, csts, cycle));
        break;
      end
    end

    // A second acknowledge with the mailbox empty gives 10b
    csh_tb_top.u_apb.write(CSH_APB_SHN_ACK, 32'h1 << CSH_APB_SHN_ACK_LSB);
    reacked_at = cycle;
    shst_at = 0;
    start = cycle;
    do begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[3:2] == 2'b10) shst_at = cycle;
    end while (shst_at == 0 && csts[0] === 1'b1 && cycle - start < 20000);
    if (shst_at == 0)
      tb_error($sformatf("%s: CSTS %h 20000 cycles after the second SHN_ACK, expected SHST 10b", what, csts));
    if (csts[0] !== 1'b1) tb_error($sformatf("%s: CSTS.RDY reads 0 after the drain (CSTS %h)", what, csts));
    tb_info($sformatf("%s: CC write at %0d, refused SHN_ACK at %0d, SHST held 01b to %0d, first pop at %0d, waiting entry in the mailbox by %0d, last CQ entry reaped at %0d, second SHN_ACK at %0d, SHST 10b read at %0d",
                      what, cc_at, acked_at, hold_end, pop_at, delivered_at, last_cqe_at, reacked_at, shst_at));

    // Back to DISABLED, then enabled again
    csh_tb_top.u_fw.halted = 1'b0;
    fork
      csh_tb_top.u_fw.run();
    join_none
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc & ~32'h1);
    poll_csts(32'h1, 32'h0, 200000, what, start);
    wait_cycles(500);
    csh_tb_top.u_corner_tests.forget_queues();
    csh_tb_top.u_drv.enable(16, 3'b000);
    run_after_stop(64'h4200);
  endtask

  // --------------------------------------------------------------------------
  // Stops and a deletion with a full mailbox: common steps
  // --------------------------------------------------------------------------
  // What ends the wait of a mailbox test
  localparam int          END_DISABLE      = 0;
  localparam int          END_ABRUPT       = 1;
  localparam int          END_DELETE       = 2;
  localparam int unsigned MBOX_STOP_HOLD   = 10000;
  localparam int unsigned MBOX_STOP_LIMIT  = 200000;
  localparam int unsigned MBOX_STOP_AFTER  = 2000;
  localparam bit [7:0]    OPC_DSM          = 8'h09;
  localparam int unsigned FILL_QID         = 3;

  served_t         served_log[$];
  longint unsigned refill_at;

  // Submits sixteen entries that fill the mailbox with firmware stopped and a
  // seventeenth that waits for room: Get Features on the admin SQ, or Dataset
  // Management on an I/O SQ, which the block hands to firmware as well
  task automatic fill_mailbox(input int unsigned qid, input string what, output int unsigned uids[$],
                              output int unsigned cids[$]);
    longint unsigned start;
    bit [31:0] value;
    uids.delete();
    cids.delete();
    for (int n = 0; n < MBOX_FULL_CMDS; n++) begin
      sqe_t sqe;
      int unsigned uid;
      int unsigned cid;
      cid = csh_tb_top.u_drv.take_cid(qid);
      if (qid == 0) begin
        sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, 16'(cid));
        sqe[10] = FID_NUM_QUEUES;
      end else begin
        // One range to deallocate; firmware moves no data for it
        sqe = csh_tb_top.u_drv.io_sqe(OPC_DSM, 16'(cid), 1, 64'h0, 0, 64'h0, 64'h0);
        sqe[10] = 32'h0;
        sqe[11] = 32'h4;
        sqe[12] = 32'h0;
      end
      csh_tb_top.u_drv.submit_sqe(qid, sqe, uid);
      uids.push_back(uid);
      cids.push_back(cid);
    end
    csh_tb_top.u_drv.ring(qid);

    start = cycle;
    while (csh_tb_top.u_ref.sqs[qid].fetch != csh_tb_top.u_ref.sqs[qid].tail && cycle - start < 20000)
      @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_ref.sqs[qid].fetch != csh_tb_top.u_ref.sqs[qid].tail)
      tb_error($sformatf("%s: entries of SQ %0d not fetched within 20000 cycles", what, qid));
    wait_cycles(MBOX_FULL_SETTLE);
    csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
    if (mailbox_count(value) != CSH_APB_MBOX_DEPTH)
      tb_error($sformatf("%s: mailbox holds %0d entries with %0d submitted, the case is not reached", what,
                         mailbox_count(value), MBOX_FULL_CMDS));
    foreach (uids[i])
      if (csh_tb_top.u_drv.results[uids[i]].done)
        tb_error($sformatf("%s: CID %0d completed before firmware popped anything", what, cids[i]));
  endtask

  task automatic wait_event_bit(input int bit_index, input int unsigned limit, input string what,
                                output longint unsigned at);
    bit [31:0] value;
    longint unsigned start;
    start = cycle;
    at = 0;
    do begin
      csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, value);
      if (value[bit_index]) at = cycle;
    end while (at == 0 && cycle - start < limit);
    if (at == 0) tb_error($sformatf("%s: event bit %0d not raised within %0d cycles", what, bit_index, limit));
  endtask

  // Reads the condition that ends the wait: CSTS.RDY = 0 for a disable,
  // CSTS.SHST = 10b for an abrupt shutdown whose SHN_ACK was written early,
  // QOP_STATUS.BUSY = 0 or the QOP_DONE event for a deletion. A reading that
  // no rule allows is reported here.
  task automatic read_end(input int kind, input string what, output bit ended);
    bit [31:0] value;
    bit [31:0] events;
    ended = 1'b0;
    case (kind)
      END_DISABLE: begin
        csh_tb_top.u_axil.read(BAR_CSTS, value);
        if (value[3:2] != 2'b00) tb_error($sformatf("%s: CSTS %h during the disable, expected SHST 00b", what, value));
        ended = (value[0] === 1'b0);
      end
      END_ABRUPT: begin
        csh_tb_top.u_axil.read(BAR_CSTS, value);
        if (value[0] !== 1'b1) tb_error($sformatf("%s: CSTS.RDY reads 0 during the abrupt shutdown (CSTS %h)", what, value));
        ended = (value[3:2] == 2'b10) || (value[0] !== 1'b1);
      end
      default: begin
        csh_tb_top.u_apb.read(CSH_APB_QOP_STATUS, value);
        csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, events);
        ended = !value[CSH_APB_QOP_BUSY_LSB] || events[CSH_APB_EVT_QOP_DONE];
      end
    endcase
  endtask

  // Firmware does nothing for MBOX_STOP_HOLD cycles: the stop or deletion must
  // not end while it holds sixteen contexts and the seventeenth entry waits
  task automatic hold_firmware(input int kind, input string what, input int unsigned waiting_uid,
                               input int unsigned waiting_cid, input longint unsigned from);
    longint unsigned start;
    bit [31:0] value;
    bit ended;
    start = cycle;
    ended = 1'b0;
    while (!ended && cycle - start < MBOX_STOP_HOLD) read_end(kind, what, ended);
    if (ended)
      tb_error($sformatf("%s: %s read as ended at %0d, %0d cycles after its start at %0d, while firmware holds %0d entries and has popped none",
                         what, (kind == END_DELETE) ? "the deletion" : "the stop", cycle, cycle - from, from,
                         CSH_APB_MBOX_DEPTH));
    csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
    if (mailbox_count(value) != CSH_APB_MBOX_DEPTH)
      tb_error($sformatf("%s: mailbox holds %0d entries at %0d with nothing popped, expected %0d", what,
                         mailbox_count(value), cycle, CSH_APB_MBOX_DEPTH));
    if (csh_tb_top.u_drv.results[waiting_uid].done || csh_tb_top.u_ref.commands[waiting_uid].completed)
      tb_error($sformatf("%s: waiting CID %0d got a CQ entry while the mailbox was full", what, waiting_cid));
  endtask

  // Firmware pops and completes the mailbox head, one entry at a time, until
  // the end condition reads true. Each pop is recorded in served_log. The end
  // is read ahead of MBOX_COUNT, so an entry seen after the end was held by
  // firmware, or reached the mailbox, after the stop or deletion had ended.
  task automatic serve_until_end(input int kind, input string what, output longint unsigned end_at);
    longint unsigned start;
    bit [31:0] value;
    bit ended;
    served_log.delete();
    refill_at = 0;
    end_at = 0;
    start = cycle;
    while (end_at == 0 && cycle - start < MBOX_STOP_LIMIT) begin
      read_end(kind, what, ended);
      if (ended) end_at = cycle;
      csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
      if (ended) begin
        if (mailbox_count(value) != 0)
          tb_error($sformatf("%s: %s ended by %0d with %0d entries in the mailbox, which firmware holds (%0d popped)",
                             what, (kind == END_DELETE) ? "the deletion" : "the stop", end_at, mailbox_count(value),
                             served_log.size()));
        break;
      end
      if (served_log.size() != 0 && refill_at == 0 && mailbox_count(value) == CSH_APB_MBOX_DEPTH) refill_at = cycle;
      if (mailbox_count(value) != 0) begin
        served_t entry;
        mailbox_serve_entry(entry);
        served_log.push_back(entry);
      end
    end
    if (end_at == 0)
      tb_error($sformatf("%s: %s not ended %0d cycles after firmware started serving, %0d entries popped", what,
                         (kind == END_DELETE) ? "the deletion" : "the stop", MBOX_STOP_LIMIT, served_log.size()));
  endtask

  // Firmware took the sixteen entries in submission order, then at most the
  // waiting entry, once, with consecutive sequence numbers and distinct
  // contexts, and its last completion was taken without a drop
  task automatic check_served(input int unsigned cids[$], input int unsigned sqid, input string what,
                              output bit delivered);
    bit [31:0] value;
    int unsigned waiting_hits;
    delivered = 1'b0;
    if (served_log.size() != CSH_APB_MBOX_DEPTH && served_log.size() != MBOX_FULL_CMDS)
      tb_error($sformatf("%s: firmware popped %0d entries, expected %0d, or %0d with the waiting entry", what,
                         served_log.size(), CSH_APB_MBOX_DEPTH, MBOX_FULL_CMDS));
    waiting_hits = 0;
    foreach (served_log[i]) begin
      if (served_log[i].cid == cids[MBOX_FULL_CMDS - 1]) waiting_hits++;
      if (i < cids.size() && served_log[i].cid != cids[i])
        tb_error($sformatf("%s: mailbox entry %0d popped at %0d has CID %0d, expected %0d", what, i, served_log[i].at,
                           served_log[i].cid, cids[i]));
      if (served_log[i].sqid != sqid)
        tb_error($sformatf("%s: mailbox entry %0d has SQID %0d, expected %0d", what, i, served_log[i].sqid, sqid));
      if (served_log[i].seq != 16'(served_log[0].seq + 16'(i)))
        tb_error($sformatf("%s: mailbox entry %0d has SEQ %0d, expected %0d after %0d", what, i, served_log[i].seq,
                           16'(served_log[0].seq + 16'(i)), served_log[0].seq));
      for (int j = 0; j < i; j++)
        if (served_log[j].ctx == served_log[i].ctx)
          tb_error($sformatf("%s: mailbox entries %0d and %0d both hold ctx %0d", what, j, i, served_log[i].ctx));
    end
    if (waiting_hits > 1)
      tb_error($sformatf("%s: waiting CID %0d reached firmware %0d times", what, cids[MBOX_FULL_CMDS - 1], waiting_hits));
    delivered = (waiting_hits != 0);

    csh_tb_top.u_apb.read(CSH_APB_FWCPL_CTRL, value);
    if (value[CSH_APB_FWCPL_GO_LSB]) tb_error($sformatf("%s: FWCPL_CTRL GO still set after the end", what));
    csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, value);
    if (value[CSH_APB_EVT_FWCPL_DROP])
      tb_error($sformatf("%s: a completion of a context firmware held was dropped (DROP_CTX in FWCPL_CTRL)", what));
  endtask

  // Nothing reaches the mailbox once the stop or deletion has ended
  task automatic mailbox_stays_empty(input string what, input longint unsigned end_at);
    longint unsigned start;
    bit [31:0] value;
    start = cycle;
    while (cycle - start < MBOX_STOP_AFTER) begin
      csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
      if (mailbox_count(value) != 0) begin
        tb_error($sformatf("%s: mailbox holds %0d entries at %0d, after the end at %0d", what, mailbox_count(value),
                           cycle, end_at));
        break;
      end
      wait_cycles(50);
    end
  endtask

  // No CQ entry and no MSI-X message from the given cycle on, and none of the
  // commands under test was completed
  task automatic check_no_posts(input longint unsigned from, input int unsigned uids[$], input int unsigned cids[$],
                                input string what);
    int unsigned late;
    string kind;
    late = 0;
    foreach (posts[i]) begin
      if (posts[i].at < from) continue;
      late++;
      if (posts[i].addr >= HOST_MSIX_BASE && posts[i].addr < HOST_MSIX_BASE + HOST_MSIX_SPAN) kind = "MSI-X message";
      else kind = "CQ entry";
      if (late <= 4)
        tb_error($sformatf("%s: %s written at %h at %0d, from cycle %0d on none may go out", what, kind,
                           posts[i].addr, posts[i].at, from));
    end
    foreach (uids[i])
      if (csh_tb_top.u_ref.commands[uids[i]].completed || csh_tb_top.u_drv.results[uids[i]].done)
        tb_error($sformatf("%s: CID %0d got a CQ entry at %0d, but no rule allows one", what, cids[i],
                           csh_tb_top.u_ref.commands[uids[i]].complete_cycle));
  endtask

  // Every context is free: with done withheld by the back end, 248 Flushes
  // hold all I/O contexts and reach the back end, and with firmware stopped
  // eight admin entries take the rest and reach the mailbox. A context lost
  // or still held would leave one of them waiting.
  task automatic check_contexts_free(input string what);
    int unsigned io[$];
    int unsigned admin[$];
    longint unsigned start;
    int unsigned reached;
    bit [31:0] value;
    string label;

    label = $sformatf("%s, contexts after the end", what);
    csh_tb_top.u_drv.make_pair(FILL_QID, 256, 0);
    csh_tb_top.u_be.hold_done = 1'b1;
    for (int n = 0; n < NUM_CTX - ADMIN_RESERVE; n++) begin
      int unsigned uid;
      csh_tb_top.u_drv.submit_io(FILL_QID, OPC_FLUSH, 1, 64'h0, 0, 0, 0, uid);
      io.push_back(uid);
    end
    csh_tb_top.u_drv.ring(FILL_QID);
    start = cycle;
    do begin
      wait_cycles(100);
      reached = 0;
      foreach (io[i]) if (csh_tb_top.u_ref.commands[io[i]].be_seen) reached++;
    end while (reached < io.size() && cycle - start < 60000);
    if (reached != NUM_CTX - ADMIN_RESERVE)
      tb_error($sformatf("%s: %0d of %0d Flushes reached the back end", label, reached, NUM_CTX - ADMIN_RESERVE));

    csh_tb_top.u_fw.stop();
    for (int n = 0; n < ADMIN_RESERVE; n++) begin
      sqe_t sqe;
      int unsigned uid;
      sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, csh_tb_top.u_drv.take_cid(0));
      sqe[10] = FID_NUM_QUEUES;
      csh_tb_top.u_drv.submit_sqe(0, sqe, uid);
      admin.push_back(uid);
    end
    csh_tb_top.u_drv.ring(0);
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
    while (mailbox_count(value) < ADMIN_RESERVE && cycle - start < 20000);
    if (mailbox_count(value) != ADMIN_RESERVE)
      tb_error($sformatf("%s: %0d of %0d admin entries reached the mailbox with %0d Flushes held", label,
                         mailbox_count(value), ADMIN_RESERVE, reached));
    tb_info($sformatf("%s: %0d Flushes at the back end and %0d admin entries in the mailbox at %0d", label, reached,
                      mailbox_count(value), cycle));

    // Released, every command completes
    csh_tb_top.u_fw.halted = 1'b0;
    fork
      csh_tb_top.u_fw.run();
    join_none
    csh_tb_top.u_be.hold_done = 1'b0;
    foreach (admin[i]) wait_status(admin[i], 100000, ST_SUCCESS, label);
    foreach (io[i]) wait_status(io[i], 100000, ST_SUCCESS, label);
  endtask

  // --------------------------------------------------------------------------
  // disable_mailbox_full and abrupt_mailbox_full
  // --------------------------------------------------------------------------
  // Firmware leaves sixteen Get Features in the mailbox, so a seventeenth,
  // fetched and parsed, waits for room when CC.EN is cleared (section 10.2),
  // or CC.SHN is set to 10b with SHN_ACK written as soon as SHN_ABRUPT is seen
  // (section 10.4). Firmware then does nothing for a while, and the stop must
  // not end, because firmware holds sixteen contexts (section 4.8). Then
  // firmware pops and completes every entry it finds, as section 7 requires,
  // until CSTS.RDY reads 0, or CSTS.SHST reads 10b.
  //
  // The waiting entry was taken by the command checks before r, so the rule
  // of section 10.2 that keeps an entry taken from r on out of the mailbox
  // does not apply to it, and section 5.4 keeps out only an entry marked by an
  // abort slot. Whether it reaches the mailbox once there is room is therefore
  // left open, and both are accepted. If it does, firmware completes it like
  // the others. Either way it is freed without a CQ entry (section 10.2), and
  // no CQ entry or MSI-X message may go out from r on at all, because none was
  // queued at r: firmware had completed nothing. The stop must end with the
  // mailbox empty, nothing may reach it later, and after a new enable every
  // context is shown free before run_after_stop.
  task automatic test_mailbox_full_stop(input bit shutdown, input longint unsigned slba);
    int unsigned uids[$];
    int unsigned cids[$];
    longint unsigned cc_at;
    longint unsigned r;
    longint unsigned event_at;
    longint unsigned acked_at;
    longint unsigned end_at;
    int unsigned late_slots;
    int unsigned clean_after;
    int unsigned waiting_uid;
    bit delivered;
    bit [31:0] cc;
    bit [31:0] csts;
    bit [31:0] value;
    string what;

    what = shutdown ? "abrupt_mailbox_full" : "disable_mailbox_full";
    bring_up(64);
    csh_tb_top.u_fw.stop();
    fill_mailbox(0, what, uids, cids);
    waiting_uid = uids[MBOX_FULL_CMDS - 1];

    sq_lo = 0;
    sq_hi = 0;
    watch_start();
    csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, CSH_APB_EVT_W1C_MASK);
    csh_tb_top.u_ref.allow_implicit_all();
    csh_tb_top.u_axil.read(BAR_CC, cc);
    start_stop(cc, shutdown, cc_at, r);
    wait_event_bit(shutdown ? CSH_APB_EVT_SHN_ABRUPT : CSH_APB_EVT_DISABLING, 2000, what, event_at);
    acked_at = 0;
    if (shutdown) begin
      csh_tb_top.u_apb.write(CSH_APB_SHN_ACK, 32'h1 << CSH_APB_SHN_ACK_LSB);
      acked_at = cycle;
    end
    csh_tb_top.u_axil.read(BAR_CSTS, csts);
    if (csts[0] !== 1'b1 || csts[3:2] != (shutdown ? 2'b01 : 2'b00))
      tb_error($sformatf("%s: CSTS %h once the stop started, expected RDY 1 and SHST %s", what, csts,
                         shutdown ? "01b" : "00b"));

    // Firmware holds sixteen contexts and pops nothing
    hold_firmware(shutdown ? END_ABRUPT : END_DISABLE, what, waiting_uid, cids[MBOX_FULL_CMDS - 1], cc_at);

    // Firmware serves what it holds until the stop ends
    serve_until_end(shutdown ? END_ABRUPT : END_DISABLE, what, end_at);
    if (!shutdown) quiet_from = end_at;
    check_served(cids, 0, what, delivered);
    if (!shutdown) begin
      csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, value);
      if (!value[CSH_APB_EVT_DISABLED]) tb_error($sformatf("%s: no DISABLED event once CSTS.RDY read 0", what));
    end
    mailbox_stays_empty(what, end_at);
    check_no_posts(r, uids, cids, what);
    check_stop_ports(r, what, late_slots, clean_after);
    tb_info($sformatf("%s: CC write at %0d, r %0d, event read at %0d, SHN_ACK at %0d, first pop at %0d, waiting CID %0d %s, %0d entries served, last at %0d, end read at %0d, %0d CQ entries or messages seen",
                      what, cc_at, r, event_at, acked_at, (served_log.size() != 0) ? served_log[0].at : 0,
                      cids[MBOX_FULL_CMDS - 1],
                      delivered ? $sformatf("in the mailbox by %0d and completed by firmware", refill_at) :
                                  "freed without reaching the mailbox",
                      served_log.size(), (served_log.size() != 0) ? served_log[served_log.size() - 1].at : 0, end_at,
                      posts.size()));

    // Back to DISABLED: SHST keeps reporting the shutdown
    leave_shutdown(shutdown, what);
    if (shutdown) begin
      quiet_from = cycle;
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[3:2] != 2'b10) tb_error($sformatf("%s: CSTS %h after the disable that follows, expected SHST 10b", what, csts));
    end
    wait_cycles(MBOX_STOP_AFTER);
    csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
    if (mailbox_count(value) != 0)
      tb_error($sformatf("%s: mailbox holds %0d entries in DISABLED", what, mailbox_count(value)));
    quiet_from = 0;
    watch = 1'b0;

    // Enabled again, every context is free and traffic runs
    csh_tb_top.u_fw.halted = 1'b0;
    fork
      csh_tb_top.u_fw.run();
    join_none
    csh_tb_top.u_corner_tests.forget_queues();
    csh_tb_top.u_drv.enable(16, 3'b000);
    check_contexts_free(what);
    run_after_stop(slba);
  endtask

  // --------------------------------------------------------------------------
  // delete_sq_mailbox_wait
  // --------------------------------------------------------------------------
  // I/O SQ 1 is created through the firmware model. With firmware stopped,
  // seventeen Dataset Management entries of SQ 1 go to firmware (section 5.3):
  // sixteen fill the mailbox and the seventeenth waits for room. Firmware
  // then starts DELETE_SQ of SQ 1 (section 4.6), does nothing for a while,
  // and then pops and completes every entry it finds (section 10.5) until
  // QOP_STATUS.BUSY falls.
  //
  // Section 10.5 ends the deletion only when no fetched entry of the SQ is in
  // flight, and firmware holds each entry in the mailbox (section 4.8), so
  // BUSY must stay set and QOP_DONE clear while any entry is there. The
  // waiting entry passes the dispatch checkpoint after the deleting state is
  // set and is marked there (sections 10.5 and 10.7). Section 5.4 keeps out of
  // the mailbox only an entry marked by an abort slot, so for a deletion both
  // outcomes are allowed: it reaches the mailbox and firmware completes it
  // before the deletion can end, or it is freed without reaching it. What is
  // not allowed: a CQ entry or MSI-X message for any of the seventeen (no
  // command of the SQ claims a CQ slot once the deleting state is set, and
  // none had claimed one before, because firmware had completed nothing), the
  // waiting entry reaching firmware twice or after QOP_DONE, a fetch of SQ 1
  // after DELETE_SQ, and the deletion ending while the mailbox holds an entry.
  task automatic test_delete_sq_mailbox_wait();
    int unsigned uids[$];
    int unsigned cids[$];
    longint unsigned go_at;
    longint unsigned end_at;
    int unsigned waiting_uid;
    bit delivered;
    bit [1:0] result;
    bit [14:0] status;
    bit [31:0] value;
    string what;

    what = "delete_sq_mailbox_wait";
    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    csh_tb_top.u_fw.stop();
    fill_mailbox(1, what, uids, cids);
    waiting_uid = uids[MBOX_FULL_CMDS - 1];

    sq_lo = csh_tb_top.u_ref.sqs[1].base;
    sq_hi = sq_lo + 64 * 64;
    watch_start();
    csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, CSH_APB_EVT_W1C_MASK);
    csh_tb_top.u_ref.allow_implicit_sq(1);
    csh_tb_top.u_apb.write(CSH_APB_QOP_CTRL, (32'(CSH_APB_QOP_DELETE_SQ) << CSH_APB_QOP_OP_LSB) |
                                             (32'd1 << CSH_APB_QOP_QID_LSB) | (32'h1 << CSH_APB_QOP_GO_LSB));
    go_at = cycle;
    csh_tb_top.u_apb.read(CSH_APB_QOP_STATUS, value);
    if (!value[CSH_APB_QOP_BUSY_LSB])
      tb_error($sformatf("%s: QOP_STATUS %h right after GO at %0d, expected BUSY", what, value, go_at));

    // Firmware holds sixteen entries of the SQ and pops nothing
    hold_firmware(END_DELETE, what, waiting_uid, cids[MBOX_FULL_CMDS - 1], go_at);

    // Firmware pops and completes what it holds until the deletion ends
    serve_until_end(END_DELETE, what, end_at);
    csh_tb_top.u_apb.read(CSH_APB_QOP_STATUS, value);
    result = value[CSH_APB_QOP_RESULT_LSB+:CSH_APB_QOP_RESULT_W];
    if (value[CSH_APB_QOP_BUSY_LSB] || result != CSH_APB_QOP_OK)
      tb_error($sformatf("%s: QOP_STATUS %h after the deletion ended, expected BUSY 0 and RESULT OK", what, value));
    csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, value);
    if (!value[CSH_APB_EVT_QOP_DONE]) tb_error($sformatf("%s: no QOP_DONE event once BUSY fell", what));
    check_served(cids, 1, what, delivered);
    mailbox_stays_empty(what, end_at);

    check_no_posts(go_at, uids, cids, what);
    if (!abort_sq_at.exists(1)) tb_error($sformatf("%s: no abort of kind 1 for SQ 1 after DELETE_SQ at %0d", what, go_at));
    if (sq_ar_at != 0) tb_error($sformatf("%s: read of SQ 1 at %0d, after DELETE_SQ at %0d", what, sq_ar_at, go_at));
    tb_info($sformatf("%s: DELETE_SQ at %0d, abort of kind 1 at %0d, first pop at %0d, waiting CID %0d %s, %0d entries served, last at %0d, end read at %0d, %0d CQ entries or messages seen",
                      what, go_at, abort_sq_at.exists(1) ? abort_sq_at[1] : 0,
                      (served_log.size() != 0) ? served_log[0].at : 0, cids[MBOX_FULL_CMDS - 1],
                      delivered ? $sformatf("in the mailbox by %0d and completed by firmware", refill_at) :
                                  "freed without reaching the mailbox",
                      served_log.size(), (served_log.size() != 0) ? served_log[served_log.size() - 1].at : 0, end_at,
                      posts.size()));
    watch = 1'b0;

    // SQ 1 is gone, so CQ 1 can be deleted, and every context is free
    csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, 32'h1 << CSH_APB_EVT_QOP_DONE);
    csh_tb_top.u_drv.sqs[1].valid = 1'b0;
    csh_tb_top.u_ref.remove_sq(1);
    csh_tb_top.u_corner_tests.forget_open(1);
    csh_tb_top.u_fw.halted = 1'b0;
    fork
      csh_tb_top.u_fw.run();
    join_none
    csh_tb_top.u_drv.delete_cq(1, status);
    if (status != ST_SUCCESS)
      tb_error($sformatf("%s: Delete I/O CQ 1 after the deletion of SQ 1 ended with %s", what, status_name(status)));
    check_contexts_free(what);
    run_after_stop(64'h4400);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "dr43_stop_fetch_landing":  return 1'b1;
      "dr45_stop_held_returns":   return 1'b1;
      "dr46_status_not_recorded": return 1'b1;
      "stop_chunks_moving":       return 1'b1;
      "stop_fetch_drop_reenable": return 1'b1;
      "shutdown_mailbox_full":    return 1'b1;
      "disable_mailbox_full":     return 1'b1;
      "abrupt_mailbox_full":      return 1'b1;
      "delete_sq_mailbox_wait":   return 1'b1;
      default:                    return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      "dr43_stop_fetch_landing":  test_stop_fetch_landing();
      "dr45_stop_held_returns":   test_stop_held_returns();
      "dr46_status_not_recorded": test_status_not_recorded();
      "stop_chunks_moving":       test_stop_chunks_moving();
      "stop_fetch_drop_reenable": test_stop_fetch_drop_reenable();
      "shutdown_mailbox_full":    test_shutdown_mailbox_full();
      "disable_mailbox_full":     test_mailbox_full_stop(1'b0, 64'h4300);
      "abrupt_mailbox_full":      test_mailbox_full_stop(1'b1, 64'h4380);
      "delete_sq_mailbox_wait":   test_delete_sq_mailbox_wait();
      default:                    tb_error($sformatf("stop test %s has no body", name));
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
