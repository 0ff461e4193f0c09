// ============================================================================
// tb_csh_cpl.sv
// Completion engine testbench
// ============================================================================

module tb_csh_cpl;

`include "csh_params.vh"
`include "csh_msg.vh"

  localparam int NQ     = 33;
  localparam int NCTX   = 256;
  localparam int QLAT   = 2;
  localparam int MAXQ   = 64;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic                 cpl_qrd_ready;
  logic                 qctx_cpl_rd_valid;
  logic [255:0]         qctx_rd_row;
  logic [NQ-1:0]        qctx_cq_valid;
  logic [NQ-1:0]        qctx_sq_deleting;
  logic                 qctx_evt_valid;
  logic [2:0]           qctx_evt_op;
  logic [5:0]           qctx_evt_qid;
  logic [5:0]           qctx_evt_cqid;
  logic [NQ*12-1:0]     regs_cq_head_flat;
  logic                 regs_cq_db_valid;
  logic [5:0]           regs_cq_db_qid;
  logic                 regs_ctrl_stop;
  logic [NQ*12-1:0]     fetch_sq_head_flat;
  logic                 cmd_cpl_valid;
  logic [7:0]           cmd_cpl_ctx;
  logic [5:0]           cmd_cpl_sqid;
  logic [15:0]          cmd_cpl_cid;
  logic [14:0]          cmd_cpl_status;
  logic [31:0]          cmd_cpl_dw0;
  logic [31:0]          cmd_cpl_dw1;
  logic                 cpl_cqe_ready;
  logic                 cpl_irq_ready;

  logic                 cpl_qrd_valid;
  logic [5:0]           cpl_qrd_qid;
  logic [NQ*12-1:0]     cpl_cq_tail_flat;
  logic                 cpl_idle;
  logic                 cpl_free_valid;
  logic [7:0]           cpl_free_ctx;
  logic [5:0]           cpl_free_sqid;
  logic                 cmd_cpl_ready;
  logic                 cpl_cqe_valid;
  logic [63:0]          cpl_cqe_addr;
  logic [127:0]         cpl_cqe_data;
  logic                 cpl_irq_valid;
  logic [5:0]           cpl_irq_cqid;

  csh_cpl #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (NCTX)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_qrd_valid     (cpl_qrd_valid),
      .cpl_qrd_qid       (cpl_qrd_qid),
      .cpl_cq_tail_flat  (cpl_cq_tail_flat),
      .cpl_idle          (cpl_idle),
      .cpl_free_valid    (cpl_free_valid),
      .cpl_free_ctx      (cpl_free_ctx),
      .cpl_free_sqid     (cpl_free_sqid),
      .cmd_cpl_ready     (cmd_cpl_ready),
      .cpl_cqe_valid     (cpl_cqe_valid),
      .cpl_cqe_addr      (cpl_cqe_addr),
      .cpl_cqe_data      (cpl_cqe_data),
      .cpl_irq_valid     (cpl_irq_valid),
      .cpl_irq_cqid      (cpl_irq_cqid),
      .cpl_qrd_ready     (cpl_qrd_ready),
      .qctx_cpl_rd_valid (qctx_cpl_rd_valid),
      .qctx_rd_row       (qctx_rd_row),
      .qctx_cq_valid     (qctx_cq_valid),
      .qctx_sq_deleting  (qctx_sq_deleting),
      .qctx_evt_valid    (qctx_evt_valid),
      .qctx_evt_op       (qctx_evt_op),
      .qctx_evt_qid      (qctx_evt_qid),
      .qctx_evt_cqid     (qctx_evt_cqid),
      .regs_cq_head_flat (regs_cq_head_flat),
      .regs_cq_db_valid  (regs_cq_db_valid),
      .regs_cq_db_qid    (regs_cq_db_qid),
      .regs_ctrl_stop    (regs_ctrl_stop),
      .fetch_sq_head_flat(fetch_sq_head_flat),
      .cmd_cpl_valid     (cmd_cpl_valid),
      .cmd_cpl_ctx       (cmd_cpl_ctx),
      .cmd_cpl_sqid      (cmd_cpl_sqid),
      .cmd_cpl_cid       (cmd_cpl_cid),
      .cmd_cpl_status    (cmd_cpl_status),
      .cmd_cpl_dw0       (cmd_cpl_dw0),
      .cmd_cpl_dw1       (cmd_cpl_dw1),
      .cpl_cqe_ready     (cpl_cqe_ready),
      .cpl_irq_ready     (cpl_irq_ready)
  );

  // ----------------------------------------------------------------------------
  // Test state
  // ----------------------------------------------------------------------------
  string  test_name;
  int     errors;
  longint cyc;

  // queue set-up
  logic [51:0] cq_base [NQ];
  int          cq_size [NQ];
  int          sq_cq   [NQ];
  int          sq_head [NQ];

  // host view of each CQ
  bit          slot_live  [NQ][MAXQ];
  logic [127:0] slot_entry [NQ][MAXQ];
  int          exp_tail   [NQ];
  bit          exp_phase  [NQ];
  int          host_head  [NQ];
  bit          host_phase [NQ];
  bit          host_hold  [NQ];
  int          posted     [NQ];
  int          notified   [NQ];

  // records
  bit          ctx_busy   [NCTX];
  bit          ctx_posted [NCTX];
  int          ctx_sq     [NCTX];
  int          ctx_cid    [NCTX];
  logic [14:0] ctx_sts    [NCTX];
  logic [63:0] ctx_dw     [NCTX];
  bit          may_drop   [NQ];
  int          outstanding;
  int          implicit_frees;
  int          total_posts;
  int          cid_next   [NQ];

  // environment controls
  int          cqe_ready_pct;
  int          irq_ready_pct;
  int          qrd_ready_pct;
  int          reap_pct;
  int          noop_db_pct;
  bit          db_late;
  bit          reaper_on;

  // row reads in flight
  int          qrd_q_qid [$];
  longint      qrd_q_due [$];

  // doorbell waiting one cycle in late mode
  bit          db_pend;
  int          db_pend_q;

  bit          rec_taken;
  int          retry_count;

  function automatic void fail(string why);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0s: %0s (cycle %0d)", test_name, why, cyc);
    end
  endfunction

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic logic [255:0] make_row(int q);
    logic [255:0] row;
    row = {8{$urandom}};
    row[CSH_QROW_CQ_BASE_LSB+:CSH_QROW_CQ_BASE_W] = cq_base[q];
    row[CSH_QROW_CQ_SIZE_LSB+:CSH_QPTR_W]         = 12'(cq_size[q]);
    return row;
  endfunction

  function automatic int find_cq(logic [63:0] addr);
    for (int q = 0; q < NQ; q++) begin
      if (qctx_cq_valid[q] && addr[63:12] == cq_base[q] && int'(addr[11:0]) < 16 * (cq_size[q] + 1)) begin
        return q;
      end
    end
    return -1;
  endfunction

  // ----------------------------------------------------------------------------
  // Monitors, sampled at the clock edge
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qrd_q_qid.delete();
      qrd_q_due.delete();
    end else begin
      cyc++;

      if (cmd_cpl_valid && cmd_cpl_ready) begin
        rec_taken = 1'b1;
      end

      if (cpl_qrd_valid && cpl_qrd_ready) begin
        qrd_q_qid.push_back(int'(cpl_qrd_qid));
        qrd_q_due.push_back(cyc + longint'(QLAT) - 1);
      end

      if (cpl_cqe_valid && cpl_cqe_ready) check_entry();

      if (cpl_irq_valid && cpl_irq_ready) begin
        notified[cpl_irq_cqid]++;
        if (notified[cpl_irq_cqid] > posted[cpl_irq_cqid]) begin
          fail($sformatf("CQ %0d notified before its entry", cpl_irq_cqid));
        end
      end

      if (cpl_free_valid) check_free();
      if (u_dut.cpl_retry_s2) retry_count++;
    end
  end

  task automatic check_entry();
    int          q;
    int          slot;
    int          sq;
    int          cid;
    int          ctx;
    logic [127:0] e;
    e  = cpl_cqe_data;
    q  = find_cq(cpl_cqe_addr);
    sq = int'(e[95:80]);
    cid = int'(e[111:96]);
    if (q < 0) begin
      fail($sformatf("CQ entry at unknown address %016h", cpl_cqe_addr));
      return;
    end
    slot = int'(cpl_cqe_addr[11:4]);
    if (slot != exp_tail[q]) fail($sformatf("CQ %0d entry at slot %0d, tail %0d", q, slot, exp_tail[q]));
    if (slot_live[q][slot]) fail($sformatf("CQ %0d slot %0d overwritten before it was reaped", q, slot));
    if (e[112] !== exp_phase[q]) fail($sformatf("CQ %0d slot %0d phase wrong", q, slot));
    if (sq >= NQ || sq_cq[sq] != q) fail($sformatf("CQ %0d entry names SQ %0d", q, sq));
    if (int'(e[79:64]) != sq_head[sq]) fail($sformatf("SQ %0d head %0d, expected %0d", sq, e[79:64], sq_head[sq]));

    ctx = -1;
    for (int c = 0; c < NCTX; c++) begin
      if (ctx_busy[c] && !ctx_posted[c] && ctx_sq[c] == sq && ctx_cid[c] == cid) ctx = c;
    end
    if (ctx < 0) begin
      fail($sformatf("CQ entry for SQ %0d CID %0d that is not outstanding", sq, cid));
    end else begin
      if (e[127:113] !== ctx_sts[ctx] || e[63:0] !== ctx_dw[ctx]) begin
        fail($sformatf("CQ entry fields of SQ %0d CID %0d", sq, cid));
      end
      ctx_posted[ctx] = 1'b1;
    end

    slot_live[q][slot]  = 1'b1;
    slot_entry[q][slot] = e;
    posted[q]++;
    total_posts++;
    if (exp_tail[q] == cq_size[q]) begin
      exp_tail[q]  = 0;
      exp_phase[q] = !exp_phase[q];
    end else begin
      exp_tail[q]++;
    end
  endtask

  task automatic check_free();
    int c = int'(cpl_free_ctx);
    if (!ctx_busy[c]) begin
      fail($sformatf("context %0d freed twice or never held", c));
      return;
    end
    if (int'(cpl_free_sqid) != ctx_sq[c]) fail($sformatf("context %0d freed with SQ %0d", c, cpl_free_sqid));
    if (!ctx_posted[c]) begin
      if (!may_drop[ctx_sq[c]] && !regs_ctrl_stop) begin
        fail($sformatf("context %0d freed without a CQ entry", c));
      end
      implicit_frees++;
    end
    ctx_busy[c]   = 1'b0;
    ctx_posted[c] = 1'b0;
    outstanding--;
  endtask

  // ----------------------------------------------------------------------------
  // Environment models, driven between edges
  // ----------------------------------------------------------------------------
  always @(negedge clk) begin
    if (!rst_n) begin
      qctx_cpl_rd_valid <= 1'b0;
      cpl_qrd_ready     <= 1'b0;
      cpl_cqe_ready     <= 1'b0;
      cpl_irq_ready     <= 1'b0;
      regs_cq_db_valid  <= 1'b0;
      db_pend           = 1'b0;
    end else begin
      cpl_qrd_ready <= (urand(1, 100) <= qrd_ready_pct);
      cpl_cqe_ready <= (urand(1, 100) <= cqe_ready_pct);
      cpl_irq_ready <= (urand(1, 100) <= irq_ready_pct);

      if (qrd_q_due.size() > 0 && qrd_q_due[0] <= cyc) begin
        qctx_cpl_rd_valid <= 1'b1;
        qctx_rd_row       <= make_row(qrd_q_qid[0]);
        void'(qrd_q_qid.pop_front());
        void'(qrd_q_due.pop_front());
      end else begin
        qctx_cpl_rd_valid <= 1'b0;
        qctx_rd_row       <= {8{$urandom}};
      end

      if (reaper_on) reap_one();
    end
  end

  // The host reaps by phase tag, then writes the head doorbell. In late mode
  // the doorbell event follows the pointer by one cycle.
  task automatic reap_one();
    int q;
    bit rung;
    rung = 1'b0;
    if (db_pend) begin
      regs_cq_db_valid <= 1'b1;
      regs_cq_db_qid   <= 6'(db_pend_q);
      db_pend = 1'b0;
      return;
    end
    regs_cq_db_valid <= 1'b0;
    if (urand(1, 100) > reap_pct) return;
    q = -1;
    for (int k = 0, start = urand(0, NQ - 1); k < NQ && q < 0; k++) begin
      int c = (start + k) % NQ;
      if (qctx_cq_valid[c] && !host_hold[c] && slot_live[c][host_head[c]]) q = c;
    end
    if (q < 0) q = urand(0, NQ - 1);
    if (!qctx_cq_valid[q] || host_hold[q]) return;
    if (slot_live[q][host_head[q]] && slot_entry[q][host_head[q]][112] == host_phase[q]) begin
      slot_live[q][host_head[q]] = 1'b0;
      if (host_head[q] == cq_size[q]) begin
        host_head[q]  = 0;
        host_phase[q] = !host_phase[q];
      end else begin
        host_head[q]++;
      end
      rung = 1'b1;
    end else if (urand(1, 100) <= noop_db_pct) begin
      rung = 1'b1;
    end
    if (rung) begin
      regs_cq_head_flat[q*12+:12] = 12'(host_head[q]);
      if (db_late) begin
        db_pend   = 1'b1;
        db_pend_q = q;
      end else begin
        regs_cq_db_valid <= 1'b1;
        regs_cq_db_qid   <= 6'(q);
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Driver tasks
  // ----------------------------------------------------------------------------
  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic event_op(logic [2:0] op, int q, int cq = 0);
    @(negedge clk);
    qctx_evt_valid = 1'b1;
    qctx_evt_op    = op;
    qctx_evt_qid   = 6'(q);
    qctx_evt_cqid  = 6'(cq);
    @(negedge clk);
    qctx_evt_valid = 1'b0;
  endtask

  task automatic create_cq(int q, int size);
    cq_base[q]    = {20'h0, 12'(q + 1), 20'(urand(0, 1000))};
    cq_size[q]    = size - 1;
    exp_tail[q]   = 0;
    exp_phase[q]  = 1'b1;
    host_head[q]  = 0;
    host_phase[q] = 1'b1;
    for (int i = 0; i < MAXQ; i++) slot_live[q][i] = 1'b0;
    regs_cq_head_flat[q*12+:12] = 12'h0;
    qctx_cq_valid[q] = 1'b1;
    event_op(CSH_QOP_CREATE_CQ, q);
  endtask

  task automatic create_sq(int s, int cq);
    sq_cq[s]   = cq;
    sq_head[s] = urand(0, 4095);
    fetch_sq_head_flat[s*12+:12] = 12'(sq_head[s]);
    event_op(CSH_QOP_CREATE_SQ, s, cq);
  endtask

  function automatic int free_ctx();
    int tries = 0;
    int c;
    do begin
      c = urand(0, NCTX - 1);
      tries++;
    end while (ctx_busy[c] && tries < 4 * NCTX);
    if (ctx_busy[c]) begin
      c = -1;
      for (int i = 0; i < NCTX; i++) if (!ctx_busy[i]) c = i;
    end
    return c;
  endfunction

  // Returns after the record is taken, or at once when no context is free
  task automatic submit(int s, bit now = 1'b0);
    int c;
    if (!now) @(negedge clk);
    if (!rst_n) return;
    c = free_ctx();
    if (c < 0) return;
    ctx_busy[c]   = 1'b1;
    ctx_posted[c] = 1'b0;
    ctx_sq[c]     = s;
    ctx_cid[c]    = cid_next[s];
    cid_next[s]   = (cid_next[s] + 1) % 65536;
    ctx_sts[c]    = 15'($urandom);
    ctx_dw[c]     = {$urandom, $urandom};
    outstanding++;
    rec_taken      = 1'b0;
    cmd_cpl_valid  = 1'b1;
    cmd_cpl_ctx    = 8'(c);
    cmd_cpl_sqid   = 6'(s);
    cmd_cpl_cid    = 16'(ctx_cid[c]);
    cmd_cpl_status = ctx_sts[c];
    cmd_cpl_dw0    = ctx_dw[c][31:0];
    cmd_cpl_dw1    = ctx_dw[c][63:32];
    do @(negedge clk); while (!rec_taken && rst_n);
    cmd_cpl_valid = 1'b0;
    cmd_cpl_dw0   = $urandom;
  endtask

  task automatic drain(int limit = 20000);
    int n = 0;
    while ((outstanding > 0 || !cpl_idle) && n < limit) begin
      idle(1);
      n++;
    end
    if (n >= limit) fail($sformatf("%0d records still outstanding", outstanding));
  endtask

  task automatic reap_all(int limit = 5000);
    int n = 0;
    bit live;
    do begin
      live = 1'b0;
      for (int q = 0; q < NQ; q++) for (int i = 0; i < MAXQ; i++) live |= slot_live[q][i];
      idle(1);
      n++;
    end while (live && n < limit);
    if (live) fail("entries left unreaped");
  endtask

  task automatic apply_reset();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    cmd_cpl_valid  = 1'b0;
    qctx_evt_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (!cpl_idle) fail("not idle after reset");
  endtask

  task automatic reset_model();
    for (int c = 0; c < NCTX; c++) begin
      ctx_busy[c]   = 1'b0;
      ctx_posted[c] = 1'b0;
    end
    for (int q = 0; q < NQ; q++) begin
      posted[q]    = 0;
      notified[q]  = 0;
      may_drop[q]  = 1'b0;
      host_hold[q] = 1'b0;
      sq_cq[q]     = 0;
      for (int i = 0; i < MAXQ; i++) slot_live[q][i] = 1'b0;
    end
    outstanding    = 0;
    implicit_frees = 0;
    total_posts    = 0;
  endtask

  task automatic final_checks();
    drain();
    reap_all();
    idle(30);
    for (int q = 0; q < NQ; q++) begin
      if (notified[q] != posted[q]) begin
        fail($sformatf("CQ %0d: %0d notifications for %0d entries", q, notified[q], posted[q]));
      end
    end
    if (!cpl_idle) fail("not idle at the end");
  endtask

  // ----------------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------------
  task automatic test_wrap();
    create_cq(1, 2);
    create_sq(1, 1);
    create_cq(2, 3);
    create_sq(2, 2);
    for (int i = 0; i < 60; i++) begin
      submit(1);
      submit(2);
    end
    final_checks();
    if (posted[1] != 60 || posted[2] != 60) fail("entries missing after wraps");
  endtask

  task automatic test_full();
    create_cq(3, 4);
    create_sq(3, 3);
    create_sq(4, 3);
    create_cq(5, 4);
    create_sq(5, 5);
    host_hold[3] = 1'b1;
    for (int i = 0; i < 12; i++) begin
      submit(3);
      submit(4);
    end
    idle(100);
    if (posted[3] != 3) fail($sformatf("full CQ took %0d entries, expected 3", posted[3]));

    // a full CQ does not block another one
    for (int i = 0; i < 20; i++) submit(5);
    idle(200);
    if (posted[5] != 20) fail("CQ 5 blocked behind the full CQ 3");
    if (!u_dut.cpl_cq_parked_q[3]) fail("full CQ is not parked");

    // reaping one entry at a time wakes the parked CQ each time
    reap_pct = 5;
    host_hold[3] = 1'b0;
    final_checks();
    if (posted[3] != 24) fail("records lost on the full CQ");
  endtask

  task automatic test_delete();
    int prior_posts;
    int prior_drops;
    create_cq(6, 2);
    create_sq(6, 6);
    create_sq(7, 6);
    host_hold[6] = 1'b1;
    for (int i = 0; i < 6; i++) begin
      submit(6);
      submit(7);
    end
    idle(60);

    // deleting SQ 6 frees its records although CQ 6 stays full
    may_drop[6] = 1'b1;
    qctx_sq_deleting[6] = 1'b1;
    idle(100);
    for (int c = 0; c < NCTX; c++) begin
      if (ctx_busy[c] && ctx_sq[c] == 6 && !ctx_posted[c]) fail("deleting SQ waits for CQ space");
    end
    host_hold[6] = 1'b0;
    final_checks();
    qctx_sq_deleting[6] = 1'b0;
    if (posted[6] + implicit_frees != 12) fail("deletion lost a record");

    // an entry already presented is written although deletion starts
    cqe_ready_pct = 0;
    submit(6);
    while (!cpl_cqe_valid) idle(1);
    qctx_sq_deleting[6] = 1'b1;
    prior_posts = posted[6];
    prior_drops = implicit_frees;
    idle(5);
    cqe_ready_pct = 100;
    final_checks();
    qctx_sq_deleting[6] = 1'b0;
    if (posted[6] != prior_posts + 1 || implicit_frees != prior_drops) begin
      fail("presented entry was dropped by the deletion");
    end

    // controller stop frees every record without an entry
    host_hold[6] = 1'b1;
    for (int i = 0; i < 8; i++) submit(7);
    idle(50);
    may_drop[7] = 1'b1;
    regs_ctrl_stop = 1'b1;
    drain();
    regs_ctrl_stop = 1'b0;
    host_hold[6] = 1'b0;
    final_checks();
  endtask

  // C2: a record is appended to SQ 0 in each cycle around the pick of its
  // only record, so the append meets S1, S2 and S3 in turn.
  task automatic test_c2_append_in_pipe();
    create_cq(0, 8);
    create_sq(0, 0);
    for (int offset = 0; offset < 6; offset++) begin
      submit(0);
      idle(offset);
      submit(0, 1'b1);
      idle(20);
      reap_all();
    end
    final_checks();
    if (posted[0] != 12) fail($sformatf("C2: %0d of 12 records posted", posted[0]));
  endtask

  // C3 and C4: CQ 0 holds one unreaped entry (tail 1, head 0) with two slots,
  // a record waits, and the host reaps in the S2 or the pick cycle.
  task automatic db_race_case(bit in_s2, string what);
    int prior;
    int retries;
    reaper_on = 1'b0;
    create_cq(0, 2);
    create_sq(1, 0);
    submit(1);
    while (posted[0] == 0) idle(1);
    idle(10);
    prior   = posted[0];
    retries = retry_count;
    submit(1);

    // C3: the host consumes and rings while S2 checks. C4: the doorbell event
    // comes in the pick cycle and the pointer moves one cycle later, so the
    // pick reads the old head.
    // let the dropped record valid settle before looking at the pick
    #1;
    if (in_s2) begin
      while (!u_dut.cpl_valid_s2) @(negedge clk);
      regs_cq_head_flat[0*12+:12] = 12'd1;
    end else begin
      while (!u_dut.cpl_pick_fire) begin
        @(negedge clk);
        #1;
      end
    end
    slot_live[0][0]  = 1'b0;
    host_head[0]     = 1;
    regs_cq_db_valid = 1'b1;
    regs_cq_db_qid   = 6'd0;
    @(negedge clk);
    regs_cq_head_flat[0*12+:12] = 12'd1;
    regs_cq_db_valid = 1'b0;
    idle(40);
    if (retry_count == retries) fail($sformatf("%0s: the race did not reach the full check", what));
    if (posted[0] != prior + 1) fail($sformatf("%0s: record waits with the CQ empty", what));
    reaper_on = 1'b1;
    final_checks();
  endtask

  task automatic test_random(int nsq, int nrec);
    int ncq = 8;
    bit done = 1'b0;
    for (int q = 0; q < ncq; q++) create_cq(q, urand(2, 8));
    for (int s = 0; s < nsq; s++) create_sq(s, urand(0, ncq - 1));
    cqe_ready_pct = 70;
    irq_ready_pct = 40;
    qrd_ready_pct = 50;
    reap_pct      = 60;
    noop_db_pct   = 20;
    fork
      begin
        for (int i = 0; i < nrec; i++) begin
          if (i % 500 == 0) db_late = !db_late;
          while (outstanding >= NCTX - 8) idle(1);
          submit(urand(0, nsq - 1));
          if (urand(0, 4) == 0) idle(urand(1, 6));
        end
        done = 1'b1;
      end

      // the host leaves one CQ full for a while, now and then
      begin
        while (!done) begin
          int q = urand(0, ncq - 1);
          idle(urand(200, 600));
          host_hold[q] = 1'b1;
          idle(urand(100, 400));
          host_hold[q] = 1'b0;
        end
      end
    join
    final_checks();
    if (total_posts != nrec) fail($sformatf("%0d of %0d records posted", total_posts, nrec));
  endtask

  task automatic test_reset();
    create_cq(2, 4);
    create_sq(2, 2);
    create_sq(3, 2);
    reap_pct      = 30;
    cqe_ready_pct = 60;
    fork
      begin
        for (int i = 0; i < 100 && rst_n; i++) submit(urand(2, 3));
      end
      begin
        idle(urand(40, 120));
        apply_reset();
      end
    join
    reset_model();

    // a record presented in the first cycle after reset, before its queues
    // exist again
    fork
      submit(2, 1'b1);
      begin
        idle(3);
        create_cq(2, 4);
        create_sq(2, 2);
      end
    join
    final_checks();
    if (posted[2] != 1) fail("record after reset not posted");
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    int seed;
    errors = 0;
    cyc    = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cpl_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    qctx_cq_valid      = '0;
    qctx_sq_deleting   = '0;
    qctx_evt_valid     = 1'b0;
    qctx_evt_op        = '0;
    qctx_evt_qid       = '0;
    qctx_evt_cqid      = '0;
    regs_cq_head_flat  = '0;
    regs_cq_db_qid     = '0;
    regs_ctrl_stop     = 1'b0;
    fetch_sq_head_flat = '0;
    cmd_cpl_valid      = 1'b0;
    cmd_cpl_ctx        = '0;
    cmd_cpl_sqid       = '0;
    cmd_cpl_cid        = '0;
    cmd_cpl_status     = '0;
    cmd_cpl_dw0        = '0;
    cmd_cpl_dw1        = '0;
    cqe_ready_pct      = 100;
    irq_ready_pct      = 100;
    qrd_ready_pct      = 100;
    reap_pct           = 100;
    noop_db_pct        = 0;
    db_late            = 1'b0;
    reaper_on          = 1'b1;
    db_pend            = 1'b0;
    retry_count        = 0;
    for (int q = 0; q < NQ; q++) cid_next[q] = urand(0, 65535);
    reset_model();

    // Asynchronous reset is seen only on a falling edge, so it starts high
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    case (test_name)
      "cpl_wrap":                test_wrap();
      "cpl_full":                test_full();
      "cpl_delete":              test_delete();
      "cpl_c2_append_in_pipe":   test_c2_append_in_pipe();
      "cpl_c3_db_in_s2":         db_race_case(1'b1, "C3");
      "cpl_c4_db_in_s1":         db_race_case(1'b0, "C4");
      "cpl_random":              test_random(12, 3000);
      "cpl_random_wide":         test_random(33, 3000);
      "cpl_reset":               test_reset();
      default:                   fail("unknown test");
    endcase

    idle(5);
    if (errors == 0) $display("PASS %0s", test_name);
    else $display("FAIL %0s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $display("FAIL %0s: timeout", test_name);
    $finish;
  end

endmodule
