// ============================================================================
// csh_read_tests.sv
// Read-path, reset, design-review and performance tests
// ============================================================================

`timescale 1ns / 1ps

module csh_read_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  // --------------------------------------------------------------------------
  // read_one
  // --------------------------------------------------------------------------
  task automatic test_read_one();
    int unsigned uid;
    bit ok;
    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    stats_begin();
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 1, 64'd100, 7, 0, 0, uid);
    csh_tb_top.u_drv.ring(1);
    csh_tb_top.u_drv.wait_done(uid, 50000, ok);
    expect_status(uid, ST_SUCCESS, "read_one");
    repeat (100) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_ref.vectors[1].messages != 1)
      tb_error($sformatf("read_one: %0d MSI-X messages on vector 1, expected 1",
                         csh_tb_top.u_ref.vectors[1].messages));
    if (csh_tb_top.u_ref.data_bytes_checked != 4096)
      tb_error($sformatf("read_one: %0d data bytes checked, expected 4096",
                         csh_tb_top.u_ref.data_bytes_checked));
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // read_many
  // --------------------------------------------------------------------------
  task automatic read_batches(input int unsigned qid, input int unsigned count, input int unsigned depth,
                              input int unsigned max_batch);
    int unsigned sent;
    sent = 0;
    while (sent < count && !traffic_stop) begin
      int unsigned batch;
      batch = 1 + $urandom % max_batch;
      if (batch > count - sent) batch = count - sent;
      while (csh_tb_top.u_drv.live_count() + batch > depth && !traffic_stop) @(posedge csh_tb_top.clk);
      for (int unsigned i = 0; i < batch && !traffic_stop; i++) begin
        int unsigned uid;
        int unsigned nsid;
        nsid = ($urandom % 2) ? 1 : 2;
        if ($urandom % 4 == 0) random_read(qid, nsid, (nsid == 1) ? 31 : 3, uid);
        else if ($urandom % 3 == 0) random_read(qid, nsid, (nsid == 1) ? 255 : 31, uid);
        else random_read(qid, nsid, (nsid == 1) ? 15 : 1, uid);
        sent++;
      end
      if (!traffic_stop) csh_tb_top.u_drv.ring(qid);
      repeat ($urandom % 40) @(posedge csh_tb_top.clk);
    end
  endtask

  task automatic test_read_many(input int unsigned count);
    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 256, 0);
    csh_tb_top.u_drv.prp1_dword_pct = 40;
    csh_tb_top.u_drv.list_offset_pct = 50;
    csh_tb_top.u_host_mem.read_latency = 60;
    csh_tb_top.u_host_mem.read_jitter = 80;
    csh_tb_top.u_be.latency = 200;
    csh_tb_top.u_be.latency_jitter = 300;
    stats_begin();
    read_batches(1, count, 48, 12);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // read_qsize2_wrap
  // --------------------------------------------------------------------------
  task automatic test_read_qsize2_wrap();
    bring_up(2);
    csh_tb_top.u_drv.make_pair(1, 2, 0);
    csh_tb_top.u_drv.make_pair(2, 2, 0);
    csh_tb_top.u_be.latency = 20;
    csh_tb_top.u_be.latency_jitter = 60;
    csh_tb_top.u_host_mem.ready_gap_pct = 20;
    csh_tb_top.u_host_mem.valid_gap_pct = 20;
    stats_begin();
    fork
      read_batches(1, 60, 4, 1);
      read_batches(2, 60, 4, 1);
      begin
        // Admin traffic on the two-entry admin queue at the same time
        for (int i = 0; i < 10; i++) begin
          sqe_t sqe;
          bit [14:0] status;
          bit [31:0] dw0;
          sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, 0);
          sqe[10] = FID_NUM_QUEUES;
          csh_tb_top.u_drv.admin(sqe, status, dw0);
        end
      end
    join
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // parse_errors
  // --------------------------------------------------------------------------
  task automatic submit_fault(input int unsigned qid, input string what, input sqe_t sqe,
                              input bit [14:0] status, output int unsigned uid);
    csh_tb_top.u_drv.submit_sqe(qid, sqe, uid);
    csh_tb_top.u_drv.ring(qid);
    $display("INFO  [%0d] parse_errors: %s submitted, expecting %s", cycle, what, status_name(status));
  endtask

  task automatic test_parse_errors();
    int unsigned uid;
    sqe_t sqe;
    bit [63:0] prp1;
    bit [63:0] prp2;
    bit ok;

    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    stats_begin();

    // One good Read first
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 1, 64'd8, 7, 0, 0, uid);
    track(uid, ST_SUCCESS, "good read");

    // Namespace faults
    for (int i = 0; i < 4; i++) begin
      int unsigned nsids[4];
      nsids = '{0, 3, 5, 32'hFFFF_FFFF};
      csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 4096, 0, 0, prp1, prp2);
      sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(1), nsids[i], 0, 7, prp1, prp2);
      submit_fault(1, $sformatf("read nsid %h", nsids[i]), sqe, ST_INVALID_NS, uid);
      track(uid, ST_INVALID_NS, $sformatf("read nsid %h", nsids[i]));
    end

    // Flush accepts the broadcast namespace, not namespace 0
    sqe = csh_tb_top.u_drv.io_sqe(OPC_FLUSH, csh_tb_top.u_drv.take_cid(1), 32'hFFFF_FFFF, 0, 0, 0, 0);
    submit_fault(1, "flush all namespaces", sqe, ST_SUCCESS, uid);
    track(uid, ST_SUCCESS, "flush nsid FFFFFFFF");
    sqe = csh_tb_top.u_drv.io_sqe(OPC_FLUSH, csh_tb_top.u_drv.take_cid(1), 0, 0, 0, 0, 0);
    submit_fault(1, "flush nsid 0", sqe, ST_INVALID_NS, uid);
    track(uid, ST_INVALID_NS, "flush nsid 0");

    // LBA range, at the end of namespace 4 (1024 LBAs)
    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 8192, 0, 0, prp1, prp2);
    sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(1), 4, 1023, 1, prp1, prp2);
    submit_fault(1, "read past the namespace end", sqe, ST_LBA_RANGE, uid);
    track(uid, ST_LBA_RANGE, "LBA range");
    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 4096, 0, 0, prp1, prp2);
    sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(1), 4, 64'hFFFF_FFFF_FFFF_FFFF, 0,
                                  prp1, prp2);
    submit_fault(1, "read with a wrapping SLBA", sqe, ST_LBA_RANGE, uid);
    track(uid, ST_LBA_RANGE, "LBA overflow");

    // Just at the end of namespace 4 is fine
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 4, 64'd1022, 1, 0, 0, uid);
    track(uid, ST_SUCCESS, "read at the namespace end");

    // Transfer above the maximum
    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 4096, 0, 0, prp1, prp2);
    sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(1), 2, 0, 64, prp1, prp2);
    submit_fault(1, "read of 260 KiB", sqe, ST_INVALID_FIELD, uid);
    track(uid, ST_INVALID_FIELD, "MDTS");

    // Exactly the maximum is fine
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, 64'd64, 63, 0, 0, uid);
    track(uid, ST_SUCCESS, "read of 256 KiB");

    // PSDT set
    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 4096, 0, 0, prp1, prp2);
    sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(1), 1, 0, 7, prp1, prp2);
    sqe[0][15:14] = 2'b01;
    submit_fault(1, "read with PSDT 01b", sqe, ST_INVALID_FIELD, uid);
    track(uid, ST_INVALID_FIELD, "PSDT");

    // PRP1 not dword aligned
    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 4096, 0, 0, prp1, prp2);
    sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(1), 1, 0, 7, prp1 + 2, prp2);
    submit_fault(1, "PRP1 at byte offset 2", sqe, ST_PRP_OFFSET, uid);
    track(uid, ST_PRP_OFFSET, "PRP1 offset");

    // PRP2 used directly with an offset
    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 8192, 0, 0, prp1, prp2);
    sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(1), 1, 0, 15, prp1, prp2 + 64'h100);
    submit_fault(1, "direct PRP2 at offset 100h", sqe, ST_PRP_OFFSET, uid);
    track(uid, ST_PRP_OFFSET, "PRP2 offset");

    // List pointer not qword aligned
    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 16384, 0, 0, prp1, prp2);
    sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(1), 1, 0, 31, prp1, prp2 + 4);
    submit_fault(1, "PRP list pointer at offset 4", sqe, ST_PRP_OFFSET, uid);
    track(uid, ST_PRP_OFFSET, "list pointer offset");

    // List entry with an offset
    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 16384, 0, 0, prp1, prp2);
    csh_tb_top.u_host_mem.write_qword(prp2 + 8, csh_tb_top.u_host_mem.read_qword(prp2 + 8) + 64'h200);
    sqe = csh_tb_top.u_drv.io_sqe(OPC_READ, csh_tb_top.u_drv.take_cid(1), 1, 0, 31, prp1, prp2);
    submit_fault(1, "PRP list entry at offset 200h", sqe, ST_PRP_OFFSET, uid);
    track(uid, ST_PRP_OFFSET, "list entry offset");

    // Unknown I/O opcode goes to firmware
    sqe = csh_tb_top.u_drv.io_sqe(8'h0C, csh_tb_top.u_drv.take_cid(1), 1, 0, 0, 0, 0);
    submit_fault(1, "I/O opcode 0Ch", sqe, ST_INVALID_OPCODE, uid);
    track(uid, ST_INVALID_OPCODE, "opcode to firmware");

    // And a good Read after all of them
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, 64'd200, 3, 4, 0, uid);
    csh_tb_top.u_drv.ring(1);
    track(uid, ST_SUCCESS, "good read after faults");

    foreach (tracked_uid[i]) begin
      csh_tb_top.u_drv.wait_done(tracked_uid[i], 100000, ok);
      if (ok) expect_status(tracked_uid[i], tracked_status[i], tracked_name[i]);
    end
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Traffic helpers for reset tests
  // --------------------------------------------------------------------------
  task automatic background_reads(input int unsigned qid);
    traffic_running++;
    read_batches(qid, 100000, 32, 8);
    traffic_running--;
  endtask

  task automatic reset_under_traffic(input int unsigned run_cycles, input string when);
    traffic_stop = 1'b0;
    fork
      background_reads(1);
      background_reads(2);
    join_none
    repeat (run_cycles) @(posedge csh_tb_top.clk);
    traffic_stop = 1'b1;
    stop_threads();
    check_masks_first_cycle(when);
  endtask

  // --------------------------------------------------------------------------
  // reset_mid_traffic and dr11_mask_reset
  // --------------------------------------------------------------------------
  task automatic test_reset_mid_traffic(input bit masks_only);
    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 128, 0);
    csh_tb_top.u_drv.make_pair(2, 128, 0);
    csh_tb_top.u_host_mem.read_latency = 100;
    csh_tb_top.u_be.latency = 300;
    csh_tb_top.u_drv.prp1_dword_pct = 30;
    stats_begin();
    reset_under_traffic(masks_only ? 3000 : 6000, "reset under traffic");

    // The block comes back and runs again
    restart(16);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    traffic_stop = 1'b0;
    read_batches(1, 40, 16, 4);
    if (!masks_only) begin
      drain(200000);
      reset_under_traffic(2500, "second reset");
      restart(16);
      csh_tb_top.u_drv.make_pair(3, 32, 0);
      read_batches(3, 20, 8, 4);
    end
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr01_prp_row_before_descriptor
  // --------------------------------------------------------------------------
  task automatic mixed_io(input int unsigned qid, input int unsigned count, input int unsigned depth,
                          input int unsigned max_nlb);
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned uid;
      int unsigned nlb;
      longint unsigned slba;
      bit [7:0] opcode;
      while (csh_tb_top.u_drv.live_count() >= depth) @(posedge csh_tb_top.clk);
      nlb = $urandom % (max_nlb + 1);
      // Writes go to their own LBA range so Reads can be predicted at any time
      opcode = ($urandom % 2) ? OPC_WRITE : OPC_READ;
      if (opcode == OPC_WRITE) slba = 64'h8_0000 + 64'(qid) * 64'h1_0000 + 64'(n) * 64;
      else slba = $urandom % 64'h4_0000;
      csh_tb_top.u_drv.submit_io(qid, opcode, 1, slba, nlb, -1, -1, uid);
      csh_tb_top.u_drv.ring(qid);
    end
  endtask

  task automatic test_dr01();
    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 64, 0);
    csh_tb_top.u_drv.make_pair(2, 64, 0);
    csh_tb_top.u_be.latency = 0;
    csh_tb_top.u_be.shuffle = 1'b0;
    csh_tb_top.u_host_mem.read_latency = 250;
    csh_tb_top.u_drv.prp1_dword_pct = 50;
    csh_tb_top.u_drv.list_offset_pct = 70;
    stats_begin();
    fork
      // Long lists keep the PRP walker busy with list reads
      begin
        for (int n = 0; n < 24; n++) begin
          int unsigned uid;
          while (csh_tb_top.u_drv.live_count() > 12) @(posedge csh_tb_top.clk);
          csh_tb_top.u_drv.submit_io(2, OPC_READ, 1, 64'(n) * 256, 255, -1, -1, uid);
          csh_tb_top.u_drv.ring(2);
        end
      end
      // Short commands that reuse contexts while the back end answers at once
      mixed_io(1, 150, 3, 15);
    join
    if (csh_tb_top.u_be.quick_slots == 0) tb_error("dr01: no slot followed its descriptor at once");
    tb_info($sformatf("dr01: %0d slots presented within two cycles of their descriptor", csh_tb_top.u_be.quick_slots));
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr02_done_before_slot
  // --------------------------------------------------------------------------
  task automatic test_dr02();
    int unsigned uid;
    int unsigned abort_uid;
    int unsigned target;
    bit [14:0] status;
    bit [31:0] dw0;
    sqe_t sqe;
    bit ok;

    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 128, 0);
    csh_tb_top.u_be.early_done_pct = 100;
    csh_tb_top.u_be.latency = 50;
    csh_tb_top.u_host_mem.write_latency = 60;
    csh_tb_top.u_host_mem.ready_gap_pct = 60;
    stats_begin();

    // Success, back-end error status and media error on a slot, all with early done
    for (int n = 0; n < 60; n++) begin
      int unsigned kind;
      bit [15:0] cid;
      kind = n % 4;
      cid = csh_tb_top.u_drv.sqs[1].next_cid;
      while (csh_tb_top.u_drv.live_uid.exists((1 << 16) | cid)) cid++;
      if (kind == 1) csh_tb_top.u_be.inject_status[(1 << 16) | cid] = ST_INTERNAL_ERROR;
      if (kind == 2) csh_tb_top.u_be.inject_slot_err[(1 << 16) | cid] = $urandom % 8;
      if (kind == 3) csh_tb_top.u_be.inject_status[(1 << 16) | cid] = 15'h4280;
      csh_tb_top.u_drv.sqs[1].next_cid = cid;
      csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, 64'(n) * 8, 7, -1, 0, uid);
      if (csh_tb_top.u_drv.results[uid].cid != cid) tb_error("dr02: CID bookkeeping slipped");
      if (kind == 1) csh_tb_top.u_ref.expect_status(uid, ST_INTERNAL_ERROR);
      if (kind == 2) csh_tb_top.u_ref.expect_status(uid, ST_UNRECOVERED);
      if (kind == 3) csh_tb_top.u_ref.expect_status(uid, 15'h4280);
      if (n % 6 == 5) csh_tb_top.u_drv.ring(1);
    end
    csh_tb_top.u_drv.ring(1);
    drain(300000);
    if (csh_tb_top.u_be.early_done_hits == 0) tb_error("dr02: no done overtook a slot held at the port");
    tb_info($sformatf("dr02: %0d dones overtook a slot held at the port", csh_tb_top.u_be.early_done_hits));

    // Abort a long command held at the back end
    csh_tb_top.u_be.latency = 4000;
    csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, 64'd4000, 31, 0, 0, target);
    csh_tb_top.u_ref.allow_status(target, ST_ABORT_REQUESTED);
    csh_tb_top.u_drv.ring(1);
    repeat (600) @(posedge csh_tb_top.clk);
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_ABORT, 0);
    sqe[10] = (csh_tb_top.u_drv.results[target].cid << 16) | 1;
    csh_tb_top.u_drv.admin(sqe, status, dw0);
    if (status != ST_SUCCESS) tb_error($sformatf("dr02: Abort completed with %s", status_name(status)));
    csh_tb_top.u_drv.wait_done(target, 20000, ok);
    if (ok && (dw0[0] != 1'b0 || csh_tb_top.u_drv.results[target].status != ST_ABORT_REQUESTED))
      tb_error($sformatf("dr02: aborted command finished with %s, Abort DW0 %h",
                         status_name(csh_tb_top.u_drv.results[target].status), dw0));
    csh_tb_top.u_be.latency = 50;
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // chunk_return_held
  // --------------------------------------------------------------------------
  // The back end sends its done at once and then refuses be_chunk for a long
  // time, so the command must not complete until the return is taken. Each
  // Read has one chunk, so its return fits in the buffers ahead of the port
  // and the tracker itself does not stall.
  task automatic test_chunk_return_held();
    int unsigned uid;
    bit ok;

    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 16, 0);
    csh_tb_top.u_be.early_done_pct = 100;

    for (int n = 0; n < 8; n++) begin
      csh_tb_top.u_be.chunk_gap_pct = 100;
      csh_tb_top.u_drv.submit_io(1, OPC_READ, 2, 64'(n) * 8, 0, -1, 0, uid);
      csh_tb_top.u_drv.ring(1);
      repeat (3000) @(posedge csh_tb_top.clk);
      if (csh_tb_top.u_drv.results[uid].done)
        tb_error($sformatf("chunk_return_held: command %0d completed while its chunk return was refused", n));

      csh_tb_top.u_be.chunk_gap_pct = 0;
      csh_tb_top.u_drv.wait_done(uid, 20000, ok);
      if (!ok) tb_error($sformatf("chunk_return_held: command %0d did not complete after the return", n));
    end
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // dr08_admin_reserve
  // --------------------------------------------------------------------------
  task automatic test_dr08();
    sqe_t sqe;
    bit [14:0] status;
    bit [31:0] dw0;
    int unsigned uid;
    bit ok;

    bring_up(16);
    // Two SQs complete on CQ 1, which the host leaves full
    csh_tb_top.u_drv.program_vector(1, 1'b0);
    csh_tb_top.u_drv.create_cq(1, 16, 1, 1'b1, status);
    csh_tb_top.u_drv.create_sq(2, 512, 1, 0, status);
    csh_tb_top.u_drv.create_sq(3, 512, 1, 0, status);
    csh_tb_top.u_drv.hold_cq(1, 1'b1);
    csh_tb_top.u_be.latency = 20;
    stats_begin();

    for (int n = 0; n < 300; n++) begin
      int unsigned qid;
      qid = 2 + (n % 2);
      csh_tb_top.u_drv.submit_io(qid, OPC_READ, 1, 64'(n) * 8, 7, 0, 0, uid);
      if (n % 10 == 9) begin
        csh_tb_top.u_drv.ring(2);
        csh_tb_top.u_drv.ring(3);
      end
    end
    csh_tb_top.u_drv.ring(2);
    csh_tb_top.u_drv.ring(3);
    repeat (20000) @(posedge csh_tb_top.clk);

    // Admin commands still complete
    tb_info($sformatf("dr08: %0d commands outstanding, %0d completions posted on CQ 1",
                      csh_tb_top.u_drv.live_count(), csh_tb_top.u_ref.cqs[1].entries));
    if (csh_tb_top.u_drv.live_count() < NUM_CTX - ADMIN_RESERVE)
      tb_error("dr08: fewer I/O commands outstanding than the I/O context limit, the case is not reached");
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, 0);
    sqe[10] = FID_NUM_QUEUES;
    csh_tb_top.u_drv.admin(sqe, status, dw0);
    if (status != ST_SUCCESS) tb_error($sformatf("dr08: Get Features with a full CQ ended with %s", status_name(status)));
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_IDENTIFY, 0);
    sqe[10] = 1;
    begin
      bit [63:0] prp1;
      bit [63:0] prp2;
      bit [15:0] cid;
      cid = csh_tb_top.u_drv.take_cid(0);
      csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 4096, 0, 0, prp1, prp2);
      sqe[0][31:16] = cid;
      sqe[6] = prp1[31:0];
      sqe[7] = prp1[63:32];
      csh_tb_top.u_drv.admin_submit(sqe, uid);
      csh_tb_top.u_ref.expect_identify(uid, 1, prp1, prp2);
      csh_tb_top.u_drv.wait_done(uid, 100000, ok);
      if (ok) expect_status(uid, ST_SUCCESS, "dr08 Identify with a full CQ");
    end
    csh_tb_top.u_drv.make_pair(4, 16, 0);

    csh_tb_top.u_drv.hold_cq(1, 1'b0);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Performance
  // --------------------------------------------------------------------------

  // Keeps one queue at its depth with commands of one shape
  task automatic stream(input int unsigned qid, input bit [7:0] opcode, input int unsigned nsid,
                        input int unsigned nlb, input int unsigned count, input int unsigned depth,
                        input bit sequential, input int prp1_offset);
    longint unsigned next_lba;
    int unsigned sent;
    int unsigned span;
    span = nlb + 1;
    next_lba = 64'(qid) * 64'(count) * span;
    sent = 0;
    streams_running++;
    while (sent < count) begin
      int unsigned uid;
      longint unsigned slba;
      while (csh_tb_top.u_drv.live_per_sq[qid] >= depth) @(posedge csh_tb_top.clk);
      if (sequential) begin
        slba = next_lba % (csh_tb_top.u_ref.ns_size[nsid] - span);
        next_lba += span;
      end else begin
        slba = ($urandom % ((csh_tb_top.u_ref.ns_size[nsid] - span) / span)) * span;
      end
      csh_tb_top.u_drv.submit_io(qid, opcode, nsid, slba, nlb, prp1_offset, 0, uid);
      csh_tb_top.u_drv.ring(qid);
      sent++;
    end
    streams_running--;
  endtask

  int unsigned streams_running;

  task automatic wait_streams();
    repeat (2) @(posedge csh_tb_top.clk);
    while (streams_running != 0) @(posedge csh_tb_top.clk);
  endtask

  task automatic check_target(input string what, input real value, input real target, input bit above);
    if (above ? value >= target : value <= target)
      $display("PERF %s: %0.2f against the target of %0.2f, met", what, value, target);
    else
      tb_error($sformatf("PERF %s: %0.2f against the target of %0.2f, missed", what, value, target));
  endtask

  task automatic perf_setup(input int unsigned queues, input int unsigned size);
    bring_up(64);
    for (int q = 1; q <= queues; q++) csh_tb_top.u_drv.make_pair(q, size, 0);
    csh_tb_top.u_be.shuffle = 1'b0;
    csh_tb_top.u_host_mem.reorder = 1'b0;
    csh_tb_top.u_host_mem.write_latency = 20;
  endtask

  task automatic test_perf_seq_read();
    perf_setup(8, 64);
    csh_tb_top.u_host_mem.read_latency = 320;
    csh_tb_top.u_be.latency = 200;
    stats_begin();
    for (int q = 1; q <= 8; q++) begin
      fork
        automatic int qid = q;
        stream(qid, OPC_READ, 2, 31, 24, 32, 1'b1, 0);
      join_none
    end
    wait_streams();
    drain(2500000);
    print_stats("sequential 128 KiB reads, 8 queues at depth 32");
    check_target("host W bytes per cycle, sequential reads", w_rate(), 22.0, 1'b1);
    end_test(1'b1);
  endtask

  task automatic test_perf_seq_write(input int prp1_offset, input bit shuffle);
    perf_setup(8, 64);
    csh_tb_top.u_be.shuffle = shuffle;
    csh_tb_top.u_host_mem.read_latency = 320;
    csh_tb_top.u_be.latency = 100;
    stats_begin();
    for (int q = 1; q <= 8; q++) begin
      fork
        automatic int qid = q;
        stream(qid, OPC_WRITE, 2, 31, 24, 32, 1'b1, prp1_offset);
      join_none
    end
    wait_streams();
    drain(2500000);
    print_stats("sequential 128 KiB writes, 320-cycle host read latency");
    check_target("host R bytes per cycle, sequential writes", r_rate(), 22.0, 1'b1);
    end_test(1'b1);
  endtask

  task automatic test_perf_rand_read();
    perf_setup(32, 16);
    csh_tb_top.u_host_mem.read_latency = 100;
    csh_tb_top.u_be.latency = 640;
    csh_tb_top.u_be.shuffle = 1'b1;
    stats_begin();
    for (int q = 1; q <= 32; q++) begin
      fork
        automatic int qid = q;
        stream(qid, OPC_READ, 2, 0, 100, 8, 1'b0, 0);
      join_none
    end
    wait_streams();
    drain(2500000);
    print_stats("random 4 KiB reads, 32 queues, back end after 640 cycles");
    check_target("cycles per completion, random reads", completion_interval(), 160.0, 1'b0);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "read_one",
      "read_many",
      "random_init",
      "read_qsize2_wrap",
      "parse_errors",
      "reset_mid_traffic",
      "dr11_mask_reset",
      "dr01_prp_row_before_descriptor",
      "dr02_done_before_slot",
      "chunk_return_held",
      "dr08_admin_reserve",
      "perf_seq_read",
      "perf_seq_write",
      "perf_seq_write_dword",
      "perf_seq_write_shuffle",
      "perf_rand_read": return 1'b1;
      default:          return 1'b0;
    endcase
  endfunction

  // Each body runs in a fork of its own and is named once, so it compiles as
  // one function of its own
  task automatic run_test(input string name);
    case (name)
      "read_one":                       fork test_read_one(); join
      "read_many",
      "random_init":                    fork test_read_many((name == "random_init") ? 120 : 400); join
      "read_qsize2_wrap":               fork test_read_qsize2_wrap(); join
      "parse_errors":                   fork test_parse_errors(); join
      "reset_mid_traffic",
      "dr11_mask_reset":                fork test_reset_mid_traffic(name == "dr11_mask_reset"); join
      "dr01_prp_row_before_descriptor": fork test_dr01(); join
      "dr02_done_before_slot":          fork test_dr02(); join
      "chunk_return_held":              fork test_chunk_return_held(); join
      "dr08_admin_reserve":             fork test_dr08(); join
      "perf_seq_read":                  fork test_perf_seq_read(); join
      "perf_seq_write",
      "perf_seq_write_dword",
      "perf_seq_write_shuffle":
      fork
        test_perf_seq_write((name == "perf_seq_write_dword") ? 4 : 0, name == "perf_seq_write_shuffle");
      join
      "perf_rand_read":                 fork test_perf_rand_read(); join
      default:                          tb_error($sformatf("read test %s has no body", name));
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
