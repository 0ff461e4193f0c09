// ============================================================================
// tb_csh_be.sv
// Back-end interface unit testbench
// ============================================================================

module tb_csh_be;

  localparam int NUM_CTX = 256;
  localparam int CYCLES  = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic         be_cmd_valid;
  logic         be_cmd_ready;
  logic [7:0]   be_cmd_ctx;
  logic [7:0]   be_cmd_opcode;
  logic [31:0]  be_cmd_nsid;
  logic [63:0]  be_cmd_slba;
  logic [15:0]  be_cmd_nlb;
  logic         be_cmd_fua;
  logic [6:0]   be_cmd_chunks;
  logic [5:0]   be_cmd_sqid;
  logic [15:0]  be_cmd_cid;
  logic [15:0]  be_cmd_seq;
  logic         be_abort_valid;
  logic         be_abort_ready;
  logic [1:0]   be_abort_kind;
  logic [5:0]   be_abort_sqid;
  logic [15:0]  be_abort_cid;
  logic [15:0]  be_abort_seq;
  logic         be_slot_valid;
  logic         be_slot_ready;
  logic [7:0]   be_slot_ctx;
  logic [5:0]   be_slot_chunk;
  logic [31:0]  be_slot_addr;
  logic         be_slot_err;
  logic         be_chunk_valid;
  logic         be_chunk_ready;
  logic [7:0]   be_chunk_ctx;
  logic [5:0]   be_chunk_chunk;
  logic [31:0]  be_chunk_addr;
  logic         be_chunk_err;
  logic         be_done_valid;
  logic         be_done_ready;
  logic [7:0]   be_done_ctx;
  logic [14:0]  be_done_status;
  logic [6:0]   be_done_slots;
  logic         prp_bedesc_ready;
  logic         be_tslot_valid;
  logic [7:0]   be_tslot_ctx;
  logic [5:0]   be_tslot_chunk;
  logic [31:0]  be_tslot_addr;
  logic         be_tslot_err;
  logic         be_tdone_valid;
  logic [7:0]   be_tdone_ctx;
  logic [14:0]  be_tdone_status;
  logic [6:0]   be_tdone_slots;
  logic         cmd_bechunk_ready;
  logic         be_tchunk_taken;
  logic         fw_beabort_ready;
  logic         prp_bedesc_valid;
  logic [7:0]   prp_bedesc_ctx;
  logic [7:0]   prp_bedesc_opcode;
  logic [31:0]  prp_bedesc_nsid;
  logic [63:0]  prp_bedesc_slba;
  logic [15:0]  prp_bedesc_nlb;
  logic         prp_bedesc_fua;
  logic [6:0]   prp_bedesc_chunks;
  logic [5:0]   prp_bedesc_sqid;
  logic [15:0]  prp_bedesc_cid;
  logic [15:0]  prp_bedesc_seq;
  logic         be_tslot_ready;
  logic         be_tdone_ready;
  logic         cmd_bechunk_valid;
  logic [7:0]   cmd_bechunk_ctx;
  logic [5:0]   cmd_bechunk_chunk;
  logic [31:0]  cmd_bechunk_addr;
  logic         cmd_bechunk_err;
  logic         fw_beabort_valid;
  logic [1:0]   fw_beabort_kind;
  logic [5:0]   fw_beabort_sqid;
  logic [15:0]  fw_beabort_cid;
  logic [15:0]  fw_beabort_seq;
  logic         fw_befence_pend;

  csh_be #(
      .NUM_QUEUES(33),
      .NUM_CTX   (NUM_CTX)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .be_cmd_valid     (be_cmd_valid),
      .be_cmd_ready     (be_cmd_ready),
      .be_cmd_ctx       (be_cmd_ctx),
      .be_cmd_opcode    (be_cmd_opcode),
      .be_cmd_nsid      (be_cmd_nsid),
      .be_cmd_slba      (be_cmd_slba),
      .be_cmd_nlb       (be_cmd_nlb),
      .be_cmd_fua       (be_cmd_fua),
      .be_cmd_chunks    (be_cmd_chunks),
      .be_cmd_sqid      (be_cmd_sqid),
      .be_cmd_cid       (be_cmd_cid),
      .be_cmd_seq       (be_cmd_seq),
      .be_abort_valid   (be_abort_valid),
      .be_abort_ready   (be_abort_ready),
      .be_abort_kind    (be_abort_kind),
      .be_abort_sqid    (be_abort_sqid),
      .be_abort_cid     (be_abort_cid),
      .be_abort_seq     (be_abort_seq),
      .be_slot_valid    (be_slot_valid),
      .be_slot_ready    (be_slot_ready),
      .be_slot_ctx      (be_slot_ctx),
      .be_slot_chunk    (be_slot_chunk),
      .be_slot_addr     (be_slot_addr),
      .be_slot_err      (be_slot_err),
      .be_chunk_valid   (be_chunk_valid),
      .be_chunk_ready   (be_chunk_ready),
      .be_chunk_ctx     (be_chunk_ctx),
      .be_chunk_chunk   (be_chunk_chunk),
      .be_chunk_addr    (be_chunk_addr),
      .be_chunk_err     (be_chunk_err),
      .be_done_valid    (be_done_valid),
      .be_done_ready    (be_done_ready),
      .be_done_ctx      (be_done_ctx),
      .be_done_status   (be_done_status),
      .be_done_slots    (be_done_slots),
      .prp_bedesc_ready (prp_bedesc_ready),
      .be_tslot_valid   (be_tslot_valid),
      .be_tslot_ctx     (be_tslot_ctx),
      .be_tslot_chunk   (be_tslot_chunk),
      .be_tslot_addr    (be_tslot_addr),
      .be_tslot_err     (be_tslot_err),
      .be_tdone_valid   (be_tdone_valid),
      .be_tdone_ctx     (be_tdone_ctx),
      .be_tdone_status  (be_tdone_status),
      .be_tdone_slots   (be_tdone_slots),
      .cmd_bechunk_ready(cmd_bechunk_ready),
      .be_tchunk_taken  (be_tchunk_taken),
      .fw_beabort_ready (fw_beabort_ready),
      .prp_bedesc_valid (prp_bedesc_valid),
      .prp_bedesc_ctx   (prp_bedesc_ctx),
      .prp_bedesc_opcode(prp_bedesc_opcode),
      .prp_bedesc_nsid  (prp_bedesc_nsid),
      .prp_bedesc_slba  (prp_bedesc_slba),
      .prp_bedesc_nlb   (prp_bedesc_nlb),
      .prp_bedesc_fua   (prp_bedesc_fua),
      .prp_bedesc_chunks(prp_bedesc_chunks),
      .prp_bedesc_sqid  (prp_bedesc_sqid),
      .prp_bedesc_cid   (prp_bedesc_cid),
      .prp_bedesc_seq   (prp_bedesc_seq),
      .be_tslot_ready   (be_tslot_ready),
      .be_tdone_ready   (be_tdone_ready),
      .cmd_bechunk_valid(cmd_bechunk_valid),
      .cmd_bechunk_ctx  (cmd_bechunk_ctx),
      .cmd_bechunk_chunk(cmd_bechunk_chunk),
      .cmd_bechunk_addr (cmd_bechunk_addr),
      .cmd_bechunk_err  (cmd_bechunk_err),
      .fw_beabort_valid (fw_beabort_valid),
      .fw_beabort_kind  (fw_beabort_kind),
      .fw_beabort_sqid  (fw_beabort_sqid),
      .fw_beabort_cid   (fw_beabort_cid),
      .fw_beabort_seq   (fw_beabort_seq),
      .fw_befence_pend  (fw_befence_pend)
  );

  // ----------------------------------------------------------------------------
  // Scoreboards, one per channel, in order
  // ----------------------------------------------------------------------------
  string      test_name;
  int         seed;
  int         fail_count;
  longint     cycle;

  logic [173:0] desc_q[$];
  logic [39:0]  abort_q[$];
  logic [46:0]  slot_q[$];
  logic [29:0]  done_q[$];
  logic [46:0]  chunk_q[$];

  int           free_ctx[$];
  int           cmd_ctx_q[$];
  int           cmd_chunks_q[$];
  int           todo_ctx;
  int           todo_left;
  int           todo_sent;
  int           todo_order[$];
  int           desc_count;
  int           slot_count;
  int           done_count;
  int           full_count;

  // Knobs for the directed tests
  int           desc_pct;
  int           abort_pct;
  int           fence_pct;
  int           cmd_ready_pct;
  int           abort_ready_pct;
  bit           fence_go;
  int           fence_delay;
  int           fence_count;
  int           fence_hold_cycles;

  function automatic bit chance(int percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  function automatic void fail(string why);
    if (fail_count == 0) $display("FAIL %s: %s (cycle %0d)", test_name, why, cycle);
    fail_count++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      prp_bedesc_valid  <= 1'b0;
      fw_beabort_valid  <= 1'b0;
      fw_befence_pend   <= 1'b0;
      be_slot_valid     <= 1'b0;
      be_done_valid     <= 1'b0;
      cmd_bechunk_valid <= 1'b0;
    end else begin

      if (prp_bedesc_valid && !prp_bedesc_ready) full_count++;

      // Monitors
      if (be_cmd_valid && be_cmd_ready) begin
        if ((desc_q.size() == 0) ||
            (desc_q[0] != {be_cmd_ctx, be_cmd_opcode, be_cmd_nsid, be_cmd_slba, be_cmd_nlb, be_cmd_fua,
                           be_cmd_chunks, be_cmd_sqid, be_cmd_cid, be_cmd_seq})) begin
          fail("descriptor out of order or changed");
        end
        if (desc_q.size() > 0) void'(desc_q.pop_front());
        cmd_ctx_q.push_back(int'(be_cmd_ctx));
        cmd_chunks_q.push_back(int'(be_cmd_chunks));
        desc_count++;
      end
      if (be_abort_valid && be_abort_ready) begin
        if ((abort_q.size() == 0) || (abort_q[0] != {be_abort_kind, be_abort_sqid, be_abort_cid, be_abort_seq})) begin
          fail("abort out of order or changed");
        end
        if (abort_q.size() > 0) void'(abort_q.pop_front());
      end
      if (be_tslot_valid && be_tslot_ready) begin
        if ((slot_q.size() == 0) || (slot_q[0] != {be_tslot_ctx, be_tslot_chunk, be_tslot_addr, be_tslot_err})) begin
          fail("slot out of order or changed");
        end
        if (slot_q.size() > 0) void'(slot_q.pop_front());
        slot_count++;
      end
      if (be_tdone_valid && be_tdone_ready) begin
        if ((done_q.size() == 0) || (done_q[0] != {be_tdone_ctx, be_tdone_status, be_tdone_slots})) begin
          fail("done out of order or changed");
        end
        if (done_q.size() > 0) void'(done_q.pop_front());
        free_ctx.push_back(int'(be_tdone_ctx));
        done_count++;
      end
      if (be_chunk_valid && be_chunk_ready) begin
        if ((chunk_q.size() == 0) || (chunk_q[0] != {be_chunk_ctx, be_chunk_chunk, be_chunk_addr, be_chunk_err})) begin
          fail("chunk return out of order or changed");
        end
        if (chunk_q.size() > 0) void'(chunk_q.pop_front());
      end

      // Descriptors from the walker, one context at a time per command
      if (prp_bedesc_valid && prp_bedesc_ready) begin
        desc_q.push_back({prp_bedesc_ctx, prp_bedesc_opcode, prp_bedesc_nsid, prp_bedesc_slba, prp_bedesc_nlb,
                          prp_bedesc_fua, prp_bedesc_chunks, prp_bedesc_sqid, prp_bedesc_cid, prp_bedesc_seq});
        prp_bedesc_valid <= 1'b0;
      end
      if ((!prp_bedesc_valid || prp_bedesc_ready) && (free_ctx.size() > 0) && chance(desc_pct)) begin
        int pick;
        pick = $urandom_range(free_ctx.size() - 1, 0);
        prp_bedesc_valid  <= 1'b1;
        prp_bedesc_ctx    <= 8'(free_ctx[pick]);
        prp_bedesc_opcode <= 8'($urandom);
        prp_bedesc_nsid   <= $urandom;
        prp_bedesc_slba   <= {$urandom, $urandom};
        prp_bedesc_nlb    <= 16'($urandom);
        prp_bedesc_fua    <= 1'($urandom);
        prp_bedesc_chunks <= 7'($urandom_range(64, 0));
        prp_bedesc_sqid   <= 6'($urandom_range(32, 0));
        prp_bedesc_cid    <= 16'($urandom);
        prp_bedesc_seq    <= 16'($urandom);
        free_ctx.delete(pick);
      end

      // Aborts from firmware. A fence is requested some cycles before it is
      // presented, and the request stays high until the fence is taken.
      if (be_cmd_valid && !be_cmd_ready && fw_befence_pend) fence_hold_cycles++;
      if (fw_beabort_valid && fw_beabort_ready) begin
        abort_q.push_back({fw_beabort_kind, fw_beabort_sqid, fw_beabort_cid, fw_beabort_seq});
        fw_beabort_valid <= 1'b0;
        if (fw_beabort_kind == 2'd3) begin
          fw_befence_pend <= 1'b0;
          fence_count++;
        end
      end
      if (!fw_befence_pend && (fence_go || chance(fence_pct))) begin
        fw_befence_pend <= 1'b1;
        fence_go        = 1'b0;
        fence_delay     = $urandom_range(20, 0);
      end
      if (fw_befence_pend && !(fw_beabort_valid && fw_beabort_kind == 2'd3) && (fence_delay > 0)) fence_delay--;
      if ((!fw_beabort_valid || fw_beabort_ready) && fw_befence_pend && (fence_delay == 0) &&
          !(fw_beabort_valid && fw_beabort_kind == 2'd3)) begin
        fw_beabort_valid <= 1'b1;
        fw_beabort_kind  <= 2'd3;
        fw_beabort_sqid  <= 6'd0;
        fw_beabort_cid   <= 16'd0;
        fw_beabort_seq   <= 16'd0;
      end else if ((!fw_beabort_valid || fw_beabort_ready) && chance(abort_pct)) begin
        fw_beabort_valid <= 1'b1;
        fw_beabort_kind  <= 2'($urandom_range(2, 0));
        fw_beabort_sqid  <= 6'($urandom);
        fw_beabort_cid   <= 16'($urandom);
        fw_beabort_seq   <= 16'($urandom);
      end

      // Back end: every slot of one command, shuffled, then its done
      if (be_slot_valid && be_slot_ready) begin
        slot_q.push_back({be_slot_ctx, be_slot_chunk, be_slot_addr, be_slot_err});
        be_slot_valid <= 1'b0;
        todo_sent++;
      end
      if (be_done_valid && be_done_ready) begin
        done_q.push_back({be_done_ctx, be_done_status, be_done_slots});
        be_done_valid <= 1'b0;
        todo_ctx = -1;
      end
      if ((todo_ctx < 0) && (cmd_ctx_q.size() > 0)) begin
        todo_ctx  = cmd_ctx_q.pop_front();
        todo_left = cmd_chunks_q.pop_front();
        todo_sent = 0;
        todo_order.delete();
        for (int k = 0; k < todo_left; k++) todo_order.push_back(k);
        todo_order.shuffle();
      end
      if ((todo_ctx >= 0) && !be_done_valid && (!be_slot_valid || be_slot_ready) && chance(50)) begin
        if (todo_order.size() > 0) begin
          be_slot_valid <= 1'b1;
          be_slot_ctx   <= 8'(todo_ctx);
          be_slot_chunk <= 6'(todo_order.pop_front());
          be_slot_addr  <= {20'($urandom), 12'h000};
          be_slot_err   <= chance(5);
        end else if (!be_slot_valid || be_slot_ready) begin
          be_done_valid  <= 1'b1;
          be_done_ctx    <= 8'(todo_ctx);
          be_done_status <= chance(10) ? 15'h0281 : 15'h0000;
          be_done_slots  <= 7'(todo_sent);
        end
      end

      // Chunk returns from the tracker
      if (cmd_bechunk_valid && cmd_bechunk_ready) begin
        chunk_q.push_back({cmd_bechunk_ctx, cmd_bechunk_chunk, cmd_bechunk_addr, cmd_bechunk_err});
        cmd_bechunk_valid <= 1'b0;
      end
      if ((!cmd_bechunk_valid || cmd_bechunk_ready) && chance(30)) begin
        cmd_bechunk_valid <= 1'b1;
        cmd_bechunk_ctx   <= 8'($urandom);
        cmd_bechunk_chunk <= 6'($urandom);
        cmd_bechunk_addr  <= {20'($urandom), 12'h000};
        cmd_bechunk_err   <= chance(10);
      end

      // Backpressure on every output
      be_cmd_ready   <= chance(cmd_ready_pct);
      be_abort_ready <= chance(abort_ready_pct);
      be_chunk_ready <= chance(60);
      be_tslot_ready <= chance(60);
      be_tdone_ready <= chance(60);
    end
  end

  // ----------------------------------------------------------------------------
  // Directed fence test
  // ----------------------------------------------------------------------------
  task automatic wait_fence_queued();
    for (int k = 0; k < 200 && fw_befence_pend; k++) @(posedge clk);
    if (fw_befence_pend) fail("fence never entered the abort queue");
  endtask

  task automatic run_fence();
    int taken;
    int rounds;

    // Fill the descriptor queue behind a stalled back end
    abort_pct       = 0;
    fence_pct       = 0;
    cmd_ready_pct   = 0;
    abort_ready_pct = 100;
    repeat (100) @(posedge clk);
    abort_ready_pct = 0;
    if (fw_beabort_valid || be_abort_valid || fw_befence_pend) fail("aborts left before the fence test");
    desc_pct        = 0;
    repeat (20) @(posedge clk);
    if (!be_cmd_valid) fail("no descriptor presented before the fence");

    for (rounds = 0; rounds < 3; rounds++) begin
      // Fence requested and queued while be_abort is stalled
      fence_go = 1'b1;
      @(posedge clk);
      wait_fence_queued();
      @(posedge clk);
      if (!be_abort_valid) fail("fence not presented on be_abort");

      // Only the descriptor presented before the request goes through
      taken = desc_count;
      cmd_ready_pct = 100;
      repeat (50) @(posedge clk);
      if (desc_count - taken > 1)
        fail($sformatf("%0d descriptors taken while the fence waits", desc_count - taken));
      if (be_cmd_valid) fail("a new descriptor presented while the fence waits");

      // Released by the fence handshake
      abort_ready_pct = 100;
      repeat (5) @(posedge clk);
      abort_ready_pct = 0;
      if (be_abort_valid) fail("fence not taken");
      taken = desc_count;
      repeat (5) @(posedge clk);
      if ((desc_count == taken) && (desc_q.size() > 0)) fail("descriptors not released after the fence");

      // Refill for the next round, with the fence request raised while a
      // descriptor is presented and not taken
      cmd_ready_pct = 0;
      desc_pct      = 60;
      repeat (60) @(posedge clk);
      desc_pct      = 0;
      repeat (20) @(posedge clk);
    end

    // Drain everything
    cmd_ready_pct   = 100;
    abort_ready_pct = 100;
    repeat (200) @(posedge clk);
    if (desc_q.size() != 0) fail($sformatf("%0d descriptors left", desc_q.size()));
    if (abort_q.size() != 0) fail($sformatf("%0d aborts left", abort_q.size()));
    if (fence_count != 3) fail($sformatf("%0d fences, expected 3", fence_count));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "be_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    fail_count = 0;
    cycle      = 0;
    todo_ctx   = -1;
    desc_count = 0;
    slot_count = 0;
    done_count = 0;
    full_count = 0;
    desc_pct          = 40;
    abort_pct         = 5;
    fence_pct         = 1;
    cmd_ready_pct     = 30;
    abort_ready_pct   = 50;
    fence_go          = 1'b0;
    fence_delay       = 0;
    fence_count       = 0;
    fence_hold_cycles = 0;
    for (int i = 0; i < NUM_CTX; i++) free_ctx.push_back(i);

    #1 rst_n = 1'b0;
    prp_bedesc_valid  = 1'b0;
    fw_beabort_valid  = 1'b0;
    fw_befence_pend   = 1'b0;
    be_slot_valid     = 1'b0;
    be_done_valid     = 1'b0;
    cmd_bechunk_valid = 1'b0;
    be_cmd_ready      = 1'b0;
    be_abort_ready    = 1'b0;
    be_chunk_ready    = 1'b0;
    be_tslot_ready    = 1'b0;
    be_tdone_ready    = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // A descriptor and a chunk return presented in the first cycle after
    // reset are taken in the second
    prp_bedesc_valid  = 1'b1;
    prp_bedesc_ctx    = 8'(free_ctx.pop_front());
    prp_bedesc_opcode = 8'($urandom);
    prp_bedesc_nsid   = $urandom;
    prp_bedesc_slba   = {$urandom, $urandom};
    prp_bedesc_nlb    = 16'($urandom);
    prp_bedesc_fua    = 1'($urandom);
    prp_bedesc_chunks = 7'($urandom_range(64, 0));
    prp_bedesc_sqid   = 6'($urandom_range(32, 0));
    prp_bedesc_cid    = 16'($urandom);
    prp_bedesc_seq    = 16'($urandom);
    cmd_bechunk_valid = 1'b1;
    cmd_bechunk_ctx   = 8'($urandom);
    cmd_bechunk_chunk = 6'($urandom);
    cmd_bechunk_addr  = {20'($urandom), 12'h000};
    cmd_bechunk_err   = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    if (desc_q.size() + desc_count == 0) fail("descriptor from the first cycle after reset not taken");
    if (chunk_q.size() == 0 && !be_chunk_valid) fail("chunk return from the first cycle after reset not taken");

    if (test_name == "be_fence") begin
      run_fence();
    end else begin
      repeat (CYCLES - 2) @(posedge clk);
      if (desc_count < 100) fail($sformatf("only %0d descriptors went through", desc_count));
      if (done_count < 100) fail($sformatf("only %0d commands finished", done_count));
      if (full_count == 0) fail("the descriptor queue never filled");
      if (fence_count < 20) fail($sformatf("only %0d fences went through", fence_count));
      if (fence_hold_cycles == 0) fail("no descriptor was ever held by a fence request");
    end
    $display("be %s: %0d descriptors, %0d slots, %0d done, %0d cycles with the descriptor queue full", test_name,
             desc_count, slot_count, done_count, full_count);
    if (fail_count == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
