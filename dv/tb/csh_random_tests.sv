// ============================================================================
// csh_random_tests.sv
// Constrained-random mixed traffic tests
// ============================================================================

`timescale 1ns / 1ps

module csh_random_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  // --------------------------------------------------------------------------
  // Settings drawn per seed
  // --------------------------------------------------------------------------
  typedef enum int {
    END_PLAIN,
    END_SHUTDOWN,
    END_ABRUPT,
    END_DISABLE
  } ending_t;

  // Writes go to fresh LBAs above these, Reads below them or to finished Writes
  localparam longint unsigned NS1_WRITE_BASE = 64'h8_0000;
  localparam longint unsigned NS2_WRITE_BASE = 64'h2_0000;
  localparam int unsigned     PHASE_CYCLES   = 60000;

  ending_t         ending;
  int unsigned     phases;
  int unsigned     admin_size;
  bit [2:0]        ams;
  int unsigned     agg_tick;
  int unsigned     max_agg_time;
  bit              coalescing;

  int unsigned     qids[$];
  int unsigned     sq_size[NUM_QUEUES];
  int unsigned     cq_size[NUM_QUEUES];
  int unsigned     cq_of[NUM_QUEUES];
  int unsigned     prio_of[NUM_QUEUES];
  bit              ien_of[NUM_QUEUES];
  int unsigned     depth_of[NUM_QUEUES];
  int unsigned     commands_of[NUM_QUEUES];
  int unsigned     max_batch;
  int unsigned     victim_qid;
  int unsigned     victim_at;

  int unsigned     write_pct;
  int unsigned     flush_pct;
  int unsigned     bad_pct;
  int unsigned     readback_pct;
  int unsigned     large_pct;
  int unsigned     prp1_offset_pct;
  int unsigned     list_offset_pct;
  int unsigned     admin_gap;
  int unsigned     abort_pct;
  int unsigned     stop_after;
  int unsigned     hold_cqid;
  int unsigned     hold_at;
  int unsigned     hold_span;
  int unsigned     mask_vector;
  int unsigned     mask_at;
  int unsigned     mask_span;

  // Extra stimulus of the other random tests, all off in random_mixed
  string           test_name = "random_mixed";
  bit              with_control;
  bit              with_errors;
  bit              with_resets;
  int unsigned     control_gap;
  int unsigned     churn_qid;
  int unsigned     download_pct;
  int unsigned     miss_abort_pct;
  int unsigned     prp_error_pct;
  int unsigned     fua_pct;
  int unsigned     unchecked_pct;
  int unsigned     abort_answer;
  int unsigned     host_error_pct;
  int unsigned     list_error_pct;
  int unsigned     buffer_windows;
  int unsigned     buffer_span;
  bit              reset_after[4];
  int unsigned     reset_at;
  bit              with_host_faults;
  int unsigned     fault_gap;
  int unsigned     doorbell_pct;
  int unsigned     msix_window;
  int unsigned     fatal_budget;
  int unsigned     spare_cqid;
  int unsigned     spare_size;

  localparam bit [1:0]  RESP_SLVERR = 2'b10;
  localparam bit [1:0]  RESP_DECERR = 2'b11;
  localparam bit [31:0] SLOT_SPAN   = BUF_SLOTS * CHUNK_BYTES;

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned     uid;
    int unsigned     nsid;
    longint unsigned slba;
    int unsigned     nlb;
  } extent_t;

  extent_t         writes_open[$];
  extent_t         writes_done[$];
  longint unsigned next_write_lba[5];
  int unsigned     io_running;
  int unsigned     admin_running;
  bit              phase_stop;
  bit              admin_stop;
  longint unsigned io_submitted;
  longint unsigned admin_sent;
  longint unsigned aborts_sent;
  longint unsigned identify_checked;

  // Injected faults and control actions
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    bit [1:0]        resp;
    bit [2:0]        kind;
  } host_fault_t;

  host_fault_t     host_faults[$];
  bit              buffer_read_fault;
  bit              buffer_write_fault;
  bit [1:0]        buffer_resp[$];
  bit              buffer_window_open;
  int unsigned     errors_logged_before;
  int unsigned     extra_running;
  longint unsigned host_errors_injected;
  longint unsigned buffer_windows_opened;
  longint unsigned doorbell_errors_checked;
  longint unsigned mask_windows;
  longint unsigned fn_mask_windows;
  longint unsigned msix_off_windows;
  longint unsigned churns;
  longint unsigned downloads_checked;
  longint unsigned missed_aborts;
  longint unsigned resets_done;

  // Fatal host faults and doorbell probes of random_host_faults
  bit              admin_busy;
  bit              fault_busy;
  bit              fatal_armed;
  bit              fatal_hit;
  int unsigned     fatal_at;
  int unsigned     fatal_used;
  host_fault_t     fatal_fault;
  int unsigned     fatal_qid;
  bit              fatal_on_sq;
  longint unsigned dropped_from;
  longint unsigned phase_begin;
  int unsigned     fetch_frozen[NUM_QUEUES];
  longint unsigned sq_fetch_faults;
  longint unsigned cq_write_faults;
  longint unsigned faults_not_hit;
  longint unsigned msix_faults;
  longint unsigned msix_faults_hit;
  longint unsigned captures_masked;
  longint unsigned probes_checked[4];
  longint unsigned unmapped_probes;

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + $urandom % (high - low + 1);
  endfunction

  function automatic int unsigned pick_size();
    int unsigned sizes[8];
    sizes = '{2, 3, 4, 8, 16, 32, 64, 256};
    return sizes[$urandom % 8];
  endfunction

  // --------------------------------------------------------------------------
  // Seed settings
  // --------------------------------------------------------------------------
  task automatic choose_settings();
    int unsigned queue_count;
    int unsigned total;
    int unsigned roll;

    roll = $urandom % 100;
    if (roll < 40) ending = END_PLAIN;
    else if (roll < 60) ending = END_SHUTDOWN;
    else if (roll < 80) ending = END_ABRUPT;
    else ending = END_DISABLE;
    phases = ($urandom % 100 < 25) ? 2 : 1;
    admin_size = pick(2, 32);
    ams = ($urandom % 2) ? 3'b001 : 3'b000;
    agg_tick = pick(16, 400);
    max_agg_time = pick(0, 6);
    coalescing = $urandom % 100 < 50;

    // Queue pairs, some SQs sharing a CQ
    queue_count = pick(1, 6);
    qids.delete();
    while (qids.size() < queue_count) begin
      int unsigned qid;
      bit used;
      qid = pick(1, NUM_QUEUES - 1);
      used = 1'b0;
      foreach (qids[i]) if (qids[i] == qid) used = 1'b1;
      if (!used) qids.push_back(qid);
    end
    total = pick(40, 120) / phases;
    foreach (qids[i]) begin
      int unsigned qid;
      qid = qids[i];
      sq_size[qid] = pick_size();
      cq_size[qid] = pick_size();
      cq_of[qid] = (i != 0 && $urandom % 4 == 0) ? cq_of[qids[$urandom % i]] : qid;
      prio_of[qid] = $urandom % 4;
      ien_of[qid] = $urandom % 10 != 0;
      depth_of[qid] = pick(1, 48);
      commands_of[qid] = total / queue_count + 1;
    end
    max_batch = pick(1, 8);
    victim_qid = ($urandom % 100 < 50) ? qids[$urandom % qids.size()] : 0;
    if (victim_qid != 0 && commands_of[victim_qid] < 8) victim_qid = 0;
    victim_at = (victim_qid != 0) ? pick(3, commands_of[victim_qid] / 2) : 0;

    write_pct = pick(0, 60);
    flush_pct = pick(0, 8);
    bad_pct = pick(0, 4);
    readback_pct = pick(0, 30);
    large_pct = pick(0, 6);
    prp1_offset_pct = pick(0, 60);
    list_offset_pct = pick(0, 70);
    admin_gap = pick(300, 4000);
    abort_pct = pick(0, 30);
    stop_after = pick(8000, 50000);

    // Host stalls: a CQ left unconsumed and a vector masked for a while. A
    // masked vector sends one message for its pending entries on unmask, so
    // it needs the aggregated message check.
    hold_cqid = ($urandom % 100 < 30) ? cq_of[qids[$urandom % qids.size()]] : 0;
    hold_at = pick(1000, 20000);
    hold_span = pick(500, 20000);
    mask_vector = (coalescing && $urandom % 100 < 40) ? cq_of[qids[$urandom % qids.size()]] : 0;
    mask_at = pick(1000, 20000);
    mask_span = pick(200, 10000);

    // Host memory
    csh_tb_top.u_host_mem.read_latency = pick(10, 400);
    csh_tb_top.u_host_mem.read_jitter = ($urandom % 2) ? pick(1, 400) : 0;
    csh_tb_top.u_host_mem.write_latency = pick(2, 120);
    csh_tb_top.u_host_mem.reorder = $urandom % 4 != 0;
    csh_tb_top.u_host_mem.interleave = $urandom % 3 != 0;
    csh_tb_top.u_host_mem.ready_gap_pct = pick(0, 40);
    csh_tb_top.u_host_mem.valid_gap_pct = pick(0, 40);

    // Buffer memory
    csh_tb_top.u_buf_mem.read_latency = pick(1, 24);
    csh_tb_top.u_buf_mem.write_latency = pick(1, 12);
    csh_tb_top.u_buf_mem.ready_gap_pct = pick(0, 40);
    csh_tb_top.u_buf_mem.valid_gap_pct = pick(0, 40);

    // Back end
    roll = $urandom % 4;
    csh_tb_top.u_be.latency = (roll == 0) ? pick(0, 20) : (roll == 3) ? pick(800, 2500) : pick(20, 800);
    csh_tb_top.u_be.latency_jitter = pick(0, 800);
    csh_tb_top.u_be.shuffle = $urandom % 4 != 0;
    csh_tb_top.u_be.early_done_pct = ($urandom % 2) ? pick(1, 60) : 0;
    csh_tb_top.u_be.cmd_gap_pct = pick(0, 40);
    csh_tb_top.u_be.chunk_gap_pct = pick(0, 40);
    csh_tb_top.u_be.slot_gap_pct = pick(0, 40);
    csh_tb_top.u_be.abort_gap_pct = pick(0, 40);
    csh_tb_top.u_be.done_gap_pct = pick(0, 40);

    // Host and firmware sides
    csh_tb_top.u_axil.skew_pct = pick(0, 50);
    csh_tb_top.u_axil.resp_gap_pct = pick(0, 50);
    csh_tb_top.u_drv.reap_interval = pick(1, 24);
    csh_tb_top.u_fw.use_irq = $urandom % 4 != 0;
    csh_tb_top.u_fw.poll_interval = pick(4, 64);
    csh_tb_top.u_ref.msix_aggregated = coalescing;

    tb_info($sformatf("random_mixed: %0d phase(s), ending %s, admin size %0d, AMS %0d, AGG_TICK %0d, coalescing %0d",
                      phases, ending.name(), admin_size, ams, agg_tick, coalescing));
    foreach (qids[i])
      tb_info($sformatf("random_mixed: SQ %0d size %0d prio %0d depth %0d on CQ %0d size %0d IEN %0d, %0d commands",
                        qids[i], sq_size[qids[i]], prio_of[qids[i]], depth_of[qids[i]], cq_of[qids[i]],
                        cq_size[cq_of[qids[i]]], ien_of[cq_of[qids[i]]], commands_of[qids[i]]));
    tb_info($sformatf("random_mixed: write %0d%%, flush %0d%%, bad %0d%%, read-back %0d%%, large %0d%%, abort %0d%%, SQ %0d deleted after %0d",
                      write_pct, flush_pct, bad_pct, readback_pct, large_pct, abort_pct, victim_qid, victim_at));
    tb_info($sformatf("random_mixed: CQ %0d held at %0d for %0d cycles, vector %0d masked at %0d for %0d cycles",
                      hold_cqid, hold_at, hold_span, mask_vector, mask_at, mask_span));
    tb_info($sformatf("random_mixed: host R latency %0d+%0d, W latency %0d, gaps %0d/%0d, back end %0d+%0d, early done %0d%%",
                      csh_tb_top.u_host_mem.read_latency, csh_tb_top.u_host_mem.read_jitter,
                      csh_tb_top.u_host_mem.write_latency, csh_tb_top.u_host_mem.ready_gap_pct,
                      csh_tb_top.u_host_mem.valid_gap_pct, csh_tb_top.u_be.latency,
                      csh_tb_top.u_be.latency_jitter, csh_tb_top.u_be.early_done_pct));
  endtask

  // Settings of the other random tests, drawn after those of random_mixed so
  // that random_mixed draws the same on every seed
  task automatic choose_extras();
    csh_tb_top.u_fw.capture_before_clear = with_control || with_errors;
    if (with_control) begin
      bit used;
      // The control thread owns the vector masks
      mask_vector = 0;
      csh_tb_top.u_ref.msix_aggregated = 1'b1;
      control_gap = pick(400, 4000);
      download_pct = pick(0, 30);
      miss_abort_pct = pick(0, 15);
      prp_error_pct = pick(0, 4);
      fua_pct = pick(0, 50);
      unchecked_pct = pick(0, 30);
      do begin
        churn_qid = pick(1, NUM_QUEUES - 1);
        used = 1'b0;
        foreach (qids[i]) if (qids[i] == churn_qid || cq_of[qids[i]] == churn_qid) used = 1'b1;
      end while (used);
      tb_info($sformatf("%s: control every %0d cycles, churn QID %0d, download %0d%%, missed abort %0d%%, PRP offset error %0d%%, FUA %0d%%, unchecked fields %0d%%",
                        test_name, control_gap, churn_qid, download_pct, miss_abort_pct, prp_error_pct, fua_pct,
                        unchecked_pct));

      // Late abort answers, taken from a plusarg so that no seed draws differently
      if ($value$plusargs("ABORT_ANSWER=%d", abort_answer)) begin
        csh_tb_top.u_be.abort_answer_delay = abort_answer;
        tb_info($sformatf("%s: the back end answers aborts %0d cycles after they hit", test_name, abort_answer));
      end
    end
    if (with_errors) begin
      host_error_pct = pick(2, 25);
      list_error_pct = pick(0, 40);
      buffer_windows = pick(0, 3);
      buffer_span = pick(100, 3000);
      tb_info($sformatf("%s: host error %0d%% (list pages %0d%%), %0d buffer windows of %0d cycles",
                        test_name, host_error_pct, list_error_pct, buffer_windows, buffer_span));
    end
    if (with_host_faults) begin
      bit used;
      buffer_windows = 0;
      victim_qid = 0;
      fault_gap = pick(300, 3000);
      doorbell_pct = pick(20, 80);
      msix_window = pick(200, 6000);
      fatal_budget = pick(1, 3);
      do begin
        spare_cqid = pick(1, NUM_QUEUES - 1);
        used = 1'b0;
        foreach (qids[i]) if (qids[i] == spare_cqid || cq_of[qids[i]] == spare_cqid) used = 1'b1;
      end while (used);
      spare_size = pick_size();
      tb_info($sformatf("%s: fault every %0d cycles, doorbell probes %0d%%, MSI-X windows of %0d cycles, %0d fatal faults, spare CQ %0d size %0d",
                        test_name, fault_gap, doorbell_pct, msix_window, fatal_budget, spare_cqid, spare_size));
    end
    if (with_resets) begin
      phases = pick(2, 3);
      victim_qid = 0;
      foreach (reset_after[i]) reset_after[i] = $urandom % 100 < 75;
      tb_info($sformatf("%s: %0d phases, reset after phase 0 %0d, after phase 1 %0d", test_name, phases,
                        reset_after[0], reset_after[1]));
    end
  endtask

  // --------------------------------------------------------------------------
  // Bookkeeping for commands freed without an entry
  // --------------------------------------------------------------------------
  function automatic void forget_open(input int sqid);
    csh_ref_model ref_model;
    int unsigned uids[$];
    ref_model = csh_tb_top.u_ref;
    foreach (ref_model.commands[uid]) begin
      if (!ref_model.commands[uid].completed && (sqid < 0 || ref_model.commands[uid].sqid == sqid))
        uids.push_back(uid);
    end
    foreach (uids[i]) begin
      int unsigned uid;
      int unsigned owner;
      int unsigned key;
      uid = uids[i];
      owner = ref_model.commands[uid].sqid;
      key = ref_model.key_of(owner, ref_model.commands[uid].cid);
      ref_model.commands[uid].implicit_ok = 1'b1;
      if (ref_model.live.exists(key) && ref_model.live[key] == uid) ref_model.live.delete(key);
      ref_model.release_pages(uid);
      if (csh_tb_top.u_drv.live_uid.exists(key) && csh_tb_top.u_drv.live_uid[key] == uid) begin
        csh_tb_top.u_drv.live_uid.delete(key);
        csh_tb_top.u_drv.live_per_sq[owner]--;
      end
      // The pages stay allocated, so a stray late write hits no later command
      csh_tb_top.u_drv.cmd_pages.delete(uid);
    end
  endfunction

  function automatic void forget_queues();
    forget_open(-1);
    csh_tb_top.u_drv.live_uid.delete();
    foreach (csh_tb_top.u_drv.live_per_sq[i]) csh_tb_top.u_drv.live_per_sq[i] = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      csh_tb_top.u_ref.remove_sq(q);
      csh_tb_top.u_ref.remove_cq(q);
      csh_tb_top.u_drv.sqs[q].valid = 1'b0;
      csh_tb_top.u_drv.cqs[q].valid = 1'b0;
    end
  endfunction

  // Finished Writes become read-back targets
  function automatic void retire_writes();
    extent_t still[$];
    foreach (writes_open[i]) begin
      int unsigned uid;
      uid = writes_open[i].uid;
      if (!csh_tb_top.u_drv.results.exists(uid) || !csh_tb_top.u_drv.results[uid].done) still.push_back(writes_open[i]);
      else if (csh_tb_top.u_drv.results[uid].status == ST_SUCCESS) writes_done.push_back(writes_open[i]);
    end
    writes_open = still;
  endfunction

  // --------------------------------------------------------------------------
  // Queue setup
  // --------------------------------------------------------------------------
  task automatic create_queues();
    bit [14:0] status;
    foreach (qids[i]) begin
      int unsigned qid;
      int unsigned cqid;
      qid = qids[i];
      cqid = cq_of[qid];
      if (cqid == qid) begin
        csh_tb_top.u_drv.program_vector(qid, 1'b0);
        csh_tb_top.u_drv.create_cq(qid, cq_size[qid], qid, ien_of[qid], status);
        if (status != ST_SUCCESS)
          tb_error($sformatf("random_mixed: Create I/O CQ %0d failed with %s", qid, status_name(status)));
      end
    end
    foreach (qids[i]) begin
      int unsigned qid;
      qid = qids[i];
      create_sq(qid);
    end
  endtask

  task automatic create_sq(input int unsigned qid);
    bit [14:0] status;
    csh_tb_top.u_drv.create_sq(qid, sq_size[qid], cq_of[qid], prio_of[qid], status);
    if (status != ST_SUCCESS)
      tb_error($sformatf("random_mixed: Create I/O SQ %0d failed with %s", qid, status_name(status)));
  endtask

  // --------------------------------------------------------------------------
  // SQ deletion under traffic
  // --------------------------------------------------------------------------
  task automatic delete_and_recreate(input int unsigned qid);
    bit [14:0] status;
    int unsigned cqid;
    longint unsigned posted;
    longint unsigned start;

    cqid = cq_of[qid];
    tb_info($sformatf("random_mixed: deleting SQ %0d with %0d commands open", qid,
                      csh_tb_top.u_drv.live_per_sq[qid]));
    // A Flush rung while the deletion runs is stored and never fetched, or is
    // fetched before the deletion starts
    fork
      csh_tb_top.u_drv.delete_sq(qid, status);
      begin
        repeat (pick(0, 300)) @(posedge csh_tb_top.clk);
        if (csh_tb_top.u_drv.sqs[qid].valid && csh_tb_top.u_drv.sq_free(qid) != 0) begin
          sqe_t sqe;
          int unsigned uid;
          sqe = csh_tb_top.u_drv.io_sqe(OPC_FLUSH, csh_tb_top.u_drv.take_cid(qid), 1, 0, 0, 0, 0);
          csh_tb_top.u_drv.submit_sqe(qid, sqe, uid);
          csh_tb_top.u_drv.ring(qid);
        end
      end
    join
    if (status != ST_SUCCESS)
      tb_error($sformatf("random_mixed: Delete I/O SQ %0d completed with %s", qid, status_name(status)));

    // Every entry of the SQ is in host memory before the deletion completes.
    // The host reaps them before the QID is reused, because their SQ head
    // belongs to the old queue.
    posted = csh_tb_top.u_ref.cqs[cqid].entries;
    start = cycle;
    while (csh_tb_top.u_drv.cqs[cqid].reaped < posted && cycle - start < 200000) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_drv.cqs[cqid].reaped < posted)
      tb_error($sformatf("random_mixed: CQ %0d entries not reaped after the deletion of SQ %0d", cqid, qid));
    forget_open(qid);

    create_sq(qid);
    csh_tb_top.u_drv.sqs[qid].next_cid = 16'h8000 | 16'(qid << 8);
  endtask

  // --------------------------------------------------------------------------
  // I/O traffic on one SQ
  // --------------------------------------------------------------------------
  function automatic int unsigned pick_nlb(input int unsigned nsid);
    int unsigned max_nlb;
    int unsigned roll;
    max_nlb = (nsid == 1) ? 511 : 63;
    roll = $urandom % 100;
    if (roll < large_pct) return max_nlb - $urandom % ((max_nlb + 1) / 4);
    if (roll < 45) return $urandom % ((max_nlb + 1) / 8);
    return $urandom % ((max_nlb + 1) / 32);
  endfunction

  task automatic io_thread(input int unsigned qid, input int unsigned phase);
    int unsigned batch;
    batch = 0;
    for (int unsigned n = 0; n < commands_of[qid] && !phase_stop; n++) begin
      int unsigned uid;
      int unsigned nsid;
      int unsigned nlb;
      int unsigned roll;
      longint unsigned slba;
      bit [7:0] opcode;
      int prp1_offset;
      int list_offset;

      // SQ deletion with this queue's commands in flight
      if (phase == 0 && qid == victim_qid && n == victim_at) begin
        csh_tb_top.u_drv.ring(qid);
        batch = 0;
        delete_and_recreate(qid);
      end

      // Depth and room, ringing what is queued before waiting
      if (csh_tb_top.u_drv.live_per_sq[qid] >= depth_of[qid] || csh_tb_top.u_drv.sq_free(qid) == 0 ||
          batch >= max_batch) begin
        csh_tb_top.u_drv.ring(qid);
        batch = 0;
        repeat ($urandom % 30) @(posedge csh_tb_top.clk);
      end
      while ((csh_tb_top.u_drv.live_per_sq[qid] >= depth_of[qid] || csh_tb_top.u_drv.sq_free(qid) == 0) &&
             !phase_stop)
        @(posedge csh_tb_top.clk);
      if (phase_stop) break;

      // Command shape
      opcode = OPC_READ;
      nsid = ($urandom % 2) ? 1 : 2;
      nlb = pick_nlb(nsid);
      slba = 0;
      roll = $urandom % 100;
      if (roll < flush_pct) begin
        opcode = OPC_FLUSH;
      end else if (roll < flush_pct + bad_pct) begin
        case ($urandom % 3)
          0: begin
            nsid = 3;
            nlb = $urandom % 8;
          end
          1: begin
            nsid = 4;
            nlb = $urandom % 4;
            slba = csh_tb_top.u_ref.ns_size[4] - nlb;
          end
          default: begin
            nsid = 2;
            nlb = 64;
          end
        endcase
      end else if (roll < flush_pct + bad_pct + write_pct) begin
        opcode = OPC_WRITE;
        slba = next_write_lba[nsid];
        next_write_lba[nsid] += nlb + 1;
        if (next_write_lba[nsid] + 512 > csh_tb_top.u_ref.ns_size[nsid]) begin
          opcode = OPC_READ;
          slba = 0;
        end
      end else if ($urandom % 100 < readback_pct && writes_done.size() != 0) begin
        extent_t target;
        target = writes_done[$urandom % writes_done.size()];
        nsid = target.nsid;
        slba = target.slba;
        nlb = target.nlb;
      end else begin
        longint unsigned limit;
        if ($urandom % 8 == 0) nsid = 4;
        if (nsid == 4) nlb = $urandom % 64;
        limit = (nsid == 1) ? NS1_WRITE_BASE : (nsid == 2) ? NS2_WRITE_BASE : csh_tb_top.u_ref.ns_size[4];
        slba = $urandom % (limit - nlb);
      end

      // Data pointer layout: PRP1 at a dword offset, and a list placed near the
      // end of its page in some commands so that it chains
      prp1_offset = ($urandom % 100 < prp1_offset_pct) ? 4 * ($urandom % 1024) : 0;
      list_offset = 0;
      if ($urandom % 100 < list_offset_pct)
        list_offset = ($urandom % 3 == 0) ? 12'hFF8 - 8 * ($urandom % 16) : 8 * ($urandom % 512);
      if (with_control && opcode == OPC_READ && $urandom % 100 < prp_error_pct)
        prp1_offset = 4 * ($urandom % 1024) + 1 + $urandom % 3;

      if (opcode == OPC_FLUSH) begin
        sqe_t sqe;
        int unsigned targets[5];
        targets = '{1, 2, 4, 32'hFFFF_FFFF, 3};
        sqe = csh_tb_top.u_drv.io_sqe(OPC_FLUSH, csh_tb_top.u_drv.take_cid(qid),
                                      targets[$urandom % ((bad_pct != 0) ? 5 : 4)], 0, 0, 0, 0);
        csh_tb_top.u_drv.submit_sqe(qid, sqe, uid);
      end else begin
        csh_tb_top.u_drv.submit_io(qid, opcode, nsid, slba, nlb, prp1_offset, list_offset, uid);
        if (opcode == OPC_WRITE && uid != 0) writes_open.push_back('{uid, nsid, slba, nlb});
        if (with_control && uid != 0) rewrite_entry(qid, uid);
        if (with_errors && uid != 0) begin
          if (buffer_window_open) csh_tb_top.u_ref.allow_status(uid, ST_INTERNAL_ERROR);
          if ($urandom % 100 < host_error_pct) inject_host_error(uid, opcode, prp1_offset);
        end
      end
      io_submitted++;
      batch++;
      if ((io_submitted & 15) == 0) retire_writes();
      if ($urandom % 4 == 0) repeat ($urandom % 40) @(posedge csh_tb_top.clk);
    end
    csh_tb_top.u_drv.ring(qid);
    io_running--;
  endtask

  // --------------------------------------------------------------------------
  // Admin traffic through the firmware
  // --------------------------------------------------------------------------
  // A live I/O command for Abort, or 0 when there is none
  function automatic int unsigned abort_target();
    int unsigned keys[$];
    foreach (csh_tb_top.u_drv.live_uid[key]) if ((key >> 16) != 0) keys.push_back(key);
    if (keys.size() == 0) return 0;
    return csh_tb_top.u_drv.live_uid[keys[$urandom % keys.size()]];
  endfunction

  task automatic identify_command();
    int unsigned uid;
    int unsigned cns;
    int unsigned nsid;
    int unsigned offset;
    int unsigned bad;
    bit [63:0] prp1;
    bit [63:0] prp2;
    sqe_t sqe;
    bit ok;

    cns = $urandom % 2;
    nsid = (cns == 0) ? pick(1, 4) : 0;
    offset = ($urandom % 2) ? 4 * ($urandom % 1024) : 0;
    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, PAGE_BYTES, offset, 0, prp1, prp2);
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_IDENTIFY, csh_tb_top.u_drv.take_cid(0));
    sqe[1] = nsid;
    sqe[6] = prp1[31:0];
    sqe[7] = prp1[63:32];
    sqe[8] = prp2[31:0];
    sqe[9] = prp2[63:32];
    sqe[10] = cns;
    csh_tb_top.u_drv.submit_sqe(0, sqe, uid);
    csh_tb_top.u_ref.expect_identify(uid, cns, prp1, prp2);
    csh_tb_top.u_drv.ring(0);
    csh_tb_top.u_drv.wait_done(uid, 200000, ok);
    if (!ok) return;
    expect_status(uid, ST_SUCCESS, "random_mixed Identify");

    bad = 0;
    for (int unsigned i = 0; i < PAGE_BYTES; i++) begin
      longint unsigned addr;
      bit [7:0] got;
      addr = (i < PAGE_BYTES - offset) ? prp1 + i : prp2 + (i - (PAGE_BYTES - offset));
      got = csh_tb_top.u_host_mem.read_byte(addr);
      if (got != identify_byte(cns, nsid, i) && bad < 4) begin
        tb_error($sformatf("random_mixed: Identify CNS %0d byte %0d at %h is %h, expected %h", cns, i, addr, got,
                           identify_byte(cns, nsid, i)));
        bad++;
      end
    end
    identify_checked++;
  endtask

  task automatic admin_thread();
    while (!admin_stop) begin
      int unsigned roll;
      int unsigned gap;
      sqe_t sqe;
      bit [14:0] status;
      bit [14:0] expected;
      bit [31:0] dw0;
      bit send;
      int unsigned abort_uid;

      admin_busy = 1'b0;
      gap = admin_gap / 2 + $urandom % admin_gap;
      for (int unsigned i = 0; i < gap && !admin_stop; i++) @(posedge csh_tb_top.clk);
      if (admin_stop) break;

      // The fault thread may need the admin queue to itself
      while (fault_busy && !admin_stop) @(posedge csh_tb_top.clk);
      if (admin_stop) break;
      admin_busy = 1'b1;

      if (with_control && $urandom % 100 < download_pct + miss_abort_pct) begin
        if ($urandom % (download_pct + miss_abort_pct) < download_pct) download_command();
        else missed_abort();
        admin_sent++;
        continue;
      end

      roll = $urandom % 100;
      if (roll < 20) begin
        identify_command();
        admin_sent++;
        continue;
      end

      send = 1'b1;
      expected = ST_SUCCESS;
      abort_uid = 0;
      sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, 0);
      if (roll < 20 + abort_pct) begin
        int unsigned target;
        target = abort_target();
        send = target != 0;
        if (send) begin
          csh_tb_top.u_ref.allow_status(target, ST_ABORT_REQUESTED);
          sqe = csh_tb_top.u_drv.admin_sqe(ADM_ABORT, 0);
          sqe[10] = (32'(csh_tb_top.u_drv.results[target].cid) << 16) | csh_tb_top.u_drv.results[target].sqid;
          aborts_sent++;
          abort_uid = target;
        end
      end else begin
        case ($urandom % 5)
          0: sqe[10] = ($urandom % 2) ? FID_NUM_QUEUES : FID_ARBITRATION;
          1: begin
            sqe = csh_tb_top.u_drv.admin_sqe(ADM_SET_FEATURES, 0);
            sqe[10] = FID_ARBITRATION;
            sqe[11] = $urandom & 32'hFFFF_FF07;
          end
          2: begin
            if (coalescing) begin
              sqe = csh_tb_top.u_drv.admin_sqe(ADM_SET_FEATURES, 0);
              sqe[10] = FID_INT_COALESCING;
              sqe[11] = (pick(0, max_agg_time) << 8) | pick(0, 7);
            end else begin
              sqe[10] = FID_INT_COALESCING;
            end
          end
          3: begin
            sqe = csh_tb_top.u_drv.admin_sqe(8'hC0 | 8'($urandom % 64), 0);
            expected = ST_INVALID_OPCODE;
          end
          default: sqe[10] = FID_NUM_QUEUES;
        endcase
      end

      if (send) begin
        csh_tb_top.u_drv.admin(sqe, status, dw0);
        if (csh_tb_top.u_drv.halted) break;
        if (status != expected)
          tb_error($sformatf("random_mixed: admin opcode %02h completed with %s, expected %s", sqe[0][7:0],
                             status_name(status), status_name(expected)));
        if (with_control && abort_uid != 0 && status == ST_SUCCESS && !dw0[0]) check_abort_hit(abort_uid);
        admin_sent++;
      end
    end
    admin_busy = 1'b0;
    admin_running--;
  endtask

  // FUA and fields that the checks ignore, set in the entry before its doorbell
  function automatic void rewrite_entry(input int unsigned qid, input int unsigned uid);
    longint unsigned slot_addr;
    int unsigned     junk[$];
    slot_addr = csh_tb_top.u_drv.sqs[qid].base + 64'(csh_tb_top.u_ref.commands[uid].slot) * 64;
    if ($urandom % 100 < fua_pct) csh_tb_top.u_ref.commands[uid].sqe[12][30] = 1'b1;
    if ($urandom % 100 < unchecked_pct) begin
      junk = '{2, 3, 4, 5, 13, 14, 15};
      foreach (junk[i]) if ($urandom % 2) csh_tb_top.u_ref.commands[uid].sqe[junk[i]] = $urandom;
      if ($urandom % 2) csh_tb_top.u_ref.commands[uid].sqe[0][9:8] = 2'($urandom);
    end
    for (int i = 0; i < 16; i++)
      csh_tb_top.u_host_mem.write_dword(slot_addr + 4 * i, csh_tb_top.u_ref.commands[uid].sqe[i]);
  endfunction

  // --------------------------------------------------------------------------
  // Admin actions of random_control
  // --------------------------------------------------------------------------
  // An Abort reported as a hit needs its target completed with 0007h
  task automatic check_abort_hit(input int unsigned uid);
    longint unsigned start;
    start = cycle;
    while (!csh_tb_top.u_drv.results[uid].done && !csh_tb_top.u_ref.commands[uid].implicit_ok &&
           !csh_tb_top.u_drv.halted && cycle - start < 200000)
      @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_drv.halted || csh_tb_top.u_ref.commands[uid].implicit_ok) return;
    if (!csh_tb_top.u_drv.results[uid].done)
      tb_error($sformatf("%s: abort target SQ %0d CID %0d never completed", test_name,
                         csh_tb_top.u_drv.results[uid].sqid, csh_tb_top.u_drv.results[uid].cid));
    else if (csh_tb_top.u_drv.results[uid].status != ST_ABORT_REQUESTED)
      tb_error($sformatf("%s: Abort of SQ %0d CID %0d reported a hit, the command completed with %s", test_name,
                         csh_tb_top.u_drv.results[uid].sqid, csh_tb_top.u_drv.results[uid].cid,
                         status_name(csh_tb_top.u_drv.results[uid].status)));
  endtask

  // An Abort of a CID that no command of the SQ carries stays armed
  task automatic missed_abort();
    sqe_t sqe;
    bit [14:0] status;
    bit [31:0] dw0;
    int unsigned sqid;
    bit [15:0] cid;
    sqid = qids[$urandom % qids.size()];
    cid = 16'hFF00 | 16'($urandom % 256);
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_ABORT, 0);
    sqe[10] = (32'(cid) << 16) | sqid;
    csh_tb_top.u_drv.admin(sqe, status, dw0);
    if (csh_tb_top.u_drv.halted) return;
    if (status != ST_SUCCESS || !dw0[0])
      tb_error($sformatf("%s: Abort of absent SQ %0d CID %h completed with %s DW0 %h, expected a miss", test_name,
                         sqid, cid, status_name(status), dw0));
    missed_aborts++;
  endtask

  // Firmware Image Download, moved by firmware DMA into the buffer
  task automatic download_command();
    int unsigned length;
    int unsigned offset;
    int unsigned list_offset;
    int unsigned uid;
    int unsigned expected_uid;
    int record;
    int unsigned bad;
    bit [63:0] prp1;
    bit [63:0] prp2;
    sqe_t sqe;
    bit ok;

    length = 4 * (($urandom % 4 == 0) ? pick(1, 65536) : pick(1, 4096));
    offset = ($urandom % 2) ? 4 * ($urandom % 1024) : 0;
    list_offset = ($urandom % 2) ? 8 * ($urandom % 512) : 0;

    // The host data carries the command number, so nothing may be submitted
    // between here and the entry
    while (csh_tb_top.u_drv.sq_free(0) == 0 && !csh_tb_top.u_drv.halted) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_drv.halted) return;
    expected_uid = csh_tb_top.u_ref.next_uid;
    csh_tb_top.u_drv.build_prps(expected_uid, length, offset, list_offset, prp1, prp2);
    csh_tb_top.u_drv.write_host_data(expected_uid, prp1, prp2, length);
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_FW_DOWNLOAD, csh_tb_top.u_drv.take_cid(0));
    sqe[6] = prp1[31:0];
    sqe[7] = prp1[63:32];
    sqe[8] = prp2[31:0];
    sqe[9] = prp2[63:32];
    sqe[10] = length / 4 - 1;
    csh_tb_top.u_drv.submit_sqe(0, sqe, uid);
    if (uid == 0) return;
    if (uid != expected_uid) tb_error($sformatf("%s: download got command number %0d, expected %0d", test_name, uid,
                                                expected_uid));
    csh_tb_top.u_ref.expect_host_pages(uid, prp1, prp2, length);
    csh_tb_top.u_drv.ring(0);
    csh_tb_top.u_drv.wait_done(uid, 400000, ok);
    if (!ok) return;
    expect_status(uid, ST_SUCCESS, $sformatf("%s download of %0d bytes", test_name, length));

    record = -1;
    foreach (csh_tb_top.u_fw.downloads[i])
      if (csh_tb_top.u_fw.downloads[i].cid == sqe[0][31:16] && csh_tb_top.u_fw.downloads[i].sqid == 0) record = i;
    if (record < 0) begin
      tb_error($sformatf("%s: firmware has no record of the download of CID %h", test_name, sqe[0][31:16]));
      return;
    end
    if (csh_tb_top.u_fw.downloads[record].requests != (length + PAGE_BYTES - 1) / PAGE_BYTES)
      tb_error($sformatf("%s: download of %0d bytes took %0d DMA requests", test_name, length,
                         csh_tb_top.u_fw.downloads[record].requests));
    bad = 0;
    for (int unsigned i = 0; i < length; i++) begin
      bit [7:0] got;
      got = csh_tb_top.u_buf_mem.read_byte(csh_tb_top.u_fw.downloads[record].buffer + i);
      if (got != host_pattern(uid, i) && bad < 4) begin
        tb_error($sformatf("%s: downloaded byte %0d of %0d (PRP1 offset %0d) is %h, host byte %h", test_name, i,
                           length, offset, got, host_pattern(uid, i)));
        bad++;
      end
    end
    csh_tb_top.u_fw.downloads.delete(record);
    downloads_checked++;
  endtask

  // --------------------------------------------------------------------------
  // Control actions of random_control
  // --------------------------------------------------------------------------
  task automatic wait_span(input int unsigned span);
    for (int unsigned i = 0; i < span && !admin_stop; i++) @(posedge csh_tb_top.clk);
  endtask

  // One invalid doorbell, then its capture through the firmware
  task automatic bad_doorbell();
    int unsigned candidates[$];
    int unsigned qid;
    int unsigned size;
    int unsigned logged;
    bit          sq;
    bit [1:0]    reason;
    bit [31:0]   value;
    bit [31:0]   info;
    longint unsigned start;

    sq = $urandom % 2;
    if ($urandom % 2) begin
      for (int q = 1; q < NUM_QUEUES; q++) begin
        bit used;
        used = q == churn_qid || csh_tb_top.u_drv.sqs[q].valid || csh_tb_top.u_drv.cqs[q].valid;
        foreach (qids[i]) if (qids[i] == q || cq_of[qids[i]] == q) used = 1'b1;
        if (!used) candidates.push_back(q);
      end
      if (candidates.size() == 0) return;
      qid = candidates[$urandom % candidates.size()];
      value = $urandom % 256;
      reason = CSH_APB_DBERR_ABSENT;
    end else begin
      foreach (qids[i]) if (qids[i] != victim_qid) candidates.push_back(qids[i]);
      if (candidates.size() == 0) return;
      qid = candidates[$urandom % candidates.size()];
      if (!sq) qid = cq_of[qid];
      size = sq ? csh_tb_top.u_drv.sqs[qid].size : csh_tb_top.u_drv.cqs[qid].size;
      if (!(sq ? csh_tb_top.u_drv.sqs[qid].valid : csh_tb_top.u_drv.cqs[qid].valid)) return;
      value = size + $urandom % 64;
      reason = CSH_APB_DBERR_SIZE;
    end

    logged = csh_tb_top.u_fw.dberr_info_log.size();
    csh_tb_top.u_axil.write(sq ? sq_tail_doorbell(qid) : cq_head_doorbell(qid), value);
    start = cycle;
    while (csh_tb_top.u_fw.dberr_info_log.size() == logged && cycle - start < 20000 && !csh_tb_top.u_drv.halted)
      @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_drv.halted) return;
    if (csh_tb_top.u_fw.dberr_info_log.size() == logged) begin
      tb_error($sformatf("%s: %s doorbell of QID %0d with %h raised no DB_ERR", test_name, sq ? "SQ tail" : "CQ head",
                         qid, value));
      return;
    end
    info = csh_tb_top.u_fw.dberr_info_log[logged];
    if (info[CSH_APB_DBERR_QID_LSB+:CSH_APB_DBERR_QID_W] != qid || info[CSH_APB_DBERR_SQ_LSB] != sq ||
        info[CSH_APB_DBERR_REASON_LSB+:CSH_APB_DBERR_REASON_W] != reason || info[CSH_APB_DBERR_OVERFLOW_LSB] ||
        csh_tb_top.u_fw.dberr_value_log[logged] != value)
      tb_error($sformatf("%s: %s doorbell of QID %0d with %h captured as DBERR_INFO %h DBERR_VALUE %h, expected reason %0d",
                         test_name, sq ? "SQ tail" : "CQ head", qid, value, info,
                         csh_tb_top.u_fw.dberr_value_log[logged], reason));
    if (csh_tb_top.u_fw.dberr_info_log.size() > logged + 1)
      tb_error($sformatf("%s: %0d doorbell errors captured for one bad doorbell", test_name,
                         csh_tb_top.u_fw.dberr_info_log.size() - logged));
    doorbell_errors_checked++;
  endtask

  // A vector mask, the Function Mask or MSI-X Enable held for a while. Once a
  // BAR0 read has returned, no message may go out until the release.
  task automatic mask_window(input int unsigned kind);
    int unsigned vectors[$];
    int unsigned vector;
    bit [31:0]   value;

    case (kind)
      0: begin
        vectors.push_back(0);
        for (int q = 1; q < NUM_QUEUES; q++)
          if (csh_tb_top.u_drv.cqs[q].valid && csh_tb_top.u_drv.cqs[q].ien && q != churn_qid)
            vectors.push_back(csh_tb_top.u_drv.cqs[q].vector);
        vector = vectors[$urandom % vectors.size()];
        csh_tb_top.u_drv.set_vector_mask(vector, 1'b1);
        mask_windows++;
      end
      1: begin
        @(negedge csh_tb_top.clk);
        csh_tb_top.msix_fn_mask = 1'b1;
        fn_mask_windows++;
      end
      default: begin
        @(negedge csh_tb_top.clk);
        csh_tb_top.msix_enable = 1'b0;
        msix_off_windows++;
      end
    endcase
    repeat (2) @(posedge csh_tb_top.clk);
    csh_tb_top.u_axil.read(BAR_CSTS, value);
    if (kind == 0) csh_tb_top.u_ref.quiet[vector] = 1'b1;
    else csh_tb_top.u_ref.quiet_all = 1'b1;

    wait_span(pick(100, 8000));

    csh_tb_top.u_ref.quiet_all = 1'b0;
    case (kind)
      0: begin
        csh_tb_top.u_ref.quiet[vector] = 1'b0;
        csh_tb_top.u_drv.set_vector_mask(vector, 1'b0);
      end
      1: begin
        @(negedge csh_tb_top.clk);
        csh_tb_top.msix_fn_mask = 1'b0;
        csh_tb_top.u_ref.fn_mask_fall();
      end
      default: begin
        // Messages looked up while MSI-X was off are lost
        @(negedge csh_tb_top.clk);
        csh_tb_top.msix_enable = 1'b1;
        for (int v = 0; v < NUM_VECTORS; v++) csh_tb_top.u_ref.vectors[v].owed = 0;
      end
    endcase
  endtask

  // A queue pair created, used, refused deletion of its CQ, then deleted
  task automatic churn_queue();
    bit [14:0] status;
    int unsigned qid;
    int unsigned count;
    int unsigned uid;
    longint unsigned posted;
    longint unsigned start;

    qid = churn_qid;
    csh_tb_top.u_drv.program_vector(qid, 1'b0);
    csh_tb_top.u_drv.create_cq(qid, pick_size(), qid, $urandom % 4 != 0, status);
    if (csh_tb_top.u_drv.halted) return;
    if (status != ST_SUCCESS) begin
      tb_error($sformatf("%s: Create I/O CQ %0d failed with %s", test_name, qid, status_name(status)));
      return;
    end
    csh_tb_top.u_drv.create_sq(qid, pick_size(), qid, $urandom % 4, status);
    if (csh_tb_top.u_drv.halted) return;
    if (status != ST_SUCCESS) tb_error($sformatf("%s: Create I/O SQ %0d failed with %s", test_name, qid,
                                                 status_name(status)));

    // A CQ with an SQ on it is not deleted
    if ($urandom % 2) begin
      csh_tb_top.u_drv.delete_cq(qid, status);
      if (csh_tb_top.u_drv.halted) return;
      if (status != ST_INVALID_QDEL)
        tb_error($sformatf("%s: Delete I/O CQ %0d with its SQ valid completed with %s", test_name, qid,
                           status_name(status)));
    end

    count = pick(1, 24);
    for (int unsigned n = 0; n < count && !admin_stop && !csh_tb_top.u_drv.halted; n++) begin
      int unsigned nlb;
      nlb = $urandom % 32;
      if (csh_tb_top.u_drv.sq_free(qid) == 0) csh_tb_top.u_drv.ring(qid);
      csh_tb_top.u_drv.submit_io(qid, OPC_READ, 1, $urandom % (NS1_WRITE_BASE - nlb), nlb, -1, -1, uid);
      if ($urandom % 3 == 0) csh_tb_top.u_drv.ring(qid);
    end
    csh_tb_top.u_drv.ring(qid);
    wait_span(pick(0, 3000));
    if (csh_tb_top.u_drv.halted) return;

    // The SQ goes first, with commands possibly in flight, and the host
    // reaps what was posted before the CQ goes
    csh_tb_top.u_drv.delete_sq(qid, status);
    if (csh_tb_top.u_drv.halted) return;
    if (status != ST_SUCCESS) tb_error($sformatf("%s: Delete I/O SQ %0d completed with %s", test_name, qid,
                                                 status_name(status)));
    posted = csh_tb_top.u_ref.cqs[qid].entries;
    start = cycle;
    while (csh_tb_top.u_drv.cqs[qid].reaped < posted && cycle - start < 200000 && !csh_tb_top.u_drv.halted)
      @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_drv.halted) return;
    forget_open(qid);
    csh_tb_top.u_drv.delete_cq(qid, status);
    if (csh_tb_top.u_drv.halted) return;
    if (status != ST_SUCCESS) tb_error($sformatf("%s: Delete I/O CQ %0d completed with %s", test_name, qid,
                                                 status_name(status)));
    // The deletion clears the aggregation count, so unsignalled entries get no message
    csh_tb_top.u_ref.vectors[qid].owed = 0;
    csh_tb_top.u_drv.set_vector_mask(qid, 1'b1);
    churns++;
  endtask

  task automatic control_thread();
    while (!admin_stop && !csh_tb_top.u_drv.halted) begin
      int unsigned roll;
      wait_span(control_gap / 2 + $urandom % control_gap);
      if (admin_stop || csh_tb_top.u_drv.halted) break;
      roll = $urandom % 100;
      if (roll < 35) bad_doorbell();
      else if (roll < 60) mask_window(0);
      else if (roll < 72) mask_window(1);
      else if (roll < 80) mask_window(2);
      else churn_queue();
    end
    extra_running--;
  endtask

  // --------------------------------------------------------------------------
  // Faults of random_errors
  // --------------------------------------------------------------------------
  // A host error response on one data or list page of a command. The pages
  // are never freed, so the fault stays with this command.
  function automatic void inject_host_error(input int unsigned uid, input bit [7:0] opcode, input int prp1_offset);
    longint unsigned pages[$];
    longint unsigned page;
    int unsigned     data_pages;
    bit              on_list;
    host_fault_t     fault;

    if (!csh_tb_top.u_drv.cmd_pages.exists(uid) || !csh_tb_top.u_ref.commands[uid].to_backend ||
        csh_tb_top.u_ref.commands[uid].status != ST_SUCCESS || csh_tb_top.u_ref.commands[uid].length == 0)
      return;
    pages = csh_tb_top.u_drv.cmd_pages[uid];
    data_pages = (prp1_offset + csh_tb_top.u_ref.commands[uid].length + PAGE_BYTES - 1) / PAGE_BYTES;
    on_list = pages.size() > data_pages && $urandom % 100 < list_error_pct;
    page = on_list ? pages[data_pages + $urandom % (pages.size() - data_pages)] : pages[$urandom % data_pages];
    fault.low = page;
    fault.high = page + PAGE_BYTES - 1;
    fault.resp = ($urandom % 2) ? RESP_SLVERR : RESP_DECERR;
    fault.kind = on_list ? CSH_APB_ERR_PRP_LIST : (opcode == OPC_WRITE) ? CSH_APB_ERR_DATA_READ : CSH_APB_ERR_DATA_WRITE;
    csh_tb_top.u_host_mem.add_error(fault.low, fault.high, fault.resp, fault.kind != CSH_APB_ERR_DATA_WRITE,
                                    fault.kind == CSH_APB_ERR_DATA_WRITE);
    host_faults.push_back(fault);
    csh_tb_top.u_ref.expect_status(uid, ST_DATA_XFER_ERROR);
    csh_tb_top.u_drv.cmd_pages.delete(uid);
    host_errors_injected++;
  endfunction

  // Buffer errors on every slot for a while. Every Read and Write that is
  // open meanwhile may end with Internal Error.
  task automatic buffer_fault_thread();
    for (int unsigned w = 0; w < buffer_windows && !admin_stop; w++) begin
      bit [1:0] resp;
      bit       on_read;
      bit       on_write;
      wait_span(pick(2000, 30000));
      if (admin_stop || csh_tb_top.u_drv.halted) break;
      resp = ($urandom % 2) ? RESP_SLVERR : RESP_DECERR;
      on_read = $urandom % 3 != 0;
      on_write = !on_read || $urandom % 2;
      buffer_window_open = 1'b1;
      foreach (csh_tb_top.u_ref.commands[uid])
        if (!csh_tb_top.u_ref.commands[uid].completed && csh_tb_top.u_ref.commands[uid].hw_path)
          csh_tb_top.u_ref.allow_status(uid, ST_INTERNAL_ERROR);
      csh_tb_top.u_buf_mem.add_error(BUF_SLOT_BASE, BUF_SLOT_BASE + SLOT_SPAN - 1, resp, on_read, on_write);
      buffer_read_fault |= on_read;
      buffer_write_fault |= on_write;
      buffer_resp.push_back(resp);
      buffer_windows_opened++;
      wait_span(buffer_span);
      csh_tb_top.u_buf_mem.clear_errors();
      buffer_window_open = 1'b0;
    end
    extra_running--;
  endtask

  // Every capture that firmware read belongs to an injected fault
  task automatic check_error_log();
    int unsigned matched;
    matched = 0;
    for (int unsigned i = errors_logged_before; i < csh_tb_top.u_fw.err_log.size(); i++) begin
      bit [31:0]       info;
      longint unsigned addr;
      bit [2:0]        kind;
      bit [1:0]        resp;
      bit              ok;
      info = csh_tb_top.u_fw.err_log[i].info;
      addr = csh_tb_top.u_fw.err_log[i].addr;
      kind = info[CSH_APB_ERR_KIND_LSB+:CSH_APB_ERR_KIND_W];
      resp = info[CSH_APB_ERR_RESP_LSB+:CSH_APB_ERR_RESP_W];
      ok = 1'b0;
      if (info[CSH_APB_ERR_BUF_LSB]) begin
        ok = ((kind == CSH_APB_ERR_BUF_READ && buffer_read_fault) || (kind == CSH_APB_ERR_BUF_WRITE && buffer_write_fault)) &&
             addr >= BUF_SLOT_BASE && addr < BUF_SLOT_BASE + SLOT_SPAN;
        if (ok) begin
          ok = 1'b0;
          foreach (buffer_resp[r]) if (buffer_resp[r] == resp) ok = 1'b1;
        end
      end else begin
        foreach (host_faults[f])
          if (addr >= host_faults[f].low && addr <= host_faults[f].high && kind == host_faults[f].kind &&
              resp == host_faults[f].resp)
            ok = 1'b1;
      end
      if (!ok)
        tb_error($sformatf("%s: captured ERR_INFO %h ERR_ADDR %h at cycle %0d matches no injected fault", test_name,
                           info, addr, csh_tb_top.u_fw.err_log[i].at));
      else matched++;
    end
    if (host_errors_injected + buffer_windows_opened != 0 && matched == 0) begin
      bit any_failed;
      any_failed = 1'b0;
      foreach (csh_tb_top.u_drv.results[uid])
        if (csh_tb_top.u_drv.results[uid].done && (csh_tb_top.u_drv.results[uid].status == ST_DATA_XFER_ERROR ||
                                                   csh_tb_top.u_drv.results[uid].status == ST_INTERNAL_ERROR))
          any_failed = 1'b1;
      if (any_failed) tb_error($sformatf("%s: commands failed on injected faults but firmware read no capture",
                                         test_name));
    end
    tb_info($sformatf("%s: %0d error captures read by firmware, all matched to %0d host faults and %0d buffer windows",
                      test_name, matched, host_errors_injected, buffer_windows_opened));
    errors_logged_before = csh_tb_top.u_fw.err_log.size();
  endtask

  // --------------------------------------------------------------------------
  // Faults of random_host_faults
  // --------------------------------------------------------------------------
  function automatic bit capture_matches(host_fault_t fault, int unsigned index);
    bit [31:0]       info;
    longint unsigned addr;
    info = csh_tb_top.u_fw.err_log[index].info;
    addr = csh_tb_top.u_fw.err_log[index].addr;
    return !info[CSH_APB_ERR_BUF_LSB] && info[CSH_APB_ERR_KIND_LSB+:CSH_APB_ERR_KIND_W] == fault.kind &&
           info[CSH_APB_ERR_RESP_LSB+:CSH_APB_ERR_RESP_W] == fault.resp && addr >= fault.low && addr <= fault.high;
  endfunction

  // A controller event seen by firmware since the count given, and the state
  // that HWSTAT then holds
  task automatic expect_event(input int bit_index, input longint unsigned count_before, input bit [2:0] state,
                              input string what);
    longint unsigned start;
    bit [31:0]       hwstat;
    start = cycle;
    while (csh_tb_top.u_fw.events_seen[bit_index] == count_before && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_fw.events_seen[bit_index] == count_before)
      tb_error($sformatf("%s: firmware saw no event %0d %s", test_name, bit_index, what));
    csh_tb_top.u_apb.read(CSH_APB_HWSTAT, hwstat);
    if (hwstat[CSH_APB_HWSTAT_STATE_LSB+:CSH_APB_HWSTAT_STATE_W] != state)
      tb_error($sformatf("%s: HWSTAT %h %s, expected state %0d", test_name, hwstat, what, state));
  endtask

  // A fault that failed a transfer between since and latest shows in a
  // capture. The capture may miss it only while another error held the
  // registers. Firmware then read that error with OVERFLOW set, or read it
  // just before the fault and cleared the event after it.
  task automatic expect_capture(input host_fault_t fault, input longint unsigned since, input longint unsigned latest,
                                input string what);
    longint unsigned start;
    int unsigned     first;
    bit              other;

    first = 0;
    while (first < csh_tb_top.u_fw.err_log.size() && csh_tb_top.u_fw.err_log[first].at + 100 < since) first++;
    start = cycle;
    forever begin
      for (int unsigned i = first; i < csh_tb_top.u_fw.err_log.size(); i++)
        if (capture_matches(fault, i)) return;
      if (cycle - start >= 5000) break;
      @(posedge csh_tb_top.clk);
    end
    other = 1'b0;
    for (int unsigned i = first; i < csh_tb_top.u_fw.err_log.size(); i++) begin
      if (!capture_matches(fault, i) &&
          (csh_tb_top.u_fw.err_log[i].info[CSH_APB_ERR_OVERFLOW_LSB] || csh_tb_top.u_fw.err_log[i].at <= latest + 100)) begin
        if (!other)
          tb_info($sformatf("%s: %s between cycles %0d and %0d found ERR_INFO %h ERR_ADDR %h read at cycle %0d instead",
                            test_name, what, since, latest, csh_tb_top.u_fw.err_log[i].info,
                            csh_tb_top.u_fw.err_log[i].addr, csh_tb_top.u_fw.err_log[i].at));
        other = 1'b1;
      end
    end
    if (!other)
      tb_error($sformatf("%s: %s failed a host transfer in %h..%h but firmware read no capture of kind %0d",
                         test_name, what, fault.low, fault.high, fault.kind));
    else captures_masked++;
  endtask

  // One doorbell write that must fail with one of the reasons in the mask, or
  // raise nothing when the mask is 0. With absent_if_off, ABSENT is also
  // accepted once a CSTS read after the write finds RDY at 0.
  task automatic doorbell_probe(input bit [13:0] addr, input bit [31:0] value, input int unsigned qid, input bit sq,
                                input bit [3:0] reasons, input bit absent_if_off, input string what);
    int unsigned     logged;
    longint unsigned start;
    bit [31:0]       info;
    bit [31:0]       csts;
    bit [1:0]        reason;

    logged = csh_tb_top.u_fw.dberr_info_log.size();
    csh_tb_top.u_axil.write(addr, value);
    if (absent_if_off) begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (!csts[0]) reasons[CSH_APB_DBERR_ABSENT] = 1'b1;
    end

    if (reasons == 0) begin
      repeat (2000) @(posedge csh_tb_top.clk);
      if (csh_tb_top.u_fw.dberr_info_log.size() != logged)
        tb_error($sformatf("%s: %s (write of %h to %h) raised DB_ERR, DBERR_INFO %h", test_name, what, value, addr,
                           csh_tb_top.u_fw.dberr_info_log[logged]));
      unmapped_probes++;
      return;
    end

    start = cycle;
    while (csh_tb_top.u_fw.dberr_info_log.size() == logged && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_fw.dberr_info_log.size() == logged) begin
      tb_error($sformatf("%s: %s (write of %h to %h) raised no DB_ERR", test_name, what, value, addr));
      return;
    end
    repeat (100) @(posedge csh_tb_top.clk);
    info = csh_tb_top.u_fw.dberr_info_log[logged];
    reason = info[CSH_APB_DBERR_REASON_LSB+:CSH_APB_DBERR_REASON_W];
    if (info[CSH_APB_DBERR_QID_LSB+:CSH_APB_DBERR_QID_W] != qid || info[CSH_APB_DBERR_SQ_LSB] != sq ||
        !reasons[reason] || info[CSH_APB_DBERR_OVERFLOW_LSB] || csh_tb_top.u_fw.dberr_value_log[logged] != value)
      tb_error($sformatf("%s: %s (QID %0d, value %h) captured as DBERR_INFO %h DBERR_VALUE %h, expected reasons %b",
                         test_name, what, qid, value, info, csh_tb_top.u_fw.dberr_value_log[logged], reasons));
    if (csh_tb_top.u_fw.dberr_info_log.size() > logged + 1)
      tb_error($sformatf("%s: %s raised %0d doorbell errors", test_name, what,
                         csh_tb_top.u_fw.dberr_info_log.size() - logged));
    probes_checked[reason]++;
  endtask

  // An invalid doorbell while the controller runs
  task automatic running_probe();
    int unsigned candidates[$];
    int unsigned qid;
    int unsigned size;
    int unsigned roll;
    bit          sq;
    bit [15:0]   low;
    bit [31:0]   value;

    roll = $urandom % 100;
    sq = $urandom % 2;
    value = $urandom;
    if (roll < 20) begin
      for (int q = 1; q < NUM_QUEUES; q++)
        if (!(sq ? csh_tb_top.u_drv.sqs[q].valid : csh_tb_top.u_drv.cqs[q].valid)) candidates.push_back(q);
      if (candidates.size() == 0) return;
      qid = candidates[$urandom % candidates.size()];
      doorbell_probe(sq ? sq_tail_doorbell(qid) : cq_head_doorbell(qid), value, qid, sq,
                     4'b1 << CSH_APB_DBERR_ABSENT, 1'b0, sq ? "SQ tail of an absent SQ" : "CQ head of an absent CQ");

    end else if (roll < 45) begin
      for (int q = 0; q < NUM_QUEUES; q++)
        if (sq ? csh_tb_top.u_drv.sqs[q].valid : csh_tb_top.u_drv.cqs[q].valid) candidates.push_back(q);
      if (candidates.size() == 0) return;
      qid = candidates[$urandom % candidates.size()];
      size = sq ? csh_tb_top.u_drv.sqs[qid].size : csh_tb_top.u_drv.cqs[qid].size;
      if ($urandom % 2) low = 16'(size + $urandom % 64);
      else low = 16'((pick(1, 15) << 12) | $urandom % 4096);
      value[15:0] = low;
      doorbell_probe(sq ? sq_tail_doorbell(qid) : cq_head_doorbell(qid), value, qid, sq,
                     4'b1 << CSH_APB_DBERR_SIZE, 1'b0, sq ? "SQ tail beyond the size" : "CQ head beyond the size");

    end else if (roll < 80) begin
      // Every entry of the CQ has been consumed, so any other head lies
      // beyond the entries posted: the spare CQ, or the admin CQ once the
      // admin queue is idle and reaped
      if (($urandom % 2) && csh_tb_top.u_drv.cqs[spare_cqid].valid) begin
        qid = spare_cqid;
        size = csh_tb_top.u_drv.cqs[qid].size;
        value[15:0] = 16'(1 + $urandom % (size - 1));
        doorbell_probe(cq_head_doorbell(qid), value, qid, 1'b0, 4'b1 << CSH_APB_DBERR_BEYOND, 1'b0,
                       "CQ head beyond the entries of the spare CQ");
      end else begin
        longint unsigned start;
        while (admin_busy && !admin_stop) @(posedge csh_tb_top.clk);
        if (admin_stop) return;
        fault_busy = 1'b1;
        start = cycle;
        while ((csh_tb_top.u_drv.live_per_sq[0] != 0 || csh_tb_top.u_ref.cqs[0].tail != csh_tb_top.u_drv.cqs[0].head) &&
               cycle - start < 20000)
          @(posedge csh_tb_top.clk);
        if (csh_tb_top.u_drv.live_per_sq[0] != 0 || csh_tb_top.u_ref.cqs[0].tail != csh_tb_top.u_drv.cqs[0].head) begin
          tb_error($sformatf("%s: admin CQ not reaped while the admin queue is idle (tail %0d, host head %0d)", test_name,
                             csh_tb_top.u_ref.cqs[0].tail, csh_tb_top.u_drv.cqs[0].head));
          fault_busy = 1'b0;
          return;
        end
        // Lets the head doorbell of the last reap take effect
        repeat (300) @(posedge csh_tb_top.clk);
        size = csh_tb_top.u_drv.cqs[0].size;
        value[15:0] = 16'((csh_tb_top.u_drv.cqs[0].head + 1 + $urandom % (size - 1)) % size);
        doorbell_probe(cq_head_doorbell(0), value, 0, 1'b0, 4'b1 << CSH_APB_DBERR_BEYOND, 1'b0,
                       "CQ head beyond the entries of the admin CQ");
        fault_busy = 1'b0;
      end

    end else begin
      bit [13:0] addr;
      addr = 14'h1108 + 14'(4 * ($urandom % ((14'h2000 - 14'h1108) / 4)));
      doorbell_probe(addr, value, 0, 1'b0, 4'b0, 1'b0, "write above the doorbells of the 33 queue pairs");
    end
  endtask

  // Error responses on the message writes of one vector for a while. The
  // model fails every write that touches the 32-byte beat, so the vector that
  // shares the beat may be hit as well.
  task automatic msix_fault();
    int unsigned     vectors[$];
    int unsigned     vector;
    host_fault_t     fault;
    longint unsigned since;
    longint unsigned fatal_before;
    longint unsigned hits;
    longint unsigned latest;
    bit [31:0]       csts;

    vectors.push_back(0);
    for (int q = 1; q < NUM_QUEUES; q++)
      if (csh_tb_top.u_drv.cqs[q].valid && csh_tb_top.u_drv.cqs[q].ien) vectors.push_back(csh_tb_top.u_drv.cqs[q].vector);
    vector = vectors[$urandom % vectors.size()];
    fault.low = msix_address(vector) & ~64'h1F;
    fault.high = fault.low + 31;
    fault.resp = ($urandom % 2) ? RESP_SLVERR : RESP_DECERR;
    fault.kind = CSH_APB_ERR_MSIX_WRITE;
    host_faults.push_back(fault);
    fatal_before = csh_tb_top.u_fw.events_seen[CSH_APB_EVT_FATAL];
    since = cycle;
    csh_tb_top.u_host_mem.add_error(fault.low, fault.high, fault.resp, 1'b0, 1'b1);
    msix_faults++;

    wait_span(msix_window / 2 + $urandom % msix_window);
    hits = csh_tb_top.u_host_mem.remove_error(fault.low, fault.high);
    // The response of the last failed write may come a while after the removal
    latest = cycle + csh_tb_top.u_host_mem.write_latency + 1000;

    // A failed message changes nothing else
    repeat (300) @(posedge csh_tb_top.clk);
    csh_tb_top.u_axil.read(BAR_CSTS, csts);
    if (csts[1] || csh_tb_top.u_fw.events_seen[CSH_APB_EVT_FATAL] != fatal_before)
      tb_error($sformatf("%s: failed message writes of vector %0d made the controller fatal (CSTS %h)", test_name, vector,
                         csts));
    if (hits != 0) begin
      msix_faults_hit++;
      expect_capture(fault, since, latest, $sformatf("MSI-X fault on vector %0d", vector));
    end
  endtask

  // A host error on the reads of one SQ or the entry writes of one CQ. The
  // admin queue needs an admin command to hit the fault, and an idle I/O queue
  // gets a Flush.
  task automatic host_fatal_fault();
    int unsigned     qid;
    int unsigned     nudge_sqid;
    int unsigned     size;
    int unsigned     uid;
    int unsigned     candidates[$];
    longint unsigned since;
    longint unsigned start;
    longint unsigned fatal_before;
    longint unsigned hits;
    longint unsigned cfs_seen;
    longint unsigned hit_at;
    bit              nudged;
    bit [31:0]       csts;
    sqe_t            sqe;

    fatal_on_sq = $urandom % 2;
    qid = ($urandom % 4 == 0) ? 0 : qids[$urandom % qids.size()];
    if (!fatal_on_sq) qid = cq_of[qid];
    fatal_qid = qid;
    if (fatal_on_sq) begin
      size = csh_tb_top.u_drv.sqs[qid].size;
      fatal_fault.low = csh_tb_top.u_drv.sqs[qid].base;
      fatal_fault.high = fatal_fault.low + 64 * size - 1;
      fatal_fault.kind = CSH_APB_ERR_SQ_FETCH;
      dropped_from = csh_tb_top.u_ref.sqs[qid].submitted -
                     (csh_tb_top.u_drv.sqs[qid].tail + size - csh_tb_top.u_ref.sqs[qid].fetch) % size;
      csh_tb_top.u_ref.sq_head_unknown[qid] = 1'b1;
    end else begin
      size = csh_tb_top.u_drv.cqs[qid].size;
      fatal_fault.low = csh_tb_top.u_drv.cqs[qid].base;
      fatal_fault.high = fatal_fault.low + 16 * size - 1;
      fatal_fault.kind = CSH_APB_ERR_CQ_WRITE;
    end
    fatal_fault.resp = ($urandom % 2) ? RESP_SLVERR : RESP_DECERR;
    host_faults.push_back(fatal_fault);
    tb_info($sformatf("%s: %s fault on %s %0d at cycle %0d", test_name, fatal_fault.resp == RESP_SLVERR ? "SLVERR" : "DECERR",
                      fatal_on_sq ? "SQ" : "CQ", qid, cycle));
    fatal_before = csh_tb_top.u_fw.events_seen[CSH_APB_EVT_FATAL];
    since = cycle;
    csh_tb_top.u_host_mem.add_error(fatal_fault.low, fatal_fault.high, fatal_fault.resp, fatal_on_sq, !fatal_on_sq);

    if (qid == 0) begin
      sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, csh_tb_top.u_drv.take_cid(0));
      sqe[10] = FID_NUM_QUEUES;
      csh_tb_top.u_drv.submit_sqe(0, sqe, uid);
      csh_tb_top.u_drv.ring(0);
    end
    foreach (qids[i]) if (fatal_on_sq ? qids[i] == qid : cq_of[qids[i]] == qid) candidates.push_back(qids[i]);
    nudge_sqid = (qid == 0) ? 0 : candidates[$urandom % candidates.size()];
    nudged = qid == 0;
    start = cycle;
    while (csh_tb_top.u_host_mem.error_hits(fatal_fault.low, fatal_fault.high) == 0 && cycle - start < 40000) begin
      if (!nudged && cycle - start >= 3000 && csh_tb_top.u_drv.sq_free(nudge_sqid) != 0) begin
        sqe = csh_tb_top.u_drv.io_sqe(OPC_FLUSH, csh_tb_top.u_drv.take_cid(nudge_sqid), 1, 0, 0, 0, 0);
        csh_tb_top.u_drv.submit_sqe(nudge_sqid, sqe, uid);
        csh_tb_top.u_drv.ring(nudge_sqid);
        nudged = 1'b1;
      end
      @(posedge csh_tb_top.clk);
    end
    hits = csh_tb_top.u_host_mem.error_hits(fatal_fault.low, fatal_fault.high);
    hit_at = cycle;

    // Nothing failed: the range goes and the controller stays healthy
    if (hits == 0) begin
      hits = csh_tb_top.u_host_mem.remove_error(fatal_fault.low, fatal_fault.high);
      if (hits == 0) begin
        faults_not_hit++;
        csh_tb_top.u_ref.sq_head_unknown[qid] = 1'b0;
        repeat (300) @(posedge csh_tb_top.clk);
        csh_tb_top.u_axil.read(BAR_CSTS, csts);
        if (csts[1] || csh_tb_top.u_fw.events_seen[CSH_APB_EVT_FATAL] != fatal_before)
          tb_error($sformatf("%s: controller fatal (CSTS %h) with no failed transfer", test_name, csts));
        tb_info($sformatf("%s: fault on %s %0d failed no transfer", test_name, fatal_on_sq ? "SQ" : "CQ", qid));
        return;
      end
    end

    // CSTS.CFS, the FATAL event and the capture, and fetching stops
    start = cycle;
    do csh_tb_top.u_axil.read(BAR_CSTS, csts);
    while (!csts[1] && cycle - start < 20000);
    if (!csts[1])
      tb_error($sformatf("%s: CSTS.CFS not set after the host error on %s %0d (CSTS %h)", test_name,
                         fatal_on_sq ? "SQ" : "CQ", qid, csts));
    if (!csts[0]) tb_error($sformatf("%s: CSTS.RDY fell after the host error (CSTS %h)", test_name, csts));
    cfs_seen = cycle;
    tb_info($sformatf("%s: first failed transfer at cycle %0d, CSTS.CFS read as 1 at cycle %0d", test_name, hit_at,
                      cfs_seen));
    repeat (64) @(posedge csh_tb_top.clk);
    for (int q = 0; q < NUM_QUEUES; q++) fetch_frozen[q] = csh_tb_top.u_ref.sqs[q].fetch;
    expect_event(CSH_APB_EVT_FATAL, fatal_before, CSH_APB_STATE_READY, "after the host error");
    expect_capture(fatal_fault, since, cfs_seen, fatal_on_sq ? "SQ fetch fault" : "CQ entry write fault");
    if (fatal_on_sq) sq_fetch_faults++;
    else cq_write_faults++;
    fatal_hit = 1'b1;
    phase_stop = 1'b1;
  endtask

  task automatic fault_thread();
    longint unsigned start;
    start = cycle;
    while (!admin_stop && !fatal_hit) begin
      int unsigned gap;
      gap = fault_gap / 2 + $urandom % fault_gap;
      for (int unsigned i = 0; i < gap && !admin_stop && !(fatal_armed && cycle - start >= fatal_at); i++)
        @(posedge csh_tb_top.clk);
      if (admin_stop) break;

      if (fatal_armed && cycle - start >= fatal_at) begin
        while (admin_busy) @(posedge csh_tb_top.clk);
        fault_busy = 1'b1;
        host_fatal_fault();
        fatal_armed = 1'b0;
        // A fatal fault keeps the admin thread out until the recovery
        if (!fatal_hit) fault_busy = 1'b0;
      end else if ($urandom % 100 < doorbell_pct) begin
        running_probe();
      end else begin
        msix_fault();
      end
    end
    extra_running--;
  endtask

  // CC.EN cleared with the host quiet and every CQ held, so the probes are
  // the only doorbells. An SQ tail written during the drain fails with
  // NOT_READY, and one written after it with ABSENT.
  task automatic disable_with_probes();
    int unsigned     candidates[$];
    int unsigned     qid;
    bit [31:0]       cc;
    bit [31:0]       csts;
    bit              sq;
    longint unsigned start;
    longint unsigned disabling_before;
    longint unsigned disabled_before;

    for (int q = 0; q < NUM_QUEUES; q++)
      if (csh_tb_top.u_drv.cqs[q].valid) csh_tb_top.u_drv.hold_cq(q, 1'b1);
    repeat (300) @(posedge csh_tb_top.clk);
    csh_tb_top.u_ref.allow_implicit_all();

    for (int q = 0; q < NUM_QUEUES; q++) if (csh_tb_top.u_drv.sqs[q].valid) candidates.push_back(q);
    qid = candidates[$urandom % candidates.size()];
    disabling_before = csh_tb_top.u_fw.events_seen[CSH_APB_EVT_DISABLING];
    disabled_before = csh_tb_top.u_fw.events_seen[CSH_APB_EVT_DISABLED];
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc & ~32'h1);
    doorbell_probe(sq_tail_doorbell(qid), $urandom, qid, 1'b1, 4'b1 << CSH_APB_DBERR_NOT_READY, 1'b1,
                   "SQ tail during the disable");

    start = cycle;
    do csh_tb_top.u_axil.read(BAR_CSTS, csts);
    while (csts[0] && cycle - start < 400000);
    if (csts[0]) tb_error($sformatf("%s: CSTS.RDY still 1 %0d cycles after CC.EN was cleared", test_name, cycle - start));
    if (csts[1]) tb_error($sformatf("%s: CSTS.CFS still set after the disable (CSTS %h)", test_name, csts));
    tb_info($sformatf("%s: disabled after %0d cycles", test_name, cycle - start));
    expect_event(CSH_APB_EVT_DISABLING, disabling_before, CSH_APB_STATE_DISABLED, "for the start of the disable");
    expect_event(CSH_APB_EVT_DISABLED, disabled_before, CSH_APB_STATE_DISABLED, "for the end of the disable");

    // The queues are gone
    candidates.delete();
    sq = $urandom % 2;
    for (int q = 0; q < NUM_QUEUES; q++)
      if (sq ? csh_tb_top.u_drv.sqs[q].valid : csh_tb_top.u_drv.cqs[q].valid) candidates.push_back(q);
    qid = candidates[$urandom % candidates.size()];
    doorbell_probe(sq ? sq_tail_doorbell(qid) : cq_head_doorbell(qid), $urandom, qid, sq,
                   4'b1 << CSH_APB_DBERR_ABSENT, 1'b0, sq ? "SQ tail after the disable" : "CQ head after the disable");

    repeat (200) @(posedge csh_tb_top.clk);
    forget_queues();
    for (int v = 0; v < NUM_VECTORS; v++) csh_tb_top.u_ref.vectors[v].owed = 0;
  endtask

  // The host resets the controller after CSTS.CFS
  task automatic recover_from_fatal();
    int unsigned dropped_seen;

    // Fetching stopped, and no entry of the failed reads went on
    for (int q = 0; q < NUM_QUEUES; q++)
      if (csh_tb_top.u_ref.sqs[q].valid && csh_tb_top.u_ref.sqs[q].fetch != fetch_frozen[q])
        tb_error($sformatf("%s: SQ %0d fetched from slot %0d to %0d after CSTS.CFS was set", test_name, q,
                           fetch_frozen[q], csh_tb_top.u_ref.sqs[q].fetch));
    dropped_seen = 0;
    if (fatal_on_sq) begin
      foreach (csh_tb_top.u_ref.commands[uid]) begin
        if (csh_tb_top.u_ref.commands[uid].sqid == fatal_qid && csh_tb_top.u_ref.commands[uid].sq_index >= dropped_from &&
            csh_tb_top.u_ref.commands[uid].submit_cycle >= phase_begin &&
            (csh_tb_top.u_ref.commands[uid].be_seen || csh_tb_top.u_ref.commands[uid].completed)) begin
          if (dropped_seen < 4)
            tb_error($sformatf("%s: SQ %0d CID %0d went on after its fetch failed", test_name, fatal_qid,
                               csh_tb_top.u_ref.commands[uid].cid));
          dropped_seen++;
        end
      end
    end

    void'(csh_tb_top.u_host_mem.remove_error(fatal_fault.low, fatal_fault.high));
    tb_info($sformatf("%s: recovery from the fatal state with %0d commands open", test_name,
                      csh_tb_top.u_ref.outstanding()));
    disable_with_probes();
    fatal_used++;
    fatal_hit = 1'b0;
    fault_busy = 1'b0;
  endtask

  // An SQ tail after a shutdown request fails even though the SQ is valid
  task automatic shutdown_probe();
    int unsigned candidates[$];
    int unsigned qid;
    for (int q = 0; q < NUM_QUEUES; q++) if (csh_tb_top.u_drv.sqs[q].valid) candidates.push_back(q);
    qid = candidates[$urandom % candidates.size()];
    doorbell_probe(sq_tail_doorbell(qid), $urandom, qid, 1'b1, 4'b1 << CSH_APB_DBERR_NOT_READY, 1'b0,
                   "SQ tail after the shutdown");
  endtask

  task automatic create_spare_cq();
    bit [14:0] status;
    csh_tb_top.u_drv.program_vector(spare_cqid, 1'b1);
    csh_tb_top.u_drv.create_cq(spare_cqid, spare_size, spare_cqid, 1'b0, status);
    if (status != ST_SUCCESS)
      tb_error($sformatf("%s: Create I/O CQ %0d failed with %s", test_name, spare_cqid, status_name(status)));
  endtask

  task automatic test_random_host_faults();
    int unsigned     phase;
    longint unsigned events_before;
    int unsigned     kinds[8];

    test_name = "random_host_faults";
    with_errors = 1'b1;
    with_host_faults = 1'b1;
    choose_settings();
    choose_extras();
    next_write_lba[1] = NS1_WRITE_BASE;
    next_write_lba[2] = NS2_WRITE_BASE;

    csh_tb_top.apply_reset(10);
    start_threads();
    csh_tb_top.u_fw.check_id();
    csh_tb_top.u_fw.enable_events(32'h0000_3FFF);
    setup_namespaces();
    csh_tb_top.u_apb.write(CSH_APB_AGG_TICK, agg_tick);
    csh_tb_top.u_drv.program_vector(0, 1'b0);
    stats_begin();

    // Each fatal fault ends a phase, and the host resets the controller
    phase = 0;
    forever begin
      phase_begin = cycle;
      events_before = csh_tb_top.u_fw.events_seen[CSH_APB_EVT_ENABLED];
      csh_tb_top.u_drv.enable(admin_size, ams);
      expect_event(CSH_APB_EVT_ENABLED, events_before, CSH_APB_STATE_READY, "after the enable");
      create_queues();
      create_spare_cq();
      fatal_armed = fatal_used < fatal_budget;
      fatal_at = pick(500, 20000);
      run_phase(phase, ending != END_PLAIN, 1'b0);
      if (!fatal_hit) break;
      recover_from_fatal();
      phase++;
    end
    if (ending == END_DISABLE) disable_with_probes();
    if (ending == END_SHUTDOWN || ending == END_ABRUPT) begin
      int event_bit;
      event_bit = (ending == END_ABRUPT) ? CSH_APB_EVT_SHN_ABRUPT : CSH_APB_EVT_SHN_NORMAL;
      events_before = csh_tb_top.u_fw.events_seen[event_bit];
      shutdown(ending == END_ABRUPT);
      expect_event(event_bit, events_before, (ending == END_ABRUPT) ? CSH_APB_STATE_SHN_ABRUPT : CSH_APB_STATE_SHN_NORMAL,
                   "for the shutdown");
      shutdown_probe();
    end

    check_idle();
    tb_info($sformatf("%s: %0d SQ fetch and %0d CQ write faults recovered, %0d missed, %0d MSI-X windows (%0d hit), %0d captures masked by another",
                      test_name, sq_fetch_faults, cq_write_faults, faults_not_hit, msix_faults, msix_faults_hit,
                      captures_masked));
    foreach (csh_tb_top.u_fw.err_log[i])
      if (!csh_tb_top.u_fw.err_log[i].info[CSH_APB_ERR_BUF_LSB])
        kinds[csh_tb_top.u_fw.err_log[i].info[CSH_APB_ERR_KIND_LSB+:CSH_APB_ERR_KIND_W]]++;
    tb_info($sformatf("%s: host captures SQ_FETCH %0d, PRP_LIST %0d, DATA_READ %0d, DATA_WRITE %0d, CQ_WRITE %0d, MSIX_WRITE %0d",
                      test_name, kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5]));
    tb_info($sformatf("%s: doorbell probes ABSENT %0d, SIZE %0d, BEYOND %0d, NOT_READY %0d, unmapped %0d", test_name,
                      probes_checked[CSH_APB_DBERR_ABSENT], probes_checked[CSH_APB_DBERR_SIZE],
                      probes_checked[CSH_APB_DBERR_BEYOND], probes_checked[CSH_APB_DBERR_NOT_READY], unmapped_probes));
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // One phase of mixed traffic
  // --------------------------------------------------------------------------
  task automatic run_phase(input int unsigned phase, input bit stop_early, input bit for_reset);
    longint unsigned start;
    longint unsigned elapsed;
    bit held;
    bit masked;
    bit hold_done;
    bit mask_done;

    phase_stop = 1'b0;
    admin_stop = 1'b0;
    io_running = qids.size();
    admin_running = 1;
    foreach (qids[i]) begin
      fork
        automatic int unsigned qid = qids[i];
        io_thread(qid, phase);
      join_none
    end
    fork
      admin_thread();
    join_none
    extra_running = 0;
    if (with_control) begin
      extra_running++;
      fork
        control_thread();
      join_none
    end
    if (with_errors && buffer_windows != 0) begin
      extra_running++;
      fork
        buffer_fault_thread();
      join_none
    end
    if (with_host_faults) begin
      extra_running++;
      fork
        fault_thread();
      join_none
    end

    // Traffic is cut short before a disable or shutdown, so commands are in
    // flight, and otherwise after a fixed span to bound the run time
    start = cycle;
    held = 1'b0;
    masked = 1'b0;
    hold_done = hold_cqid == 0;
    mask_done = mask_vector == 0;
    while (io_running != 0 || fatal_armed) begin
      elapsed = cycle - start;
      if (elapsed >= (stop_early ? stop_after : PHASE_CYCLES)) phase_stop = 1'b1;
      if (!hold_done && elapsed >= hold_at) begin
        csh_tb_top.u_drv.hold_cq(hold_cqid, 1'b1);
        held = 1'b1;
        hold_done = 1'b1;
      end
      if (held && elapsed >= hold_at + hold_span) begin
        csh_tb_top.u_drv.hold_cq(hold_cqid, 1'b0);
        held = 1'b0;
      end
      if (!mask_done && elapsed >= mask_at) begin
        csh_tb_top.u_drv.set_vector_mask(mask_vector, 1'b1);
        masked = 1'b1;
        mask_done = 1'b1;
      end
      if (masked && cycle - start >= mask_at + mask_span) begin
        csh_tb_top.u_drv.set_vector_mask(mask_vector, 1'b0);
        masked = 1'b0;
      end
      @(posedge csh_tb_top.clk);
    end
    if (held) csh_tb_top.u_drv.hold_cq(hold_cqid, 1'b0);
    if (masked) csh_tb_top.u_drv.set_vector_mask(mask_vector, 1'b0);
    admin_stop = 1'b1;
    if (for_reset) return;
    while (admin_running != 0 || extra_running != 0) @(posedge csh_tb_top.clk);
    tb_info($sformatf("random_mixed: phase %0d traffic ends with %0d commands open, %0d I/O and %0d admin sent",
                      phase, csh_tb_top.u_ref.outstanding(), io_submitted, admin_sent));
  endtask

  // --------------------------------------------------------------------------
  // Mode changes
  // --------------------------------------------------------------------------
  task automatic clear_enable();
    bit [31:0] cc;
    bit [31:0] csts;
    longint unsigned start;

    csh_tb_top.u_ref.allow_implicit_all();
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc & ~32'h1);
    start = cycle;
    do csh_tb_top.u_axil.read(BAR_CSTS, csts);
    while (csts[0] && cycle - start < 400000);
    if (csts[0]) tb_error($sformatf("random_mixed: CSTS.RDY still 1 %0d cycles after CC.EN was cleared", cycle - start));
    if (csts[1]) tb_error($sformatf("random_mixed: CSTS %h after the disable", csts));
    tb_info($sformatf("random_mixed: disabled after %0d cycles", cycle - start));

    // Let the reaper take the entries written during the disable, then drop
    // the rest. The disable clears the aggregation counts, so entries not yet
    // signalled never get a message.
    repeat (200) @(posedge csh_tb_top.clk);
    forget_queues();
    for (int v = 0; v < NUM_VECTORS; v++) csh_tb_top.u_ref.vectors[v].owed = 0;
  endtask

  // The block is reset with commands in flight and brought up again
  task automatic reset_in_traffic(input int unsigned phase);
    tb_info($sformatf("%s: reset after phase %0d with %0d commands open", test_name, phase,
                      csh_tb_top.u_ref.outstanding()));
    stop_threads();
    while (admin_running != 0 || extra_running != 0) @(posedge csh_tb_top.clk);
    check_masks_first_cycle($sformatf("%s reset after phase %0d", test_name, phase));
    writes_open.delete();
    resets_done++;

    start_threads();
    csh_tb_top.u_fw.enable_events(32'h0000_3FFF);
    setup_namespaces();
    csh_tb_top.u_apb.write(CSH_APB_AGG_TICK, agg_tick);
    csh_tb_top.u_drv.program_vector(0, 1'b0);
  endtask

  task automatic shutdown(input bit abrupt);
    bit [31:0] cc;
    bit [31:0] csts;
    longint unsigned start;

    // Fetching stops at the shutdown, so every rung entry is fetched first
    start = cycle;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      while (csh_tb_top.u_ref.sqs[q].valid && csh_tb_top.u_ref.sqs[q].fetch != csh_tb_top.u_ref.sqs[q].tail &&
             cycle - start < 100000)
        @(posedge csh_tb_top.clk);
    end
    if (abrupt) csh_tb_top.u_ref.allow_implicit_all();
    tb_info($sformatf("random_mixed: %s shutdown with %0d commands open", abrupt ? "abrupt" : "normal",
                      csh_tb_top.u_ref.outstanding()));
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc | (abrupt ? 32'h2 << 14 : 32'h1 << 14));

    // Firmware acknowledges on its own
    start = cycle;
    do begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[0] !== 1'b1) tb_error($sformatf("random_mixed: CSTS.RDY reads 0 during the shutdown (CSTS %h)", csts));
    end while (csts[3:2] != 2'b10 && csts[0] === 1'b1 && cycle - start < 400000);
    if (csts[3:2] != 2'b10)
      tb_error($sformatf("random_mixed: CSTS.SHST %b %0d cycles after the shutdown request", csts[3:2], cycle - start));
    tb_info($sformatf("random_mixed: shutdown complete after %0d cycles", cycle - start));
    if (abrupt) begin
      repeat (200) @(posedge csh_tb_top.clk);
      forget_open(-1);
    end
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  task automatic check_idle();
    longint unsigned start;

    // Timed messages fire within TIME ticks of their first entry
    start = cycle;
    while (csh_tb_top.u_ref.outstanding() != 0 && cycle - start < 400000) @(posedge csh_tb_top.clk);
    repeat ((max_agg_time + 1) * agg_tick + 1000) @(posedge csh_tb_top.clk);

    if (csh_tb_top.u_host_mem.reads_outstanding != 0 || csh_tb_top.u_host_mem.aw_queue.size() != 0 ||
        csh_tb_top.u_host_mem.b_queue.size() != 0)
      tb_error($sformatf("random_mixed: host memory has %0d reads and %0d writes open at the end",
                         csh_tb_top.u_host_mem.reads_outstanding, csh_tb_top.u_host_mem.aw_queue.size()));
    if (csh_tb_top.u_buf_mem.ar_queue.size() != 0 || csh_tb_top.u_buf_mem.aw_queue.size() != 0 ||
        csh_tb_top.u_buf_mem.b_queue.size() != 0)
      tb_error("random_mixed: buffer memory has transfers open at the end");
    if (csh_tb_top.u_be.commands.size() != 0 || csh_tb_top.u_be.done_queue.size() != 0)
      tb_error($sformatf("random_mixed: back end holds %0d commands at the end", csh_tb_top.u_be.commands.size()));
    tb_info($sformatf("random_mixed: %0d I/O commands, %0d admin commands, %0d aborts, %0d Identify pages checked",
                      io_submitted, admin_sent, aborts_sent, identify_checked));
    if (with_control)
      tb_info($sformatf("%s: %0d bad doorbells checked, %0d vector masks, %0d Function Masks, %0d MSI-X off, %0d queue churns, %0d downloads checked, %0d missed aborts, DB_ERR events %0d",
                        test_name, doorbell_errors_checked, mask_windows, fn_mask_windows, msix_off_windows, churns,
                        downloads_checked, missed_aborts, csh_tb_top.u_fw.events_seen[CSH_APB_EVT_DB_ERR]));
    if (with_control && abort_answer != 0) begin
      tb_info($sformatf("%s: %0d commands answered late, %0d marked by an abort slot in the reference model",
                        test_name, csh_tb_top.u_be.late_answers,
                        csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT]));
      if (csh_tb_top.u_ref.window_marked[csh_ref_model::MARK_SLOT] == 0)
        tb_error($sformatf("%s: late abort answers on, but no command was marked by an abort slot, the case is not reached",
                           test_name));
    end
    if (with_errors) begin
      check_error_log();
      tb_info($sformatf("%s: %0d host faults, %0d buffer windows, XFER_ERR events %0d", test_name,
                        host_errors_injected, buffer_windows_opened, csh_tb_top.u_fw.events_seen[CSH_APB_EVT_XFER_ERR]));
    end
    if (with_resets) tb_info($sformatf("%s: %0d resets in traffic", test_name, resets_done));
  endtask

  task automatic test_random_mixed(input string name);
    test_name = name;
    with_control = name == "random_control";
    with_errors = name == "random_errors";
    with_resets = name == "random_reset";
    choose_settings();
    choose_extras();
    next_write_lba[1] = NS1_WRITE_BASE;
    next_write_lba[2] = NS2_WRITE_BASE;

    csh_tb_top.apply_reset(10);
    start_threads();
    csh_tb_top.u_fw.check_id();
    csh_tb_top.u_fw.enable_events(32'h0000_3FFF);
    setup_namespaces();
    csh_tb_top.u_apb.write(CSH_APB_AGG_TICK, agg_tick);
    csh_tb_top.u_drv.program_vector(0, 1'b0);
    stats_begin();

    for (int unsigned phase = 0; phase < phases; phase++) begin
      bit last;
      last = phase + 1 == phases;
      csh_tb_top.u_drv.enable(admin_size, ams);
      create_queues();
      run_phase(phase, !last || ending != END_PLAIN, !last && reset_after[phase]);
      if (!last && reset_after[phase]) reset_in_traffic(phase);
      else if (!last || ending == END_DISABLE) clear_enable();
    end
    if (ending == END_SHUTDOWN || ending == END_ABRUPT) shutdown(ending == END_ABRUPT);

    check_idle();
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // random_reserve
  // --------------------------------------------------------------------------
  localparam int unsigned IO_LIMIT          = NUM_CTX - ADMIN_RESERVE;
  localparam int unsigned AER_LIMIT         = 4;
  localparam int unsigned ADMIN_LIMIT       = 60000;
  localparam int unsigned RESERVE_MAX_CYCLE = 1500000;

  // Contexts held as the back-end and firmware ports show them. A context is
  // held by the back end from its descriptor until its done and every slot
  // counted in it are back, and by firmware from the pop of its mailbox entry
  // until the firmware completion. Both are lower bounds of the block's own
  // count, which also covers parsing and the wait for a CQ slot.
  bit              reserve_watch;
  bit              be_held[NUM_CTX];
  bit              be_done_got[NUM_CTX];
  int unsigned     be_done_slots[NUM_CTX];
  int unsigned     be_returns[NUM_CTX];
  bit              fw_io_held[NUM_CTX];
  bit              fw_admin_held[NUM_CTX];
  int unsigned     io_held;
  int unsigned     io_held_max;
  int unsigned     admin_held;
  int unsigned     admin_held_max;
  bit [31:0]       mbox_info_seen;
  int unsigned     fwcpl_ctx_seen;
  longint unsigned full_cycles;
  longint unsigned below_cycles;
  int unsigned     limit_errors;

  // Stimulus and results
  int unsigned     fw_io_pct;
  int unsigned     admin_workers;
  int unsigned     aer_outstanding;
  int unsigned     aer_gap;
  int unsigned     hold_windows;
  int unsigned     hold_span_max;
  int unsigned     workers_running;
  int unsigned     aer_uids[$];
  longint unsigned admin_done;
  longint unsigned admin_while_full;
  longint unsigned admin_latency_max;
  longint unsigned aers_sent;
  longint unsigned aers_while_full;
  longint unsigned holds_done;

  function automatic void reserve_clear();
    foreach (be_held[i]) begin
      be_held[i] = 1'b0;
      be_done_got[i] = 1'b0;
      be_done_slots[i] = 0;
      be_returns[i] = 0;
      fw_io_held[i] = 1'b0;
      fw_admin_held[i] = 1'b0;
    end
    io_held = 0;
    io_held_max = 0;
    admin_held = 0;
    admin_held_max = 0;
    full_cycles = 0;
    below_cycles = 0;
    limit_errors = 0;
  endfunction

  function automatic void be_release(input int unsigned ctx);
    if (be_held[ctx] && be_done_got[ctx] && be_returns[ctx] == be_done_slots[ctx]) begin
      be_held[ctx] = 1'b0;
      io_held--;
    end
  endfunction

  // New holders are counted before this cycle's releases, because a context
  // is freed only after its done or firmware completion
  always @(posedge csh_tb_top.clk) begin
    if (reserve_watch && csh_tb_top.rst_n) begin
      bit apb_done;
      int unsigned ctx;
      apb_done = csh_tb_top.apb_psel && csh_tb_top.apb_penable && csh_tb_top.apb_pready;

      // Holders taken on
      if (csh_tb_top.be_cmd_valid && csh_tb_top.be_cmd_ready) begin
        ctx = csh_tb_top.be_cmd_ctx;
        if (be_held[ctx] || fw_io_held[ctx] || fw_admin_held[ctx])
          tb_error($sformatf("random_reserve: descriptor for ctx %0d, which is still held", ctx));
        if (csh_tb_top.be_cmd_sqid == 0)
          tb_error($sformatf("random_reserve: descriptor for ctx %0d names the admin SQ", ctx));
        if (!be_held[ctx]) io_held++;
        be_held[ctx] = 1'b1;
        be_done_got[ctx] = 1'b0;
        be_returns[ctx] = 0;
      end
      if (apb_done && !csh_tb_top.apb_pwrite && csh_tb_top.apb_paddr == CSH_APB_MBOX_INFO)
        mbox_info_seen = csh_tb_top.apb_prdata;
      if (apb_done && csh_tb_top.apb_pwrite && csh_tb_top.apb_paddr == CSH_APB_MBOX_POP &&
          csh_tb_top.apb_pwdata[CSH_APB_MBOX_POP_LSB]) begin
        ctx = mbox_info_seen[CSH_APB_MBOX_CTX_LSB+:CSH_APB_MBOX_CTX_W];
        if (be_held[ctx] || fw_io_held[ctx] || fw_admin_held[ctx])
          tb_error($sformatf("random_reserve: mailbox entry for ctx %0d, which is still held", ctx));
        if (mbox_info_seen[CSH_APB_MBOX_SQID_LSB+:CSH_APB_MBOX_SQID_W] != 0) begin
          if (!fw_io_held[ctx]) io_held++;
          fw_io_held[ctx] = 1'b1;
        end else begin
          if (!fw_admin_held[ctx]) admin_held++;
          fw_admin_held[ctx] = 1'b1;
        end
      end

      // The limit
      if (io_held > io_held_max) io_held_max = io_held;
      if (admin_held > admin_held_max) admin_held_max = admin_held;
      if (io_held > IO_LIMIT && limit_errors < 5) begin
        limit_errors++;
        tb_error($sformatf("random_reserve: %0d I/O commands held at the back-end and firmware ports, above %0d",
                           io_held, IO_LIMIT));
      end
      if (io_held >= IO_LIMIT) full_cycles++;
      else below_cycles++;

      // Holders released
      if (csh_tb_top.be_done_valid && csh_tb_top.be_done_ready) begin
        ctx = csh_tb_top.be_done_ctx;
        be_done_got[ctx] = 1'b1;
        be_done_slots[ctx] = csh_tb_top.be_done_slots;
        be_release(ctx);
      end
      if (csh_tb_top.be_chunk_valid && csh_tb_top.be_chunk_ready) begin
        ctx = csh_tb_top.be_chunk_ctx;
        be_returns[ctx]++;
        be_release(ctx);
      end
      if (apb_done && csh_tb_top.apb_pwrite && csh_tb_top.apb_paddr == CSH_APB_FWCPL_CTX)
        fwcpl_ctx_seen = csh_tb_top.apb_pwdata[CSH_APB_FWCPL_CTX_LSB+:CSH_APB_FWCPL_CTX_W];
      if (apb_done && csh_tb_top.apb_pwrite && csh_tb_top.apb_paddr == CSH_APB_FWCPL_CTRL &&
          csh_tb_top.apb_pwdata[CSH_APB_FWCPL_GO_LSB]) begin
        if (fw_io_held[fwcpl_ctx_seen]) begin
          fw_io_held[fwcpl_ctx_seen] = 1'b0;
          io_held--;
        end
        if (fw_admin_held[fwcpl_ctx_seen]) begin
          fw_admin_held[fwcpl_ctx_seen] = 1'b0;
          admin_held--;
        end
      end
    end
  end

  // Deep queues on a slow back end, so that the I/O contexts fill
  task automatic choose_reserve_settings();
    int unsigned queue_count;
    int unsigned total;
    int unsigned reach;

    ending = END_PLAIN;
    phases = 1;
    admin_size = pick(16, 32);
    ams = ($urandom % 2) ? 3'b001 : 3'b000;
    agg_tick = pick(16, 400);
    max_agg_time = pick(0, 6);
    coalescing = $urandom % 100 < 50;

    queue_count = pick(3, 10);
    qids.delete();
    while (qids.size() < queue_count) begin
      int unsigned qid;
      bit used;
      qid = pick(1, NUM_QUEUES - 1);
      used = 1'b0;
      foreach (qids[i]) if (qids[i] == qid) used = 1'b1;
      if (!used) qids.push_back(qid);
    end
    total = pick(700, 1200);
    reach = 0;
    foreach (qids[i]) begin
      int unsigned qid;
      int unsigned sizes[4];
      qid = qids[i];
      sizes = '{64, 128, 256, 512};
      sq_size[qid] = sizes[$urandom % 4];
      cq_size[qid] = sizes[$urandom % 4];
      cq_of[qid] = (i != 0 && $urandom % 4 == 0) ? cq_of[qids[$urandom % i]] : qid;
      prio_of[qid] = $urandom % 4;
      ien_of[qid] = $urandom % 10 != 0;
      depth_of[qid] = pick(32, sq_size[qid] - 1);
      commands_of[qid] = total / queue_count + 1;
      reach += depth_of[qid];
    end
    // The queues together must hold more than the I/O contexts
    while (reach < IO_LIMIT + 64) begin
      int unsigned qid;
      qid = qids[$urandom % qids.size()];
      if (depth_of[qid] < sq_size[qid] - 1) begin
        depth_of[qid]++;
        reach++;
      end
    end
    max_batch = pick(4, 16);
    victim_qid = ($urandom % 100 < 30) ? qids[$urandom % qids.size()] : 0;
    victim_at = (victim_qid != 0) ? pick(commands_of[victim_qid] / 4, commands_of[victim_qid] / 2) : 0;

    write_pct = pick(0, 30);
    flush_pct = pick(0, 5);
    bad_pct = pick(0, 3);
    fw_io_pct = pick(0, 4);
    readback_pct = pick(0, 30);
    large_pct = pick(0, 4);
    prp1_offset_pct = pick(0, 50);
    list_offset_pct = pick(0, 50);
    abort_pct = pick(0, 25);
    admin_gap = pick(200, 3000);
    admin_workers = pick(1, 4);
    aer_outstanding = pick(1, AER_LIMIT);
    aer_gap = pick(1000, 20000);
    hold_windows = pick(1, 3);
    hold_span_max = pick(5000, 30000);

    // Host memory
    csh_tb_top.u_host_mem.read_latency = pick(10, 300);
    csh_tb_top.u_host_mem.read_jitter = ($urandom % 2) ? pick(1, 300) : 0;
    csh_tb_top.u_host_mem.write_latency = pick(2, 100);
    csh_tb_top.u_host_mem.reorder = $urandom % 4 != 0;
    csh_tb_top.u_host_mem.interleave = $urandom % 3 != 0;
    csh_tb_top.u_host_mem.ready_gap_pct = pick(0, 35);
    csh_tb_top.u_host_mem.valid_gap_pct = pick(0, 35);

    // Buffer memory
    csh_tb_top.u_buf_mem.read_latency = pick(1, 24);
    csh_tb_top.u_buf_mem.write_latency = pick(1, 12);
    csh_tb_top.u_buf_mem.ready_gap_pct = pick(0, 35);
    csh_tb_top.u_buf_mem.valid_gap_pct = pick(0, 35);

    // A slow back end
    csh_tb_top.u_be.latency = pick(12000, 25000);
    csh_tb_top.u_be.latency_jitter = pick(0, 3000);
    csh_tb_top.u_be.shuffle = $urandom % 4 != 0;
    csh_tb_top.u_be.early_done_pct = ($urandom % 2) ? pick(1, 40) : 0;
    csh_tb_top.u_be.cmd_gap_pct = pick(0, 35);
    csh_tb_top.u_be.chunk_gap_pct = pick(0, 35);
    csh_tb_top.u_be.slot_gap_pct = pick(0, 35);
    csh_tb_top.u_be.abort_gap_pct = pick(0, 35);
    csh_tb_top.u_be.done_gap_pct = pick(0, 35);

    // Host and firmware
    csh_tb_top.u_axil.skew_pct = pick(0, 40);
    csh_tb_top.u_axil.resp_gap_pct = pick(0, 40);
    csh_tb_top.u_apb.idle_gap_pct = pick(0, 30);
    csh_tb_top.u_drv.reap_interval = pick(1, 24);
    csh_tb_top.u_fw.use_irq = $urandom % 4 != 0;
    csh_tb_top.u_fw.poll_interval = pick(4, 64);
    csh_tb_top.u_fw.answer_delay_max = pick(0, 600);
    csh_tb_top.u_ref.msix_aggregated = coalescing;

    tb_info($sformatf("random_reserve: admin size %0d, AMS %0d, AGG_TICK %0d, coalescing %0d, %0d queues reaching %0d deep",
                      admin_size, ams, agg_tick, coalescing, qids.size(), reach));
    foreach (qids[i])
      tb_info($sformatf("random_reserve: SQ %0d size %0d prio %0d depth %0d on CQ %0d size %0d IEN %0d, %0d commands",
                        qids[i], sq_size[qids[i]], prio_of[qids[i]], depth_of[qids[i]], cq_of[qids[i]],
                        cq_size[cq_of[qids[i]]], ien_of[cq_of[qids[i]]], commands_of[qids[i]]));
    tb_info($sformatf("random_reserve: write %0d%%, flush %0d%%, bad %0d%%, firmware I/O %0d%%, abort %0d%%, SQ %0d deleted after %0d",
                      write_pct, flush_pct, bad_pct, fw_io_pct, abort_pct, victim_qid, victim_at));
    tb_info($sformatf("random_reserve: %0d admin workers every %0d cycles, %0d AERs fired every %0d cycles, %0d done holds up to %0d cycles, firmware delay up to %0d",
                      admin_workers, admin_gap, aer_outstanding, aer_gap, hold_windows, hold_span_max,
                      csh_tb_top.u_fw.answer_delay_max));
    tb_info($sformatf("random_reserve: host R latency %0d+%0d, W latency %0d, gaps %0d/%0d, back end %0d+%0d, early done %0d%%",
                      csh_tb_top.u_host_mem.read_latency, csh_tb_top.u_host_mem.read_jitter,
                      csh_tb_top.u_host_mem.write_latency, csh_tb_top.u_host_mem.ready_gap_pct,
                      csh_tb_top.u_host_mem.valid_gap_pct, csh_tb_top.u_be.latency,
                      csh_tb_top.u_be.latency_jitter, csh_tb_top.u_be.early_done_pct));
  endtask

  // I/O on one SQ, kept at its depth
  task automatic reserve_io_thread(input int unsigned qid);
    int unsigned batch;
    batch = 0;
    for (int unsigned n = 0; n < commands_of[qid] && !phase_stop; n++) begin
      int unsigned uid;
      int unsigned nsid;
      int unsigned nlb;
      int unsigned roll;
      longint unsigned slba;
      bit [7:0] opcode;
      int prp1_offset;
      int list_offset;
      sqe_t sqe;

      if (qid == victim_qid && n == victim_at) begin
        csh_tb_top.u_drv.ring(qid);
        batch = 0;
        delete_and_recreate(qid);
      end

      if (csh_tb_top.u_drv.live_per_sq[qid] >= depth_of[qid] || csh_tb_top.u_drv.sq_free(qid) == 0 ||
          batch >= max_batch) begin
        csh_tb_top.u_drv.ring(qid);
        batch = 0;
        repeat ($urandom % 20) @(posedge csh_tb_top.clk);
      end
      while ((csh_tb_top.u_drv.live_per_sq[qid] >= depth_of[qid] || csh_tb_top.u_drv.sq_free(qid) == 0) &&
             !phase_stop)
        @(posedge csh_tb_top.clk);
      if (phase_stop) break;

      roll = $urandom % 100;
      if (roll < flush_pct) begin
        int unsigned targets[4];
        targets = '{1, 2, 4, 32'hFFFF_FFFF};
        sqe = csh_tb_top.u_drv.io_sqe(OPC_FLUSH, csh_tb_top.u_drv.take_cid(qid), targets[$urandom % 4], 0, 0, 0, 0);
        csh_tb_top.u_drv.submit_sqe(qid, sqe, uid);
      end else if (roll < flush_pct + fw_io_pct) begin
        // Compare, Write Zeroes and Dataset Management are served by firmware
        bit [7:0] others[3];
        others = '{8'h05, 8'h08, 8'h09};
        sqe = csh_tb_top.u_drv.io_sqe(others[$urandom % 3], csh_tb_top.u_drv.take_cid(qid), 1, 0, 0, 0, 0);
        csh_tb_top.u_drv.submit_sqe(qid, sqe, uid);
      end else begin
        // Short transfers, so that the back end and not the host bus limits
        opcode = OPC_READ;
        nsid = ($urandom % 10 == 0) ? 2 : 1;
        nlb = ($urandom % 100 < large_pct) ? pick_nlb(nsid) : (nsid == 1) ? $urandom % 4 : 0;
        slba = 0;
        if (roll < flush_pct + fw_io_pct + bad_pct) begin
          nsid = 3;
          nlb = $urandom % 8;
        end else if (roll < flush_pct + fw_io_pct + bad_pct + write_pct) begin
          opcode = OPC_WRITE;
          slba = next_write_lba[nsid];
          next_write_lba[nsid] += nlb + 1;
          if (next_write_lba[nsid] + 512 > csh_tb_top.u_ref.ns_size[nsid]) begin
            opcode = OPC_READ;
            slba = 0;
          end
        end else if ($urandom % 100 < readback_pct && writes_done.size() != 0) begin
          extent_t target;
          target = writes_done[$urandom % writes_done.size()];
          nsid = target.nsid;
          slba = target.slba;
          nlb = target.nlb;
        end else begin
          slba = $urandom % (((nsid == 1) ? NS1_WRITE_BASE : NS2_WRITE_BASE) - nlb);
        end
        prp1_offset = ($urandom % 100 < prp1_offset_pct) ? 4 * ($urandom % 1024) : 0;
        list_offset = ($urandom % 100 < list_offset_pct) ? 8 * ($urandom % 512) : 0;
        csh_tb_top.u_drv.submit_io(qid, opcode, nsid, slba, nlb, prp1_offset, list_offset, uid);
        if (opcode == OPC_WRITE && uid != 0) writes_open.push_back('{uid, nsid, slba, nlb});
      end
      io_submitted++;
      batch++;
      if ((io_submitted & 15) == 0) retire_writes();
      if ($urandom % 8 == 0) repeat ($urandom % 40) @(posedge csh_tb_top.clk);
    end
    csh_tb_top.u_drv.ring(qid);
    io_running--;
  endtask

  // One admin command, timed, with its status checked
  task automatic reserve_admin_command();
    longint unsigned start;
    longint unsigned below_before;
    longint unsigned latency;
    bit              full_before;
    int unsigned     roll;
    sqe_t            sqe;
    bit [14:0]       status;
    bit [14:0]       expected;
    bit [31:0]       dw0;
    int unsigned     target;

    start = cycle;
    below_before = below_cycles;
    full_before = io_held >= IO_LIMIT;
    roll = $urandom % 100;
    if (roll < 20) begin
      identify_command();
    end else begin
      expected = ST_SUCCESS;
      sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, 0);
      sqe[10] = FID_NUM_QUEUES;
      target = (roll < 20 + abort_pct) ? abort_target() : 0;
      if (target != 0) begin
        csh_tb_top.u_ref.allow_status(target, ST_ABORT_REQUESTED);
        sqe = csh_tb_top.u_drv.admin_sqe(ADM_ABORT, 0);
        sqe[10] = (32'(csh_tb_top.u_drv.results[target].cid) << 16) | csh_tb_top.u_drv.results[target].sqid;
        aborts_sent++;
      end else begin
        case ($urandom % 4)
          0: sqe[10] = FID_ARBITRATION;
          1: begin
            sqe = csh_tb_top.u_drv.admin_sqe(ADM_SET_FEATURES, 0);
            sqe[10] = FID_ARBITRATION;
            sqe[11] = $urandom & 32'hFFFF_FF07;
          end
          2: begin
            if (coalescing) begin
              sqe = csh_tb_top.u_drv.admin_sqe(ADM_SET_FEATURES, 0);
              sqe[10] = FID_INT_COALESCING;
              sqe[11] = (pick(0, max_agg_time) << 8) | pick(0, 7);
            end else begin
              sqe[10] = FID_INT_COALESCING;
            end
          end
          default: begin
            sqe = csh_tb_top.u_drv.admin_sqe(8'hC0 | 8'($urandom % 64), 0);
            expected = ST_INVALID_OPCODE;
          end
        endcase
      end
      csh_tb_top.u_drv.admin(sqe, status, dw0);
      if (status != expected)
        tb_error($sformatf("random_reserve: admin opcode %02h completed with %s, expected %s", sqe[0][7:0],
                           status_name(status), status_name(expected)));
    end

    latency = cycle - start;
    if (latency > admin_latency_max) admin_latency_max = latency;
    if (latency > ADMIN_LIMIT)
      tb_error($sformatf("random_reserve: admin command took %0d cycles with %0d I/O commands held", latency,
                         io_held));
    admin_done++;
    admin_sent++;
    if (full_before && below_cycles == below_before) admin_while_full++;
  endtask

  task automatic reserve_admin_worker();
    while (!admin_stop) begin
      int unsigned gap;
      gap = admin_gap / 2 + $urandom % admin_gap;
      for (int unsigned i = 0; i < gap && !admin_stop; i++) @(posedge csh_tb_top.clk);
      if (admin_stop) break;
      reserve_admin_command();
    end
    workers_running--;
  endtask

  task automatic submit_aer();
    sqe_t sqe;
    int unsigned uid;
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_ASYNC_EVENT, csh_tb_top.u_drv.take_cid(0));
    csh_tb_top.u_drv.admin_submit(sqe, uid);
    if (uid != 0) aer_uids.push_back(uid);
    aers_sent++;
  endtask

  // Firmware raises an event now and then, and the host sends a new AER
  // for each one completed, up to the AER limit outstanding
  task automatic reserve_aer_thread();
    while (aer_uids.size() < aer_outstanding) submit_aer();
    while (!admin_stop) begin
      int unsigned uid;
      bit ok;
      for (int unsigned i = 0; i < aer_gap / 2 + $urandom % aer_gap && !admin_stop; i++) @(posedge csh_tb_top.clk);
      if (admin_stop) break;
      uid = aer_uids.pop_front();
      csh_tb_top.u_fw.event_dw0 = {8'h00, 8'($urandom % 4), 8'($urandom), 8'($urandom % 8)};
      csh_tb_top.u_fw.events_to_fire++;
      csh_tb_top.u_drv.wait_done(uid, ADMIN_LIMIT, ok);
      if (!ok) break;
      expect_status(uid, ST_SUCCESS, "random_reserve AER");
      if (csh_tb_top.u_drv.results[uid].dw0 != csh_tb_top.u_fw.event_dw0)
        tb_error($sformatf("random_reserve: AER completed with DW0 %h, expected %h", csh_tb_top.u_drv.results[uid].dw0,
                           csh_tb_top.u_fw.event_dw0));
      if (io_held >= IO_LIMIT) aers_while_full++;
      submit_aer();
    end
    workers_running--;
  endtask

  // The back end holds every done for a while, so no I/O context frees
  task automatic reserve_hold_thread();
    // The first hold starts once the queues are full, before much I/O is done
    for (int unsigned w = 0; w < hold_windows && !admin_stop; w++) begin
      wait_span((w == 0) ? pick(3000, 6000) : pick(5000, 60000));
      if (admin_stop) break;
      csh_tb_top.u_be.hold_done = 1'b1;
      wait_span((w == 0) ? pick(15000, 30000) : pick(hold_span_max / 4, hold_span_max));
      csh_tb_top.u_be.hold_done = 1'b0;
      holds_done++;
    end
    csh_tb_top.u_be.hold_done = 1'b0;
    workers_running--;
  endtask

  task automatic test_random_reserve();
    longint unsigned start;
    bit ok;

    test_name = "random_reserve";
    choose_reserve_settings();
    next_write_lba[1] = NS1_WRITE_BASE;
    next_write_lba[2] = NS2_WRITE_BASE;

    csh_tb_top.apply_reset(10);
    start_threads();
    csh_tb_top.u_fw.check_id();
    csh_tb_top.u_fw.enable_events(32'h0000_3FFF);
    setup_namespaces();
    csh_tb_top.u_apb.write(CSH_APB_AGG_TICK, agg_tick);
    csh_tb_top.u_drv.program_vector(0, 1'b0);
    stats_begin();
    csh_tb_top.u_drv.enable(admin_size, ams);
    create_queues();
    reserve_clear();
    reserve_watch = 1'b1;

    // Traffic
    phase_stop = 1'b0;
    admin_stop = 1'b0;
    io_running = qids.size();
    foreach (qids[i]) begin
      fork
        automatic int unsigned qid = qids[i];
        reserve_io_thread(qid);
      join_none
    end
    workers_running = admin_workers + 2;
    for (int unsigned w = 0; w < admin_workers; w++) begin
      fork
        reserve_admin_worker();
      join_none
    end
    fork
      reserve_aer_thread();
      reserve_hold_thread();
    join_none
    start = cycle;
    while (io_running != 0) begin
      if (cycle - start >= RESERVE_MAX_CYCLE) phase_stop = 1'b1;
      @(posedge csh_tb_top.clk);
    end
    admin_stop = 1'b1;
    while (workers_running != 0) @(posedge csh_tb_top.clk);

    // The AERs still held are answered
    csh_tb_top.u_fw.events_to_fire = aer_uids.size();
    foreach (aer_uids[i]) begin
      csh_tb_top.u_drv.wait_done(aer_uids[i], ADMIN_LIMIT, ok);
      if (ok) expect_status(aer_uids[i], ST_SUCCESS, "random_reserve AER at the end");
    end
    aer_uids.delete();

    check_idle();
    reserve_watch = 1'b0;
    tb_info($sformatf("random_reserve: at most %0d I/O and %0d admin commands held at the ports, %0d cycles at the I/O limit and %0d below",
                      io_held_max, admin_held_max, full_cycles, below_cycles));
    tb_info($sformatf("random_reserve: %0d admin commands, %0d of them within a span at the I/O limit, slowest %0d cycles, %0d AERs, %0d answered at the limit, %0d done holds, %0d I/O submitted",
                      admin_done, admin_while_full, admin_latency_max, aers_sent, aers_while_full, holds_done,
                      io_submitted));
    if (io_held_max < IO_LIMIT)
      tb_error($sformatf("random_reserve: at most %0d I/O commands were held, the I/O limit of %0d was not reached",
                         io_held_max, IO_LIMIT));
    if (admin_while_full == 0) tb_error("random_reserve: no admin command ran within a span at the I/O limit");
    if (io_held != 0 || admin_held != 0)
      tb_error($sformatf("random_reserve: %0d I/O and %0d admin contexts still held at the ports at the end", io_held,
                         admin_held));
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "random_mixed",
      "random_control",
      "random_errors",
      "random_reset",
      "random_host_faults": return 1'b1;
      "random_reserve":     return 1'b1;
      default:              return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      "random_mixed",
      "random_control",
      "random_errors",
      "random_reset":       fork test_random_mixed(name); join
      "random_host_faults": fork test_random_host_faults(); join
      "random_reserve":     fork test_random_reserve(); join
      default:              tb_error($sformatf("random test %s has no body", name));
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
