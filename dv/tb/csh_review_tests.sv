// ============================================================================
// csh_review_tests.sv
// Top-level tests of the per-queue state review cases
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
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "dr17_sq_head_lag":      return 1'b1;
      "dr18_cq_release_burst": return 1'b1;
      "doorbell_cq_delete_race": return 1'b1;
      "dr25_armed_cq_delete":  return 1'b1;
      default:                 return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      "dr17_sq_head_lag":      test_dr17();
      "dr18_cq_release_burst": test_dr18();
      "doorbell_cq_delete_race": test_cq_delete_race();
      "dr25_armed_cq_delete":  test_dr25();
      default:                 tb_error($sformatf("review test %s has no body", name));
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
