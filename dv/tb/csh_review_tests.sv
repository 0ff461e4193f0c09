// ============================================================================
// csh_review_tests.sv
// Top-level tests of per-queue state and data-path review cases
// ============================================================================

`timescale 1ns / 1ps

module csh_review_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task automatic make_pair_checked(input int unsigned qid, input int unsigned size, input int unsigned cqid,
                                   input bit new_cq);
    bit [14:0] status;
    if (new_cq) begin
      csh_tb_top.u_drv.program_vector(cqid, 1'b0);
      csh_tb_top.u_drv.create_cq(cqid, (size < 8) ? 8 : size, cqid, 1'b1, status);
      if (status != ST_SUCCESS) tb_error($sformatf("Create I/O CQ %0d failed with %s", cqid, status_name(status)));
    end
    csh_tb_top.u_drv.create_sq(qid, size, cqid, 0, status);
    if (status != ST_SUCCESS) tb_error($sformatf("Create I/O SQ %0d failed with %s", qid, status_name(status)));
  endtask

  // Keeps the staging ring busy with reads of up to eight entries on one SQ
  task automatic stream_reads(input int unsigned qid, input int unsigned count);
    int unsigned sent;
    traffic_running++;
    sent = 0;
    while (sent < count && !traffic_stop) begin
      for (int unsigned i = 0; i < 8 && sent < count; i++) begin
        int unsigned uid;
        csh_tb_top.u_drv.submit_io(qid, OPC_READ, 2, 64'($urandom % 4000), 0, 0, 0, uid);
        sent++;
      end
      csh_tb_top.u_drv.ring(qid);
    end
    traffic_running--;
  endtask

  // --------------------------------------------------------------------------
  // dr17_sq_head_lag
  // --------------------------------------------------------------------------
  // SQ 7 has two slots and one command at a time, each failing the namespace
  // check, while SQ 5 drains eight-entry fetches. Every CQ entry of SQ 7 must
  // report a head past its own slot, or the host finds SQ 7 full for good.
  task automatic test_dr17();
    bit ok;
    bit [14:0] status;
    bit [63:0] prp1;
    bit [63:0] prp2;

    bring_up(16);
    make_pair_checked(5, 64, 5, 1'b1);
    make_pair_checked(7, 2, 7, 1'b1);
    csh_tb_top.u_be.latency = 200;
    fork
      stream_reads(5, 600);
    join_none

    for (int n = 0; n < 40; n++) begin
      int unsigned uid;
      sqe_t sqe;
      csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 4096, 0, 0, prp1, prp2);
      sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(7), 0, 0, 7, prp1, prp2);
      csh_tb_top.u_drv.submit_sqe(7, sqe, uid);
      csh_tb_top.u_drv.ring(7);
      // The host can submit the next one only once this head has come back
      csh_tb_top.u_drv.wait_done(uid, 20000, ok);
      if (!ok) begin
        tb_error($sformatf("dr17: command %0d on SQ 7 did not complete", n));
        break;
      end
      expect_status(uid, ST_INVALID_NS, "dr17 namespace 0 on SQ 7");
      if (csh_tb_top.u_drv.sq_free(7) == 0)
        tb_error($sformatf("dr17: SQ 7 looks full to the host after command %0d completed", n));
    end
    traffic_stop = 1'b1;
    while (traffic_running != 0) @(posedge csh_tb_top.clk);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr18_cq_release_burst
  // --------------------------------------------------------------------------
  // CQ 1 is left full with many records pending from two SQs. A head
  // doorbell then releases it while SQ 4 drains eight-entry fetches, so the
  // completion engine posts a burst and frees contexts while the fetch unit
  // issues. Every command must complete.
  task automatic test_dr18();
    int unsigned held[$];
    longint unsigned start;
    bit ok;

    bring_up(16);
    make_pair_checked(2, 64, 1, 1'b1);
    make_pair_checked(3, 64, 1, 1'b0);
    make_pair_checked(4, 256, 4, 1'b1);
    csh_tb_top.u_be.latency = 20;

    csh_tb_top.u_drv.hold_cq(1, 1'b1);
    for (int n = 0; n < 96; n++) begin
      int unsigned uid;
      csh_tb_top.u_drv.submit_io(2 + n % 2, OPC_READ, 2, 64'(n) * 2, n % 2, 0, 0, uid);
      held.push_back(uid);
      if (n % 8 == 7) begin
        csh_tb_top.u_drv.ring(2);
        csh_tb_top.u_drv.ring(3);
      end
    end
    csh_tb_top.u_drv.ring(2);
    csh_tb_top.u_drv.ring(3);

    // Wait until CQ 1 is full and the rest wait as pending records
    start = cycle;
    while (csh_tb_top.u_ref.cqs[1].entries < 7 && cycle - start < 200000) @(posedge csh_tb_top.clk);
    repeat (4000) @(posedge csh_tb_top.clk);

    fork
      stream_reads(4, 800);
    join_none
    repeat (300) @(posedge csh_tb_top.clk);
    csh_tb_top.u_drv.hold_cq(1, 1'b0);

    foreach (held[i]) begin
      csh_tb_top.u_drv.wait_done(held[i], 200000, ok);
      if (!ok) begin
        tb_error($sformatf("dr18: held command %0d never completed", i));
        break;
      end
    end
    while (traffic_running != 0) @(posedge csh_tb_top.clk);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // doorbell_cq_delete_race
  // --------------------------------------------------------------------------
  // A head doorbell of 3 for an empty CQ races DELETE_CQ of that CQ, with the
  // GO write from 16 cycles before to 16 cycles after the BAR0 write. The
  // value lies beyond the posted entries, so the doorbell fails in every
  // case: BEYOND while the CQ is still there at the verdict, ABSENT once it
  // is deleted. A doorbell accepted without a report is the fault.
  localparam int unsigned RACE_CQ   = 3;
  localparam int unsigned RACE_HEAD = 3;
  localparam int          RACE_SPAN = 16;

  task automatic cq_delete_race(input longint unsigned base, input int offset, output bit [1:0] reason);
    bit [1:0] result;
    bit [31:0] status;
    bit [31:0] events;
    bit [31:0] info;
    bit [31:0] value;
    bit [31:0] go;
    int unsigned go_ticket;
    int unsigned db_ticket;
    longint unsigned start;
    string what;

    what = $sformatf("doorbell_cq_delete_race, GO %0d cycles after the doorbell", offset);
    reason = CSH_APB_DBERR_ABSENT;
    queue_primitive(CSH_APB_QOP_CREATE_CQ, RACE_CQ, base, 15,
                    (32'(RACE_CQ) << CSH_APB_QOP_IV_LSB) | (32'h1 << CSH_APB_QOP_IEN_LSB), 10000, result);
    if (result != CSH_APB_QOP_OK) tb_error($sformatf("%s: CREATE_CQ returned %0d", what, result));
    clear_event(CSH_APB_EVT_DB_ERR);

    go = (32'(CSH_APB_QOP_DELETE_CQ) << CSH_APB_QOP_OP_LSB) | (32'(RACE_CQ) << CSH_APB_QOP_QID_LSB) |
         (32'h1 << CSH_APB_QOP_GO_LSB);
    if (offset >= 0) begin
      db_ticket = csh_tb_top.u_axil.post(1'b1, cq_head_doorbell(RACE_CQ), RACE_HEAD);
      wait_cycles(offset);
      go_ticket = csh_tb_top.u_apb.post(1'b1, CSH_APB_QOP_CTRL, go);
    end else begin
      go_ticket = csh_tb_top.u_apb.post(1'b1, CSH_APB_QOP_CTRL, go);
      wait_cycles(-offset);
      db_ticket = csh_tb_top.u_axil.post(1'b1, cq_head_doorbell(RACE_CQ), RACE_HEAD);
    end
    while (!csh_tb_top.u_apb.port.done(go_ticket) || !csh_tb_top.u_axil.port.done(db_ticket))
      @(posedge csh_tb_top.clk);
    csh_tb_top.u_apb.port.resp_data.delete(go_ticket);
    csh_tb_top.u_apb.port.resp_code.delete(go_ticket);
    csh_tb_top.u_axil.port.resp_data.delete(db_ticket);
    csh_tb_top.u_axil.port.resp_code.delete(db_ticket);

    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_QOP_STATUS, status);
    while (status[CSH_APB_QOP_BUSY_LSB] && cycle - start < 10000);
    if (status[CSH_APB_QOP_BUSY_LSB] ||
        status[CSH_APB_QOP_RESULT_LSB+:CSH_APB_QOP_RESULT_W] != CSH_APB_QOP_OK)
      tb_error($sformatf("%s: DELETE_CQ status %h", what, status));
    clear_event(CSH_APB_EVT_QOP_DONE);

    // Exactly one capture, for this doorbell
    start = cycle;
    do begin
      csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, events);
      if (!events[CSH_APB_EVT_DB_ERR]) wait_cycles(10);
    end while (!events[CSH_APB_EVT_DB_ERR] && cycle - start < 2000);
    if (!events[CSH_APB_EVT_DB_ERR]) begin
      tb_error($sformatf("%s: head %0d beyond the posted entries was accepted without DB_ERR", what, RACE_HEAD));
      return;
    end
    csh_tb_top.u_apb.read(CSH_APB_DBERR_INFO, info);
    csh_tb_top.u_apb.read(CSH_APB_DBERR_VALUE, value);
    reason = info[CSH_APB_DBERR_REASON_LSB+:CSH_APB_DBERR_REASON_W];
    if (info[CSH_APB_DBERR_QID_LSB+:CSH_APB_DBERR_QID_W] != RACE_CQ || info[CSH_APB_DBERR_SQ_LSB] ||
        info[CSH_APB_DBERR_OVERFLOW_LSB] ||
        (reason != CSH_APB_DBERR_BEYOND && reason != CSH_APB_DBERR_ABSENT))
      tb_error($sformatf("%s: DBERR_INFO %h, expected CQ %0d with BEYOND or ABSENT", what, info, RACE_CQ));
    if (value != RACE_HEAD) tb_error($sformatf("%s: DBERR_VALUE %h", what, value));
    clear_event(CSH_APB_EVT_DB_ERR);
    tb_info($sformatf("%s: %s", what, (reason == CSH_APB_DBERR_BEYOND) ? "BEYOND" : "ABSENT"));
  endtask

  task automatic test_cq_delete_race();
    longint unsigned base;
    int unsigned beyond;
    int unsigned absent;
    int unsigned uids[$];
    bit [1:0] reason;
    bit ok;

    bring_up(16);
    csh_tb_top.u_axil.resp_gap_pct = 0;
    csh_tb_top.u_apb.idle_gap_pct = 0;
    base = csh_tb_top.u_drv.alloc_queue_pages(16 * 16);

    // Queue primitives come from the test, so both writes keep their offset
    csh_tb_top.u_fw.stop();
    beyond = 0;
    absent = 0;
    for (int offset = -RACE_SPAN; offset <= RACE_SPAN; offset++) begin
      cq_delete_race(base, offset, reason);
      if (reason == CSH_APB_DBERR_BEYOND) beyond++;
      else absent++;
    end
    tb_info($sformatf("doorbell_cq_delete_race: %0d BEYOND, %0d ABSENT", beyond, absent));
    if (beyond == 0 || absent == 0)
      tb_error("doorbell_cq_delete_race: the sweep did not reach both outcomes");

    // The CQ created again through the host starts clean
    csh_tb_top.u_fw.halted = 1'b0;
    fork
      csh_tb_top.u_fw.run();
    join_none
    csh_tb_top.u_drv.make_pair(RACE_CQ, 16, 0);
    for (int n = 0; n < 40; n++) begin
      int unsigned uid;
      csh_tb_top.u_drv.submit_io(RACE_CQ, OPC_READ, 2, 64'(n) * 8, n % 4, 0, 0, uid);
      uids.push_back(uid);
      if (n % 4 == 3) csh_tb_top.u_drv.ring(RACE_CQ);
    end
    csh_tb_top.u_drv.ring(RACE_CQ);
    foreach (uids[i]) begin
      csh_tb_top.u_drv.wait_done(uids[i], 100000, ok);
      if (!ok) begin
        tb_error($sformatf("doorbell_cq_delete_race: read %0d on the re-created pair did not complete", i));
        break;
      end
      expect_status(uids[i], ST_SUCCESS, "doorbell_cq_delete_race read on the re-created pair");
    end
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr25_armed_cq_delete
  // --------------------------------------------------------------------------
  // CQ 5 aggregates eight entries or twenty ticks. It is deleted while three
  // entries wait for their timed message, and created again with the same
  // vector. The old arming must send nothing, and the new CQ counts its
  // entries and its time from its own first entry.
  localparam int unsigned ARMED_CQ        = 5;
  localparam int unsigned ARMED_TICK      = 1000;
  localparam int unsigned ARMED_THRESHOLD = 7;
  localparam int unsigned ARMED_TIME      = 20;
  localparam int unsigned ARMED_SLACK     = 400;

  longint unsigned armed_messages[$];
  bit              armed_watch;

  task automatic watch_armed_vector();
    longint unsigned seen;
    seen = csh_tb_top.u_ref.vectors[ARMED_CQ].messages;
    while (armed_watch) begin
      @(posedge csh_tb_top.clk);
      while (csh_tb_top.u_ref.vectors[ARMED_CQ].messages > seen) begin
        armed_messages.push_back(cycle);
        seen++;
      end
    end
  endtask

  task automatic armed_coalescing();
    sqe_t sqe;
    bit [14:0] status;
    bit [31:0] dw0;
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_SET_FEATURES, 0);
    sqe[10] = FID_INT_COALESCING;
    sqe[11] = (ARMED_TIME << 8) | ARMED_THRESHOLD;
    csh_tb_top.u_drv.admin(sqe, status, dw0);
    if (status != ST_SUCCESS) tb_error($sformatf("dr25: Set Features coalescing ended with %s", status_name(status)));
  endtask

  // Reads on the armed pair, returning the cycle of the first CQ entry
  task automatic armed_reads(input int unsigned count, output longint unsigned first_entry);
    int unsigned uids[$];
    longint unsigned posted;
    bit ok;
    posted = csh_tb_top.u_ref.cqs[ARMED_CQ].entries;
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned uid;
      csh_tb_top.u_drv.submit_io(ARMED_CQ, OPC_READ, 2, 64'($urandom % 4000), $urandom % 4, -1, -1, uid);
      uids.push_back(uid);
    end
    csh_tb_top.u_drv.ring(ARMED_CQ);
    while (csh_tb_top.u_ref.cqs[ARMED_CQ].entries == posted) @(posedge csh_tb_top.clk);
    first_entry = cycle;
    foreach (uids[i]) wait_status(uids[i], 40000, ST_SUCCESS, "dr25 read on CQ 5");
  endtask

  task automatic armed_delete();
    bit [14:0] status;
    csh_tb_top.u_drv.delete_sq(ARMED_CQ, status);
    if (status != ST_SUCCESS) tb_error($sformatf("dr25: Delete I/O SQ ended with %s", status_name(status)));
    csh_tb_top.u_drv.delete_cq(ARMED_CQ, status);
    if (status != ST_SUCCESS) tb_error($sformatf("dr25: Delete I/O CQ ended with %s", status_name(status)));
    // The deletion clears the count, so these entries are never signalled
    csh_tb_top.u_ref.vectors[ARMED_CQ].owed = 0;
  endtask

  task automatic armed_create();
    bit [14:0] status;
    csh_tb_top.u_drv.create_cq(ARMED_CQ, 16, ARMED_CQ, 1'b1, status);
    if (status != ST_SUCCESS) tb_error($sformatf("dr25: Create I/O CQ ended with %s", status_name(status)));
    csh_tb_top.u_drv.create_sq(ARMED_CQ, 16, ARMED_CQ, 0, status);
    if (status != ST_SUCCESS) tb_error($sformatf("dr25: Create I/O SQ ended with %s", status_name(status)));
    armed_coalescing();
  endtask

  function automatic void expect_no_message(input string what);
    if (armed_messages.size() != 0)
      tb_error($sformatf("dr25: vector %0d message at cycle %0d %s", ARMED_CQ, armed_messages[0], what));
    armed_messages.delete();
  endfunction

  // Five entries on a fresh CQ stay below the threshold, so the one message
  // is the timed one, counted from the first of them
  task automatic expect_fresh_timer(input string what);
    longint unsigned first_entry;
    longint unsigned earliest;
    longint unsigned latest;
    armed_messages.delete();
    armed_reads(5, first_entry);
    earliest = first_entry + (ARMED_TIME - 1) * ARMED_TICK - ARMED_SLACK;
    latest = first_entry + ARMED_TIME * ARMED_TICK + 33 + ARMED_SLACK;
    while (cycle < latest + 2 * ARMED_TICK) @(posedge csh_tb_top.clk);
    if (armed_messages.size() != 1)
      tb_error($sformatf("dr25: %s: %0d messages on vector %0d for five entries from cycle %0d, expected one timed message",
                         what, armed_messages.size(), ARMED_CQ, first_entry));
    else if (armed_messages[0] < earliest || armed_messages[0] > latest)
      tb_error($sformatf("dr25: %s: timed message at cycle %0d, expected %0d to %0d from the first entry at %0d",
                         what, armed_messages[0], earliest, latest, first_entry));
    else
      tb_info($sformatf("dr25: %s: timed message %0d cycles after the first entry", what,
                        armed_messages[0] - first_entry));
    armed_messages.delete();
  endtask

  task automatic test_dr25();
    longint unsigned armed_at;
    longint unsigned deadline;
    longint unsigned first_entry;
    longint unsigned start;

    bring_up(16);
    csh_tb_top.u_ref.msix_aggregated = 1'b1;
    csh_tb_top.u_host_mem.ready_gap_pct = 20;
    csh_tb_top.u_host_mem.valid_gap_pct = 20;
    csh_tb_top.u_buf_mem.ready_gap_pct = 20;
    csh_tb_top.u_buf_mem.valid_gap_pct = 20;
    csh_tb_top.u_be.latency = 40;
    csh_tb_top.u_be.cmd_gap_pct = 20;
    csh_tb_top.u_be.slot_gap_pct = 20;
    csh_tb_top.u_be.chunk_gap_pct = 20;
    csh_tb_top.u_be.done_gap_pct = 20;
    csh_tb_top.u_axil.skew_pct = 20;
    csh_tb_top.u_axil.resp_gap_pct = 20;
    csh_tb_top.u_apb.idle_gap_pct = 20;
    csh_tb_top.u_apb.write(CSH_APB_AGG_TICK, ARMED_TICK);
    csh_tb_top.u_drv.program_vector(ARMED_CQ, 1'b0);
    armed_create();
    armed_watch = 1'b1;
    fork
      watch_armed_vector();
    join_none

    // Armed CQ deleted, its old deadline passing while it is absent
    armed_reads(3, armed_at);
    deadline = armed_at + ARMED_TIME * ARMED_TICK + 33;
    expect_no_message("below the threshold and before the time");
    armed_delete();
    if (cycle + ARMED_TICK + ARMED_SLACK > deadline)
      tb_error($sformatf("dr25: deletion ended at cycle %0d, too close to the deadline %0d of the armed CQ", cycle,
                         deadline));
    while (cycle < deadline + 2 * ARMED_TICK) @(posedge csh_tb_top.clk);
    expect_no_message("after its CQ was deleted");
    armed_create();
    expect_fresh_timer("CQ created after the old deadline");

    // Armed CQ deleted and created again before its old deadline
    armed_reads(3, armed_at);
    deadline = armed_at + ARMED_TIME * ARMED_TICK + 33;
    expect_no_message("below the threshold and before the time");
    armed_delete();
    expect_no_message("while its CQ was deleted");
    armed_create();
    start = cycle;
    if (start + ARMED_SLACK > armed_at + (ARMED_TIME - 1) * ARMED_TICK)
      tb_error($sformatf("dr25: CQ created again at cycle %0d, after the old deadline of the entry at %0d", start,
                         armed_at));
    if (start < armed_at + ARMED_TICK + ARMED_SLACK)
      tb_error($sformatf("dr25: CQ created again at cycle %0d, too soon after the entry at %0d to tell the deadlines apart",
                         start, armed_at));
    expect_no_message("before the re-created CQ had an entry");
    expect_fresh_timer("CQ created before the old deadline");

    // Traffic goes on, eight entries reaching the threshold
    armed_reads(8, first_entry);
    start = cycle;
    while (armed_messages.size() == 0 && cycle - start < 4 * ARMED_TICK) @(posedge csh_tb_top.clk);
    if (armed_messages.size() != 1 || armed_messages[0] > first_entry + (ARMED_TIME - 1) * ARMED_TICK)
      tb_error($sformatf("dr25: eight entries from cycle %0d gave %0d messages, expected one at the threshold",
                         first_entry, armed_messages.size()));
    armed_watch = 1'b0;
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr33 cases: data after a recorded error
  // --------------------------------------------------------------------------
  // A Read or Write of three chunks on SQ 1 takes the pages of chunks 1 and 2
  // from a PRP list. With a host read latency of 320 cycles both chunks wait
  // for the list while an error or abort is recorded for the command. Once the
  // list arrives they must move nothing: no buffer or host burst, no byte in
  // their host pages or buffer slots.
  localparam int unsigned DR33_CHUNKS       = 3;
  localparam int unsigned DR33_LIST_LATENCY = 320;
  localparam int unsigned DR33_MARGIN       = 64;
  localparam int unsigned DR33_ABORT_SLOT   = 3;
  localparam bit [7:0]    DR33_MARK         = 8'hC5;
  localparam bit [1:0]    DR33_SLVERR       = 2'b10;

  bit              dr33_watch;
  int unsigned     dr33_sqid;
  int unsigned     dr33_cid;
  int              dr33_ctx;
  bit              dr33_fail_slot0;
  bit              dr33_mark_slots;
  longint unsigned dr33_list_page;
  longint unsigned dr33_pages[DR33_CHUNKS];
  bit              dr33_list_open[32];
  longint unsigned dr33_list_ar_at;
  longint unsigned dr33_list_r_at;
  longint unsigned dr33_done_at;
  bit [31:0]       dr33_slot_addr[DR33_CHUNKS];
  longint unsigned dr33_slot_at[DR33_CHUNKS];
  longint unsigned dr33_back_at[DR33_CHUNKS];
  bit              dr33_back_err[DR33_CHUNKS];
  int unsigned     dr33_slot_changed[DR33_CHUNKS];
  int unsigned     dr33_buf_ar[DR33_CHUNKS];
  int unsigned     dr33_buf_aw[DR33_CHUNKS];
  int unsigned     dr33_host_ar[DR33_CHUNKS];
  int unsigned     dr33_host_aw[DR33_CHUNKS];
  longint unsigned dr33_first_ar_at[DR33_CHUNKS];
  longint unsigned dr33_last_ar_at[DR33_CHUNKS];

  // Stop cases. A disable or an abrupt shutdown marks every command in the
  // cycle after its sequence starts, and the CC write takes effect before its
  // B response. No burst of the command may therefore start 9 or more cycles
  // after the first cycle of that response.
  localparam int unsigned DR33_STOP_WINDOW = 9;
  localparam int unsigned DR33_LIST_DELAY  = 400;
  localparam int unsigned DR33_STOP_LIMIT  = 40000;
  localparam int unsigned DR33_ABORT_LIMIT = 2000;

  bit              dr33_stop_armed;
  bit              dr33_stop_taken;
  longint unsigned dr33_stop_aw_at;
  longint unsigned dr33_stop_b_at;
  longint unsigned dr33_abort_at;
  bit [1:0]        dr33_abort_kind;
  bit [15:0]       dr33_abort_seq;
  int unsigned     dr33_late_starts;
  int unsigned     dr33_near_starts;
  longint unsigned dr33_late_at;
  longint unsigned dr33_late_addr;
  bit              dr33_late_buffer;
  int unsigned     dr33_stop_writes;
  bit              dr33_host_ar_held;
  bit              dr33_buf_ar_held;

  function automatic int dr33_slot_chunk(bit [31:0] addr);
    for (int k = 0; k < DR33_CHUNKS; k++)
      if (dr33_slot_at[k] != 0 && dr33_slot_addr[k][31:12] == addr[31:12]) return k;
    return -1;
  endfunction

  function automatic int dr33_page_chunk(longint unsigned addr);
    for (int k = 0; k < DR33_CHUNKS; k++) if (dr33_pages[k] == addr >> 12) return k;
    return -1;
  endfunction

  function automatic void dr33_note_ar(int k);
    if (dr33_first_ar_at[k] == 0) dr33_first_ar_at[k] = cycle;
    dr33_last_ar_at[k] = cycle;
  endfunction

  function automatic void dr33_note_start(bit buffer_port, longint unsigned addr);
    if (dr33_stop_b_at == 0) return;
    if (cycle < dr33_stop_b_at + DR33_STOP_WINDOW) begin
      dr33_near_starts++;
      return;
    end
    if (dr33_late_starts == 0) begin
      dr33_late_at = cycle;
      dr33_late_addr = addr;
      dr33_late_buffer = buffer_port;
    end
    dr33_late_starts++;
  endfunction

  function automatic int unsigned dr33_unmarked(bit [31:0] addr);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < CHUNK_BYTES; i++)
      if (csh_tb_top.buf_store.read_byte(addr + i) != DR33_MARK) count++;
    return count;
  endfunction

  always @(posedge csh_tb_top.clk) begin
    if (dr33_watch && csh_tb_top.rst_n) begin
      int k;

      // Back-end channels of the watched command
      if (csh_tb_top.be_cmd_valid && csh_tb_top.be_cmd_ready && csh_tb_top.be_cmd_sqid == dr33_sqid &&
          csh_tb_top.be_cmd_cid == dr33_cid)
        dr33_ctx = csh_tb_top.be_cmd_ctx;
      if (csh_tb_top.be_slot_valid && csh_tb_top.be_slot_ready && int'(csh_tb_top.be_slot_ctx) == dr33_ctx &&
          csh_tb_top.be_slot_chunk < DR33_CHUNKS) begin
        k = csh_tb_top.be_slot_chunk;
        dr33_slot_addr[k] = csh_tb_top.be_slot_addr;
        dr33_slot_at[k] = cycle;
        // The slot is taken before any burst of its chunk, so the error or mark is in place first
        if (k == 0 && dr33_fail_slot0)
          csh_tb_top.u_buf_mem.add_error(dr33_slot_addr[k], dr33_slot_addr[k] + CHUNK_BYTES - 1, DR33_SLVERR, 1'b1,
                                         1'b0);
        if (k != 0 && dr33_mark_slots) csh_tb_top.buf_store.fill(dr33_slot_addr[k], CHUNK_BYTES, DR33_MARK);
      end
      if (csh_tb_top.be_chunk_valid && csh_tb_top.be_chunk_ready && int'(csh_tb_top.be_chunk_ctx) == dr33_ctx &&
          csh_tb_top.be_chunk_chunk < DR33_CHUNKS) begin
        k = csh_tb_top.be_chunk_chunk;
        dr33_back_at[k] = cycle;
        dr33_back_err[k] = csh_tb_top.be_chunk_err;
        if (k != 0 && dr33_mark_slots) dr33_slot_changed[k] = dr33_unmarked(csh_tb_top.be_chunk_addr);
      end
      if (csh_tb_top.be_done_valid && csh_tb_top.be_done_ready && int'(csh_tb_top.be_done_ctx) == dr33_ctx &&
          dr33_done_at == 0)
        dr33_done_at = cycle;

      // Buffer bursts into the slots
      if (csh_tb_top.m_axi_buf_arvalid && csh_tb_top.m_axi_buf_arready) begin
        k = dr33_slot_chunk(csh_tb_top.m_axi_buf_araddr);
        if (k >= 0) begin
          dr33_buf_ar[k]++;
          dr33_note_ar(k);
        end
      end
      if (csh_tb_top.m_axi_buf_awvalid && csh_tb_top.m_axi_buf_awready) begin
        k = dr33_slot_chunk(csh_tb_top.m_axi_buf_awaddr);
        if (k >= 0) dr33_buf_aw[k]++;
      end

      // Host bursts on the list and data pages
      if (csh_tb_top.m_axi_host_arvalid && csh_tb_top.m_axi_host_arready) begin
        if ((csh_tb_top.m_axi_host_araddr >> 12) == dr33_list_page) begin
          dr33_list_open[csh_tb_top.m_axi_host_arid] = 1'b1;
          if (dr33_list_ar_at == 0) dr33_list_ar_at = cycle;
        end
        k = dr33_page_chunk(csh_tb_top.m_axi_host_araddr);
        if (k >= 0) begin
          dr33_host_ar[k]++;
          dr33_note_ar(k);
        end
      end
      if (csh_tb_top.m_axi_host_rvalid && csh_tb_top.m_axi_host_rready && csh_tb_top.m_axi_host_rlast &&
          dr33_list_open[csh_tb_top.m_axi_host_rid]) begin
        dr33_list_open[csh_tb_top.m_axi_host_rid] = 1'b0;
        if (dr33_list_r_at == 0) dr33_list_r_at = cycle;
      end
      if (csh_tb_top.m_axi_host_awvalid && csh_tb_top.m_axi_host_awready) begin
        k = dr33_page_chunk(csh_tb_top.m_axi_host_awaddr);
        if (k >= 0) dr33_host_aw[k]++;
      end

      // Stop write and the abort that follows it
      if (dr33_stop_armed && csh_tb_top.s_axil_awvalid && csh_tb_top.s_axil_awready &&
          csh_tb_top.s_axil_awaddr[13:2] == BAR_CC[13:2] && !dr33_stop_taken) begin
        dr33_stop_taken = 1'b1;
        dr33_stop_aw_at = cycle;
      end
      if (dr33_stop_taken && dr33_stop_b_at == 0 && csh_tb_top.s_axil_bvalid) dr33_stop_b_at = cycle;
      if (dr33_stop_taken && dr33_abort_at == 0 && csh_tb_top.be_abort_valid && csh_tb_top.be_abort_ready) begin
        dr33_abort_at = cycle;
        dr33_abort_kind = csh_tb_top.be_abort_kind;
        dr33_abort_seq = csh_tb_top.be_abort_seq;
      end

      // Burst starts and write bursts of the command after the stop
      if (csh_tb_top.m_axi_host_arvalid && !dr33_host_ar_held &&
          ((csh_tb_top.m_axi_host_araddr >> 12) == dr33_list_page || dr33_page_chunk(csh_tb_top.m_axi_host_araddr) >= 0))
        dr33_note_start(1'b0, csh_tb_top.m_axi_host_araddr);
      if (csh_tb_top.m_axi_buf_arvalid && !dr33_buf_ar_held && dr33_slot_chunk(csh_tb_top.m_axi_buf_araddr) >= 0)
        dr33_note_start(1'b1, 64'(csh_tb_top.m_axi_buf_araddr));
      dr33_host_ar_held = csh_tb_top.m_axi_host_arvalid && !csh_tb_top.m_axi_host_arready;
      dr33_buf_ar_held = csh_tb_top.m_axi_buf_arvalid && !csh_tb_top.m_axi_buf_arready;
      if (dr33_stop_taken && csh_tb_top.m_axi_host_awvalid && csh_tb_top.m_axi_host_awready &&
          dr33_page_chunk(csh_tb_top.m_axi_host_awaddr) >= 0)
        dr33_stop_writes++;
      if (dr33_stop_taken && csh_tb_top.m_axi_buf_awvalid && csh_tb_top.m_axi_buf_awready &&
          dr33_slot_chunk(csh_tb_top.m_axi_buf_awaddr) >= 0)
        dr33_stop_writes++;
    end
  end

  task automatic dr33_start();
    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 16, 0);
    csh_tb_top.u_be.latency = 20;
    csh_tb_top.u_be.shuffle = 1'b0;
    csh_tb_top.u_host_mem.read_latency = DR33_LIST_LATENCY;
  endtask

  // Chunk 0 lies in the PRP1 page, chunks 1 and 2 in list entries 0 and 1
  task automatic dr33_submit(input bit [7:0] opcode, input longint unsigned slba, output int unsigned uid);
    bit [63:0] prp1;
    bit [63:0] prp2;

    csh_tb_top.u_drv.submit_io(1, opcode, 2, slba, DR33_CHUNKS - 1, 0, 0, uid);
    prp1 = {csh_tb_top.u_ref.commands[uid].sqe[7], csh_tb_top.u_ref.commands[uid].sqe[6]};
    prp2 = {csh_tb_top.u_ref.commands[uid].sqe[9], csh_tb_top.u_ref.commands[uid].sqe[8]};
    dr33_list_page = prp2 >> 12;
    dr33_pages[0] = prp1 >> 12;
    for (int k = 1; k < DR33_CHUNKS; k++) dr33_pages[k] = csh_tb_top.u_host_mem.read_qword(prp2 + 64'(8 * (k - 1))) >> 12;
    if (opcode == OPC_READ)
      for (int k = 1; k < DR33_CHUNKS; k++) csh_tb_top.u_host_mem.fill(dr33_pages[k] << 12, PAGE_BYTES, DR33_MARK);

    dr33_sqid = 1;
    dr33_cid = csh_tb_top.u_drv.results[uid].cid;
    dr33_ctx = -1;
    dr33_mark_slots = opcode == OPC_WRITE;
    dr33_list_ar_at = 0;
    dr33_list_r_at = 0;
    dr33_done_at = 0;
    foreach (dr33_list_open[i]) dr33_list_open[i] = 1'b0;
    for (int k = 0; k < DR33_CHUNKS; k++) begin
      dr33_slot_at[k] = 0;
      dr33_back_at[k] = 0;
      dr33_back_err[k] = 1'b0;
      dr33_slot_changed[k] = 0;
      dr33_buf_ar[k] = 0;
      dr33_buf_aw[k] = 0;
      dr33_host_ar[k] = 0;
      dr33_host_aw[k] = 0;
      dr33_first_ar_at[k] = 0;
      dr33_last_ar_at[k] = 0;
    end
    dr33_stop_armed = 1'b0;
    dr33_stop_taken = 1'b0;
    dr33_stop_b_at = 0;
    dr33_abort_at = 0;
    dr33_late_starts = 0;
    dr33_near_starts = 0;
    dr33_stop_writes = 0;
    dr33_host_ar_held = 1'b0;
    dr33_buf_ar_held = 1'b0;
    dr33_watch = 1'b1;
  endtask

  // Both list chunks have their slot and wait for the list read
  task automatic dr33_wait_list(input string what);
    longint unsigned start;
    start = cycle;
    while ((dr33_slot_at[DR33_CHUNKS-1] == 0 || dr33_list_ar_at == 0) && cycle - start < 20000)
      @(posedge csh_tb_top.clk);
    if (dr33_list_r_at != 0 || dr33_list_ar_at == 0)
      tb_error($sformatf("%s: the list read is not outstanding once the slots are taken (AR at %0d, RLAST at %0d)", what,
                         dr33_list_ar_at, dr33_list_r_at));
  endtask

  // The list chunks moved nothing and came back flagged
  task automatic dr33_expect_still(input string what);
    for (int k = 1; k < DR33_CHUNKS; k++) begin
      int unsigned changed;
      if (dr33_slot_at[k] == 0) begin
        tb_error($sformatf("%s: chunk %0d never got its slot", what, k));
        continue;
      end
      if (dr33_back_at[k] == 0) tb_error($sformatf("%s: chunk %0d never came back", what, k));
      else if (!dr33_back_err[k]) tb_error($sformatf("%s: chunk %0d came back without be_chunk_err", what, k));
      if (dr33_buf_ar[k] != 0 || dr33_buf_aw[k] != 0 || dr33_host_ar[k] != 0 || dr33_host_aw[k] != 0)
        tb_error($sformatf("%s: chunk %0d moved data after the error, %0d buffer AR, %0d buffer AW, %0d host AR, %0d host AW",
                           what, k, dr33_buf_ar[k], dr33_buf_aw[k], dr33_host_ar[k], dr33_host_aw[k]));
      if (dr33_mark_slots && dr33_slot_changed[k] != 0)
        tb_error($sformatf("%s: %0d bytes of the slot of chunk %0d at %h were written", what, dr33_slot_changed[k], k,
                           dr33_slot_addr[k]));
      if (!dr33_mark_slots) begin
        changed = 0;
        for (int unsigned i = 0; i < PAGE_BYTES; i++)
          if (csh_tb_top.u_host_mem.read_byte((dr33_pages[k] << 12) + i) != DR33_MARK) changed++;
        if (changed != 0)
          tb_error($sformatf("%s: %0d bytes of the host page of chunk %0d at %h were written", what, changed, k,
                             dr33_pages[k] << 12));
      end
    end
    tb_info($sformatf("%s: list read at %0d to %0d, slots at %0d, %0d and %0d, chunks back at %0d (err %0d), %0d and %0d, done at %0d",
                      what, dr33_list_ar_at, dr33_list_r_at, dr33_slot_at[0], dr33_slot_at[1], dr33_slot_at[2],
                      dr33_back_at[0], dr33_back_err[0], dr33_back_at[1], dr33_back_at[2], dr33_done_at));
    tb_info($sformatf("%s: chunk 0 moved %0d bursts with AR from %0d to %0d", what,
                      dr33_buf_ar[0] + dr33_host_ar[0], dr33_first_ar_at[0], dr33_last_ar_at[0]));
  endtask

  // One CQ entry for the command, none after it
  task automatic dr33_expect_one_entry(input longint unsigned entries_before, input string what);
    wait_cycles(2000);
    if (csh_tb_top.u_ref.cqs[1].entries != entries_before + 1)
      tb_error($sformatf("%s: %0d CQ entries for one command", what, csh_tb_top.u_ref.cqs[1].entries - entries_before));
  endtask

  // The done checkpoint falls after the abort and well before the list data
  task automatic dr33_expect_checkpoint(input longint unsigned from, input string what);
    if (dr33_done_at <= from || dr33_list_r_at == 0 || dr33_done_at + DR33_MARGIN > dr33_list_r_at)
      tb_error($sformatf("%s: done at %0d, expected after %0d and %0d cycles before the list data at %0d", what,
                         dr33_done_at, from, DR33_MARGIN, dr33_list_r_at));
    else
      tb_info($sformatf("%s: done at %0d, %0d cycles after %0d and %0d cycles before the list data", what,
                        dr33_done_at, dr33_done_at - from, from, dr33_list_r_at - dr33_done_at));
  endtask

  // --------------------------------------------------------------------------
  // dr33_list_wait_buf_error
  // --------------------------------------------------------------------------
  // Chunk 0 of a Read gets SLVERR on its buffer read while chunks 1 and 2
  // wait for the list. The command completes once with Internal Error.
  task automatic test_dr33_buf_error();
    int unsigned uid;
    longint unsigned entries_before;
    string what;

    what = "dr33_list_wait_buf_error";
    dr33_start();
    entries_before = csh_tb_top.u_ref.cqs[1].entries;
    dr33_submit(OPC_READ, 64'h1000, uid);
    csh_tb_top.u_ref.expect_status(uid, ST_INTERNAL_ERROR);
    dr33_fail_slot0 = 1'b1;
    csh_tb_top.u_drv.ring(1);
    dr33_wait_list(what);
    wait_status(uid, 40000, ST_INTERNAL_ERROR, what);

    if (dr33_back_at[0] == 0 || !dr33_back_err[0] || dr33_list_r_at < dr33_back_at[0] + DR33_MARGIN)
      tb_error($sformatf("%s: chunk 0 back at %0d with be_chunk_err %0d, list data at %0d, the case is not reached",
                         what, dr33_back_at[0], dr33_back_err[0], dr33_list_r_at));
    dr33_expect_still(what);
    dr33_expect_one_entry(entries_before, what);
    dr33_watch = 1'b0;
    csh_tb_top.u_buf_mem.clear_errors();
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr33_list_wait_delete_sq
  // --------------------------------------------------------------------------
  // Firmware deletes SQ 1 while the chunks wait for the list. The back end
  // withholds be_done until an abort hits the command, so its done follows
  // the abort of kind 1 at once, and that done is the checkpoint that marks
  // the command. Section 10.5 allows one CQ entry with any status or none.
  task automatic test_dr33_delete_sq();
    int unsigned uid;
    longint unsigned entries_before;
    longint unsigned go_at;
    longint unsigned start;
    bit [31:0] status;
    string what;

    what = "dr33_list_wait_delete_sq";
    dr33_start();
    entries_before = csh_tb_top.u_ref.cqs[1].entries;
    dr33_submit(OPC_READ, 64'h1100, uid);
    csh_tb_top.u_ref.allow_any_status(uid);
    csh_tb_top.u_be.hold_done = 1'b1;
    csh_tb_top.u_drv.ring(1);
    dr33_wait_list(what);

    csh_tb_top.u_ref.allow_implicit_sq(1);
    csh_tb_top.u_apb.write(CSH_APB_QOP_CTRL, (32'(CSH_APB_QOP_DELETE_SQ) << CSH_APB_QOP_OP_LSB) |
                                             (32'd1 << CSH_APB_QOP_QID_LSB) | (32'h1 << CSH_APB_QOP_GO_LSB));
    go_at = cycle;
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_QOP_STATUS, status);
    while (status[CSH_APB_QOP_BUSY_LSB] && cycle - start < 40000);
    if (status[CSH_APB_QOP_BUSY_LSB] || status[CSH_APB_QOP_RESULT_LSB+:CSH_APB_QOP_RESULT_W] != CSH_APB_QOP_OK)
      tb_error($sformatf("%s: DELETE_SQ status %h", what, status));
    else
      tb_info($sformatf("%s: DELETE_SQ from %0d ended by %0d", what, go_at, cycle));
    clear_event(CSH_APB_EVT_QOP_DONE);
    csh_tb_top.u_drv.sqs[1].valid = 1'b0;

    dr33_expect_checkpoint(go_at, what);
    dr33_expect_still(what);
    wait_cycles(2000);
    csh_tb_top.u_ref.remove_sq(1);
    if (csh_tb_top.u_ref.cqs[1].entries > entries_before + 1)
      tb_error($sformatf("%s: %0d CQ entries for one command", what, csh_tb_top.u_ref.cqs[1].entries - entries_before));
    if (csh_tb_top.u_ref.is_complete(uid))
      tb_info($sformatf("%s: one CQ entry with status %04h", what, csh_tb_top.u_ref.commands[uid].seen_status));
    else
      tb_info($sformatf("%s: freed without a CQ entry", what));
    if (!csh_tb_top.u_ref.is_complete(uid)) csh_tb_top.u_corner_tests.forget_command(uid);
    csh_tb_top.u_be.hold_done = 1'b0;
    dr33_watch = 1'b0;
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr33_list_wait_abort
  // --------------------------------------------------------------------------
  // An abort slot is armed for the Read while its chunks wait for the list.
  // The back end withholds be_done until an abort hits the command, so its
  // done follows the abort of kind 0 at once, and that done is the
  // checkpoint that marks the command.
  task automatic test_dr33_abort();
    int unsigned uid;
    longint unsigned entries_before;
    longint unsigned arm_at;
    bit [11:0] base;
    bit [31:0] state;
    string what;

    what = "dr33_list_wait_abort";
    dr33_start();
    entries_before = csh_tb_top.u_ref.cqs[1].entries;
    dr33_submit(OPC_READ, 64'h1200, uid);
    csh_tb_top.u_ref.expect_status(uid, ST_ABORT_REQUESTED);
    csh_tb_top.u_be.hold_done = 1'b1;
    csh_tb_top.u_drv.ring(1);
    dr33_wait_list(what);

    // Any number from 1 to 32767 after the command's own matches it
    base = CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * DR33_ABORT_SLOT);
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_ID, (32'd1 << CSH_APB_ABT_SQID_LSB) |
                                                  (32'(dr33_cid) << CSH_APB_ABT_CID_LSB));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_SEQ, 32'(csh_tb_top.u_ref.commands[uid].be_seq + 16'd1));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_ARM_LSB);
    arm_at = cycle;
    wait_status(uid, 40000, ST_ABORT_REQUESTED, what);

    dr33_expect_checkpoint(arm_at, what);
    dr33_expect_still(what);
    dr33_expect_one_entry(entries_before, what);
    csh_tb_top.u_apb.read(base + CSH_APB_ABT_STATE, state);
    if (state[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W] != CSH_APB_ABT_ABORTED)
      tb_error($sformatf("%s: abort slot %0d in state %0d, expected ABORTED", what, DR33_ABORT_SLOT,
                         state[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W]));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_DISARM_LSB);
    csh_tb_top.u_be.hold_done = 1'b0;
    dr33_watch = 1'b0;
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr33_write_list_wait_error
  // --------------------------------------------------------------------------
  // Chunk 0 of a Write gets SLVERR on its host data reads. The list read is
  // held 400 cycles longer, so chunks 1 and 2 get their entries well after
  // chunk 0 came back flagged. Their slots, filled with a mark at handoff,
  // must be unchanged when they come back.
  task automatic test_dr33_write_error();
    int unsigned uid;
    longint unsigned entries_before;
    longint unsigned list_base;
    longint unsigned data_base;
    string what;

    what = "dr33_write_list_wait_error";
    dr33_start();
    entries_before = csh_tb_top.u_ref.cqs[1].entries;
    dr33_submit(OPC_WRITE, 64'h3_E000, uid);
    csh_tb_top.u_ref.expect_status(uid, ST_DATA_XFER_ERROR);
    list_base = dr33_list_page << 12;
    data_base = dr33_pages[0] << 12;
    csh_tb_top.u_host_mem.add_error(data_base, data_base + PAGE_BYTES - 1, DR33_SLVERR, 1'b1, 1'b0);
    csh_tb_top.u_host_mem.add_delay(list_base, list_base + PAGE_BYTES - 1, 400);
    csh_tb_top.u_drv.ring(1);
    dr33_wait_list(what);
    wait_status(uid, 40000, ST_DATA_XFER_ERROR, what);

    if (dr33_back_at[0] == 0 || !dr33_back_err[0] || dr33_list_r_at < dr33_back_at[0] + DR33_MARGIN)
      tb_error($sformatf("%s: chunk 0 back at %0d with be_chunk_err %0d, list data at %0d, the case is not reached",
                         what, dr33_back_at[0], dr33_back_err[0], dr33_list_r_at));
    dr33_expect_still(what);
    dr33_expect_one_entry(entries_before, what);
    dr33_watch = 1'b0;
    csh_tb_top.u_host_mem.clear_errors();
    csh_tb_top.u_host_mem.clear_delays();
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr33 stop cases
  // --------------------------------------------------------------------------
  // Each test runs rounds of one command on a fresh enable. The list read is
  // held 400 cycles longer, and the back end has sent be_done before the
  // stop, so no checkpoint but the chunk returns is left and only the stop
  // itself can keep chunks 1 and 2 from moving. Round 0 stops as soon as chunk
  // 0 is back, about 570 cycles before the list lands. The next rounds issue
  // the CC write from 3 to 63 cycles before the list lands, so the window is
  // met only if the stop takes effect within it. The last rounds issue it 3
  // to 57 cycles after the list landed, while chunks 1 and 2 move, so bursts
  // started before the window must complete and none may start after it.
  // Each round uses another context.
  localparam int unsigned DR33_LEAD_STEP   = 3;
  localparam int unsigned DR33_WAIT_ROUNDS = 21;
  localparam int unsigned DR33_LAG_STEP    = 6;
  localparam int unsigned DR33_MOVE_ROUNDS = 10;

  longint unsigned dr33_list_latency;
  int unsigned     dr33_tight_rounds;
  int unsigned     dr33_near_total;

  task automatic dr33_expect_event(input int bit_index, input longint unsigned count_before, input string what);
    longint unsigned start;
    start = cycle;
    while (csh_tb_top.u_fw.events_seen[bit_index] == count_before && cycle - start < 5000) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_fw.events_seen[bit_index] == count_before)
      tb_error($sformatf("%s: event bit %0d not raised", what, bit_index));
  endtask

  // The CC write of the stop, with the monitor armed for its B response
  task automatic dr33_stop_write(input bit [31:0] value, input string what);
    longint unsigned start;

    dr33_stop_armed = 1'b1;
    csh_tb_top.u_axil.write(BAR_CC, value);
    dr33_stop_armed = 1'b0;
    if (dr33_stop_b_at == 0) tb_error($sformatf("%s: no B response seen for the CC write", what));

    start = cycle;
    while (dr33_abort_at == 0 && cycle - start < DR33_ABORT_LIMIT) @(posedge csh_tb_top.clk);
    if (dr33_abort_at == 0) tb_error($sformatf("%s: no be_abort within %0d cycles of the CC write", what, DR33_ABORT_LIMIT));
  endtask

  // Polls CSTS until RDY reads 0. RDY must stay 1 while the list read is out,
  // because the disable ends only once no host transfer is outstanding.
  task automatic dr33_poll_disable(input bit [1:0] shst, input bit list_waits, input string what);
    bit [31:0] csts;
    longint unsigned start;
    int unsigned waiting_reads;

    start = cycle;
    waiting_reads = 0;
    do begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[0] && dr33_list_r_at == 0) waiting_reads++;
      if (!csts[0] && (dr33_list_r_at == 0 || dr33_back_at[1] == 0 || dr33_back_at[2] == 0))
        tb_error($sformatf("%s: CSTS.RDY reads 0 before the list read landed and chunks 1 and 2 came back", what));
      if (csts[3:2] != shst) tb_error($sformatf("%s: CSTS.SHST %b during the disable, expected %b", what, csts[3:2], shst));
    end while (csts[0] && cycle - start < DR33_STOP_LIMIT);
    if (csts[0]) begin
      tb_error($sformatf("%s: CSTS.RDY still 1 %0d cycles after CC.EN was cleared (%s)", what, cycle - start,
                         csh_tb_top.u_corner_tests.port_state()));
      return;
    end
    if (!csh_tb_top.u_corner_tests.ports_idle())
      tb_error($sformatf("%s: CSTS.RDY read 0 with transfers open (%s)", what, csh_tb_top.u_corner_tests.port_state()));
    if (csts[1]) tb_error($sformatf("%s: CSTS.CFS set after the disable (CSTS %h)", what, csts));
    if (list_waits && waiting_reads == 0)
      tb_error($sformatf("%s: no CSTS read while the list read was outstanding, the case is not reached", what));

    // From here until the next enable the block issues no host access
    csh_tb_top.u_corner_tests.host_quiet = 1'b1;
    csh_tb_top.u_corner_tests.host_quiet_reported = 1'b0;
    if (list_waits)
      tb_info($sformatf("%s: CSTS.RDY read 0 %0d cycles after CC.EN was cleared, %0d reads with RDY 1 while the list read was out",
                        what, cycle - start, waiting_reads));
  endtask

  // Polls CSTS through an abrupt shutdown. SHST must read 01b until the drain
  // has ended and 10b after it, with RDY held at 1.
  task automatic dr33_poll_shutdown(input bit list_waits, input string what);
    bit [31:0] csts;
    longint unsigned start;
    int unsigned waiting_reads;

    start = cycle;
    waiting_reads = 0;
    do begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[3:2] == 2'b01 && dr33_list_r_at == 0) waiting_reads++;
      if (csts[0] !== 1'b1 || csts[1])
        tb_error($sformatf("%s: CSTS %h during the abrupt shutdown, expected RDY 1 and CFS 0", what, csts));
      if (csts[3:2] == 2'b10 && (dr33_list_r_at == 0 || dr33_back_at[1] == 0 || dr33_back_at[2] == 0))
        tb_error($sformatf("%s: CSTS.SHST reads 10b before the list read landed and chunks 1 and 2 came back", what));
      else if (csts[3:2] != 2'b01 && csts[3:2] != 2'b10)
        tb_error($sformatf("%s: CSTS.SHST %b after the shutdown request", what, csts[3:2]));
    end while (csts[3:2] != 2'b10 && csts[0] === 1'b1 && cycle - start < DR33_STOP_LIMIT);
    if (csts[3:2] != 2'b10)
      tb_error($sformatf("%s: CSTS.SHST %b %0d cycles after the shutdown request (%s)", what, csts[3:2],
                         cycle - start, csh_tb_top.u_corner_tests.port_state()));
    if (!csh_tb_top.u_corner_tests.ports_idle())
      tb_error($sformatf("%s: CSTS.SHST reads 10b with transfers open (%s)", what, csh_tb_top.u_corner_tests.port_state()));
    if (list_waits) begin
      if (waiting_reads == 0)
        tb_error($sformatf("%s: no CSTS read while the list read was outstanding, the case is not reached", what));
      if (csh_tb_top.u_corner_tests.shn_ack_cycle == 0 || csh_tb_top.u_corner_tests.shn_ack_cycle > dr33_list_r_at)
        tb_error($sformatf("%s: SHN_ACK at %0d, not before the list data at %0d, the case is not reached", what,
                           csh_tb_top.u_corner_tests.shn_ack_cycle, dr33_list_r_at));
      tb_info($sformatf("%s: SHST 10b %0d cycles after the request, SHN_ACK at %0d, %0d reads of 01b while the list read was out",
                        what, cycle - start, csh_tb_top.u_corner_tests.shn_ack_cycle, waiting_reads));
    end
  endtask

  // Nothing of the command started after the window, and it left no CQ entry.
  // When the list landed inside the window, chunk 1 may have started bursts
  // before it closed, so only the window itself is checked.
  task automatic dr33_expect_stopped(input int unsigned uid, input longint unsigned entries_before, input bit early,
                                     input string what);
    bit [15:0] next_seq;
    bit list_late;

    next_seq = csh_tb_top.u_ref.commands[uid].be_seq + 16'd1;
    list_late = dr33_list_r_at >= dr33_stop_b_at + DR33_STOP_WINDOW;
    if (dr33_abort_at != 0 && (dr33_abort_kind != 2'd2 || dr33_abort_seq != next_seq))
      tb_error($sformatf("%s: be_abort kind %0d seq %0d after the CC write, expected kind 2 seq %0d", what,
                         dr33_abort_kind, dr33_abort_seq, next_seq));
    if (early && (dr33_list_r_at == 0 || dr33_list_r_at < dr33_stop_b_at + DR33_MARGIN))
      tb_error($sformatf("%s: list data at %0d, CC write answered at %0d, the case is not reached", what,
                         dr33_list_r_at, dr33_stop_b_at));
    if (dr33_late_starts != 0)
      tb_error($sformatf("%s: %0d bursts of the command started %0d or more cycles after the CC write B at %0d, the first a %s at %h at %0d",
                         what, dr33_late_starts, DR33_STOP_WINDOW, dr33_stop_b_at,
                         dr33_late_buffer ? "buffer AR" : "host AR", dr33_late_addr, dr33_late_at));
    for (int k = 1; k < DR33_CHUNKS; k++)
      if (dr33_back_at[k] > dr33_stop_b_at + 1 && !dr33_back_err[k])
        tb_error($sformatf("%s: chunk %0d came back at %0d after the stop without be_chunk_err", what, k, dr33_back_at[k]));
    dr33_near_total += dr33_near_starts;
    if (list_late) begin
      if (dr33_stop_writes != 0)
        tb_error($sformatf("%s: %0d host or buffer write bursts of the command after the CC write", what, dr33_stop_writes));
      dr33_expect_still(what);
      dr33_tight_rounds += int'(!early && dr33_list_r_at < dr33_stop_b_at + DR33_MARGIN);
    end
    // A chunk back after the stop puts the completion point after it too
    if (dr33_back_at[1] <= dr33_stop_b_at + 1 && dr33_back_at[2] <= dr33_stop_b_at + 1)
      tb_error($sformatf("%s: chunks 1 and 2 back at %0d and %0d, before the stop at %0d, the case is not reached", what,
                         dr33_back_at[1], dr33_back_at[2], dr33_stop_b_at));
    else if (csh_tb_top.u_ref.cqs[1].entries != entries_before || csh_tb_top.u_ref.is_complete(uid))
      tb_error($sformatf("%s: %0d CQ entries after the stop, expected none", what,
                         csh_tb_top.u_ref.cqs[1].entries - entries_before));
    tb_info($sformatf("%s: ctx %0d, CC write AW at %0d and B at %0d, be_abort at %0d, list data %0d cycles after the B, chunks back at %0d (err %0d) and %0d (err %0d), %0d burst starts inside the window",
                      what, dr33_ctx, dr33_stop_aw_at, dr33_stop_b_at, dr33_abort_at, longint'(dr33_list_r_at) - longint'(dr33_stop_b_at),
                      dr33_back_at[1], dr33_back_err[1], dr33_back_at[2], dr33_back_err[2], dr33_near_starts));
  endtask

  task automatic dr33_enable_again(input string what);
    bit [31:0] csts;
    csh_tb_top.u_corner_tests.host_quiet = 1'b0;
    csh_tb_top.u_corner_tests.cq_quiet_from = 0;
    csh_tb_top.u_drv.enable(16, 3'b000);
    csh_tb_top.u_axil.read(BAR_CSTS, csts);
    if (csts[3:0] != 4'h1) tb_error($sformatf("%s: CSTS %h after the next enable, expected RDY 1, CFS 0, SHST 00b", what, csts));
    csh_tb_top.u_drv.make_pair(1, 16, 0);
  endtask

  // One command stopped by a disable or an abrupt shutdown, lead cycles before
  // its list lands (after it for a negative lead), or as soon as chunk 0 is
  // back in the early round
  task automatic dr33_stop_round(input bit [7:0] opcode, input longint unsigned slba, input bit abrupt, input bit early,
                                 input int lead, input string what);
    int unsigned uid;
    longint unsigned entries_before;
    longint unsigned seen_before[CSH_APB_EVT_W];
    longint unsigned list_base;
    longint unsigned start;
    bit [31:0] cc;

    dr33_submit(opcode, slba, uid);
    list_base = dr33_list_page << 12;
    csh_tb_top.u_host_mem.add_delay(list_base, list_base + PAGE_BYTES - 1, DR33_LIST_DELAY);
    csh_tb_top.u_drv.ring(1);
    dr33_wait_list(what);

    start = cycle;
    while (dr33_back_at[0] == 0 && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (!early) while (longint'(cycle) + lead < longint'(dr33_list_ar_at + dr33_list_latency)) @(posedge csh_tb_top.clk);
    if (dr33_back_at[0] == 0 || dr33_back_err[0] || dr33_done_at == 0 || (dr33_list_r_at != 0) != (lead < 0))
      tb_error($sformatf("%s: chunk 0 back at %0d with be_chunk_err %0d, done at %0d, list data at %0d, the case is not reached",
                         what, dr33_back_at[0], dr33_back_err[0], dr33_done_at, dr33_list_r_at));

    // No CQ entry or message may follow the stop
    entries_before = csh_tb_top.u_ref.cqs[1].entries;
    csh_tb_top.u_ref.allow_implicit_all();
    csh_tb_top.u_corner_tests.cq_quiet_from = cycle;
    csh_tb_top.u_corner_tests.shn_ack_cycle = 0;
    foreach (seen_before[i]) seen_before[i] = csh_tb_top.u_fw.events_seen[i];

    csh_tb_top.u_axil.read(BAR_CC, cc);
    if (abrupt) begin
      dr33_stop_write(cc | (32'h2 << 14), what);
      dr33_poll_shutdown(early, what);
      dr33_expect_event(CSH_APB_EVT_SHN_ABRUPT, seen_before[CSH_APB_EVT_SHN_ABRUPT], what);
    end else begin
      dr33_stop_write(cc & ~32'h1, what);
      dr33_poll_disable(2'b00, early, what);
      dr33_expect_event(CSH_APB_EVT_DISABLING, seen_before[CSH_APB_EVT_DISABLING], what);
      dr33_expect_event(CSH_APB_EVT_DISABLED, seen_before[CSH_APB_EVT_DISABLED], what);
    end
    if (early) dr33_list_latency = dr33_list_r_at - dr33_list_ar_at;
    dr33_expect_stopped(uid, entries_before, early, what);

    // Still enabled after the shutdown, the queues stay valid and take a CQ
    // head doorbell. CC.EN cleared then runs the disable, and SHST keeps 10b.
    if (abrupt) begin
      bit [31:0] csts;
      longint unsigned db_errors;
      db_errors = csh_tb_top.u_fw.events_seen[CSH_APB_EVT_DB_ERR];
      csh_tb_top.u_axil.write(cq_head_doorbell(1), 32'(csh_tb_top.u_drv.cqs[1].head));
      wait_cycles(500);
      if (csh_tb_top.u_fw.events_seen[CSH_APB_EVT_DB_ERR] != db_errors)
        tb_error($sformatf("%s: CQ head doorbell after the shutdown raised DB_ERR (info %h)", what,
                           csh_tb_top.u_fw.last_dberr_info));
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[3:0] != 4'b1001) tb_error($sformatf("%s: CSTS %h after the drain, expected RDY 1 and SHST 10b", what, csts));
      csh_tb_top.u_axil.read(BAR_CC, cc);
      csh_tb_top.u_axil.write(BAR_CC, cc & ~32'h1);
      dr33_poll_disable(2'b10, 1'b0, what);
    end

    wait_cycles(200);
    dr33_watch = 1'b0;
    csh_tb_top.u_host_mem.clear_delays();
    if (opcode == OPC_WRITE) csh_tb_top.u_ref.mark_flash_unknown(uid);
    csh_tb_top.u_corner_tests.forget_queues();
  endtask

  // --------------------------------------------------------------------------
  // dr33_list_wait_disable, dr33_list_wait_shutdown and
  // dr33_write_list_wait_disable
  // --------------------------------------------------------------------------
  // The host clears CC.EN, or requests an abrupt shutdown, while chunks 1 and
  // 2 wait for the list. After the last round the controller is enabled again
  // and a Read of three chunks through a list completes.
  task automatic test_dr33_stop(input bit [7:0] opcode, input bit abrupt);
    int unsigned uid;
    longint unsigned slba;
    string what;

    what = abrupt ? "dr33_list_wait_shutdown" :
           (opcode == OPC_WRITE) ? "dr33_write_list_wait_disable" : "dr33_list_wait_disable";
    slba = (opcode == OPC_WRITE) ? 64'h3_E100 : abrupt ? 64'h1400 : 64'h1300;
    dr33_tight_rounds = 0;
    dr33_near_total = 0;
    dr33_start();
    for (int round = 0; round <= DR33_WAIT_ROUNDS + DR33_MOVE_ROUNDS; round++) begin
      int lead;
      lead = (round <= DR33_WAIT_ROUNDS) ? round * DR33_LEAD_STEP : (DR33_WAIT_ROUNDS - round) * DR33_LAG_STEP + 3;
      if (round != 0) dr33_enable_again($sformatf("%s round %0d", what, round));
      dr33_stop_round(opcode, slba, abrupt, round == 0, lead, $sformatf("%s round %0d", what, round));
    end
    if (dr33_tight_rounds == 0 || dr33_near_total == 0)
      tb_error($sformatf("%s: %0d rounds had the list land after the window and within %0d cycles of the stop, %0d bursts started inside the window, the case is not reached",
                         what, dr33_tight_rounds, DR33_MARGIN, dr33_near_total));
    tb_info($sformatf("%s: %0d rounds had the list land after the window and within %0d cycles of the stop, %0d bursts started inside the window",
                      what, dr33_tight_rounds, DR33_MARGIN, dr33_near_total));

    dr33_enable_again(what);
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, (opcode == OPC_WRITE) ? 64'h1380 : slba, DR33_CHUNKS - 1, 0, 0, uid);
    csh_tb_top.u_drv.ring(1);
    wait_status(uid, 40000, ST_SUCCESS, $sformatf("%s: Read after the next enable", what));
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Abort slot cases with a late back-end answer
  // --------------------------------------------------------------------------
  // The back end answers an abort ASW_ANSWER cycles after it hits a command,
  // so the slots and done of that command reach the block after the arm
  // delay. Each target is watched from its descriptor to the DISARM write
  // that firmware issues once it has read the final slot state.
  localparam int unsigned ASW_SLOTS       = 4;
  localparam int unsigned ASW_ANSWER      = 120;
  localparam int unsigned ASW_ARM_DELAY   = 8;
  localparam int unsigned ASW_MARK_DELAY  = 8;
  localparam int unsigned ASW_WINDOW      = 8;
  localparam int unsigned ASW_SLOT_LAG    = 4;
  localparam int unsigned ASW_EARLY_SLOTS = 4;
  localparam int unsigned ASW_BUF_GAP     = 75;
  localparam int unsigned ASW_ABORT_LEAD  = 270;
  localparam int unsigned ASW_CHUNKS      = 16;
  localparam int unsigned ASW_HOST_DELAY  = 1500;
  localparam int unsigned ASW_READS_OUT   = 8;
  localparam int unsigned ASW_LIMIT       = 60000;
  localparam int unsigned ASW_WAIT_LIMIT  = 40000;
  localparam int unsigned ASW_ARMED_LIMIT = 8000;

  bit              asw_watch;
  int unsigned     asw_uid;
  int unsigned     asw_sqid;
  int unsigned     asw_cid;
  int              asw_ctx;
  longint unsigned asw_arm_at;
  int              asw_slot;
  longint unsigned asw_checkpoint_at;
  bit              asw_checkpoint_done;
  int unsigned     asw_slots_early;
  int unsigned     asw_slots_late;
  longint unsigned asw_done_at;
  longint unsigned asw_err_at;
  int unsigned     asw_bursts_before;
  longint unsigned asw_first_burst_at;
  longint unsigned asw_first_return_at;
  bit              asw_own_id[32];
  int unsigned     asw_bursts_streaming;
  int unsigned     asw_bursts_near;
  int unsigned     asw_bursts_after;
  bit [2:0]        asw_state_last;
  bit [2:0]        asw_state_final;
  int unsigned     asw_state_reads;
  int unsigned     asw_state_settled;
  bit              asw_disarmed;
  bit              asw_host_ar_held;
  bit              asw_buf_ar_held;

  function automatic bit asw_own_page(bit buffer_port, longint unsigned addr);
    longint unsigned page;
    page = addr >> 12;
    if (buffer_port) return csh_tb_top.u_ref.slot_uid.exists(page) && csh_tb_top.u_ref.slot_uid[page] == asw_uid;
    if (csh_tb_top.u_ref.page_map.exists(page) && csh_tb_top.u_ref.page_map[page].uid == asw_uid) return 1'b1;
    return csh_tb_top.u_ref.list_page.exists(page) && csh_tb_top.u_ref.list_page[page] == asw_uid;
  endfunction

  function automatic bit asw_data_page(longint unsigned addr);
    return csh_tb_top.u_ref.page_map.exists(addr >> 12) && csh_tb_top.u_ref.page_map[addr >> 12].uid == asw_uid;
  endfunction

  function automatic void asw_note_burst();
    if (asw_first_return_at != 0 && asw_checkpoint_at == 0) asw_bursts_streaming++;
    if (asw_checkpoint_at == 0) asw_bursts_before++;
    else if (cycle < asw_checkpoint_at + ASW_MARK_DELAY + ASW_WINDOW) asw_bursts_near++;
    else asw_bursts_after++;
  endfunction

  function automatic void asw_note_checkpoint(bit done);
    if (asw_arm_at == 0 || cycle < asw_arm_at + ASW_ARM_DELAY || asw_checkpoint_at != 0) return;
    asw_checkpoint_at = cycle;
    asw_checkpoint_done = done;
  endfunction

  always @(posedge csh_tb_top.clk) begin
    if (asw_watch && csh_tb_top.rst_n) begin
      bit apb_done;
      bit [11:0] apb_addr;
      apb_done = csh_tb_top.apb_psel && csh_tb_top.apb_penable && csh_tb_top.apb_pready;
      apb_addr = {csh_tb_top.apb_paddr[11:2], 2'b00};

      // Abort slot writes and state reads by firmware
      if (apb_done && apb_addr >= CSH_APB_ABT_BASE &&
          apb_addr < CSH_APB_ABT_BASE + 12'(ASW_SLOTS * CSH_APB_ABT_STRIDE)) begin
        int slot;
        int offset;
        slot = (apb_addr - CSH_APB_ABT_BASE) / CSH_APB_ABT_STRIDE;
        offset = (apb_addr - CSH_APB_ABT_BASE) % CSH_APB_ABT_STRIDE;
        if (csh_tb_top.apb_pwrite && offset == CSH_APB_ABT_CTRL && asw_arm_at == 0 &&
            csh_tb_top.apb_pwdata[CSH_APB_ABT_ARM_LSB]) begin
          asw_arm_at = cycle;
          asw_slot = slot;
        end
        if (slot == asw_slot && asw_arm_at != 0 && !asw_disarmed) begin
          if (csh_tb_top.apb_pwrite && offset == CSH_APB_ABT_CTRL && csh_tb_top.apb_pwdata[CSH_APB_ABT_DISARM_LSB]) begin
            asw_disarmed = 1'b1;
            asw_state_final = asw_state_last;
          end
          if (!csh_tb_top.apb_pwrite && offset == CSH_APB_ABT_STATE) begin
            asw_state_last = csh_tb_top.apb_prdata[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W];
            asw_state_reads++;
            if (asw_state_last != CSH_APB_ABT_ARMED) asw_state_settled++;
          end
        end
      end

      // Back-end channels of the target
      if (csh_tb_top.be_cmd_valid && csh_tb_top.be_cmd_ready && csh_tb_top.be_cmd_sqid == asw_sqid &&
          csh_tb_top.be_cmd_cid == asw_cid && asw_ctx < 0)
        asw_ctx = csh_tb_top.be_cmd_ctx;
      if (csh_tb_top.be_slot_valid && csh_tb_top.be_slot_ready && int'(csh_tb_top.be_slot_ctx) == asw_ctx) begin
        if (asw_arm_at != 0 && cycle >= asw_arm_at + ASW_ARM_DELAY) asw_slots_late++;
        else asw_slots_early++;
        asw_note_checkpoint(1'b0);
      end
      if (csh_tb_top.be_done_valid && csh_tb_top.be_done_ready && int'(csh_tb_top.be_done_ctx) == asw_ctx &&
          asw_done_at == 0) begin
        asw_done_at = cycle;
        asw_note_checkpoint(1'b1);
      end
      if (csh_tb_top.be_chunk_valid && csh_tb_top.be_chunk_err && int'(csh_tb_top.be_chunk_ctx) == asw_ctx &&
          asw_err_at == 0)
        asw_err_at = cycle;

      // Burst starts of the target, an AR held from the cycle before counted once
      if (csh_tb_top.m_axi_host_arvalid && !asw_host_ar_held && asw_own_page(1'b0, csh_tb_top.m_axi_host_araddr))
        asw_note_burst();
      if (csh_tb_top.m_axi_buf_arvalid && !asw_buf_ar_held && asw_own_page(1'b1, 64'(csh_tb_top.m_axi_buf_araddr)))
        asw_note_burst();
      // Data reads of the target and the first of them to come back
      if (csh_tb_top.m_axi_host_arvalid && csh_tb_top.m_axi_host_arready) begin
        asw_own_id[csh_tb_top.m_axi_host_arid] = asw_data_page(csh_tb_top.m_axi_host_araddr);
        if (asw_own_id[csh_tb_top.m_axi_host_arid] && asw_first_burst_at == 0) asw_first_burst_at = cycle;
      end
      if (csh_tb_top.m_axi_host_rvalid && csh_tb_top.m_axi_host_rready && csh_tb_top.m_axi_host_rlast &&
          asw_own_id[csh_tb_top.m_axi_host_rid] && asw_first_return_at == 0)
        asw_first_return_at = cycle;
      asw_host_ar_held = csh_tb_top.m_axi_host_arvalid && !csh_tb_top.m_axi_host_arready;
      asw_buf_ar_held = csh_tb_top.m_axi_buf_arvalid && !csh_tb_top.m_axi_buf_arready;
    end
  end

  // A Write that must end aborted, with its data pages held in host memory
  task automatic asw_submit_write(input longint unsigned slba, output int unsigned uid);
    csh_tb_top.u_drv.submit_io(1, OPC_WRITE, 1, slba, ASW_CHUNKS * 8 - 1, 0, 0, uid);
    csh_tb_top.u_ref.expect_status(uid, ST_ABORT_REQUESTED);
    foreach (csh_tb_top.u_ref.commands[uid].pages[i]) begin
      longint unsigned page;
      page = csh_tb_top.u_ref.commands[uid].pages[i];
      if (!csh_tb_top.u_ref.list_page.exists(page))
        csh_tb_top.u_host_mem.add_delay(page << 12, (page << 12) + PAGE_BYTES - 1, ASW_HOST_DELAY);
    end
  endtask

  task automatic asw_begin(input int unsigned uid);
    asw_uid = uid;
    asw_sqid = csh_tb_top.u_drv.results[uid].sqid;
    asw_cid = csh_tb_top.u_drv.results[uid].cid;
    asw_ctx = (csh_tb_top.u_ref.commands[uid].be_seen && !csh_tb_top.u_ref.commands[uid].completed) ?
              int'(csh_tb_top.u_ref.commands[uid].be_ctx) : -1;
    asw_arm_at = 0;
    asw_slot = -1;
    asw_checkpoint_at = 0;
    asw_checkpoint_done = 1'b0;
    asw_slots_early = 0;
    asw_slots_late = 0;
    asw_done_at = 0;
    asw_err_at = 0;
    asw_bursts_before = 0;
    asw_first_burst_at = 0;
    asw_first_return_at = 0;
    foreach (asw_own_id[i]) asw_own_id[i] = 1'b0;
    asw_bursts_streaming = 0;
    asw_bursts_near = 0;
    asw_bursts_after = 0;
    asw_state_last = CSH_APB_ABT_IDLE;
    asw_state_final = CSH_APB_ABT_IDLE;
    asw_state_reads = 0;
    asw_state_settled = 0;
    asw_disarmed = 1'b0;
    asw_host_ar_held = 1'b0;
    asw_buf_ar_held = 1'b0;
    asw_watch = 1'b1;
  endtask

  task automatic asw_wait_be(input int unsigned uid, input string what);
    longint unsigned start;
    start = cycle;
    while (!csh_tb_top.u_ref.commands[uid].be_seen && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (!csh_tb_top.u_ref.commands[uid].be_seen) tb_error($sformatf("%s: no descriptor within 20000 cycles", what));
  endtask

  // The Abort goes through the admin queue, and firmware arms the first free slot
  task automatic asw_abort(input int unsigned uid, output int unsigned abort_uid);
    sqe_t sqe;
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_ABORT, csh_tb_top.u_drv.take_cid(0));
    sqe[10] = (32'(csh_tb_top.u_drv.results[uid].cid) << 16) | csh_tb_top.u_drv.results[uid].sqid;
    csh_tb_top.u_drv.admin_submit(sqe, abort_uid);
    tb_info($sformatf("Abort for SQ %0d CID %0d submitted", csh_tb_top.u_drv.results[uid].sqid,
                      csh_tb_top.u_drv.results[uid].cid));
  endtask

  task automatic asw_wait_arm(input string what);
    longint unsigned start;
    start = cycle;
    while (asw_arm_at == 0 && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (asw_arm_at == 0) tb_error($sformatf("%s: firmware armed no abort slot within 20000 cycles", what));
  endtask

  // The target was marked by the slot, completed with 0007h and left the
  // slot ABORTED, and its burst window was checked from the slot bound
  task automatic asw_expect_marked(input int unsigned uid, input int unsigned abort_uid,
                                   input longint unsigned slot_marks_before, input string what);
    bit ok;
    longint unsigned start;
    bit [14:0] status;

    wait_status(uid, ASW_LIMIT, ST_ABORT_REQUESTED, what);
    csh_tb_top.u_drv.wait_done(abort_uid, ASW_LIMIT, ok);
    start = cycle;
    while (!asw_disarmed && cycle - start < 2000) @(posedge csh_tb_top.clk);
    status = csh_tb_top.u_drv.results[uid].status;

    // Case reached: a checkpoint after the arm delay, ahead of any flagged chunk
    if (asw_checkpoint_at == 0)
      tb_error($sformatf("%s: no be_slot or be_done handshake %0d or more cycles after the ARM write at %0d, the case is not reached",
                         what, ASW_ARM_DELAY, asw_arm_at));
    else if (asw_err_at != 0 && asw_err_at < asw_checkpoint_at)
      tb_error($sformatf("%s: first be_chunk_err at %0d, before the checkpoint at %0d, the case is not reached", what,
                         asw_err_at, asw_checkpoint_at));

    // Reference model
    if (csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT] != slot_marks_before + 1)
      tb_error($sformatf("%s: the reference model counted %0d commands marked by an abort slot, expected %0d", what,
                         csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT], slot_marks_before + 1));
    if (!csh_tb_top.u_ref.mark_cycle.exists(uid))
      tb_error($sformatf("%s: the reference model holds no bound of r for the command", what));
    else if (asw_checkpoint_at != 0 && csh_tb_top.u_ref.mark_cycle[uid] > asw_checkpoint_at + ASW_MARK_DELAY)
      tb_error($sformatf("%s: the reference model bounds r at %0d, after the checkpoint at %0d plus the mark delay",
                         what, csh_tb_top.u_ref.mark_cycle[uid], asw_checkpoint_at));

    // Slot state as firmware read it before its DISARM write
    if (!asw_disarmed)
      tb_error($sformatf("%s: firmware never disarmed slot %0d (last state read %0d)", what, asw_slot, asw_state_last));
    else if (asw_state_final != ((status == ST_ABORT_REQUESTED) ? CSH_APB_ABT_ABORTED : CSH_APB_ABT_COMPLETED))
      tb_error($sformatf("%s: slot %0d read state %0d before DISARM, the CQ entry has status %04h", what, asw_slot,
                         asw_state_final, status));
    if (ok && csh_tb_top.u_drv.results[abort_uid].dw0[0] != (status != ST_ABORT_REQUESTED))
      tb_error($sformatf("%s: Abort DW0 %h for a target that completed with %04h", what,
                         csh_tb_top.u_drv.results[abort_uid].dw0, status));

    tb_info($sformatf("%s: ARM at %0d, %0d slots before and %0d after the arm delay, done at %0d, first checkpoint %s at %0d, first be_chunk_err at %0d",
                      what, asw_arm_at, asw_slots_early, asw_slots_late, asw_done_at,
                      asw_checkpoint_done ? "be_done" : "be_slot", asw_checkpoint_at, asw_err_at));
    tb_info($sformatf("%s: model bound of r %0d (%s), %0d bursts before the checkpoint, %0d inside the window, %0d after it",
                      what, csh_tb_top.u_ref.mark_cycle.exists(uid) ? csh_tb_top.u_ref.mark_cycle[uid] : 0,
                      csh_tb_top.u_ref.mark_cycle.exists(uid) ? csh_tb_top.u_ref.mark_name(csh_tb_top.u_ref.mark_kind[uid]) : "none",
                      asw_bursts_before, asw_bursts_near, asw_bursts_after));
    tb_info($sformatf("%s: slot %0d read %0d times, state %0d before DISARM, CQ status %04h", what, asw_slot,
                      asw_state_reads, asw_state_final, status));
    asw_watch = 1'b0;
  endtask

  function automatic void asw_print_counts(input string what);
    tb_info($sformatf("%s: reference model marks by abort slot %0d, burst window commands %0d, bursts checked %0d, late %0d, back-end late answers %0d",
                      what, csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT], csh_tb_top.u_ref.window_commands,
                      csh_tb_top.u_ref.window_checked, csh_tb_top.u_ref.window_late, csh_tb_top.u_be.late_answers));
  endfunction

  // --------------------------------------------------------------------------
  // abort_slot_window
  // --------------------------------------------------------------------------
  // Three commands of 16 chunks, each the target of its own Abort. A Read
  // moves four chunks slowly and gets its other slots from a few cycles after
  // the arm delay, so one of those slots is the checkpoint. A Write has its
  // data reads held 1500 cycles in host memory, so no chunk comes back before
  // the late done, which is then the checkpoint. A second Write is caught
  // just as those reads begin to come back. Host writes wait 1500 cycles for
  // their B response during the Read, to keep its chunks from coming back.
  // In each case the reads not yet started must never start.
  task automatic test_abort_slot_window();
    int unsigned read_uid;
    int unsigned write_uid;
    int unsigned abort_uid;
    longint unsigned slot_marks;
    longint unsigned start;
    string what;

    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 16, 0);
    csh_tb_top.u_be.latency = 0;
    csh_tb_top.u_be.abort_answer_delay = ASW_ANSWER;
    csh_tb_top.u_fw.abort_wait_limit = ASW_WAIT_LIMIT;

    // Read with four chunks moving slowly at the arm and the rest held
    what = "abort_slot_window Read";
    slot_marks = csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT];
    csh_tb_top.u_buf_mem.valid_gap_pct = ASW_BUF_GAP;
    csh_tb_top.u_host_mem.write_latency = ASW_HOST_DELAY;
    csh_tb_top.u_be.slot_limit = ASW_EARLY_SLOTS;
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 1, 64'h2_0000, ASW_CHUNKS * 8 - 1, 0, 0, read_uid);
    csh_tb_top.u_ref.expect_status(read_uid, ST_ABORT_REQUESTED);
    asw_begin(read_uid);
    csh_tb_top.u_drv.ring(1);
    asw_wait_be(read_uid, what);
    start = cycle;
    while (asw_bursts_before < ASW_EARLY_SLOTS && cycle - start < 5000) @(posedge csh_tb_top.clk);
    asw_abort(read_uid, abort_uid);
    asw_wait_arm(what);
    while (cycle < asw_arm_at + ASW_ARM_DELAY + ASW_SLOT_LAG) @(posedge csh_tb_top.clk);
    csh_tb_top.u_be.slot_limit = BUF_SLOTS;
    asw_expect_marked(read_uid, abort_uid, slot_marks, what);
    if (asw_slots_early != ASW_EARLY_SLOTS || asw_checkpoint_done)
      tb_error($sformatf("%s: %0d slots before the arm delay, first checkpoint on %s, the case is not reached",
                         what, asw_slots_early, asw_checkpoint_done ? "be_done" : "be_slot"));
    csh_tb_top.u_buf_mem.valid_gap_pct = 0;
    csh_tb_top.u_host_mem.write_latency = 4;
    asw_print_counts(what);

    // Write with its data reads outstanding when the late done comes
    what = "abort_slot_window Write";
    slot_marks = csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT];
    asw_submit_write(64'h9_0000, write_uid);
    asw_begin(write_uid);
    csh_tb_top.u_drv.ring(1);
    asw_wait_be(write_uid, what);
    start = cycle;
    while (asw_bursts_before < ASW_READS_OUT && cycle - start < 5000) @(posedge csh_tb_top.clk);
    wait_cycles(100);
    asw_abort(write_uid, abort_uid);
    asw_wait_arm(what);
    asw_expect_marked(write_uid, abort_uid, slot_marks, what);
    if (asw_bursts_before < ASW_READS_OUT || !asw_checkpoint_done)
      tb_error($sformatf("%s: %0d data reads before the checkpoint, first checkpoint on %s, the case is not reached",
                         what, asw_bursts_before, asw_checkpoint_done ? "be_done" : "be_slot"));
    csh_tb_top.u_host_mem.clear_delays();
    asw_print_counts(what);

    // Write whose data reads have begun to come back one burst at a time at
    // the checkpoint, so the block is issuing new reads as tags free
    what = "abort_slot_window streaming Write";
    slot_marks = csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT];
    csh_tb_top.u_host_mem.interleave = 1'b0;
    asw_submit_write(64'hA_0000, write_uid);
    asw_begin(write_uid);
    csh_tb_top.u_drv.ring(1);
    asw_wait_be(write_uid, what);
    start = cycle;
    while (asw_bursts_before < ASW_READS_OUT && cycle - start < 5000) @(posedge csh_tb_top.clk);
    while (cycle + ASW_ABORT_LEAD < asw_first_burst_at + csh_tb_top.u_host_mem.read_latency + ASW_HOST_DELAY)
      @(posedge csh_tb_top.clk);
    asw_abort(write_uid, abort_uid);
    asw_wait_arm(what);
    asw_expect_marked(write_uid, abort_uid, slot_marks, what);
    if (asw_first_return_at == 0 || asw_first_return_at >= asw_checkpoint_at || asw_bursts_streaming == 0)
      tb_error($sformatf("%s: first data read back at %0d, checkpoint at %0d, %0d reads issued between them, the case is not reached",
                         what, asw_first_return_at, asw_checkpoint_at, asw_bursts_streaming));
    tb_info($sformatf("%s: first data read at %0d, first back at %0d, %0d reads issued from then to the checkpoint",
                      what, asw_first_burst_at, asw_first_return_at, asw_bursts_streaming));
    csh_tb_top.u_host_mem.clear_delays();
    csh_tb_top.u_host_mem.interleave = 1'b1;
    asw_print_counts(what);

    csh_tb_top.u_be.abort_answer_delay = 0;
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // abort_slot_stays_armed
  // --------------------------------------------------------------------------
  // The Abort names a Read that has already completed. A Read with another
  // CID is held by the back end across the arm delay and the answer delay,
  // and a Read that reuses the CID is fetched after the Abort. Neither may
  // be hit, so the slot stays ARMED until firmware gives up on it.
  task automatic test_abort_slot_stays_armed();
    int unsigned done_uid;
    int unsigned other_uid;
    int unsigned reuse_uid;
    int unsigned abort_uid;
    longint unsigned slot_marks;
    int unsigned late_before;
    int unsigned aborts_before;
    longint unsigned start;
    bit [31:0] state;
    bit ok;
    string what;

    what = "abort_slot_stays_armed";
    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 16, 0);
    csh_tb_top.u_be.latency = 50;
    csh_tb_top.u_be.abort_answer_delay = ASW_ANSWER;
    csh_tb_top.u_fw.abort_wait_limit = ASW_ARMED_LIMIT;

    // Target completes first
    csh_tb_top.u_drv.sqs[1].next_cid = 16'd9;
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 1, 64'h3000, 31, 0, 0, done_uid);
    csh_tb_top.u_drv.ring(1);
    wait_status(done_uid, ASW_LIMIT, ST_SUCCESS, $sformatf("%s: target Read", what));

    // Another CID in flight at the back end
    csh_tb_top.u_be.latency = 3000;
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 1, 64'h4000, 31, 0, 0, other_uid);
    csh_tb_top.u_drv.ring(1);
    asw_wait_be(other_uid, what);

    slot_marks = csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT];
    late_before = csh_tb_top.u_be.late_answers;
    aborts_before = csh_tb_top.u_be.abort_count;
    asw_begin(done_uid);
    asw_abort(done_uid, abort_uid);
    asw_wait_arm(what);
    start = cycle;
    while (csh_tb_top.u_be.abort_count == aborts_before && cycle - start < 2000) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_be.abort_count == aborts_before) tb_error($sformatf("%s: no be_abort after the ARM write", what));

    // The CID used again, fetched after the Abort
    csh_tb_top.u_be.latency = 300;
    csh_tb_top.u_drv.sqs[1].next_cid = 16'd9;
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 1, 64'h5000, 31, 0, 0, reuse_uid);
    if (csh_tb_top.u_drv.results[reuse_uid].cid != 9) tb_error($sformatf("%s: the second Read did not get CID 9", what));
    csh_tb_top.u_drv.ring(1);
    wait_status(reuse_uid, ASW_LIMIT, ST_SUCCESS, $sformatf("%s: Read reusing CID 9", what));
    wait_status(other_uid, ASW_LIMIT, ST_SUCCESS, $sformatf("%s: Read with another CID", what));
    while (cycle < asw_arm_at + ASW_ARM_DELAY + ASW_ANSWER + 200) @(posedge csh_tb_top.clk);

    // Both Reads passed their done checkpoint after the arm delay
    if (csh_tb_top.u_ref.commands[other_uid].done_cycle < asw_arm_at + ASW_ARM_DELAY ||
        csh_tb_top.u_ref.commands[reuse_uid].done_cycle < asw_arm_at + ASW_ARM_DELAY)
      tb_error($sformatf("%s: be_done at %0d and %0d, ARM write at %0d, the case is not reached", what,
                         csh_tb_top.u_ref.commands[other_uid].done_cycle,
                         csh_tb_top.u_ref.commands[reuse_uid].done_cycle, asw_arm_at));
    tb_info($sformatf("%s: Read with another CID seq %0d done at %0d, Read reusing CID 9 seq %0d done at %0d", what,
                      csh_tb_top.u_ref.commands[other_uid].be_seq, csh_tb_top.u_ref.commands[other_uid].done_cycle,
                      csh_tb_top.u_ref.commands[reuse_uid].be_seq, csh_tb_top.u_ref.commands[reuse_uid].done_cycle));

    csh_tb_top.u_apb.read(CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * asw_slot) + CSH_APB_ABT_STATE, state);
    if (state[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W] != CSH_APB_ABT_ARMED)
      tb_error($sformatf("%s: slot %0d in state %0d %0d cycles after the ARM write, expected ARMED", what, asw_slot,
                         state[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W], cycle - asw_arm_at));
    if (asw_state_settled != 0)
      tb_error($sformatf("%s: firmware read slot %0d out of ARMED %0d times", what, asw_slot, asw_state_settled));
    if (csh_tb_top.u_be.late_answers != late_before)
      tb_error($sformatf("%s: the back end answered %0d commands late, expected none", what,
                         csh_tb_top.u_be.late_answers - late_before));
    if (csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT] != slot_marks ||
        csh_tb_top.u_ref.mark_cycle.exists(other_uid) || csh_tb_top.u_ref.mark_cycle.exists(reuse_uid))
      tb_error($sformatf("%s: the reference model marked a command by the slot (%0d marks, expected %0d)", what,
                         csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT], slot_marks));

    // Firmware disarms the slot once its wait limit has passed
    csh_tb_top.u_drv.wait_done(abort_uid, ASW_LIMIT, ok);
    if (ok) begin
      expect_status(abort_uid, ST_SUCCESS, $sformatf("%s: Abort", what));
      if (csh_tb_top.u_drv.results[abort_uid].dw0[0] != 1'b1)
        tb_error($sformatf("%s: Abort DW0 %h reports a command aborted", what, csh_tb_top.u_drv.results[abort_uid].dw0));
    end
    tb_info($sformatf("%s: ARM at %0d, slot %0d read %0d times by firmware, all ARMED, state %0d before DISARM", what,
                      asw_arm_at, asw_slot, asw_state_reads, asw_state_final));
    asw_print_counts(what);
    asw_watch = 1'b0;
    csh_tb_top.u_be.abort_answer_delay = 0;
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "dr17_sq_head_lag":             return 1'b1;
      "dr18_cq_release_burst":        return 1'b1;
      "doorbell_cq_delete_race":      return 1'b1;
      "dr25_armed_cq_delete":         return 1'b1;
      "dr33_list_wait_buf_error":     return 1'b1;
      "dr33_list_wait_delete_sq":     return 1'b1;
      "dr33_list_wait_abort":         return 1'b1;
      "dr33_write_list_wait_error":   return 1'b1;
      "dr33_list_wait_disable":       return 1'b1;
      "dr33_list_wait_shutdown":      return 1'b1;
      "dr33_write_list_wait_disable": return 1'b1;
      "abort_slot_window":            return 1'b1;
      "abort_slot_stays_armed":       return 1'b1;
      default:                        return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      "dr17_sq_head_lag":             test_dr17();
      "dr18_cq_release_burst":        test_dr18();
      "doorbell_cq_delete_race":      test_cq_delete_race();
      "dr25_armed_cq_delete":         test_dr25();
      "dr33_list_wait_buf_error":     test_dr33_buf_error();
      "dr33_list_wait_delete_sq":     test_dr33_delete_sq();
      "dr33_list_wait_abort":         test_dr33_abort();
      "dr33_write_list_wait_error":   test_dr33_write_error();
      "dr33_list_wait_disable":       test_dr33_stop(OPC_READ, 1'b0);
      "dr33_list_wait_shutdown":      test_dr33_stop(OPC_READ, 1'b1);
      "dr33_write_list_wait_disable": test_dr33_stop(OPC_WRITE, 1'b0);
      "abort_slot_window":            test_abort_slot_window();
      "abort_slot_stays_armed":       test_abort_slot_stays_armed();
      default:                        tb_error($sformatf("review test %s has no body", name));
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
