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
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "dr17_sq_head_lag":      return 1'b1;
      "dr18_cq_release_burst": return 1'b1;
      default:                 return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      "dr17_sq_head_lag":      test_dr17();
      "dr18_cq_release_burst": test_dr18();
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
