// ============================================================================
// csh_tb_steps.svh
// Statistics and common steps shared by the test modules
// ============================================================================

  `include "csh_apb_map.vh"

  int unsigned     seed = 1;
  bit              traffic_stop;
  int unsigned     traffic_running;

  // --------------------------------------------------------------------------
  // Statistics window
  // --------------------------------------------------------------------------
  longint unsigned stat_cycle;
  longint unsigned stat_w_bytes;
  longint unsigned stat_r_bytes;
  longint unsigned stat_cqes;
  longint unsigned stat_first_cqe;

  function automatic void stats_begin();
    stat_cycle = cycle;
    stat_w_bytes = csh_tb_top.u_host_mem.w_bytes;
    stat_r_bytes = csh_tb_top.u_host_mem.r_bytes;
    stat_cqes = csh_tb_top.u_ref.completions;
  endfunction

  function automatic real w_rate();
    longint unsigned span = cycle - stat_cycle;
    if (span == 0) return 0.0;
    return real'(csh_tb_top.u_host_mem.w_bytes - stat_w_bytes) / real'(span);
  endfunction

  function automatic real r_rate();
    longint unsigned span = cycle - stat_cycle;
    if (span == 0) return 0.0;
    return real'(csh_tb_top.u_host_mem.r_bytes - stat_r_bytes) / real'(span);
  endfunction

  function automatic real completion_interval();
    longint unsigned count = csh_tb_top.u_ref.completions - stat_cqes;
    if (count == 0) return 0.0;
    return real'(cycle - stat_cycle) / real'(count);
  endfunction

  function automatic void print_stats(string label);
    $display("STATS %s: %0d cycles, host W %0.2f bytes/cycle, host R %0.2f bytes/cycle, %0d completions, one per %0.1f cycles",
             label, cycle - stat_cycle, w_rate(), r_rate(),
             csh_tb_top.u_ref.completions - stat_cqes, completion_interval());
  endfunction

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------
  task automatic start_threads();
    csh_tb_top.u_drv.reaper_on = 1'b1;
    csh_tb_top.u_drv.halted = 1'b0;
    csh_tb_top.u_fw.halted = 1'b0;
    fork
      csh_tb_top.u_fw.run();
      csh_tb_top.u_drv.reaper();
    join_none
  endtask

  task automatic stop_threads();
    csh_tb_top.u_fw.stop();
    csh_tb_top.u_drv.stop();
    while (traffic_running != 0) @(posedge csh_tb_top.clk);
    csh_tb_top.u_drv.reset_state();
    csh_tb_top.u_fw.reset_state();
  endtask

  task automatic setup_namespaces();
    csh_tb_top.u_fw.set_namespace(1, 1'b1, 9, 64'h0010_0000);
    csh_tb_top.u_fw.set_namespace(2, 1'b1, 12, 64'h0004_0000);
    csh_tb_top.u_fw.set_namespace(3, 1'b0, 9, 64'h0000_1000);
    csh_tb_top.u_fw.set_namespace(4, 1'b1, 12, 64'h0000_0400);
  endtask

  task automatic bring_up(input int unsigned admin_size);
    csh_tb_top.apply_reset(10);
    start_threads();
    csh_tb_top.u_fw.check_id();
    csh_tb_top.u_fw.enable_events(32'h0000_3FFF);
    setup_namespaces();
    csh_tb_top.u_drv.program_vector(0, 1'b0);
    csh_tb_top.u_drv.enable(admin_size, 3'b000);
  endtask

  // Bring-up after a reset that left host-side state behind
  task automatic restart(input int unsigned admin_size);
    start_threads();
    csh_tb_top.u_fw.enable_events(32'h0000_3FFF);
    setup_namespaces();
    csh_tb_top.u_drv.program_vector(0, 1'b0);
    csh_tb_top.u_drv.enable(admin_size, 3'b000);
  endtask

  // Masks and IDs read in the first cycle after a reset
  task automatic check_masks_first_cycle(input string when);
    int unsigned tickets[$];
    bit [31:0] value;
    int unsigned ticket;

    // The models reset with the block, and the first access of each port
    // goes out in the first cycle after release
    csh_tb_top.begin_reset();
    csh_tb_top.u_ref.reset_state();
    ticket = csh_tb_top.u_axil.post(1'b0, BAR_MSIX + 14'hC, 32'h0);
    tickets.push_back(ticket);
    ticket = csh_tb_top.u_apb.post(1'b0, 12'h000, 32'h0);
    repeat (10) @(posedge csh_tb_top.clk);
    csh_tb_top.end_reset();
    @(posedge csh_tb_top.clk);
    if (!(csh_tb_top.s_axil_arvalid)) tb_error($sformatf("%s: no BAR0 read in the first cycle after reset", when));
    if (!(csh_tb_top.apb_psel)) tb_error($sformatf("%s: no APB access in the first cycle after reset", when));
    while (!csh_tb_top.u_axil.port.done(tickets[0])) @(posedge csh_tb_top.clk);
    value = csh_tb_top.u_axil.port.resp_data[tickets[0]];
    if (csh_tb_top.u_axil.port.resp_code[tickets[0]] != 2'b00)
      tb_error($sformatf("%s: first BAR0 read after reset got response %0d", when,
                         csh_tb_top.u_axil.port.resp_code[tickets[0]]));
    if (value[0] !== 1'b1)
      tb_error($sformatf("%s: vector 0 control reads %h in the first cycle after reset, expected masked",
                         when, value));
    while (!csh_tb_top.u_apb.port.done(ticket)) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_apb.port.resp_code[ticket] != 2'b00 || csh_tb_top.u_apb.port.resp_data[ticket] != 32'h4353_0100)
      tb_error($sformatf("%s: first APB read after reset returned %h (response %0d)", when,
                         csh_tb_top.u_apb.port.resp_data[ticket], csh_tb_top.u_apb.port.resp_code[ticket]));
    for (int v = 0; v < NUM_VECTORS; v++) begin
      csh_tb_top.u_axil.read(BAR_MSIX + 14'(16 * v + 12), value);
      if (value[0] !== 1'b1)
        tb_error($sformatf("%s: vector %0d control reads %h after reset, expected masked", when, v, value));
    end
    csh_tb_top.u_axil.read(BAR_CSTS, value);
    if (value[0] !== 1'b0) tb_error($sformatf("%s: CSTS.RDY reads 1 after reset", when));
  endtask

  task automatic drain(input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (csh_tb_top.u_ref.outstanding() != 0 && cycle - start < limit) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_ref.outstanding() != 0)
      tb_error($sformatf("%0d commands still outstanding after %0d cycles of drain",
                         csh_tb_top.u_ref.outstanding(), limit));
    // Let trailing messages land
    repeat (200) @(posedge csh_tb_top.clk);
  endtask

  task automatic end_test(input bit check_messages);
    drain(400000);
    csh_tb_top.u_ref.final_check(check_messages);
    print_stats("test");
    $display("INFO  [%0d] host data bytes checked %0d, flash bytes checked %0d, BAR0 accesses %0d, APB accesses %0d",
             cycle, csh_tb_top.u_ref.data_bytes_checked, csh_tb_top.u_ref.flash_bytes_checked,
             csh_tb_top.u_axil.port.accesses, csh_tb_top.u_apb.port.accesses);
    $display("INFO  [%0d] burst window: %0d commands checked (%0d chunk error, %0d abort slot, %0d deletion, %0d stop), %0d burst starts attributed, %0d checked, %0d late",
             cycle, csh_tb_top.u_ref.window_commands, csh_tb_top.u_ref.window_marked[0],
             csh_tb_top.u_ref.window_marked[1], csh_tb_top.u_ref.window_marked[2],
             csh_tb_top.u_ref.window_marked[3], csh_tb_top.u_ref.window_bursts,
             csh_tb_top.u_ref.window_checked, csh_tb_top.u_ref.window_late);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  endtask

  task automatic expect_status(input int unsigned uid, input bit [14:0] status, input string what);
    if (!csh_tb_top.u_drv.results[uid].done)
      tb_error($sformatf("%s: command did not complete", what));
    else if (csh_tb_top.u_drv.results[uid].status != status)
      tb_error($sformatf("%s: status %04h (%s), expected %04h (%s)", what,
                         csh_tb_top.u_drv.results[uid].status,
                         status_name(csh_tb_top.u_drv.results[uid].status), status,
                         status_name(status)));
  endtask

  // The status is checked only if the command completed in time, as
  // wait_done has already reported the time-out
  task automatic wait_status(input int unsigned uid, input int unsigned limit, input bit [14:0] status,
                             input string what);
    bit ok;
    csh_tb_top.u_drv.wait_done(uid, limit, ok);
    if (ok) expect_status(uid, status, what);
  endtask

  task automatic ring_and_check(input int unsigned qid, input int unsigned uid, input int unsigned limit,
                                input bit [14:0] status, input string what);
    csh_tb_top.u_drv.ring(qid);
    wait_status(uid, limit, status, what);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge csh_tb_top.clk);
  endtask

  int unsigned tracked_uid[$];
  bit [14:0]   tracked_status[$];
  string       tracked_name[$];

  function automatic void track(int unsigned uid, bit [14:0] status, string name);
    tracked_uid.push_back(uid);
    tracked_status.push_back(status);
    tracked_name.push_back(name);
  endfunction

  task automatic ring_pair(input int unsigned first, input int unsigned second);
    csh_tb_top.u_drv.ring(first);
    csh_tb_top.u_drv.ring(second);
  endtask

  task automatic wait_all(input int unsigned uids[$], input int unsigned limit, input bit [14:0] status,
                          input string what);
    foreach (uids[i]) wait_status(uids[i], limit, status, what);
  endtask

  // A random Read with its length drawn from the given range of LBAs
  task automatic random_read(input int unsigned qid, input int unsigned nsid, input int unsigned max_nlb,
                             output int unsigned uid);
    longint unsigned size;
    int unsigned nlb;
    longint unsigned slba;
    size = csh_tb_top.u_ref.ns_size[nsid];
    nlb = $urandom % (max_nlb + 1);
    slba = $urandom % (size - nlb);
    csh_tb_top.u_drv.submit_io(qid, OPC_READ, nsid, slba, nlb, -1, -1, uid);
  endtask

  // --------------------------------------------------------------------------
  // Firmware queue primitives
  // --------------------------------------------------------------------------
  task automatic clear_event(input int bit_index);
    csh_tb_top.u_apb.write(CSH_APB_EVT_STATUS, 32'h1 << bit_index);
  endtask

  task automatic queue_primitive(input bit [2:0] op, input int unsigned qid, input longint unsigned base,
                                 input int unsigned size0, input bit [31:0] attr, input longint unsigned limit,
                                 output bit [1:0] result);
    bit [31:0] status;
    longint unsigned start;
    csh_tb_top.u_apb.write(CSH_APB_QOP_BASE_LO, base[31:0]);
    csh_tb_top.u_apb.write(CSH_APB_QOP_BASE_HI, base[63:32]);
    csh_tb_top.u_apb.write(CSH_APB_QOP_SIZE, size0);
    csh_tb_top.u_apb.write(CSH_APB_QOP_ATTR, attr);
    csh_tb_top.u_apb.write(CSH_APB_QOP_AGG, 32'h0);
    csh_tb_top.u_apb.write(CSH_APB_QOP_CTRL, (32'(op) << CSH_APB_QOP_OP_LSB) | (32'(qid) << CSH_APB_QOP_QID_LSB) |
                                             (32'h1 << CSH_APB_QOP_GO_LSB));
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_QOP_STATUS, status);
    while (status[CSH_APB_QOP_BUSY_LSB] && cycle - start < limit);
    if (status[CSH_APB_QOP_BUSY_LSB]) tb_error($sformatf("queue primitive %0d on QID %0d still busy", op, qid));
    result = status[CSH_APB_QOP_RESULT_LSB+:CSH_APB_QOP_RESULT_W];
    clear_event(CSH_APB_EVT_QOP_DONE);
  endtask
