// ============================================================================
// csh_path_tests.sv
// Top-level tests of list reads after a recorded error
// ============================================================================

`timescale 1ns / 1ps

module csh_path_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  // --------------------------------------------------------------------------
  // Port watch of one command
  // --------------------------------------------------------------------------
  localparam int unsigned PATH_CHUNKS     = 3;
  localparam int unsigned PATH_ABORT_SLOT = 2;
  localparam int unsigned PATH_BE_LATENCY = 300;

  bit              path_watch;
  int unsigned     path_cid;
  int              path_ctx;
  longint unsigned path_list_page;
  longint unsigned path_pages[PATH_CHUNKS];
  longint unsigned path_cmd_at;
  longint unsigned path_slot_at[PATH_CHUNKS];
  bit [31:0]       path_slot_addr[PATH_CHUNKS];
  longint unsigned path_back_at[PATH_CHUNKS];
  bit              path_back_err[PATH_CHUNKS];
  int unsigned     path_list_ar;
  int unsigned     path_data_ar[PATH_CHUNKS];
  int unsigned     path_buf_aw[PATH_CHUNKS];
  longint unsigned path_hold_ar_addr;
  int unsigned     path_hold_ar_cycles;

  function automatic int path_page_chunk(longint unsigned addr);
    for (int k = 0; k < PATH_CHUNKS; k++) if (path_pages[k] == addr >> 12) return k;
    return -1;
  endfunction

  function automatic int path_slot_chunk(bit [31:0] addr);
    for (int k = 0; k < PATH_CHUNKS; k++)
      if (path_slot_at[k] != 0 && path_slot_addr[k][31:12] == addr[31:12]) return k;
    return -1;
  endfunction

  always @(posedge csh_tb_top.clk) begin
    if (path_watch && csh_tb_top.rst_n) begin
      int k;
      if (csh_tb_top.be_cmd_valid && csh_tb_top.be_cmd_ready && csh_tb_top.be_cmd_sqid == 1 &&
          csh_tb_top.be_cmd_cid == path_cid) begin
        path_ctx = csh_tb_top.be_cmd_ctx;
        path_cmd_at = cycle;
      end
      if (csh_tb_top.be_slot_valid && csh_tb_top.be_slot_ready && int'(csh_tb_top.be_slot_ctx) == path_ctx &&
          csh_tb_top.be_slot_chunk < PATH_CHUNKS) begin
        k = csh_tb_top.be_slot_chunk;
        path_slot_at[k] = cycle;
        path_slot_addr[k] = csh_tb_top.be_slot_addr;
      end
      if (csh_tb_top.be_chunk_valid && csh_tb_top.be_chunk_ready && int'(csh_tb_top.be_chunk_ctx) == path_ctx &&
          csh_tb_top.be_chunk_chunk < PATH_CHUNKS) begin
        k = csh_tb_top.be_chunk_chunk;
        path_back_at[k] = cycle;
        path_back_err[k] = csh_tb_top.be_chunk_err;
      end

      // Any cycle with an AR on the list page counts, taken or not
      if (csh_tb_top.m_axi_host_arvalid) begin
        if ((csh_tb_top.m_axi_host_araddr >> 12) == path_list_page) path_list_ar++;
        k = path_page_chunk(csh_tb_top.m_axi_host_araddr);
        if (k >= 0 && csh_tb_top.m_axi_host_arready) path_data_ar[k]++;
        if (csh_tb_top.m_axi_host_araddr == path_hold_ar_addr && !csh_tb_top.m_axi_host_arready)
          path_hold_ar_cycles++;
      end
      if (csh_tb_top.m_axi_buf_awvalid && csh_tb_top.m_axi_buf_awready) begin
        k = path_slot_chunk(csh_tb_top.m_axi_buf_awaddr);
        if (k >= 0) path_buf_aw[k]++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // path_list_withdraw
  // --------------------------------------------------------------------------
  // A Write of three chunks on SQ 1 takes the pages of chunks 1 and 2 from a
  // PRP list. Once its descriptor has left, the host stops taking ARs and an
  // SQ fetch of SQ 2 fills the AR register, so the list read of chunks 1 and 2
  // waits in csh_prp and the data reads of chunk 0 wait in csh_dma. An abort
  // slot then marks the command. Every chunk must come back with be_chunk_err
  // while the host still takes no AR, so the list read was dropped without an
  // AR, and no AR for the list page or the data pages may follow once the
  // host takes ARs again.
  task automatic test_list_withdraw();
    int unsigned uid;
    int unsigned other_uid;
    longint unsigned entries_before;
    longint unsigned arm_at;
    longint unsigned release_at;
    longint unsigned start;
    bit [63:0] prp1;
    bit [63:0] prp2;
    bit [11:0] base;
    bit [31:0] state;
    string what;

    what = "path_list_withdraw";
    bring_up(16);
    csh_tb_top.u_drv.make_pair(1, 16, 0);
    csh_tb_top.u_drv.make_pair(2, 16, 0);
    csh_tb_top.u_be.latency = PATH_BE_LATENCY;
    csh_tb_top.u_be.shuffle = 1'b0;
    entries_before = csh_tb_top.u_ref.cqs[1].entries;

    csh_tb_top.u_drv.submit_io(1, OPC_WRITE, 2, 64'h5000, PATH_CHUNKS - 1, 0, 0, uid);
    prp1 = {csh_tb_top.u_ref.commands[uid].sqe[7], csh_tb_top.u_ref.commands[uid].sqe[6]};
    prp2 = {csh_tb_top.u_ref.commands[uid].sqe[9], csh_tb_top.u_ref.commands[uid].sqe[8]};
    path_list_page = prp2 >> 12;
    path_pages[0] = prp1 >> 12;
    for (int k = 1; k < PATH_CHUNKS; k++)
      path_pages[k] = csh_tb_top.u_host_mem.read_qword(prp2 + 64'(8 * (k - 1))) >> 12;
    path_cid = csh_tb_top.u_drv.results[uid].cid;
    path_ctx = -1;
    path_cmd_at = 0;
    path_list_ar = 0;
    path_hold_ar_cycles = 0;
    path_hold_ar_addr = 64'hFFFF_FFFF_FFFF_FFFF;
    for (int k = 0; k < PATH_CHUNKS; k++) begin
      path_slot_at[k] = 0;
      path_back_at[k] = 0;
      path_back_err[k] = 1'b0;
      path_data_ar[k] = 0;
      path_buf_aw[k] = 0;
    end
    csh_tb_top.u_ref.expect_status(uid, ST_ABORT_REQUESTED);
    csh_tb_top.u_be.hold_done = 1'b1;
    path_watch = 1'b1;
    csh_tb_top.u_drv.ring(1);

    start = cycle;
    while (path_cmd_at == 0 && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (path_cmd_at == 0) tb_error($sformatf("%s: the Write never reached be_cmd", what));

    // The host stops taking ARs, and the fetch of SQ 2 fills the AR register
    csh_tb_top.u_host_mem.ready_gap_pct = 100;
    @(posedge csh_tb_top.clk);
    csh_tb_top.u_drv.submit_io(2, OPC_READ, 2, 64'h100, 0, 0, 0, other_uid);
    path_hold_ar_addr = csh_tb_top.u_drv.sqs[2].base;
    csh_tb_top.u_drv.ring(2);
    start = cycle;
    while (path_slot_at[PATH_CHUNKS-1] == 0 && cycle - start < 20000) @(posedge csh_tb_top.clk);
    repeat (40) @(posedge csh_tb_top.clk);
    if (path_hold_ar_cycles == 0 || !csh_tb_top.m_axi_host_arvalid ||
        csh_tb_top.m_axi_host_araddr != path_hold_ar_addr)
      tb_error($sformatf("%s: the AR register does not hold the fetch of SQ 2 at %h (AR %b at %h)", what,
                         path_hold_ar_addr, csh_tb_top.m_axi_host_arvalid, csh_tb_top.m_axi_host_araddr));

    // Any number from 1 to 32767 after the command's own matches it
    base = CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * PATH_ABORT_SLOT);
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_ID, (32'd1 << CSH_APB_ABT_SQID_LSB) |
                                                  (32'(path_cid) << CSH_APB_ABT_CID_LSB));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_SEQ, 32'(csh_tb_top.u_ref.commands[uid].be_seq + 16'd1));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_ARM_LSB);
    arm_at = cycle;

    start = cycle;
    while ((path_back_at[0] == 0 || path_back_at[1] == 0 || path_back_at[2] == 0) && cycle - start < 4000)
      @(posedge csh_tb_top.clk);
    for (int k = 0; k < PATH_CHUNKS; k++) begin
      if (path_back_at[k] == 0)
        tb_error($sformatf("%s: chunk %0d did not come back while the host took no AR", what, k));
      else if (!path_back_err[k])
        tb_error($sformatf("%s: chunk %0d came back without be_chunk_err", what, k));
    end
    if (path_list_ar != 0 || path_data_ar[0] + path_data_ar[1] + path_data_ar[2] != 0)
      tb_error($sformatf("%s: %0d cycles with an AR on the list page, %0d data reads before the host took ARs",
                         what, path_list_ar, path_data_ar[0] + path_data_ar[1] + path_data_ar[2]));
    tb_info($sformatf("%s: descriptor at %0d, slots at %0d, %0d and %0d, abort armed at %0d, chunks back at %0d, %0d and %0d, fetch AR held %0d cycles",
                      what, path_cmd_at, path_slot_at[0], path_slot_at[1], path_slot_at[2], arm_at,
                      path_back_at[0], path_back_at[1], path_back_at[2], path_hold_ar_cycles));

    // The back end has sent the done of the aborted Write, and the Read of
    // SQ 2 needs its own. The host takes ARs again.
    csh_tb_top.u_be.hold_done = 1'b0;
    csh_tb_top.u_host_mem.ready_gap_pct = 0;
    release_at = cycle;
    wait_status(uid, 40000, ST_ABORT_REQUESTED, what);
    wait_status(other_uid, 40000, ST_SUCCESS, what);
    wait_cycles(2000);
    if (path_list_ar != 0 || path_data_ar[0] + path_data_ar[1] + path_data_ar[2] != 0)
      tb_error($sformatf("%s: %0d cycles with an AR on the list page and %0d data reads after the abort", what,
                         path_list_ar, path_data_ar[0] + path_data_ar[1] + path_data_ar[2]));
    for (int k = 0; k < PATH_CHUNKS; k++)
      if (path_buf_aw[k] != 0) tb_error($sformatf("%s: %0d buffer writes into the slot of chunk %0d", what,
                                                   path_buf_aw[k], k));
    if (csh_tb_top.u_ref.cqs[1].entries != entries_before + 1)
      tb_error($sformatf("%s: %0d CQ entries for one command", what, csh_tb_top.u_ref.cqs[1].entries - entries_before));
    tb_info($sformatf("%s: host took ARs again at %0d, command done by %0d", what, release_at, cycle));

    csh_tb_top.u_apb.read(base + CSH_APB_ABT_STATE, state);
    if (state[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W] != CSH_APB_ABT_ABORTED)
      tb_error($sformatf("%s: abort slot %0d in state %0d, expected ABORTED", what, PATH_ABORT_SLOT,
                         state[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W]));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_DISARM_LSB);
    path_watch = 1'b0;
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "path_list_withdraw": return 1'b1;
      default:              return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      "path_list_withdraw": test_list_withdraw();
      default:              tb_error($sformatf("path test %s has no body", name));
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
