// ============================================================================
// csh_qctx.v
// Queue attribute RAM and queue primitives
// ============================================================================

module csh_qctx #(
  parameter NUM_QUEUES = 33,
  parameter NUM_CTX    = 256
) (
  clk,
  rst_n,
  regs_qctx_ready,
  qctx_regs_done_valid,
  qctx_regs_done_result,
  fw_qctx_ready,
  qctx_fw_done_valid,
  qctx_fw_done_result,
  regs_qrd_ready,
  qctx_regs_rd_valid,
  fetch_qrd_ready,
  qctx_fetch_rd_valid,
  cpl_qrd_ready,
  qctx_cpl_rd_valid,
  irq_qrd_ready,
  qctx_irq_rd_valid,
  qctx_rd_row,
  qctx_sq_valid,
  qctx_cq_valid,
  qctx_sq_deleting,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  regs_qctx_valid,
  regs_qctx_op,
  regs_qctx_qid,
  regs_qctx_base,
  regs_qctx_qsize,
  regs_qctx_cqid,
  regs_qctx_prio,
  regs_qctx_iv,
  regs_qctx_ien,
  regs_qctx_thr,
  regs_qctx_time,
  regs_qctx_cd,
  fw_qctx_valid,
  fw_qctx_op,
  fw_qctx_qid,
  fw_qctx_base,
  fw_qctx_qsize,
  fw_qctx_cqid,
  fw_qctx_prio,
  fw_qctx_iv,
  fw_qctx_ien,
  fw_qctx_thr,
  fw_qctx_time,
  fw_qctx_cd,
  regs_qrd_valid,
  regs_qrd_qid,
  fetch_qrd_valid,
  fetch_qrd_qid,
  cpl_qrd_valid,
  cpl_qrd_qid,
  irq_qrd_valid,
  irq_qrd_qid,
  fetch_sq_idle
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_clog2.vh"
  `include "csh_qctx_defs.vh"

  input wire clk;
  input wire rst_n;

  output wire regs_qctx_ready;
  output wire qctx_regs_done_valid;
  output wire [CSH_QRES_W-1:0] qctx_regs_done_result;
  output wire fw_qctx_ready;
  output wire qctx_fw_done_valid;
  output wire [CSH_QRES_W-1:0] qctx_fw_done_result;
  output wire regs_qrd_ready;
  output wire qctx_regs_rd_valid;
  output wire fetch_qrd_ready;
  output wire qctx_fetch_rd_valid;
  output wire cpl_qrd_ready;
  output wire qctx_cpl_rd_valid;
  output wire irq_qrd_ready;
  output wire qctx_irq_rd_valid;
  output wire [CSH_QROW_W-1:0] qctx_rd_row;
  output wire [NUM_QUEUES-1:0] qctx_sq_valid;
  output wire [NUM_QUEUES-1:0] qctx_cq_valid;
  output wire [NUM_QUEUES-1:0] qctx_sq_deleting;
  output wire qctx_evt_valid;
  output wire [CSH_QOP_W-1:0] qctx_evt_op;
  output wire [CSH_QID_W-1:0] qctx_evt_qid;

  input wire regs_qctx_valid;
  input wire [CSH_QOP_W-1:0] regs_qctx_op;
  input wire [CSH_QID_W-1:0] regs_qctx_qid;
  input wire [CSH_HADDR_W-1:0] regs_qctx_base;
  input wire [CSH_QPTR_W-1:0] regs_qctx_qsize;
  input wire [CSH_QID_W-1:0] regs_qctx_cqid;
  input wire [CSH_PRIO_W-1:0] regs_qctx_prio;
  input wire [CSH_IV_W-1:0] regs_qctx_iv;
  input wire regs_qctx_ien;
  input wire [CSH_AGG_W-1:0] regs_qctx_thr;
  input wire [CSH_AGG_W-1:0] regs_qctx_time;
  input wire regs_qctx_cd;
  input wire fw_qctx_valid;
  input wire [CSH_QOP_W-1:0] fw_qctx_op;
  input wire [CSH_QID_W-1:0] fw_qctx_qid;
  input wire [CSH_HADDR_W-1:0] fw_qctx_base;
  input wire [CSH_QPTR_W-1:0] fw_qctx_qsize;
  input wire [CSH_QID_W-1:0] fw_qctx_cqid;
  input wire [CSH_PRIO_W-1:0] fw_qctx_prio;
  input wire [CSH_IV_W-1:0] fw_qctx_iv;
  input wire fw_qctx_ien;
  input wire [CSH_AGG_W-1:0] fw_qctx_thr;
  input wire [CSH_AGG_W-1:0] fw_qctx_time;
  input wire fw_qctx_cd;
  input wire regs_qrd_valid;
  input wire [CSH_QID_W-1:0] regs_qrd_qid;
  input wire fetch_qrd_valid;
  input wire [CSH_QID_W-1:0] fetch_qrd_qid;
  input wire cpl_qrd_valid;
  input wire [CSH_QID_W-1:0] cpl_qrd_qid;
  input wire irq_qrd_valid;
  input wire [CSH_QID_W-1:0] irq_qrd_qid;
  input wire [NUM_QUEUES-1:0] fetch_sq_idle;

  // ----------------------------------------------------------------------------
  // Sizes
  // ----------------------------------------------------------------------------
  localparam RAM_DEPTH = (NUM_QUEUES > CSH_QCTX_FLOP_QUEUES) ? CSH_QCTX_MACRO_DEPTH : CSH_QCTX_FLOP_DEPTH;
  localparam RAM_SHAPE = (NUM_QUEUES > CSH_QCTX_FLOP_QUEUES) ? CSH_SHAPE_RAM7_64X256 : CSH_SHAPE_FLOP;
  localparam RAM_AW = csh_clog2(RAM_DEPTH);
  localparam BASE_SHIFT = CSH_HADDR_W - CSH_QROW_SQ_BASE_W;
  localparam PRIM_N = CSH_QCTX_PRIM_CLIENTS;
  localparam RD_N = CSH_QCTX_RD_CLIENTS;

  localparam integer QID_LIMIT_INT = NUM_QUEUES;
  localparam integer QID_SPACE = 1 << CSH_QID_W;
  localparam [CSH_QID_W-1:0] QID_LIMIT = QID_LIMIT_INT[CSH_QID_W-1:0];

  localparam [CSH_QCTX_SETTLE_W-1:0] SETTLE_LAST = CSH_QCTX_SETTLE_CYCLES - 1;

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  reg  [       CSH_QCTX_ST_W-1:0] qctx_state_q;
  reg  [   CSH_QCTX_SETTLE_W-1:0] qctx_settle_q;

  reg                             qctx_prim_client_q;
  reg  [           CSH_QOP_W-1:0] qctx_prim_op_q;
  reg  [           CSH_QID_W-1:0] qctx_prim_qid_q;
  reg  [  CSH_QROW_SQ_BASE_W-1:0] qctx_prim_base_q;
  reg  [          CSH_QPTR_W-1:0] qctx_prim_qsize_q;
  reg  [           CSH_QID_W-1:0] qctx_prim_cqid_q;
  reg  [          CSH_PRIO_W-1:0] qctx_prim_prio_q;
  reg  [            CSH_IV_W-1:0] qctx_prim_iv_q;
  reg                             qctx_prim_ien_q;
  reg  [           CSH_AGG_W-1:0] qctx_prim_thr_q;
  reg  [           CSH_AGG_W-1:0] qctx_prim_time_q;
  reg                             qctx_prim_cd_q;

  reg  [          NUM_QUEUES-1:0] qctx_sq_valid_q;
  reg  [          NUM_QUEUES-1:0] qctx_cq_valid_q;
  reg  [          NUM_QUEUES-1:0] qctx_deleting_q;
  reg  [NUM_QUEUES*CSH_QID_W-1:0] qctx_sq_cqid_q;

  reg                             qctx_done_valid_q;
  reg                             qctx_done_client_q;
  reg  [          CSH_QRES_W-1:0] qctx_done_result_q;

  reg                             qctx_evt_valid_q;
  reg  [           CSH_QOP_W-1:0] qctx_evt_op_q;
  reg  [           CSH_QID_W-1:0] qctx_evt_qid_q;

  reg  [                RD_N-1:0] qctx_rd_client_s1;
  reg                             qctx_prim_rd_s1;
  reg  [                RD_N-1:0] qctx_rd_valid_s2;
  reg  [          CSH_QROW_W-1:0] qctx_rd_row_s2;

  wire [          CSH_QROW_W-1:0] qctx_ram_rdata;

  // ----------------------------------------------------------------------------
  // Primitive arbitration
  // ----------------------------------------------------------------------------
  wire                            qctx_idle = (qctx_state_q == CSH_QCTX_ST_IDLE);
  wire [              PRIM_N-1:0] qctx_prim_req = {fw_qctx_valid, regs_qctx_valid} & {PRIM_N{qctx_idle}};
  wire [              PRIM_N-1:0] qctx_prim_grant;
  wire                            qctx_prim_take = |qctx_prim_req;

  csh_rr_arb #(
    .NUM(PRIM_N)
  ) u_prim_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (qctx_prim_req),
    .arb_grant (qctx_prim_grant),
    .arb_accept(qctx_prim_take)
  );

  assign regs_qctx_ready = qctx_prim_grant[CSH_QCTX_PRIM_REGS];
  assign fw_qctx_ready   = qctx_prim_grant[CSH_QCTX_PRIM_FW];

  wire qctx_take_fw = qctx_prim_grant[CSH_QCTX_PRIM_FW];

  // ----------------------------------------------------------------------------
  // Primitive payload
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qctx_prim_client_q <= 1'b0;
      qctx_prim_op_q     <= CSH_QOP_INVALIDATE;
      qctx_prim_qid_q    <= {CSH_QID_W{1'b0}};
      qctx_prim_cqid_q   <= {CSH_QID_W{1'b0}};
    end else if (qctx_prim_take) begin
      qctx_prim_client_q <= qctx_take_fw;
      qctx_prim_op_q     <= qctx_take_fw ? fw_qctx_op : regs_qctx_op;
      qctx_prim_qid_q    <= qctx_take_fw ? fw_qctx_qid : regs_qctx_qid;
      qctx_prim_cqid_q   <= qctx_take_fw ? fw_qctx_cqid : regs_qctx_cqid;
    end
  end

  always @(posedge clk) begin
    if (qctx_prim_take) begin
      qctx_prim_base_q  <= qctx_take_fw ? fw_qctx_base[CSH_HADDR_W-1:BASE_SHIFT] :
                                          regs_qctx_base[CSH_HADDR_W-1:BASE_SHIFT];
      qctx_prim_qsize_q <= qctx_take_fw ? fw_qctx_qsize : regs_qctx_qsize;
      qctx_prim_prio_q <= qctx_take_fw ? fw_qctx_prio : regs_qctx_prio;
      qctx_prim_iv_q <= qctx_take_fw ? fw_qctx_iv : regs_qctx_iv;
      qctx_prim_ien_q <= qctx_take_fw ? fw_qctx_ien : regs_qctx_ien;
      qctx_prim_thr_q <= qctx_take_fw ? fw_qctx_thr : regs_qctx_thr;
      qctx_prim_time_q <= qctx_take_fw ? fw_qctx_time : regs_qctx_time;
      qctx_prim_cd_q <= qctx_take_fw ? fw_qctx_cd : regs_qctx_cd;
    end
  end

  // ----------------------------------------------------------------------------
  // Primitive checks
  // ----------------------------------------------------------------------------
  // Firmware never names the admin queues, which only csh_regs creates
  wire qctx_from_fw = qctx_prim_client_q;
  wire qctx_qid_ok = (qctx_prim_qid_q < QID_LIMIT) && !(qctx_from_fw && (qctx_prim_qid_q == {CSH_QID_W{1'b0}}));
  wire qctx_fw_op_ok = (qctx_prim_op_q == CSH_QOP_CREATE_SQ) ||
                       (qctx_prim_op_q == CSH_QOP_CREATE_CQ) ||
                       (qctx_prim_op_q == CSH_QOP_DELETE_SQ) ||
                       (qctx_prim_op_q == CSH_QOP_DELETE_CQ) ||
                       (qctx_prim_op_q == CSH_QOP_SET_AGG);
  wire qctx_cqid_ok = (qctx_prim_cqid_q < QID_LIMIT);
  // Queue vectors widened to every QID value, so any QID selects a defined bit
  wire [QID_SPACE-1:0] qctx_sq_valid_all = {{(QID_SPACE - NUM_QUEUES) {1'b0}}, qctx_sq_valid_q};
  wire [QID_SPACE-1:0] qctx_cq_valid_all = {{(QID_SPACE - NUM_QUEUES) {1'b0}}, qctx_cq_valid_q};
  wire [QID_SPACE-1:0] qctx_deleting_all = {{(QID_SPACE - NUM_QUEUES) {1'b0}}, qctx_deleting_q};
  wire [QID_SPACE-1:0] qctx_sq_idle_all = {{(QID_SPACE - NUM_QUEUES) {1'b0}}, fetch_sq_idle};

  wire qctx_sq_live = qctx_qid_ok && qctx_sq_valid_all[qctx_prim_qid_q];
  wire qctx_sq_dying = qctx_qid_ok && qctx_deleting_all[qctx_prim_qid_q];
  wire qctx_cq_live = qctx_qid_ok && qctx_cq_valid_all[qctx_prim_qid_q];
  wire qctx_map_live = qctx_cqid_ok && qctx_cq_valid_all[qctx_prim_cqid_q];
  wire qctx_sq_idle = qctx_qid_ok && qctx_sq_idle_all[qctx_prim_qid_q];

  reg [NUM_QUEUES-1:0] qctx_cq_users;
  integer user;
  always @(*) begin
    for (user = 0; user < NUM_QUEUES; user = user + 1) begin
      qctx_cq_users[user] = qctx_sq_valid_q[user] && (qctx_sq_cqid_q[user*CSH_QID_W+:CSH_QID_W] == qctx_prim_qid_q);
    end
  end

  wire                  qctx_cq_in_use = |qctx_cq_users;

  // ----------------------------------------------------------------------------
  // Primitive engine
  // ----------------------------------------------------------------------------
  wire [NUM_QUEUES-1:0] qctx_qid_onehot = {{(NUM_QUEUES - 1) {1'b0}}, 1'b1} << qctx_prim_qid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qctx_state_q       <= CSH_QCTX_ST_IDLE;
      qctx_settle_q      <= {CSH_QCTX_SETTLE_W{1'b0}};
      qctx_sq_valid_q    <= {NUM_QUEUES{1'b0}};
      qctx_cq_valid_q    <= {NUM_QUEUES{1'b0}};
      qctx_deleting_q    <= {NUM_QUEUES{1'b0}};
      qctx_done_valid_q  <= 1'b0;
      qctx_done_client_q <= 1'b0;
      qctx_done_result_q <= CSH_QRES_OK;
      qctx_evt_valid_q   <= 1'b0;
      qctx_evt_op_q      <= CSH_QOP_INVALIDATE;
      qctx_evt_qid_q     <= {CSH_QID_W{1'b0}};
    end else begin
      qctx_done_valid_q <= 1'b0;
      qctx_evt_valid_q  <= 1'b0;

      case (qctx_state_q)
        CSH_QCTX_ST_IDLE: begin
          if (qctx_prim_take) begin
            qctx_state_q <= CSH_QCTX_ST_CHECK;
          end
        end

        CSH_QCTX_ST_CHECK: begin
          qctx_done_client_q <= qctx_prim_client_q;
          qctx_evt_qid_q     <= qctx_prim_qid_q;
          qctx_evt_op_q      <= qctx_prim_op_q;

          if (qctx_from_fw && !qctx_fw_op_ok) begin
            qctx_done_valid_q  <= 1'b1;
            qctx_done_result_q <= CSH_QRES_REFUSED;
            qctx_state_q       <= CSH_QCTX_ST_IDLE;
          end else begin
            case (qctx_prim_op_q)
              CSH_QOP_CREATE_SQ: begin
                if (!qctx_qid_ok) begin
                  qctx_done_valid_q  <= 1'b1;
                  qctx_done_result_q <= CSH_QRES_BAD_QID;
                  qctx_state_q       <= CSH_QCTX_ST_IDLE;
                end else if (qctx_sq_live || qctx_sq_dying || !qctx_map_live) begin
                  qctx_done_valid_q  <= 1'b1;
                  qctx_done_result_q <= CSH_QRES_REFUSED;
                  qctx_state_q       <= CSH_QCTX_ST_IDLE;
                end else begin
                  qctx_state_q <= CSH_QCTX_ST_READ;
                end
              end

              CSH_QOP_CREATE_CQ: begin
                if (!qctx_qid_ok) begin
                  qctx_done_valid_q  <= 1'b1;
                  qctx_done_result_q <= CSH_QRES_BAD_QID;
                  qctx_state_q       <= CSH_QCTX_ST_IDLE;
                end else if (qctx_cq_live) begin
                  qctx_done_valid_q  <= 1'b1;
                  qctx_done_result_q <= CSH_QRES_REFUSED;
                  qctx_state_q       <= CSH_QCTX_ST_IDLE;
                end else begin
                  qctx_state_q <= CSH_QCTX_ST_READ;
                end
              end

              CSH_QOP_SET_AGG: begin
                if (!qctx_qid_ok) begin
                  qctx_done_valid_q  <= 1'b1;
                  qctx_done_result_q <= CSH_QRES_BAD_QID;
                  qctx_state_q       <= CSH_QCTX_ST_IDLE;
                end else if (!qctx_cq_live) begin
                  qctx_done_valid_q  <= 1'b1;
                  qctx_done_result_q <= CSH_QRES_REFUSED;
                  qctx_state_q       <= CSH_QCTX_ST_IDLE;
                end else begin
                  qctx_state_q <= CSH_QCTX_ST_READ;
                end
              end

              CSH_QOP_DELETE_SQ: begin
                if (!qctx_qid_ok) begin
                  qctx_done_valid_q  <= 1'b1;
                  qctx_done_result_q <= CSH_QRES_BAD_QID;
                  qctx_state_q       <= CSH_QCTX_ST_IDLE;
                end else if (!qctx_sq_live || qctx_sq_dying) begin
                  qctx_done_valid_q  <= 1'b1;
                  qctx_done_result_q <= CSH_QRES_REFUSED;
                  qctx_state_q       <= CSH_QCTX_ST_IDLE;
                end else begin
                  qctx_deleting_q  <= qctx_deleting_q | qctx_qid_onehot;
                  qctx_evt_valid_q <= 1'b1;
                  qctx_evt_op_q    <= CSH_QOP_DELETE_START;
                  qctx_settle_q    <= {CSH_QCTX_SETTLE_W{1'b0}};
                  qctx_state_q     <= CSH_QCTX_ST_SETTLE;
                end
              end

              CSH_QOP_DELETE_CQ: begin
                qctx_done_valid_q <= 1'b1;
                qctx_state_q      <= CSH_QCTX_ST_IDLE;
                if (!qctx_qid_ok) begin
                  qctx_done_result_q <= CSH_QRES_BAD_QID;
                end else if (!qctx_cq_live || qctx_cq_in_use) begin
                  qctx_done_result_q <= CSH_QRES_REFUSED;
                end else begin
                  qctx_done_result_q <= CSH_QRES_OK;
                  qctx_cq_valid_q    <= qctx_cq_valid_q & ~qctx_qid_onehot;
                  qctx_evt_valid_q   <= 1'b1;
                end
              end

              CSH_QOP_INVALIDATE: begin
                qctx_done_valid_q  <= 1'b1;
                qctx_done_result_q <= CSH_QRES_OK;
                qctx_state_q       <= CSH_QCTX_ST_IDLE;
                qctx_sq_valid_q    <= {NUM_QUEUES{1'b0}};
                qctx_cq_valid_q    <= {NUM_QUEUES{1'b0}};
                qctx_deleting_q    <= {NUM_QUEUES{1'b0}};
                qctx_evt_valid_q   <= 1'b1;
              end

              default: begin
                qctx_done_valid_q  <= 1'b1;
                qctx_done_result_q <= CSH_QRES_REFUSED;
                qctx_state_q       <= CSH_QCTX_ST_IDLE;
              end
            endcase
          end
        end

        CSH_QCTX_ST_READ: begin
          qctx_state_q <= CSH_QCTX_ST_MERGE;
        end

        CSH_QCTX_ST_MERGE: begin
          qctx_state_q <= CSH_QCTX_ST_WRITE;
        end

        CSH_QCTX_ST_WRITE: begin
          qctx_state_q <= CSH_QCTX_ST_COMMIT;
        end

        // Valid bits and the event change one cycle after the row write, so
        // a response to a read issued before the write still sees the old bits
        CSH_QCTX_ST_COMMIT: begin
          qctx_done_valid_q  <= 1'b1;
          qctx_done_result_q <= CSH_QRES_OK;
          qctx_state_q       <= CSH_QCTX_ST_IDLE;
          if (qctx_prim_op_q == CSH_QOP_CREATE_SQ) begin
            qctx_sq_valid_q  <= qctx_sq_valid_q | qctx_qid_onehot;
            qctx_evt_valid_q <= 1'b1;
          end else if (qctx_prim_op_q == CSH_QOP_CREATE_CQ) begin
            qctx_cq_valid_q  <= qctx_cq_valid_q | qctx_qid_onehot;
            qctx_evt_valid_q <= 1'b1;
          end
        end

        CSH_QCTX_ST_SETTLE: begin
          qctx_settle_q <= qctx_settle_q + 1'b1;
          if (qctx_settle_q == SETTLE_LAST) begin
            qctx_state_q <= CSH_QCTX_ST_DRAIN;
          end
        end

        CSH_QCTX_ST_DRAIN: begin
          if (qctx_sq_idle) begin
            qctx_sq_valid_q    <= qctx_sq_valid_q & ~qctx_qid_onehot;
            qctx_deleting_q    <= qctx_deleting_q & ~qctx_qid_onehot;
            qctx_evt_valid_q   <= 1'b1;
            qctx_evt_op_q      <= CSH_QOP_DELETE_SQ;
            qctx_done_valid_q  <= 1'b1;
            qctx_done_result_q <= CSH_QRES_OK;
            qctx_state_q       <= CSH_QCTX_ST_IDLE;
          end
        end

        default: begin
          qctx_state_q <= CSH_QCTX_ST_IDLE;
        end
      endcase
    end
  end

  // ----------------------------------------------------------------------------
  // CQ of each SQ
  // ----------------------------------------------------------------------------
  wire qctx_map_write = (qctx_state_q == CSH_QCTX_ST_COMMIT) && (qctx_prim_op_q == CSH_QOP_CREATE_SQ);

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_map
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qctx_sq_cqid_q[queue*CSH_QID_W+:CSH_QID_W] <= {CSH_QID_W{1'b0}};
        end else if (qctx_map_write && qctx_qid_onehot[queue]) begin
          qctx_sq_cqid_q[queue*CSH_QID_W+:CSH_QID_W] <= qctx_prim_cqid_q;
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Read arbitration
  // ----------------------------------------------------------------------------
  wire            qctx_port_prim = (qctx_state_q == CSH_QCTX_ST_READ) || (qctx_state_q == CSH_QCTX_ST_WRITE);

  wire [RD_N-1:0] qctx_rd_req = {irq_qrd_valid, cpl_qrd_valid, fetch_qrd_valid, regs_qrd_valid};
  wire [RD_N-1:0] qctx_rd_grant;
  wire            qctx_rd_take = (|qctx_rd_req) && !qctx_port_prim;

  csh_rr_arb #(
    .NUM(RD_N)
  ) u_rd_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (qctx_rd_req),
    .arb_grant (qctx_rd_grant),
    .arb_accept(qctx_rd_take)
  );

  wire [RD_N-1:0] qctx_rd_ready = qctx_rd_grant & {RD_N{!qctx_port_prim}};

  assign regs_qrd_ready  = qctx_rd_ready[CSH_QCTX_RD_REGS];
  assign fetch_qrd_ready = qctx_rd_ready[CSH_QCTX_RD_FETCH];
  assign cpl_qrd_ready   = qctx_rd_ready[CSH_QCTX_RD_CPL];
  assign irq_qrd_ready   = qctx_rd_ready[CSH_QCTX_RD_IRQ];

  wire [CSH_QID_W-1:0] qctx_rd_qid =
      ({CSH_QID_W{qctx_rd_grant[CSH_QCTX_RD_REGS]}} & regs_qrd_qid) |
      ({CSH_QID_W{qctx_rd_grant[CSH_QCTX_RD_FETCH]}} & fetch_qrd_qid) |
      ({CSH_QID_W{qctx_rd_grant[CSH_QCTX_RD_CPL]}} & cpl_qrd_qid) |
      ({CSH_QID_W{qctx_rd_grant[CSH_QCTX_RD_IRQ]}} & irq_qrd_qid);

  // ----------------------------------------------------------------------------
  // Attribute RAM
  // ----------------------------------------------------------------------------
  wire qctx_ram_ce = qctx_rd_take || qctx_port_prim;
  wire qctx_ram_we = (qctx_state_q == CSH_QCTX_ST_WRITE);
  wire [RAM_AW-1:0] qctx_ram_addr = qctx_port_prim ? qctx_prim_qid_q[RAM_AW-1:0] : qctx_rd_qid[RAM_AW-1:0];

  csh_ram_sp #(
    .DEPTH(RAM_DEPTH),
    .WIDTH(CSH_QROW_W),
    .SHAPE(RAM_SHAPE)
  ) u_ram (
    .clk      (clk),
    .ram_ce   (qctx_ram_ce),
    .ram_we   (qctx_ram_we),
    .ram_addr (qctx_ram_addr),
    .ram_wdata(qctx_rd_row_s2),
    .ram_rdata(qctx_ram_rdata)
  );

  // ----------------------------------------------------------------------------
  // Row merge
  // ----------------------------------------------------------------------------
  reg [CSH_QROW_W-1:0] qctx_merge_row;

  always @(*) begin
    qctx_merge_row = qctx_ram_rdata;
    case (qctx_prim_op_q)
      CSH_QOP_CREATE_SQ: begin
        qctx_merge_row[CSH_QROW_SQ_BASE_LSB+:CSH_QROW_SQ_BASE_W] = qctx_prim_base_q;
        qctx_merge_row[CSH_QROW_SQ_SIZE_LSB+:CSH_QPTR_W]         = qctx_prim_qsize_q;
        qctx_merge_row[CSH_QROW_SQ_CQID_LSB+:CSH_QID_W]          = qctx_prim_cqid_q;
        qctx_merge_row[CSH_QROW_SQ_PRIO_LSB+:CSH_QROW_SQ_PRIO_W] = qctx_prim_prio_q;
      end
      CSH_QOP_CREATE_CQ: begin
        qctx_merge_row[CSH_QROW_CQ_BASE_LSB+:CSH_QROW_CQ_BASE_W] = qctx_prim_base_q;
        qctx_merge_row[CSH_QROW_CQ_SIZE_LSB+:CSH_QPTR_W]         = qctx_prim_qsize_q;
        qctx_merge_row[CSH_QROW_CQ_IV_LSB+:CSH_IV_W]             = qctx_prim_iv_q;
        qctx_merge_row[CSH_QROW_CQ_IEN_BIT]                      = qctx_prim_ien_q;
        qctx_merge_row[CSH_QROW_CQ_THR_LSB+:CSH_QROW_CQ_THR_W]   = qctx_prim_thr_q;
        qctx_merge_row[CSH_QROW_CQ_TIME_LSB+:CSH_QROW_CQ_TIME_W] = qctx_prim_time_q;
        qctx_merge_row[CSH_QROW_CQ_CD_BIT]                       = qctx_prim_cd_q;
      end
      CSH_QOP_SET_AGG: begin
        qctx_merge_row[CSH_QROW_CQ_THR_LSB+:CSH_QROW_CQ_THR_W]   = qctx_prim_thr_q;
        qctx_merge_row[CSH_QROW_CQ_TIME_LSB+:CSH_QROW_CQ_TIME_W] = qctx_prim_time_q;
        qctx_merge_row[CSH_QROW_CQ_CD_BIT]                       = qctx_prim_cd_q;
      end
      default: begin
        qctx_merge_row = qctx_ram_rdata;
      end
    endcase
  end

  // ----------------------------------------------------------------------------
  // Read pipeline
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qctx_rd_client_s1 <= {RD_N{1'b0}};
      qctx_prim_rd_s1   <= 1'b0;
      qctx_rd_valid_s2  <= {RD_N{1'b0}};
    end else begin
      qctx_rd_client_s1 <= qctx_rd_grant & {RD_N{qctx_rd_take}};
      qctx_prim_rd_s1   <= (qctx_state_q == CSH_QCTX_ST_READ);
      qctx_rd_valid_s2  <= qctx_rd_client_s1;
    end
  end

  // The merged row waits in the output register for the write that follows
  always @(posedge clk) begin
    if (qctx_prim_rd_s1) begin
      qctx_rd_row_s2 <= qctx_merge_row;
    end else if (|qctx_rd_client_s1) begin
      qctx_rd_row_s2 <= qctx_ram_rdata;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign qctx_regs_rd_valid    = qctx_rd_valid_s2[CSH_QCTX_RD_REGS];
  assign qctx_fetch_rd_valid   = qctx_rd_valid_s2[CSH_QCTX_RD_FETCH];
  assign qctx_cpl_rd_valid     = qctx_rd_valid_s2[CSH_QCTX_RD_CPL];
  assign qctx_irq_rd_valid     = qctx_rd_valid_s2[CSH_QCTX_RD_IRQ];
  assign qctx_rd_row           = qctx_rd_row_s2;

  assign qctx_regs_done_valid  = qctx_done_valid_q && (qctx_done_client_q == 1'b0);
  assign qctx_fw_done_valid    = qctx_done_valid_q && (qctx_done_client_q == 1'b1);
  assign qctx_regs_done_result = qctx_done_result_q;
  assign qctx_fw_done_result   = qctx_done_result_q;

  assign qctx_sq_valid         = qctx_sq_valid_q;
  assign qctx_cq_valid         = qctx_cq_valid_q;
  assign qctx_sq_deleting      = qctx_deleting_q;

  assign qctx_evt_valid        = qctx_evt_valid_q;
  assign qctx_evt_op           = qctx_evt_op_q;
  assign qctx_evt_qid          = qctx_evt_qid_q;

endmodule
