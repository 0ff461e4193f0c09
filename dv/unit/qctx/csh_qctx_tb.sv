// ============================================================================
// csh_qctx_tb.sv
// Unit testbench for the queue context
// ============================================================================


module csh_qctx_tb #(
    parameter int NQ = 33
);

  // ----------------------------------------------------------------------------
  // Sizes and codes
  // ----------------------------------------------------------------------------
  localparam int QID_W = 6;
  localparam int PTR_W = 12;
  localparam int ROW_W = 256;
  localparam int CLIENTS = 4;

  localparam bit [2:0] OP_CREATE_SQ = 3'd0;
  localparam bit [2:0] OP_CREATE_CQ = 3'd1;
  localparam bit [2:0] OP_DELETE_SQ = 3'd2;
  localparam bit [2:0] OP_DELETE_CQ = 3'd3;
  localparam bit [2:0] OP_SET_AGG = 3'd4;
  localparam bit [2:0] OP_INVALIDATE = 3'd5;
  localparam bit [2:0] OP_DEL_START = 3'd6;

  localparam bit [1:0] RES_OK = 2'd0;
  localparam bit [1:0] RES_REFUSED = 2'd1;
  localparam bit [1:0] RES_BAD_QID = 2'd2;

  // Row fields
  localparam int SQ_BASE = 0;
  localparam int SQ_SIZE = 52;
  localparam int SQ_CQID = 64;
  localparam int SQ_PRIO = 70;
  localparam int CQ_BASE = 72;
  localparam int CQ_SIZE = 124;
  localparam int CQ_IV = 136;
  localparam int CQ_IEN = 142;
  localparam int CQ_THR = 143;
  localparam int CQ_TIME = 151;
  localparam int CQ_CD = 159;

  // ----------------------------------------------------------------------------
  // Clock, reset and test control
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // A falling edge at the start applies the asynchronous reset
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint      cycle = 0;
  bit          readers_on = 1'b0;
  bit          idle_random = 1'b1;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    $display("ERROR [%0d] %s", cycle, text);
  endfunction

  // ----------------------------------------------------------------------------
  // DUT
  // ----------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0]  op;
    logic [5:0]  qid;
    logic [63:0] base;
    logic [11:0] qsize;
    logic [5:0]  cqid;
    logic [1:0]  prio;
    logic [5:0]  iv;
    logic        ien;
    logic [7:0]  thr;
    logic [7:0]  time_;
    logic        cd;
  } prim_t;

  logic                prim_valid    [      2];
  prim_t               prim_payload  [      2];
  logic                prim_ready    [      2];
  logic                prim_done     [      2];
  logic  [        1:0] prim_result   [      2];

  logic  [CLIENTS-1:0] rd_valid;
  logic  [  QID_W-1:0] rd_qid        [CLIENTS];
  logic  [CLIENTS-1:0] rd_ready;
  logic  [CLIENTS-1:0] rd_rsp;
  logic  [  ROW_W-1:0] rd_row;

  logic  [     NQ-1:0] sq_valid;
  logic  [     NQ-1:0] cq_valid;
  logic  [     NQ-1:0] sq_deleting;
  logic                evt_valid;
  logic  [        2:0] evt_op;
  logic  [        5:0] evt_qid;
  logic  [     NQ-1:0] fetch_sq_idle;

  csh_qctx #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (256)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_qctx_ready      (prim_ready[0]),
      .qctx_regs_done_valid (prim_done[0]),
      .qctx_regs_done_result(prim_result[0]),
      .fw_qctx_ready        (prim_ready[1]),
      .qctx_fw_done_valid   (prim_done[1]),
      .qctx_fw_done_result  (prim_result[1]),
      .regs_qrd_ready       (rd_ready[0]),
      .qctx_regs_rd_valid   (rd_rsp[0]),
      .fetch_qrd_ready      (rd_ready[1]),
      .qctx_fetch_rd_valid  (rd_rsp[1]),
      .cpl_qrd_ready        (rd_ready[2]),
      .qctx_cpl_rd_valid    (rd_rsp[2]),
      .irq_qrd_ready        (rd_ready[3]),
      .qctx_irq_rd_valid    (rd_rsp[3]),
      .qctx_rd_row          (rd_row),
      .qctx_sq_valid        (sq_valid),
      .qctx_cq_valid        (cq_valid),
      .qctx_sq_deleting     (sq_deleting),
      .qctx_evt_valid       (evt_valid),
      .qctx_evt_op          (evt_op),
      .qctx_evt_qid         (evt_qid),
      .regs_qctx_valid      (prim_valid[0]),
      .regs_qctx_op         (prim_payload[0].op),
      .regs_qctx_qid        (prim_payload[0].qid),
      .regs_qctx_base       (prim_payload[0].base),
      .regs_qctx_qsize      (prim_payload[0].qsize),
      .regs_qctx_cqid       (prim_payload[0].cqid),
      .regs_qctx_prio       (prim_payload[0].prio),
      .regs_qctx_iv         (prim_payload[0].iv),
      .regs_qctx_ien        (prim_payload[0].ien),
      .regs_qctx_thr        (prim_payload[0].thr),
      .regs_qctx_time       (prim_payload[0].time_),
      .regs_qctx_cd         (prim_payload[0].cd),
      .fw_qctx_valid        (prim_valid[1]),
      .fw_qctx_op           (prim_payload[1].op),
      .fw_qctx_qid          (prim_payload[1].qid),
      .fw_qctx_base         (prim_payload[1].base),
      .fw_qctx_qsize        (prim_payload[1].qsize),
      .fw_qctx_cqid         (prim_payload[1].cqid),
      .fw_qctx_prio         (prim_payload[1].prio),
      .fw_qctx_iv           (prim_payload[1].iv),
      .fw_qctx_ien          (prim_payload[1].ien),
      .fw_qctx_thr          (prim_payload[1].thr),
      .fw_qctx_time         (prim_payload[1].time_),
      .fw_qctx_cd           (prim_payload[1].cd),
      .regs_qrd_valid       (rd_valid[0]),
      .regs_qrd_qid         (rd_qid[0]),
      .fetch_qrd_valid      (rd_valid[1]),
      .fetch_qrd_qid        (rd_qid[1]),
      .cpl_qrd_valid        (rd_valid[2]),
      .cpl_qrd_qid          (rd_qid[2]),
      .irq_qrd_valid        (rd_valid[3]),
      .irq_qrd_qid          (rd_qid[3]),
      .fetch_sq_idle        (fetch_sq_idle)
  );

  // ----------------------------------------------------------------------------
  // Reference model
  // ----------------------------------------------------------------------------
  typedef struct {
    bit [51:0] base;
    bit [11:0] size;
    bit [5:0]  cqid;
    bit [1:0]  prio;
  } sq_attr_t;

  typedef struct {
    bit [51:0] base;
    bit [11:0] size;
    bit [5:0]  iv;
    bit        ien;
    bit [7:0]  thr;
    bit [7:0]  time_;
    bit        cd;
  } cq_attr_t;

  sq_attr_t       pending_sq;
  cq_attr_t       pending_cq;
  bit             abort_prims = 1'b0;
  prim_t          prim_open          [ 2];
  bit       [1:0] done_expected      [ 2];

  bit             model_sq_valid     [NQ];
  bit             model_cq_valid     [NQ];
  sq_attr_t       model_sq           [NQ];
  cq_attr_t       model_cq           [NQ];

  // Aggregation values of a SET_AGG not yet finished, for readers that race it
  bit             agg_pending        [NQ];
  bit       [7:0] agg_thr            [NQ];
  bit       [7:0] agg_time           [NQ];
  bit             agg_cd             [NQ];

  // Events seen and expected
  typedef struct {
    bit [2:0] op;
    bit [5:0] qid;
  } evt_t;

  evt_t        events_seen[      $];

  int unsigned results    [      3];
  int unsigned reads_done [CLIENTS];

  function automatic bit [1:0] expected_result(int client, prim_t p);
    int q;
    int c;
    q = int'(p.qid);
    c = int'(p.cqid);
    if (client == 1 && p.op > OP_SET_AGG) return RES_REFUSED;
    if (p.op == OP_INVALIDATE) return RES_OK;
    if (p.op > OP_INVALIDATE) return RES_REFUSED;
    if (q >= NQ || (client == 1 && q == 0)) return RES_BAD_QID;
    case (p.op)
      OP_CREATE_SQ: begin
        if (model_sq_valid[q]) return RES_REFUSED;
        if (c >= NQ || !model_cq_valid[c]) return RES_REFUSED;
        return RES_OK;
      end
      OP_CREATE_CQ: return model_cq_valid[q] ? RES_REFUSED : RES_OK;
      OP_DELETE_SQ: return model_sq_valid[q] ? RES_OK : RES_REFUSED;
      OP_DELETE_CQ: begin
        if (!model_cq_valid[q]) return RES_REFUSED;
        for (int s = 0; s < NQ; s++) begin
          if (model_sq_valid[s] && model_sq[s].cqid == p.qid) return RES_REFUSED;
        end
        return RES_OK;
      end
      default:      return model_cq_valid[q] ? RES_OK : RES_REFUSED;
    endcase
  endfunction

  task automatic expect_event(bit [2:0] op, bit [5:0] qid, bit check_qid);
    evt_t e;
    if (events_seen.size() == 0) begin
      fail($sformatf("missing event op %0d qid %0d", op, qid));
      return;
    end
    e = events_seen.pop_front();
    if (e.op != op || (check_qid && e.qid != qid)) begin
      fail($sformatf("event op %0d qid %0d, expected op %0d qid %0d", e.op, e.qid, op, qid));
    end
  endtask

  // Apply a finished primitive to the model and match its events
  task automatic model_apply(int client, prim_t p, bit [1:0] result, bit [1:0] expected);
    int q;
    q = int'(p.qid);
    results[result]++;
    if (result !== expected) begin
      fail($sformatf(
           "client %0d op %0d qid %0d result %0d, expected %0d",
           client,
           p.op,
           p.qid,
           result,
           expected
           ));
    end
    if (result != RES_OK) begin
      if (events_seen.size() != 0) fail("event from a refused primitive");
      events_seen.delete();
      return;
    end
    case (p.op)
      OP_CREATE_SQ: begin
        expect_event(OP_CREATE_SQ, p.qid, 1'b1);
      end
      OP_CREATE_CQ: begin
        expect_event(OP_CREATE_CQ, p.qid, 1'b1);
      end
      OP_DELETE_SQ: begin
        expect_event(OP_DEL_START, p.qid, 1'b1);
        expect_event(OP_DELETE_SQ, p.qid, 1'b1);
        model_sq_valid[q] = 1'b0;
      end
      OP_DELETE_CQ: begin
        expect_event(OP_DELETE_CQ, p.qid, 1'b1);
        model_cq_valid[q] = 1'b0;
      end
      OP_SET_AGG: begin
        model_cq[q].thr   = p.thr;
        model_cq[q].time_ = p.time_;
        model_cq[q].cd    = p.cd;
        agg_pending[q]    = 1'b0;
      end
      OP_INVALIDATE: begin
        expect_event(OP_INVALIDATE, 6'd0, 1'b0);
        for (int i = 0; i < NQ; i++) begin
          model_sq_valid[i] = 1'b0;
          model_cq_valid[i] = 1'b0;
        end
      end
      default: ;
    endcase
    if (events_seen.size() != 0) fail("extra event after a primitive");
    events_seen.delete();
  endtask

  // ----------------------------------------------------------------------------
  // Primitive clients
  // ----------------------------------------------------------------------------
  task automatic run_prim(int client, prim_t p, output bit [1:0] result);
    prim_valid[client]   <= 1'b1;
    prim_payload[client] <= p;
    do @(posedge clk); while (!prim_ready[client] && !abort_prims);
    prim_valid[client]   <= 1'b0;
    prim_payload[client] <= '0;
    if (abort_prims) begin
      result = RES_REFUSED;
      return;
    end
    do @(posedge clk); while (!prim_done[client] && !abort_prims);
    result = prim_result[client];
  endtask

  function automatic prim_t make_prim(bit [2:0] op, int qid, int cqid);
    prim_t p;
    p.op    = op;
    p.qid   = 6'(qid);
    p.base  = {$urandom, $urandom};
    p.qsize = 12'($urandom);
    p.cqid  = 6'(cqid);
    p.prio  = 2'($urandom);
    p.iv    = 6'($urandom_range(0, 32));
    p.ien   = 1'($urandom);
    p.thr   = 8'($urandom);
    p.time_ = 8'($urandom);
    p.cd    = 1'($urandom);
    return p;
  endfunction

  task automatic prim_expect(int client, bit [2:0] op, int qid, int cqid, bit [1:0] want);
    bit [1:0] got;
    run_prim(client, make_prim(op, qid, cqid), got);
    if (got !== want) begin
      fail($sformatf(
           "directed op %0d qid %0d on client %0d gave %0d, wanted %0d", op, qid, client, got, want
           ));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Deletion idle
  // ----------------------------------------------------------------------------
  // An SQ under deletion reports idle only after a random wait, so the delete
  // has to wait for it.
  int            delete_wait[NQ];
  logic [NQ-1:0] idle_prev;

  always @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (!rst_n) begin
        fetch_sq_idle[q] <= 1'b1;
        delete_wait[q]   <= 0;
      end else if (evt_valid && evt_op == OP_DEL_START && int'(evt_qid) == q) begin
        fetch_sq_idle[q] <= 1'b0;
        delete_wait[q]   <= $urandom_range(1, 40);
      end else if (delete_wait[q] > 1) begin
        delete_wait[q] <= delete_wait[q] - 1;
      end else if (delete_wait[q] == 1) begin
        delete_wait[q]   <= 0;
        fetch_sq_idle[q] <= 1'b1;
      end else if (idle_random && !sq_deleting[q]) begin
        fetch_sq_idle[q] <= 1'($urandom_range(0, 3) != 0);
      end
    end
    idle_prev <= fetch_sq_idle;
    if (rst_n && evt_valid && evt_op == OP_DELETE_SQ && !idle_prev[int'(evt_qid)]) begin
      fail($sformatf("delete of SQ %0d finished while it was busy", evt_qid));
    end
  end

  // ----------------------------------------------------------------------------
  // Read clients
  // ----------------------------------------------------------------------------
  int rd_pending[CLIENTS] [$];
  int rd_rate   [CLIENTS];

  function automatic void check_row(int client, int q, logic [ROW_W-1:0] row);
    if (sq_valid[q]) begin
      if (row[SQ_BASE+:52] !== model_sq[q].base || row[SQ_SIZE+:12] !== model_sq[q].size ||
          row[SQ_CQID+:6] !== model_sq[q].cqid || row[SQ_PRIO+:2] !== model_sq[q].prio) begin
        fail($sformatf(
             "client %0d read SQ %0d: row %h does not hold its attributes (%h %h %h %h)",
             client,
             q,
             row[71:0],
             model_sq[q].prio,
             model_sq[q].cqid,
             model_sq[q].size,
             model_sq[q].base
             ));
      end
    end
    if (cq_valid[q]) begin
      bit agg_ok;
      agg_ok = (row[CQ_THR+:8] === model_cq[q].thr && row[CQ_TIME+:8] === model_cq[q].time_ &&
                row[CQ_CD] === model_cq[q].cd);
      if (agg_pending[q] && row[CQ_THR+:8] === agg_thr[q] && row[CQ_TIME+:8] === agg_time[q] &&
          row[CQ_CD] === agg_cd[q]) begin
        agg_ok = 1'b1;
      end
      if (row[CQ_BASE+:52] !== model_cq[q].base || row[CQ_SIZE+:12] !== model_cq[q].size ||
          row[CQ_IV+:6] !== model_cq[q].iv || row[CQ_IEN] !== model_cq[q].ien || !agg_ok) begin
        fail($sformatf(
             "client %0d read CQ %0d: row %h does not hold its attributes (%h %h %h %h %h %h %h)",
             client,
             q,
             row[159:72],
             model_cq[q].cd,
             model_cq[q].time_,
             model_cq[q].thr,
             model_cq[q].ien,
             model_cq[q].iv,
             model_cq[q].size,
             model_cq[q].base
             ));
      end
    end
  endfunction

  task automatic reader(int c);
    forever begin
      @(posedge clk);
      if (!rst_n || abort_prims) begin
        rd_valid[c] <= 1'b0;
        rd_pending[c].delete();
      end else if (rd_valid[c] && rd_ready[c]) begin
        rd_pending[c].push_back(int'(rd_qid[c]));
        if (readers_on && $urandom_range(0, 99) < rd_rate[c]) begin
          rd_qid[c] <= 6'($urandom_range(0, NQ - 1));
        end else begin
          rd_valid[c] <= 1'b0;
        end
      end else if (!rd_valid[c] && readers_on && $urandom_range(0, 99) < rd_rate[c]) begin
        rd_valid[c] <= 1'b1;
        rd_qid[c]   <= 6'($urandom_range(0, NQ - 1));
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Accepted primitive
  // ----------------------------------------------------------------------------
  // The engine runs one primitive at a time, so the events that follow belong
  // to the last one accepted.
  function automatic void accept_prim(int c, prim_t p);
    int q;
    q                = int'(p.qid);
    prim_open[c]     = p;
    pending_sq.base  = p.base[63:12];
    pending_sq.size  = p.qsize;
    pending_sq.cqid  = p.cqid;
    pending_sq.prio  = p.prio;
    pending_cq.base  = p.base[63:12];
    pending_cq.size  = p.qsize;
    pending_cq.iv    = p.iv;
    pending_cq.ien   = p.ien;
    pending_cq.thr   = p.thr;
    pending_cq.time_ = p.time_;
    pending_cq.cd    = p.cd;
    if (p.op == OP_SET_AGG && q < NQ) begin
      agg_pending[q] = 1'b1;
      agg_thr[q]     = p.thr;
      agg_time[q]    = p.time_;
      agg_cd[q]      = p.cd;
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Event monitor
  // ----------------------------------------------------------------------------
  // A create takes effect in the model with its event, the cycle its valid
  // bit rises, so readers are checked against the row that valid promises.
  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      done_expected[c] = expected_result(c, prim_open[c]);
    end
    if (rst_n && evt_valid) begin
      evt_t e;
      e.op   = evt_op;
      e.qid  = evt_qid;
      events_seen.push_back(e);
      if (evt_op == OP_CREATE_SQ) begin
        model_sq_valid[int'(evt_qid)] = 1'b1;
        model_sq[int'(evt_qid)]       = pending_sq;
      end
      if (evt_op == OP_CREATE_CQ) begin
        model_cq_valid[int'(evt_qid)] = 1'b1;
        model_cq[int'(evt_qid)]       = pending_cq;
      end
    end
    for (int c = 0; c < 2; c++) begin
      if (rst_n && !abort_prims && prim_done[c]) begin
        model_apply(c, prim_open[c], prim_result[c], done_expected[c]);
      end
    end
    for (int c = 0; c < 2; c++) begin
      if (rst_n && prim_valid[c] && prim_ready[c]) accept_prim(c, prim_payload[c]);
    end
    if (rst_n && !abort_prims) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (rd_rsp[c]) begin
          if (rd_pending[c].size() == 0) begin
            fail($sformatf("client %0d answer without request", c));
          end else begin
            check_row(c, rd_pending[c].pop_front(), rd_row);
            reads_done[c]++;
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Random primitives
  // ----------------------------------------------------------------------------
  task automatic random_prims(int client, int count);
    bit [1:0] got;
    for (int n = 0; n < count; n++) begin
      int       kind;
      bit [2:0] op;
      int       qid;
      int       cqid;
      repeat ($urandom_range(0, 6)) @(posedge clk);
      kind = $urandom_range(0, 99);
      if (kind < 30) op = OP_CREATE_CQ;
      else if (kind < 60) op = OP_CREATE_SQ;
      else if (kind < 72) op = OP_DELETE_SQ;
      else if (kind < 84) op = OP_DELETE_CQ;
      else if (kind < 97) op = OP_SET_AGG;
      else op = (client == 0) ? OP_INVALIDATE : 3'($urandom_range(5, 7));
      if (abort_prims) break;
      qid  = ($urandom_range(0, 19) == 0) ? $urandom_range(NQ, 63) : $urandom_range(0, (NQ < 8) ? NQ - 1 : 7);
      cqid = ($urandom_range(0, 19) == 0) ? $urandom_range(NQ, 63) : $urandom_range(0, (NQ < 8) ? NQ - 1 : 7);
      run_prim(client, make_prim(op, qid, cqid), got);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------------
  task automatic directed_prims();
    prim_expect(1, OP_CREATE_SQ, 1, 1, RES_REFUSED);
    prim_expect(1, OP_CREATE_CQ, 1, 0, RES_OK);
    prim_expect(1, OP_CREATE_CQ, 1, 0, RES_REFUSED);
    prim_expect(1, OP_CREATE_SQ, 1, 1, RES_OK);
    prim_expect(1, OP_CREATE_SQ, 1, 1, RES_REFUSED);
    prim_expect(1, OP_CREATE_SQ, 2, 5, RES_REFUSED);
    prim_expect(1, OP_CREATE_SQ, 2, 40, RES_REFUSED);
    prim_expect(1, OP_CREATE_CQ, 40, 0, RES_BAD_QID);
    prim_expect(1, OP_CREATE_CQ, 33, 0, RES_BAD_QID);
    prim_expect(1, OP_CREATE_CQ, 0, 0, RES_BAD_QID);
    prim_expect(1, OP_DELETE_SQ, 0, 0, RES_BAD_QID);
    prim_expect(0, OP_CREATE_CQ, 0, 0, RES_OK);
    prim_expect(0, OP_CREATE_SQ, 0, 0, RES_OK);
    prim_expect(1, OP_DELETE_CQ, 1, 0, RES_REFUSED);
    prim_expect(1, OP_SET_AGG, 2, 0, RES_REFUSED);
    prim_expect(1, OP_SET_AGG, 1, 0, RES_OK);
    prim_expect(1, OP_DELETE_SQ, 1, 0, RES_OK);
    prim_expect(1, OP_DELETE_SQ, 1, 0, RES_REFUSED);
    prim_expect(1, OP_DELETE_CQ, 1, 0, RES_OK);
    prim_expect(1, OP_DELETE_CQ, 1, 0, RES_REFUSED);
    prim_expect(1, OP_INVALIDATE, 0, 0, RES_REFUSED);
    prim_expect(1, OP_DEL_START, 3, 0, RES_REFUSED);
    prim_expect(0, OP_DEL_START, 3, 0, RES_REFUSED);
    prim_expect(0, OP_INVALIDATE, 0, 0, RES_OK);
    if (sq_valid != '0 || cq_valid != '0) fail("queues valid after INVALIDATE");
  endtask

  // Reads of a queue that is being created, back to back on every client
  task automatic create_race(int rounds);
    bit [1:0] got;
    for (int n = 0; n < rounds; n++) begin
      int q;
      q = $urandom_range(1, NQ - 1);
      for (int c = 0; c < CLIENTS; c++) rd_rate[c] = 100;
      if (!cq_valid[q]) begin
        run_prim(1, make_prim(OP_CREATE_CQ, q, 0), got);
      end
      if (!sq_valid[q]) begin
        run_prim(1, make_prim(OP_CREATE_SQ, q, q), got);
      end
      run_prim(1, make_prim(OP_SET_AGG, q, 0), got);
      run_prim(1, make_prim(OP_DELETE_SQ, q, 0), got);
      run_prim(1, make_prim(OP_DELETE_CQ, q, 0), got);
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "qctx_prims";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    prim_valid[0]   = 1'b0;
    prim_valid[1]   = 1'b0;
    prim_payload[0] = '0;
    prim_payload[1] = '0;
    rd_valid        = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      rd_qid[c]  = '0;
      rd_rate[c] = 50;
    end
    for (int q = 0; q < NQ; q++) begin
      model_sq_valid[q] = 1'b0;
      model_cq_valid[q] = 1'b0;
      agg_pending[q]    = 1'b0;
    end
    for (int c = 0; c < CLIENTS; c++) begin
      automatic int client = c;
      fork
        reader(client);
      join_none
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "qctx_prims", "qctx_prims_q4": begin
        @(posedge clk);
        directed_prims();
        readers_on = 1'b1;
        directed_prims();
        fork
          random_prims(0, 150);
          random_prims(1, 400);
        join
      end

      "qctx_readport": begin
        readers_on = 1'b1;
        for (int c = 0; c < CLIENTS; c++) rd_rate[c] = 100;
        fork
          create_race(40);
          random_prims(0, 60);
        join
        for (int c = 0; c < CLIENTS; c++) reads_done[c] = 0;
        repeat (400) @(posedge clk);
        if (reads_done[0] + reads_done[1] + reads_done[2] + reads_done[3] < 396) begin
          fail($sformatf("%0d reads in 400 cycles under full contention",
                         reads_done[0] + reads_done[1] + reads_done[2] + reads_done[3]));
        end
        for (int c = 0; c < CLIENTS; c++) begin
          if (reads_done[c] < 90) begin
            fail($sformatf(
                 "client %0d got %0d of 400 read slots under full contention", c, reads_done[c]));
          end
        end
        for (int c = 0; c < CLIENTS; c++) rd_rate[c] = $urandom_range(10, 90);
        fork
          random_prims(0, 100);
          random_prims(1, 300);
        join
      end

      "qctx_reset": begin
        readers_on = 1'b1;
        fork
          random_prims(1, 400);
          begin
            repeat (300) @(posedge clk);
            abort_prims = 1'b1;
            rst_n         <= 1'b0;
            rd_valid      <= '0;
            prim_valid[0] <= 1'b0;
            prim_valid[1] <= 1'b0;
          end
        join
        repeat (3) @(posedge clk);
        events_seen.delete();
        abort_prims = 1'b0;
        for (int q = 0; q < NQ; q++) begin
          model_sq_valid[q] = 1'b0;
          model_cq_valid[q] = 1'b0;
          agg_pending[q]    = 1'b0;
        end
        if (prim_ready[0] || prim_ready[1] || rd_ready != '0) begin
          fail("a port is ready in reset");
        end
        rst_n <= 1'b1;
        @(posedge clk);
        if (sq_valid != '0 || cq_valid != '0 || sq_deleting != '0) begin
          fail("queue state not cleared by reset");
        end
        directed_prims();
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    readers_on = 1'b0;
    repeat (20) @(posedge clk);
    $display("INFO  results ok %0d refused %0d bad_qid %0d, reads %0d %0d %0d %0d", results[0],
             results[1], results[2], reads_done[0], reads_done[1], reads_done[2], reads_done[3]);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #20000000;
    $display("FAIL %s: timeout", test_name);
    $finish;
  end

endmodule
