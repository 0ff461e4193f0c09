// ============================================================================
// csh_abort_tests.sv
// Top-level tests of abort slots and abort numbering
// ============================================================================

`timescale 1ns / 1ps

module csh_abort_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  localparam int unsigned ABORT_SLOTS     = 4;
  localparam int unsigned ARM_SETTLE      = 64;
  localparam int unsigned OUTCOME_LIMIT   = 20000;
  localparam int unsigned WRAP_ENTRIES    = 36000;
  localparam int unsigned WRAP_QUEUE_SIZE = 4096;
  localparam int unsigned WRAP_BATCH      = 512;

  // --------------------------------------------------------------------------
  // Port monitor
  // --------------------------------------------------------------------------
  typedef struct {
    bit [1:0]        kind;
    int unsigned     sqid;
    int unsigned     cid;
    bit [15:0]       seq;
    longint unsigned at;
  } abort_event_t;

  typedef struct {
    int unsigned     sqid;
    int unsigned     cid;
    bit [15:0]       seq;
    longint unsigned at;
  } descriptor_t;

  abort_event_t    abort_events[$];
  descriptor_t     descriptors[$];
  longint unsigned slot_handshakes;

  always @(posedge csh_tb_top.clk) begin
    if (csh_tb_top.rst_n) begin
      if (csh_tb_top.be_abort_valid && csh_tb_top.be_abort_ready) begin
        abort_event_t record;
        record.kind = csh_tb_top.be_abort_kind;
        record.sqid = csh_tb_top.be_abort_sqid;
        record.cid = csh_tb_top.be_abort_cid;
        record.seq = csh_tb_top.be_abort_seq;
        record.at = cycle;
        abort_events.push_back(record);
      end
      if (csh_tb_top.be_cmd_valid && csh_tb_top.be_cmd_ready) begin
        descriptor_t record;
        record.sqid = csh_tb_top.be_cmd_sqid;
        record.cid = csh_tb_top.be_cmd_cid;
        record.seq = csh_tb_top.be_cmd_seq;
        record.at = cycle;
        descriptors.push_back(record);
      end
      if (csh_tb_top.be_slot_valid && csh_tb_top.be_slot_ready) slot_handshakes++;
    end
  end

  // --------------------------------------------------------------------------
  // Firmware steps done by the test
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned ctx;
    int unsigned sqid;
    bit [15:0]   seq;
    bit [31:0]   sqe[16];
  } fw_entry_t;

  task automatic pop_mailbox(output fw_entry_t entry, input string what);
    bit [31:0] value;
    longint unsigned start;
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_MBOX_COUNT, value);
    while (value[CSH_APB_MBOX_COUNT_LSB+:CSH_APB_MBOX_COUNT_W] == 0 && cycle - start < OUTCOME_LIMIT);
    if (value[CSH_APB_MBOX_COUNT_LSB+:CSH_APB_MBOX_COUNT_W] == 0)
      tb_error($sformatf("%s: mailbox empty after %0d cycles", what, OUTCOME_LIMIT));
    csh_tb_top.u_apb.read(CSH_APB_MBOX_INFO, value);
    entry.ctx = value[CSH_APB_MBOX_CTX_LSB+:CSH_APB_MBOX_CTX_W];
    entry.sqid = value[CSH_APB_MBOX_SQID_LSB+:CSH_APB_MBOX_SQID_W];
    entry.seq = value[CSH_APB_MBOX_SEQ_LSB+:CSH_APB_MBOX_SEQ_W];
    for (int i = 0; i < 16; i++) csh_tb_top.u_apb.read(CSH_APB_MBOX_SQE + 12'(4 * i), entry.sqe[i]);
    csh_tb_top.u_apb.write(CSH_APB_MBOX_POP, 32'h1 << CSH_APB_MBOX_POP_LSB);
    csh_tb_top.u_ref.observe_mailbox(entry.sqid, entry.sqe);
  endtask

  task automatic fw_complete(input fw_entry_t entry, input bit [31:0] dw0);
    bit [31:0] value;
    longint unsigned start;
    csh_tb_top.u_ref.observe_fw_completion(entry.sqid, entry.sqe[0][31:16], ST_SUCCESS, dw0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_CTX, entry.ctx);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_STATUS, 32'(ST_SUCCESS));
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_DW0, dw0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_DW1, 32'h0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_NDMA, 32'h0);
    csh_tb_top.u_apb.write(CSH_APB_FWCPL_CTRL, 32'h1 << CSH_APB_FWCPL_GO_LSB);
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_FWCPL_CTRL, value);
    while (value[CSH_APB_FWCPL_GO_LSB] && cycle - start < OUTCOME_LIMIT);
    if (value[CSH_APB_FWCPL_GO_LSB]) tb_error($sformatf("firmware completion for ctx %0d not taken", entry.ctx));
  endtask

  task automatic arm_slot(input int unsigned slot, input int unsigned sqid, input int unsigned cid,
                          input bit [15:0] seq);
    bit [11:0] base;
    base = CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * slot);
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_ID, (32'(sqid) << CSH_APB_ABT_SQID_LSB) |
                                                  (32'(cid) << CSH_APB_ABT_CID_LSB));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_SEQ, 32'(seq) << CSH_APB_ABT_SEQ_LSB);
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_ARM_LSB);
  endtask

  task automatic disarm_slot(input int unsigned slot);
    csh_tb_top.u_apb.write(CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * slot + CSH_APB_ABT_CTRL),
                           32'h1 << CSH_APB_ABT_DISARM_LSB);
  endtask

  task automatic slot_state(input int unsigned slot, output bit [2:0] state);
    bit [31:0] value;
    csh_tb_top.u_apb.read(CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * slot + CSH_APB_ABT_STATE), value);
    state = value[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W];
  endtask

  function automatic string state_name(bit [2:0] state);
    case (state)
      CSH_APB_ABT_IDLE:      return "IDLE";
      CSH_APB_ABT_ARMED:     return "ARMED";
      CSH_APB_ABT_ABORTED:   return "ABORTED";
      CSH_APB_ABT_COMPLETED: return "COMPLETED";
      CSH_APB_ABT_EXPIRED:   return "EXPIRED";
      default:               return $sformatf("state %0d", state);
    endcase
  endfunction

  function automatic bit abort_event_set(bit [31:0] events);
    return events[CSH_APB_EVT_ABORT];
  endfunction

  // Polls the slots until none is ARMED. A slot seen leaving ARMED must be
  // covered by an ABORT event read in the same poll or the one before, as the
  // event is cleared after each read that shows it.
  task automatic watch_slots(input int unsigned count, input int unsigned limit, input string what,
                             output bit [2:0] states[ABORT_SLOTS], output bit covered[ABORT_SLOTS]);
    bit [31:0] events;
    bit previous_event;
    bit armed_left;
    longint unsigned start;
    for (int s = 0; s < ABORT_SLOTS; s++) begin
      states[s] = CSH_APB_ABT_ARMED;
      covered[s] = 1'b0;
    end
    previous_event = 1'b0;
    start = cycle;
    do begin
      bit [2:0] now[ABORT_SLOTS];
      for (int s = 0; s < int'(count); s++) slot_state(s, now[s]);
      csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, events);
      if (abort_event_set(events)) csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, 32'h1 << CSH_APB_EVT_ABORT);
      armed_left = 1'b0;
      for (int s = 0; s < int'(count); s++) begin
        if (states[s] == CSH_APB_ABT_ARMED && now[s] != CSH_APB_ABT_ARMED)
          covered[s] = previous_event || abort_event_set(events);
        states[s] = now[s];
        if (now[s] == CSH_APB_ABT_ARMED) armed_left = 1'b1;
      end
      previous_event = abort_event_set(events);
      if (armed_left) wait_cycles(20);
    end while (armed_left && cycle - start < limit);

    // A transition seen in the last poll may have its event after the read
    if (!armed_left) begin
      csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, events);
      if (abort_event_set(events)) begin
        csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, 32'h1 << CSH_APB_EVT_ABORT);
        for (int s = 0; s < int'(count); s++) if (states[s] != CSH_APB_ABT_ARMED) covered[s] = 1'b1;
      end
    end
    tb_info($sformatf("%s: slot states after %0d cycles: %s %s %s %s", what, cycle - start,
                      state_name(states[0]), state_name(states[1]), state_name(states[2]),
                      state_name(states[3])));
  endtask

  // --------------------------------------------------------------------------
  // abort_two_slots
  // --------------------------------------------------------------------------
  typedef enum int {ROUND_DONE_CHECKPOINT, ROUND_SLOT_CHECKPOINT} round_kind_t;

  function automatic int unsigned slot_aborts(int unsigned from, bit [15:0] cid);
    int unsigned count;
    count = 0;
    for (int i = from; i < abort_events.size(); i++)
      if (abort_events[i].kind == 2'd0 && abort_events[i].sqid == 1 && abort_events[i].cid == cid) count++;
    return count;
  endfunction

  task automatic two_slots_round(input round_kind_t kind, input int unsigned slot_count,
                                 input longint unsigned slba, input string what);
    int unsigned read_uid;
    int unsigned abort_uids[$];
    fw_entry_t entries[ABORT_SLOTS];
    bit [2:0] states[ABORT_SLOTS];
    bit covered[ABORT_SLOTS];
    bit [15:0] cid;
    longint unsigned start;
    longint unsigned slots_before;
    int unsigned aborts_before;
    int unsigned ctx;
    bit ok;

    // A two-chunk Read that the back end keeps, with be_abort_ready low
    csh_tb_top.u_be.hold_done = 1'b1;
    csh_tb_top.u_be.hold_slots = (kind == ROUND_SLOT_CHECKPOINT);
    csh_tb_top.u_be.abort_gap_pct = 100;
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, slba, 1, 0, 0, read_uid);
    csh_tb_top.u_ref.expect_status(read_uid, ST_ABORT_REQUESTED);
    csh_tb_top.u_drv.ring(1);
    start = cycle;
    while (!csh_tb_top.u_ref.commands[read_uid].be_seen && cycle - start < OUTCOME_LIMIT) wait_cycles(1);
    if (!csh_tb_top.u_ref.commands[read_uid].be_seen) begin
      tb_error($sformatf("%s: the Read never reached the back end", what));
      return;
    end
    cid = 16'(csh_tb_top.u_ref.commands[read_uid].cid);
    ctx = csh_tb_top.u_ref.commands[read_uid].be_ctx;

    // Every slot is back before the arm, so be_done is the last checkpoint
    if (kind == ROUND_DONE_CHECKPOINT) begin
      start = cycle;
      while (csh_tb_top.u_ref.commands[read_uid].chunks_returned != 2 && cycle - start < OUTCOME_LIMIT)
        wait_cycles(1);
      if (csh_tb_top.u_ref.commands[read_uid].chunks_returned != 2)
        tb_error($sformatf("%s: %0d of 2 chunks of the Read returned", what,
                           csh_tb_top.u_ref.commands[read_uid].chunks_returned));
    end

    // One Abort command per slot, each naming the Read
    for (int s = 0; s < int'(slot_count); s++) begin
      sqe_t sqe;
      int unsigned uid;
      sqe = csh_tb_top.u_drv.admin_sqe(ADM_ABORT, csh_tb_top.u_drv.take_cid(0));
      sqe[10] = (32'(cid) << 16) | 32'd1;
      csh_tb_top.u_drv.admin_submit(sqe, uid);
      abort_uids.push_back(uid);
    end
    for (int s = 0; s < int'(slot_count); s++) begin
      pop_mailbox(entries[s], what);
      if (entries[s].sqid != 0 || entries[s].sqe[0][7:0] != ADM_ABORT)
        tb_error($sformatf("%s: mailbox entry %0d is opcode %h of SQ %0d, expected an Abort", what, s,
                           entries[s].sqe[0][7:0], entries[s].sqid));
    end

    // Each slot gets the number of its own Abort command
    csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, 32'h1 << CSH_APB_EVT_ABORT);
    aborts_before = abort_events.size();
    for (int s = 0; s < int'(slot_count); s++) arm_slot(s, 1, cid, entries[s].seq);
    wait_cycles(ARM_SETTLE);
    for (int s = 0; s < int'(slot_count); s++) begin
      bit [2:0] state;
      slot_state(s, state);
      if (state != CSH_APB_ABT_ARMED)
        tb_error($sformatf("%s: slot %0d reads %s after the arm, expected ARMED", what, s, state_name(state)));
    end
    if (csh_tb_top.u_ref.is_complete(read_uid)) tb_error($sformatf("%s: the Read completed before its aborts", what));

    // A slot handed over after the arm is a checkpoint that marks the Read
    if (kind == ROUND_SLOT_CHECKPOINT) begin
      slots_before = slot_handshakes;
      csh_tb_top.u_be.hold_slots = 1'b0;
      start = cycle;
      while (slot_handshakes == slots_before && cycle - start < OUTCOME_LIMIT) wait_cycles(1);
      if (slot_handshakes == slots_before) tb_error($sformatf("%s: no slot of the Read was taken", what));
      watch_slots(slot_count, OUTCOME_LIMIT, $sformatf("%s, before the back end takes its aborts", what),
                  states, covered);
    end

    // The back end takes the aborts and ends the Read
    csh_tb_top.u_be.abort_gap_pct = 0;
    wait_status(read_uid, OUTCOME_LIMIT, ST_ABORT_REQUESTED, what);
    if (slot_aborts(aborts_before, cid) != slot_count)
      tb_error($sformatf("%s: %0d aborts of kind 0 for the Read taken on be_abort, expected %0d", what,
                         slot_aborts(aborts_before, cid), slot_count));
    if (kind == ROUND_DONE_CHECKPOINT) watch_slots(slot_count, OUTCOME_LIMIT, what, states, covered);

    for (int s = 0; s < int'(slot_count); s++) begin
      if (states[s] != CSH_APB_ABT_ABORTED)
        tb_error($sformatf("%s: slot %0d reads %s, expected ABORTED", what, s, state_name(states[s])));
      else if (!covered[s])
        tb_error($sformatf("%s: slot %0d reached ABORTED without an ABORT event", what, s));
    end

    // Firmware answers each Abort from its own slot
    for (int s = 0; s < int'(slot_count); s++) begin
      bit [2:0] state;
      slot_state(s, state);
      disarm_slot(s);
      fw_complete(entries[s], (state == CSH_APB_ABT_ABORTED) ? 32'h0 : 32'h1);
    end
    foreach (abort_uids[i]) csh_tb_top.u_drv.wait_done(abort_uids[i], OUTCOME_LIMIT, ok);
    csh_tb_top.u_be.hold_done = 1'b0;
    csh_tb_top.u_be.hold_slots = 1'b0;
    csh_tb_top.u_be.abort_gap_pct = 0;
  endtask

  task automatic test_abort_two_slots();
    int unsigned uid;

    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    csh_tb_top.u_be.latency = 50;
    stats_begin();

    csh_tb_top.u_fw.stop();
    two_slots_round(ROUND_DONE_CHECKPOINT, 2, 64'h100, "two slots, Read ended by the back end");
    two_slots_round(ROUND_SLOT_CHECKPOINT, 2, 64'h200, "two slots, Read marked at a slot");
    two_slots_round(ROUND_DONE_CHECKPOINT, 4, 64'h300, "four slots, Read ended by the back end");
    csh_tb_top.u_fw.halted = 1'b0;
    fork
      csh_tb_top.u_fw.run();
    join_none

    // The CID is free again and a new Read of it completes
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, 64'h400, 1, 0, 0, uid);
    ring_and_check(1, uid, OUTCOME_LIMIT, ST_SUCCESS, "Read after the aborts");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // abort_seq_wrap
  // --------------------------------------------------------------------------
  // Queues are gone after a disable, and every open command was freed without an entry
  function automatic void forget_queues();
    foreach (csh_tb_top.u_ref.commands[uid])
      if (!csh_tb_top.u_ref.commands[uid].completed) csh_tb_top.u_ref.commands[uid].implicit_ok = 1'b1;
    csh_tb_top.u_ref.live.delete();
    csh_tb_top.u_drv.live_uid.delete();
    foreach (csh_tb_top.u_drv.live_per_sq[i]) csh_tb_top.u_drv.live_per_sq[i] = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      csh_tb_top.u_ref.remove_sq(q);
      csh_tb_top.u_ref.remove_cq(q);
      csh_tb_top.u_drv.sqs[q].valid = 1'b0;
      csh_tb_top.u_drv.cqs[q].valid = 1'b0;
    end
  endfunction

  task automatic test_abort_seq_wrap();
    abort_event_t stop_abort;
    descriptor_t read_descriptor;
    int unsigned uid;
    int unsigned first_abort;
    int unsigned descriptors_before;
    int unsigned submitted;
    longint unsigned start;
    bit [15:0] distance;
    bit ok;
    sqe_t sqe;

    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    csh_tb_top.u_be.latency = 50;
    stats_begin();
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, 64'h100, 0, 0, 0, uid);
    ring_and_check(1, uid, OUTCOME_LIMIT, ST_SUCCESS, "Read before the disable");

    // A disable while READY sends an abort of kind 2
    first_abort = abort_events.size();
    csh_tb_top.u_drv.disable_controller(ok);
    wait_cycles(1000);
    forget_queues();
    if (abort_events.size() - first_abort != 1 || abort_events[first_abort].kind != 2'd2) begin
      tb_error($sformatf("abort_seq_wrap: %0d aborts on be_abort after the disable, expected one of kind 2",
                         abort_events.size() - first_abort));
      end_test(1'b1);
    end
    stop_abort = abort_events[first_abort];
    tb_info($sformatf("abort_seq_wrap: abort of kind 2 with seq %0d at cycle %0d", stop_abort.seq, stop_abort.at));

    // Enabled again, a big SQ takes entries that all fail their checks
    csh_tb_top.u_drv.enable(16, 3'b000);
    csh_tb_top.u_drv.make_pair(1, WRAP_QUEUE_SIZE, 0);
    descriptors_before = descriptors.size();
    submitted = 0;
    while (submitted < WRAP_ENTRIES) begin
      sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(1), 3, 64'h0, 0,
                                    HOST_DATA_BASE, 64'h0);
      csh_tb_top.u_drv.submit_sqe(1, sqe, uid);
      submitted++;
      if (submitted % WRAP_BATCH == 0 || submitted == WRAP_ENTRIES || csh_tb_top.u_drv.sq_free(1) == 0) begin
        csh_tb_top.u_drv.ring(1);
        csh_tb_top.u_ref.prune();
      end
    end
    start = cycle;
    while (csh_tb_top.u_drv.live_per_sq[1] != 0 && cycle - start < 4000000) wait_cycles(100);
    if (csh_tb_top.u_drv.live_per_sq[1] != 0)
      tb_error($sformatf("abort_seq_wrap: %0d failing entries still open", csh_tb_top.u_drv.live_per_sq[1]));
    if (descriptors.size() != descriptors_before)
      tb_error($sformatf("abort_seq_wrap: %0d descriptors reached the back end from failing entries",
                         descriptors.size() - descriptors_before));
    tb_info($sformatf("abort_seq_wrap: %0d failing entries completed by cycle %0d", submitted, cycle));

    // One 4 KiB Read, numbered past the wrap of the abort's rule
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, 64'h200, 0, 0, 0, uid);
    ring_and_check(1, uid, OUTCOME_LIMIT, ST_SUCCESS, "Read numbered 32768 or more after the abort of kind 2");
    if (descriptors.size() == descriptors_before) begin
      tb_error("abort_seq_wrap: the Read never reached the back end");
    end else begin
      read_descriptor = descriptors[descriptors.size() - 1];
      distance = stop_abort.seq - read_descriptor.seq;
      tb_info($sformatf("abort_seq_wrap: Read seq %0d, (abort seq - Read seq) mod 65536 = %0d",
                        read_descriptor.seq, distance));
      if (distance < 16'd1 || distance > 16'd32767)
        tb_error($sformatf("abort_seq_wrap: the Read was numbered %0d, which the abort's rule does not match",
                           read_descriptor.seq));
    end
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "abort_two_slots": return 1'b1;
      "abort_seq_wrap":  return 1'b1;
      default:           return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      "abort_two_slots": test_abort_two_slots();
      "abort_seq_wrap":  test_abort_seq_wrap();
      default:           tb_error($sformatf("abort test %s has no body", name));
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
