// ============================================================================
// csh_qctx_chk.sv
// Checker bound into csh_qctx
// ============================================================================

module csh_qctx_chk #(
    parameter int NUM_QUEUES = 33,
    parameter int QID_W      = 6,
    parameter int QOP_W      = 3,
    parameter int ST_W       = 3
) (
    input logic                        clk,
    input logic                        rst_n,
    // Primitive channels
    input logic                        regs_qctx_valid,
    input logic                        regs_qctx_ready,
    input logic [           QOP_W-1:0] regs_qctx_op,
    input logic [           QID_W-1:0] regs_qctx_qid,
    input logic                        qctx_regs_done_valid,
    input logic                        fw_qctx_valid,
    input logic                        fw_qctx_ready,
    input logic [           QOP_W-1:0] fw_qctx_op,
    input logic [           QID_W-1:0] fw_qctx_qid,
    input logic                        qctx_fw_done_valid,
    // Read port
    input logic [                 3:0] rd_req_valid,
    input logic [                 3:0] rd_req_ready,
    input logic [         4*QID_W-1:0] rd_req_qid,
    input logic [                 3:0] rd_rsp_valid,
    // Queue state and events
    input logic [      NUM_QUEUES-1:0] sq_valid,
    input logic [      NUM_QUEUES-1:0] cq_valid,
    input logic [      NUM_QUEUES-1:0] sq_deleting,
    input logic [NUM_QUEUES*QID_W-1:0] sq_cqid,
    input logic                        evt_valid,
    input logic [           QOP_W-1:0] evt_op,
    input logic [           QID_W-1:0] evt_qid,
    // Internal
    input logic [            ST_W-1:0] state,
    input logic                        ram_ce,
    input logic                        ram_we
);

  `include "csh_msg.vh"
  `include "csh_qctx_defs.vh"

  // Cycles a read request may wait for its grant
  localparam int READ_WAIT_LIMIT = 12;

  // Queue vectors widened to every QID value
  localparam int QID_SPACE = 1 << QID_W;

  logic [QID_SPACE-1:0] sq_valid_all;
  logic [QID_SPACE-1:0] cq_valid_all;
  logic [QID_SPACE-1:0] sq_deleting_all;

  assign sq_valid_all    = QID_SPACE'(sq_valid);
  assign cq_valid_all    = QID_SPACE'(cq_valid);
  assign sq_deleting_all = QID_SPACE'(sq_deleting);

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(QOP_W + QID_W)
  ) u_regs_prim_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_qctx_valid),
      .ready(regs_qctx_ready),
      .data ({regs_qctx_op, regs_qctx_qid})
  );

  csh_vr_chk #(
      .WIDTH(QOP_W + QID_W)
  ) u_fw_prim_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fw_qctx_valid),
      .ready(fw_qctx_ready),
      .data ({fw_qctx_op, fw_qctx_qid})
  );

  genvar client;
  generate
    for (client = 0; client < 4; client++) begin : g_rd
      csh_vr_chk #(
          .WIDTH(QID_W)
      ) u_rd_vr (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(rd_req_valid[client]),
          .ready(rd_req_ready[client]),
          .data (rd_req_qid[client*QID_W+:QID_W])
      );

      // Fixed latency, so responses keep request order
      a_rd_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[client] && rd_req_ready[client] |-> ##2 rd_rsp_valid[client])
      else $error("csh_qctx_chk: client %0d read not answered after two cycles", client);

      a_rd_answer_requested :
      assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid[client] |-> $past(
          rd_req_valid[client] && rd_req_ready[client], 2
      ))
      else $error("csh_qctx_chk: client %0d answer without a request", client);

      a_rd_qid_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[client] |-> (32'(rd_req_qid[client*QID_W+:QID_W]) < NUM_QUEUES))
      else $error("csh_qctx_chk: client %0d reads QID beyond the queues", client);

      int unsigned wait_count;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_count <= 0;
        end else if (rd_req_valid[client] && !rd_req_ready[client]) begin
          wait_count <= wait_count + 1;
          a_rd_wait :
          assert (wait_count < READ_WAIT_LIMIT)
          else $error("csh_qctx_chk: client %0d waited over %0d cycles", client, READ_WAIT_LIMIT);
        end else begin
          wait_count <= 0;
        end
      end

      c_rd_wait :
      cover property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[client] && !rd_req_ready[client]);
    end
  endgenerate

  a_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_rsp_valid))
  else $error("csh_qctx_chk: two read answers share the row bus");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_req_ready))
  else $error("csh_qctx_chk: two read grants in one cycle");

  // ----------------------------------------------------------------------------
  // RAM port
  // ----------------------------------------------------------------------------
  a_port_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((state == CSH_QCTX_ST_READ) || (state == CSH_QCTX_ST_WRITE)) |-> (rd_req_ready == '0))
  else $error("csh_qctx_chk: read granted while a primitive holds the RAM port");

  a_write_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_ce && ram_we) |-> (state == CSH_QCTX_ST_WRITE))
  else $error("csh_qctx_chk: RAM written outside the write step");

  // ----------------------------------------------------------------------------
  // One primitive per client
  // ----------------------------------------------------------------------------
  logic regs_busy;
  logic fw_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_busy <= 1'b0;
      fw_busy   <= 1'b0;
    end else begin
      if (regs_qctx_valid && regs_qctx_ready) begin
        regs_busy <= 1'b1;
      end else if (qctx_regs_done_valid) begin
        regs_busy <= 1'b0;
      end
      if (fw_qctx_valid && fw_qctx_ready) begin
        fw_busy <= 1'b1;
      end else if (qctx_fw_done_valid) begin
        fw_busy <= 1'b0;
      end
    end
  end

  a_regs_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_regs_done_valid |-> regs_busy)
  else $error("csh_qctx_chk: regs done without a primitive");

  a_fw_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_fw_done_valid |-> fw_busy)
  else $error("csh_qctx_chk: fw done without a primitive");

  a_regs_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) regs_qctx_valid |-> !regs_busy)
  else $error("csh_qctx_chk: regs started a primitive while one is open");

  a_fw_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) fw_qctx_valid |-> !fw_busy)
  else $error("csh_qctx_chk: fw started a primitive while one is open");

  a_done_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(qctx_regs_done_valid && qctx_fw_done_valid))
  else $error("csh_qctx_chk: two primitives finished in one cycle");

  // ----------------------------------------------------------------------------
  // Queue state invariants
  // ----------------------------------------------------------------------------
  a_deleting_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (sq_deleting & ~sq_valid) == '0)
  else $error("csh_qctx_chk: deleting SQ that is not valid");

  generate
    for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
      logic [QID_W-1:0] map_cq;
      assign map_cq = sq_cqid[queue*QID_W+:QID_W];

      a_sq_has_cq :
      assert property (@(posedge clk) disable iff (!rst_n)
          sq_valid[queue] |-> ((32'(map_cq) < NUM_QUEUES) && cq_valid_all[map_cq]))
      else $error("csh_qctx_chk: SQ %0d valid without its CQ %0d", queue, map_cq);

      a_sq_rise :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          sq_valid[queue]
      ) |-> (evt_valid && (evt_op == CSH_QOP_CREATE_SQ) && (32'(evt_qid) == queue)))
      else $error("csh_qctx_chk: SQ %0d became valid without its event", queue);

      a_cq_rise :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          cq_valid[queue]
      ) |-> (evt_valid && (evt_op == CSH_QOP_CREATE_CQ) && (32'(evt_qid) == queue)))
      else $error("csh_qctx_chk: CQ %0d became valid without its event", queue);

      a_sq_fall :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          sq_valid[queue]
      ) |-> (evt_valid && ((evt_op == CSH_QOP_INVALIDATE) ||
                           ((evt_op == CSH_QOP_DELETE_SQ) && (32'(evt_qid) == queue)))))
      else $error("csh_qctx_chk: SQ %0d became invalid without its event", queue);

      a_cq_fall :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          cq_valid[queue]
      ) |-> (evt_valid && ((evt_op == CSH_QOP_INVALIDATE) ||
                           ((evt_op == CSH_QOP_DELETE_CQ) && (32'(evt_qid) == queue)))))
      else $error("csh_qctx_chk: CQ %0d became invalid without its event", queue);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Events
  // ----------------------------------------------------------------------------
  a_evt_create_sq :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_op == CSH_QOP_CREATE_SQ) |-> sq_valid_all[evt_qid])
  else $error("csh_qctx_chk: CREATE_SQ event before the SQ is valid");

  a_evt_delete_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_op == CSH_QOP_DELETE_START) |-> sq_deleting_all[evt_qid])
  else $error("csh_qctx_chk: DELETE_START event without the deleting bit");

  a_evt_invalidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_op == CSH_QOP_INVALIDATE) |->
      (sq_valid == '0) && (cq_valid == '0) && (sq_deleting == '0))
  else $error("csh_qctx_chk: INVALIDATE event with a queue still valid");

  a_evt_known :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> !$isunknown(
      {evt_op, evt_qid}
  ))
  else $error("csh_qctx_chk: event fields unknown");

  // ----------------------------------------------------------------------------
  // Cover points
  // ----------------------------------------------------------------------------
  c_all_readers :
  cover property (@(posedge clk) disable iff (!rst_n) rd_req_valid == 4'hF);

  c_read_during_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state == CSH_QCTX_ST_WRITE) && (rd_req_valid != '0));

  c_both_prims :
  cover property (@(posedge clk) disable iff (!rst_n) regs_qctx_valid && fw_qctx_valid);

  c_delete_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == CSH_QCTX_ST_DRAIN);

endmodule
