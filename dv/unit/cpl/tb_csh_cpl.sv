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
  logic                 regs_cq_db_valid;
  logic [5:0]           regs_cq_db_qid;
  logic [11:0]          regs_cq_db_value;
  logic                 regs_ctrl_stop;
  logic                 cmd_cpl_valid;
  logic [7:0]           cmd_cpl_ctx;
  logic [5:0]           cmd_cpl_sqid;
  logic [15:0]          cmd_cpl_cid;
  logic [14:0]          cmd_cpl_status;
  logic [31:0]          cmd_cpl_dw0;
  logic [31:0]          cmd_cpl_dw1;
  logic [11:0]          cmd_cpl_slot;
  logic [15:0]          cmd_cpl_seq;
  logic [11:0]          cmd_cpl_head_slot;
  logic                 cpl_cqe_ready;
  logic                 cpl_irq_ready;

  logic                 cpl_qrd_valid;
  logic [5:0]           cpl_qrd_qid;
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
  logic                 regs_cq_db_ready;
  logic                 cpl_cq_db_done_valid;
  logic                 cpl_cq_db_done_ok;

  csh_cpl #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (NCTX)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cpl_qrd_valid       (cpl_qrd_valid),
      .cpl_qrd_qid         (cpl_qrd_qid),
      .cpl_idle            (cpl_idle),
      .cpl_free_valid      (cpl_free_valid),
      .cpl_free_ctx        (cpl_free_ctx),
      .cpl_free_sqid       (cpl_free_sqid),
      .cmd_cpl_ready       (cmd_cpl_ready),
      .cpl_cqe_valid       (cpl_cqe_valid),
      .cpl_cqe_addr        (cpl_cqe_addr),
      .cpl_cqe_data        (cpl_cqe_data),
      .cpl_irq_valid       (cpl_irq_valid),
      .cpl_irq_cqid        (cpl_irq_cqid),
      .regs_cq_db_ready    (regs_cq_db_ready),
      .cpl_cq_db_done_valid(cpl_cq_db_done_valid),
      .cpl_cq_db_done_ok   (cpl_cq_db_done_ok),
      .cpl_qrd_ready       (cpl_qrd_ready),
      .qctx_cpl_rd_valid   (qctx_cpl_rd_valid),
      .qctx_rd_row         (qctx_rd_row),
      .qctx_cq_valid       (qctx_cq_valid),
      .qctx_sq_deleting    (qctx_sq_deleting),
      .qctx_evt_valid      (qctx_evt_valid),
      .qctx_evt_op         (qctx_evt_op),
      .qctx_evt_qid        (qctx_evt_qid),
      .regs_cq_db_valid    (regs_cq_db_valid),
      .regs_cq_db_qid      (regs_cq_db_qid),
      .regs_cq_db_value    (regs_cq_db_value),
      .regs_ctrl_stop      (regs_ctrl_stop),
      .cmd_cpl_valid       (cmd_cpl_valid),
      .cmd_cpl_ctx         (cmd_cpl_ctx),
      .cmd_cpl_sqid        (cmd_cpl_sqid),
      .cmd_cpl_cid         (cmd_cpl_cid),
      .cmd_cpl_status      (cmd_cpl_status),
      .cmd_cpl_dw0         (cmd_cpl_dw0),
      .cmd_cpl_dw1         (cmd_cpl_dw1),
      .cmd_cpl_slot        (cmd_cpl_slot),
      .cmd_cpl_seq         (cmd_cpl_seq),
      .cmd_cpl_head_slot   (cmd_cpl_head_slot),
      .cpl_cqe_ready       (cpl_cqe_ready),
      .cpl_irq_ready       (cpl_irq_ready)
  );

  // ----------------------------------------------------------------------------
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
  int          sq_size [NQ];

  // SQ head reference, counted in entries fetched since the SQ was created
  int          next_slot  [NQ];
  int          fetched    [NQ];
  int          head_copy  [NQ];
  int          head_count [NQ];
  int          head_log   [NQ][$];
  int          reported   [NQ];
  int          shown_index[NQ];
  int          seq_next;
  int          sq_out     [NQ];

  // host view of each CQ
  bit [MAXQ-1:0] slot_live [NQ];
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
  int          ctx_slot   [NCTX];
  int          ctx_seq    [NCTX];
  int          ctx_count  [NCTX];
  int          ctx_stamp  [NCTX];
  int          ctx_index  [NCTX];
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

  // doorbells waiting for the handshake, then for their verdict
  int          db_q_qid   [$];
  int          db_q_value [$];
  bit          db_q_ok    [$];
  bit          db_q_check [$];
  bit          verdict_ok    [$];
  bit          verdict_check [$];
  int          verdicts;
  int          refusals;
  int          db_stalls;
  int          post_aborts;
  bit          db_gap;

  bit          rec_taken;

  // CQ whose attribute row landings are watched, and what met the next cycle
  int          attr_cq;
  longint      attr_land_at;
  longint      attr_db_at;
  int          attr_db_met;
  int          attr_post_met;
  int          attr_db_gap_min;

  function automatic void fail(string why);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0s: %0s (cycle %0d)", test_name, why, cyc);
    end
  endfunction

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int ring(int from, int to, int size);
    return (to - from + size) % size;
  endfunction

  function automatic logic [255:0] make_row(int q);
    logic [255:0] row;
    row = {8{$urandom}};
    row[CSH_QROW_CQ_BASE_LSB+:CSH_QROW_CQ_BASE_W] = cq_base[q];
    row[CSH_QROW_CQ_SIZE_LSB+:CSH_QPTR_W]         = 12'(cq_size[q]);
    row[CSH_QROW_SQ_SIZE_LSB+:CSH_QPTR_W]         = 12'(sq_size[q] - 1);
    row[CSH_QROW_SQ_CQID_LSB+:CSH_QID_W]          = 6'(sq_cq[q]);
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
      db_q_qid.delete();
      db_q_value.delete();
      db_q_ok.delete();
      db_q_check.delete();
      verdict_ok.delete();
      verdict_check.delete();
    end else begin
      cyc++;

      if (cmd_cpl_valid && cmd_cpl_ready) begin
        rec_taken = 1'b1;
        link_model(int'(cmd_cpl_ctx));
      end

      if (cpl_qrd_valid && cpl_qrd_ready) begin
        qrd_q_qid.push_back(int'(cpl_qrd_qid));
        qrd_q_due.push_back(cyc + longint'(QLAT) - 1);
      end

      if (cpl_cq_db_done_valid) check_verdict();

      if (regs_cq_db_valid && regs_cq_db_ready) begin
        verdict_ok.push_back(db_q_ok[0]);
        verdict_check.push_back(db_q_check[0]);
        void'(db_q_qid.pop_front());
        void'(db_q_value.pop_front());
        void'(db_q_ok.pop_front());
        void'(db_q_check.pop_front());
        db_gap = 1'b1;
      end

      if (regs_cq_db_valid && !regs_cq_db_ready && (u_dut.cpl_post_s1 || u_dut.cpl_post_s2)) begin
        db_stalls++;
      end

      if (u_dut.cpl_abort_s1) post_aborts++;

      // In the cycle after a row of the watched CQ lands, a read of the copy
      // still returns the old row, so neither a doorbell nor a post may use it
      if (attr_cq >= 0 && cyc == attr_land_at + 1) begin
        if (regs_cq_db_valid && int'(regs_cq_db_qid) == attr_cq) begin
          attr_db_met++;
          if (regs_cq_db_ready) fail($sformatf("doorbell of CQ %0d taken the cycle after its row landed", attr_cq));
        end
        if (u_dut.cpl_post_s1 && int'(u_dut.cpl_cqid_s1) == attr_cq) begin
          attr_post_met++;
          if (!u_dut.cpl_abort_s1) fail($sformatf("post to CQ %0d passed S1 the cycle after its row landed", attr_cq));
        end
      end
      if (attr_cq >= 0 && regs_cq_db_valid && regs_cq_db_ready && int'(regs_cq_db_qid) == attr_cq &&
          attr_land_at > attr_db_at) begin
        attr_db_at = cyc;
        if (attr_db_gap_min < 0 || int'(cyc - attr_land_at) < attr_db_gap_min) attr_db_gap_min = int'(cyc - attr_land_at);
      end
      if (attr_cq >= 0 && u_dut.u_attr.cpl_attr_land && int'(u_dut.u_attr.cpl_arq_qid_q) == attr_cq) begin
        attr_land_at = cyc;
      end

      if (cpl_cqe_valid && cpl_cqe_ready) check_entry();

      if (cpl_irq_valid && cpl_irq_ready) begin
        notified[cpl_irq_cqid]++;
        if (notified[cpl_irq_cqid] > posted[cpl_irq_cqid]) begin
          fail($sformatf("CQ %0d notified before its entry", cpl_irq_cqid));
        end
      end

      if (cpl_free_valid) check_free();
    end
  end

  // Every link moves the copy to the entry after the record's stamp
  function automatic void link_model(int c);
    int s = ctx_sq[c];
    if (ctx_stamp[c] + 1 < head_count[s]) begin
      fail($sformatf("SQ %0d stamp %0d behind the head count %0d", s, ctx_stamp[c], head_count[s]));
    end
    head_count[s] = ctx_stamp[c] + 1;
    head_copy[s]  = head_count[s] % sq_size[s];
    ctx_index[c]  = head_log[s].size();
    head_log[s].push_back(head_count[s]);
  endfunction

  function automatic void check_verdict();
    if (verdict_ok.size() == 0) begin
      fail("doorbell verdict without a doorbell");
      return;
    end
    verdicts++;
    if (!cpl_cq_db_done_ok) refusals++;
    if (verdict_check[0] && cpl_cq_db_done_ok !== verdict_ok[0]) begin
      fail($sformatf("doorbell verdict %0d, expected %0d", cpl_cq_db_done_ok, verdict_ok[0]));
    end
    void'(verdict_ok.pop_front());
    void'(verdict_check.pop_front());
  endfunction

  task automatic check_entry();
    int          q;
    int          slot;
    int          sq;
    int          cid;
    int          ctx;
    int          sqhd;
    logic [127:0] e;
    e  = cpl_cqe_data;
    q  = find_cq(cpl_cqe_addr);
    sq = int'(e[95:80]);
    cid = int'(e[111:96]);
    sqhd = int'(e[79:64]);
    if (q < 0) begin
      fail($sformatf("CQ entry at unknown address %016h", cpl_cqe_addr));
      return;
    end
    slot = int'(cpl_cqe_addr[11:4]);
    if (slot != exp_tail[q]) fail($sformatf("CQ %0d entry at slot %0d, tail %0d", q, slot, exp_tail[q]));
    if (slot_live[q][slot]) fail($sformatf("CQ %0d slot %0d overwritten before it was reaped", q, slot));
    if (e[112] !== exp_phase[q]) fail($sformatf("CQ %0d slot %0d phase wrong", q, slot));
    if (sq >= NQ || sq_cq[sq] != q) fail($sformatf("CQ %0d entry names SQ %0d", q, sq));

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

      // SQHD is a head the copy held since the record's own link, no older
      // than the one reported before, and past the record's own entry
      begin
        int found = -1;
        for (int k = head_log[sq].size() - 1; k >= ctx_index[ctx] && k >= shown_index[sq]; k--) begin
          if (found < 0 && head_log[sq][k] % sq_size[sq] == sqhd) found = k;
        end
        if (found < 0) begin
          fail($sformatf("SQ %0d slot %0d reports head %0d, copy %0d at link, %0d now, %0d before",
                         sq, ctx_slot[ctx], sqhd, head_log[sq][ctx_index[ctx]] % sq_size[sq], head_copy[sq],
                         reported[sq]));
        end else begin
          if (head_log[sq][found] <= ctx_count[ctx]) begin
            fail($sformatf("SQ %0d entry at slot %0d reports head %0d, not past its own entry",
                           sq, ctx_slot[ctx], sqhd));
          end
          shown_index[sq] = found;
        end
      end
      reported[sq] = sqhd;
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
    sq_out[ctx_sq[c]]--;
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
      db_gap            = 1'b0;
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
      drive_db();
    end
  end

  // The doorbell at the queue head is held until it is taken. In late mode a
  // cycle without a doorbell follows each one taken.
  task automatic drive_db();
    if (db_q_qid.size() > 0 && !(db_late && db_gap)) begin
      regs_cq_db_valid <= 1'b1;
      regs_cq_db_qid   <= 6'(db_q_qid[0]);
      regs_cq_db_value <= 12'(db_q_value[0]);
      db_gap = 1'b0;
    end else begin
      regs_cq_db_valid <= 1'b0;
      regs_cq_db_qid   <= 6'($urandom);
      regs_cq_db_value <= 12'($urandom);
      db_gap = 1'b0;
    end
  endtask

  function automatic void ring_db(int q, int value, bit ok = 1'b1, bit check = 1'b1);
    db_q_qid.push_back(q);
    db_q_value.push_back(value);
    db_q_ok.push_back(ok);
    db_q_check.push_back(check);
  endfunction

  // The host reaps by phase tag, then rings the head doorbell
  task automatic reap_one();
    int q;
    bit rung;
    rung = 1'b0;
    if (db_q_qid.size() > 0) return;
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
    if (rung) ring_db(q, host_head[q]);
  endtask

  // ----------------------------------------------------------------------------
  // Driver tasks
  // ----------------------------------------------------------------------------
  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic event_op(logic [2:0] op, int q);
    @(negedge clk);
    qctx_evt_valid = 1'b1;
    qctx_evt_op    = op;
    qctx_evt_qid   = 6'(q);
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
    slot_live[q]  = '0;
    qctx_cq_valid[q] = 1'b1;
    event_op(CSH_QOP_CREATE_CQ, q);
  endtask

  task automatic create_sq(int s, int cq, int size = 0);
    sq_cq[s]     = cq;
    sq_size[s]   = (size > 0) ? size : 64;
    clear_head(s);
    event_op(CSH_QOP_CREATE_SQ, s);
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

  function automatic void clear_head(int s);
    next_slot[s]   = 0;
    fetched[s]     = 0;
    head_copy[s]   = 0;
    head_count[s]  = 0;
    reported[s]    = 0;
    shown_index[s] = 0;
    head_log[s].delete();
    head_log[s].push_back(0);
  endfunction

  // Takes the next slot and sequence number of the SQ
  function automatic void fetch_slot(int s, output int slot, output int seq);
    slot         = next_slot[s];
    seq          = seq_next;
    next_slot[s] = (next_slot[s] + 1) % sq_size[s];
    seq_next     = (seq_next + 1) & 32'hffff;
    fetched[s]++;
  endfunction

  // Returns after the record is taken, or at once when no context is free.
  // The record is stamped with the newest entry fetched from its SQ when it
  // is sent, as csh_cmd does. The slot's fetch count is recovered from the
  // ring distance back from the newest fetch.
  task automatic submit_as(int s, int slot, int seq, bit now = 1'b0);
    int c;
    int newest;
    if (!now) @(negedge clk);
    if (!rst_n) return;
    c = free_ctx();
    if (c < 0) return;
    sq_out[s]++;
    ctx_busy[c]   = 1'b1;
    ctx_posted[c] = 1'b0;
    ctx_sq[c]     = s;
    ctx_cid[c]    = cid_next[s];
    ctx_slot[c]   = slot;
    ctx_seq[c]    = seq;
    newest        = fetched[s] - 1;
    ctx_stamp[c]  = newest;
    ctx_count[c]  = newest - ring(slot, newest % sq_size[s], sq_size[s]);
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
    cmd_cpl_slot   = 12'(slot);
    cmd_cpl_seq    = 16'(seq);
    cmd_cpl_head_slot = 12'(newest % sq_size[s]);
    do @(negedge clk); while (!rec_taken && rst_n);
    cmd_cpl_valid = 1'b0;
    cmd_cpl_dw0   = $urandom;
    cmd_cpl_slot  = 12'($urandom);
    cmd_cpl_seq   = 16'($urandom);
    cmd_cpl_head_slot = 12'($urandom);
  endtask

  // An SQ of n slots holds at most n - 1 entries, so a fetch waits for room
  task automatic submit(int s, bit now = 1'b0);
    int slot;
    int seq;
    while (sq_out[s] >= sq_size[s] - 1 && rst_n) begin
      idle(1);
      now = 1'b1;
    end
    fetch_slot(s, slot, seq);
    submit_as(s, slot, seq, now);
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
      for (int q = 0; q < NQ; q++) live |= |slot_live[q];
      live |= (db_q_qid.size() > 0) || (verdict_ok.size() > 0);
      idle(1);
      n++;
    end while (live && n < limit);
    if (live) fail("entries left unreaped");
  endtask

  task automatic apply_reset();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    cmd_cpl_valid    = 1'b0;
    qctx_evt_valid   = 1'b0;
    regs_cq_db_valid = 1'b0;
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
      sq_size[q]   = 2;
      sq_out[q]    = 0;
      clear_head(q);
      slot_live[q] = '0;
    end
    outstanding    = 0;
    implicit_frees = 0;
    total_posts    = 0;
  endtask

  task automatic final_checks();
    noop_db_pct = 0;
    drain();
    reap_all();
    idle(30);
    for (int q = 0; q < NQ; q++) begin
      if (notified[q] != posted[q]) begin
        fail($sformatf("CQ %0d: %0d notifications for %0d entries", q, notified[q], posted[q]));
      end
    end
    if (verdict_ok.size() != 0) fail("doorbell without a verdict");
    if (!cpl_idle) fail("not idle at the end");
  endtask

  // ----------------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------------
  task automatic test_wrap();
    create_cq(1, 2);
    create_sq(1, 1, 2);
    create_cq(2, 3);
    create_sq(2, 2, 3);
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
  // only record, so the append meets S1 and S2 in turn.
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
  // a record waits, and the host reaps and rings while the post is in S2 or
  // in the pick cycle. The doorbell waits for the post, which parks, and the
  // doorbell then wakes it.
  task automatic db_race_case(bit in_s2, string what);
    int prior;
    int meets;
    reaper_on = 1'b0;
    create_cq(0, 2);
    create_sq(1, 0);
    submit(1);
    while (posted[0] == 0) idle(1);
    idle(10);
    prior  = posted[0];
    meets  = db_stalls + post_aborts;
    submit(1);
    #1;
    if (in_s2) begin
      while (!u_dut.cpl_post_s2) begin
        @(negedge clk);
        #1;
      end
    end else begin
      while (!u_dut.cpl_pick_fire) begin
        @(negedge clk);
        #1;
      end
    end
    slot_live[0][0] = 1'b0;
    host_head[0]    = 1;
    regs_cq_db_valid = 1'b1;
    regs_cq_db_qid   = 6'd0;
    regs_cq_db_value = 12'd1;
    db_q_qid.push_back(0);
    db_q_value.push_back(1);
    db_q_ok.push_back(1'b1);
    db_q_check.push_back(1'b1);
    idle(40);
    if (db_stalls + post_aborts == meets) fail($sformatf("%0s: the doorbell did not meet the post", what));
    if (posted[0] != prior + 1) fail($sformatf("%0s: record waits with the CQ empty", what));
    reaper_on = 1'b1;
    final_checks();
  endtask

  task automatic test_random(int nsq, int nrec);
    int ncq = 8;
    bit done = 1'b0;
    for (int q = 0; q < ncq; q++) create_cq(q, urand(2, 8));
    for (int s = 0; s < nsq; s++) create_sq(s, urand(0, ncq - 1), urand(2, 64));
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

  // DR-17: the only record of a size-2 SQ reaches the unit while another SQ
  // streams eight-entry bursts. Its entry reports the slot after its own.
  task automatic test_dr17_size2();
    int slot;
    int seq;
    int sqhd;
    create_cq(4, 16);
    create_sq(4, 4, 16);
    create_cq(7, 4);
    create_sq(7, 7, 2);
    for (int burst = 0; burst < 4; burst++) begin
      for (int i = 0; i < 8; i++) begin
        if (i == burst + 1) begin
          fetch_slot(7, slot, seq);
          submit_as(7, slot, seq);
        end
        submit(4);
      end
      while (posted[7] <= burst || outstanding > 0) idle(1);
      sqhd = int'(slot_entry[7][exp_tail[7] == 0 ? cq_size[7] : exp_tail[7] - 1][79:64]);
      if (sqhd != (slot + 1) % 2) fail($sformatf("DR-17: size-2 SQ slot %0d reports head %0d", slot, sqhd));
    end
    final_checks();
  endtask

  // DR-17: records of one SQ link out of fetch order across many wraps of a
  // four-entry ring. Each group of three is fetched before any is sent, so
  // every stamp runs ahead of its own record's slot.
  task automatic test_dr17_order();
    int slots [3];
    int seqs  [3];
    int orders [6][3] = '{'{2, 0, 1}, '{1, 2, 0}, '{0, 2, 1}, '{2, 1, 0}, '{1, 0, 2}, '{0, 1, 2}};
    create_cq(3, 16);
    create_sq(3, 3, 4);
    seq_next = 32'hfffc;
    for (int round = 0; round < 12; round++) begin
      host_hold[3] = 1'b1;
      for (int i = 0; i < 3; i++) fetch_slot(3, slots[i], seqs[i]);
      for (int k = 0; k < 3; k++) begin
        int i = orders[round % 6][k];
        submit_as(3, slots[i], seqs[i]);
      end
      host_hold[3] = 1'b0;
      while (outstanding > 0) idle(1);
      if (head_copy[3] != (slots[2] + 1) % 4) fail("DR-17: reference head copy lost");
      if (reported[3] != (slots[2] + 1) % 4) begin
        fail($sformatf("DR-17: round %0d reports head %0d, expected %0d", round, reported[3], (slots[2] + 1) % 4));
      end
    end
    final_checks();
  endtask

  // One record of a four-entry SQ stays with the command unit while the SQ
  // wraps several times, then arrives last. Its stamp is the newest slot, so
  // the head must stay where the newer records left it.
  task automatic test_head_laps();
    int old_slot;
    int old_seq;
    int prior_head;
    create_cq(2, 32);
    create_sq(2, 2, 4);
    fetch_slot(2, old_slot, old_seq);

    // the held record counts against the ring as the host sees it
    sq_out[2]++;
    for (int i = 0; i < 18; i++) submit(2);
    while (outstanding > 0) idle(1);
    prior_head = reported[2];
    if (prior_head != fetched[2] % 4) fail($sformatf("laps: head %0d before the old record", prior_head));
    sq_out[2]--;
    submit_as(2, old_slot, old_seq);
    while (outstanding > 0) idle(1);
    if (reported[2] != prior_head) begin
      fail($sformatf("laps: old record at slot %0d moved the head from %0d to %0d", old_slot, prior_head, reported[2]));
    end
    for (int i = 0; i < 5; i++) submit(2);
    final_checks();
    if (posted[2] != 24) fail($sformatf("laps: %0d of 24 records posted", posted[2]));
  endtask

  // Doorbells beyond the posted entries are refused and leave the head alone
  task automatic test_db_refuse();
    int prior_refusals;
    reaper_on = 1'b0;
    create_cq(5, 8);
    create_sq(5, 5);
    for (int i = 0; i < 3; i++) submit(5);
    while (posted[5] < 3) idle(1);
    idle(10);

    prior_refusals = refusals;
    ring_db(5, 4, 1'b0);
    ring_db(5, 7, 1'b0);
    ring_db(5, 3, 1'b1);
    ring_db(5, 4, 1'b0);
    while (verdict_ok.size() > 0 || db_q_qid.size() > 0) idle(1);
    idle(5);
    if (refusals != prior_refusals + 3) fail($sformatf("%0d of 3 doorbells refused", refusals - prior_refusals));
    for (int i = 0; i < 3; i++) slot_live[5][i] = 1'b0;
    host_head[5] = 3;

    // after wrapping, a value behind the head is beyond the tail
    for (int i = 0; i < 6; i++) submit(5);
    while (posted[5] < 9) idle(1);
    idle(10);
    ring_db(5, 2, 1'b0);
    ring_db(5, 1, 1'b1);
    ring_db(5, 0, 1'b0);
    while (verdict_ok.size() > 0 || db_q_qid.size() > 0) idle(1);
    for (int i = 3; i < 8; i++) slot_live[5][i] = 1'b0;
    slot_live[5][0] = 1'b0;
    host_head[5]  = 1;
    host_phase[5] = 1'b0;
    reaper_on = 1'b1;
    final_checks();
  endtask

  // A doorbell on a CQ meets a post to it at every pipeline offset
  task automatic test_db_in_post();
    reaper_on = 1'b0;
    create_cq(1, 64);
    create_sq(1, 1);
    create_sq(2, 1);
    for (int offset = 0; offset < 6; offset++) begin
      fork
        begin
          submit(1);
          submit(2);
        end
        begin
          idle(offset);
          ring_db(1, host_head[1]);
        end
      join
      idle(20);
    end
    reaper_on = 1'b1;
    final_checks();
    if (db_stalls == 0) fail("no doorbell waited behind a post");
  endtask

  // SQ 1 is deleted while SQ 2 posts to the same CQ
  task automatic test_delete_sweep();
    create_cq(2, 8);
    create_sq(1, 2);
    create_sq(2, 2);
    cqe_ready_pct = 60;
    reap_pct      = 40;
    fork
      for (int i = 0; i < 40; i++) begin
        submit(1);
        submit(2);
      end
      begin
        idle(urand(20, 60));
        may_drop[1] = 1'b1;
        qctx_sq_deleting[1] = 1'b1;
      end
    join
    final_checks();
    qctx_sq_deleting[1] = 1'b0;
    if (posted[2] + implicit_frees != 80) fail("records lost while SQ 1 was deleted");
    if (implicit_frees == 0) fail("deletion swept no record");
  endtask

  // CQ 4 is deleted and created again at another base, its size alternating
  // between 16 and 4 slots. In even rounds a refused and an accepted doorbell
  // wait from the Create CQ on. In odd rounds a record of SQ 4 waits on the
  // CQ while SQ 5 posts to CQ 5, so the wait bit is cleared often and a post
  // of SQ 4 reaches S1 at varying offsets from the landing.
  task automatic test_attr_known();
    attr_cq = 4;
    create_cq(5, 64);
    create_sq(5, 5);
    create_cq(4, 16);
    create_sq(4, 4);
    for (int i = 0; i < 3; i++) submit(4);
    final_checks();

    for (int round = 0; round < 40; round++) begin
      reaper_on = 1'b1;
      reap_all();
      reaper_on = 1'b0;
      qctx_cq_valid[4] = 1'b0;
      event_op(CSH_QOP_DELETE_CQ, 4);
      idle(2);
      if (round % 2 == 0) begin
        fork
          create_cq(4, (round % 4 == 0) ? 4 : 16);
          begin
            ring_db(4, 2, 1'b0);
            ring_db(4, 0, 1'b1);
          end
        join
        while (db_q_qid.size() > 0 || verdict_ok.size() > 0) idle(1);
      end else begin
        reaper_on = 1'b1;
        submit(4);
        fork
          for (int i = 0; i < 24; i++) submit(5, 1'b1);
          begin
            idle(urand(0, 30));
            create_cq(4, (round % 4 == 1) ? 4 : 16);
          end
        join
        drain();
      end
    end
    reaper_on = 1'b1;
    final_checks();
    $display("INFO %0s: %0d doorbells and %0d posts met the cycle after the row landed, doorbells taken %0d or more cycles after it",
             test_name, attr_db_met, attr_post_met, attr_db_gap_min);
    if (attr_db_met == 0 || attr_post_met == 0) fail("no doorbell or no post met the cycle after the row landed");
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
    regs_cq_db_valid   = 1'b0;
    regs_cq_db_qid     = '0;
    regs_cq_db_value   = '0;
    regs_ctrl_stop     = 1'b0;
    cmd_cpl_valid      = 1'b0;
    cmd_cpl_ctx        = '0;
    cmd_cpl_sqid       = '0;
    cmd_cpl_cid        = '0;
    cmd_cpl_status     = '0;
    cmd_cpl_dw0        = '0;
    cmd_cpl_dw1        = '0;
    cmd_cpl_slot       = '0;
    cmd_cpl_seq        = '0;
    cmd_cpl_head_slot  = '0;
    cqe_ready_pct      = 100;
    irq_ready_pct      = 100;
    qrd_ready_pct      = 100;
    reap_pct           = 100;
    noop_db_pct        = 0;
    db_late            = 1'b0;
    reaper_on          = 1'b1;
    db_gap             = 1'b0;
    verdicts           = 0;
    refusals           = 0;
    db_stalls          = 0;
    post_aborts        = 0;
    attr_cq            = -1;
    attr_land_at       = -10;
    attr_db_at         = -10;
    attr_db_met        = 0;
    attr_post_met      = 0;
    attr_db_gap_min    = -1;
    seq_next           = urand(0, 65535);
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
      "cpl_dr17_size2":          test_dr17_size2();
      "cpl_dr17_order":          test_dr17_order();
      "cpl_head_laps":           test_head_laps();
      "cpl_db_refuse":           test_db_refuse();
      "cpl_db_in_post":          test_db_in_post();
      "cpl_delete_sweep":        test_delete_sweep();
      "cpl_attr_known":          test_attr_known();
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
