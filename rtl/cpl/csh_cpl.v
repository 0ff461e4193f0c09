// ============================================================================
// csh_cpl.v
// Completion engine
// ============================================================================
module csh_cpl #(
  parameter NUM_QUEUES = 33,
  parameter NUM_CTX    = 256
) (
  clk,
  rst_n,
  cpl_qrd_valid,
  cpl_qrd_qid,
  cpl_idle,
  cpl_free_valid,
  cpl_free_ctx,
  cpl_free_sqid,
  cmd_cpl_ready,
  cpl_cqe_valid,
  cpl_cqe_addr,
  cpl_cqe_data,
  cpl_irq_valid,
  cpl_irq_cqid,
  regs_cq_db_ready,
  cpl_cq_db_done_valid,
  cpl_cq_db_done_ok,
  cpl_qrd_ready,
  qctx_cpl_rd_valid,
  qctx_rd_row,
  qctx_cq_valid,
  qctx_sq_deleting,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  regs_cq_db_valid,
  regs_cq_db_qid,
  regs_cq_db_value,
  regs_ctrl_stop,
  cmd_cpl_valid,
  cmd_cpl_ctx,
  cmd_cpl_sqid,
  cmd_cpl_cid,
  cmd_cpl_status,
  cmd_cpl_dw0,
  cmd_cpl_dw1,
  cmd_cpl_slot,
  cmd_cpl_seq,
  cmd_cpl_head_slot,
  cpl_cqe_ready,
  cpl_irq_ready
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_clog2.vh"
  `include "csh_cpl_defs.vh"

  input wire clk;
  input wire rst_n;

  output wire cpl_qrd_valid;
  output wire [CSH_QID_W-1:0] cpl_qrd_qid;
  output wire cpl_idle;
  output wire cpl_free_valid;
  output wire [CSH_CTX_W-1:0] cpl_free_ctx;
  output wire [CSH_QID_W-1:0] cpl_free_sqid;
  output wire cmd_cpl_ready;
  output wire cpl_cqe_valid;
  output wire [CSH_HADDR_W-1:0] cpl_cqe_addr;
  output wire [CSH_CQE_W-1:0] cpl_cqe_data;
  output wire cpl_irq_valid;
  output wire [CSH_QID_W-1:0] cpl_irq_cqid;
  output wire regs_cq_db_ready;
  output wire cpl_cq_db_done_valid;
  output wire cpl_cq_db_done_ok;

  input wire cpl_qrd_ready;
  input wire qctx_cpl_rd_valid;
  input wire [CSH_QROW_W-1:0] qctx_rd_row;
  input wire [NUM_QUEUES-1:0] qctx_cq_valid;
  input wire [NUM_QUEUES-1:0] qctx_sq_deleting;
  input wire qctx_evt_valid;
  input wire [CSH_QOP_W-1:0] qctx_evt_op;
  input wire [CSH_QID_W-1:0] qctx_evt_qid;
  input wire regs_cq_db_valid;
  input wire [CSH_QID_W-1:0] regs_cq_db_qid;
  input wire [CSH_QPTR_W-1:0] regs_cq_db_value;
  input wire regs_ctrl_stop;
  input wire cmd_cpl_valid;
  input wire [CSH_CTX_W-1:0] cmd_cpl_ctx;
  input wire [CSH_QID_W-1:0] cmd_cpl_sqid;
  input wire [CSH_CID_W-1:0] cmd_cpl_cid;
  input wire [CSH_STATUS_W-1:0] cmd_cpl_status;
  input wire [CSH_DW_W-1:0] cmd_cpl_dw0;
  input wire [CSH_DW_W-1:0] cmd_cpl_dw1;
  input wire [CSH_QPTR_W-1:0] cmd_cpl_slot;
  input wire [CSH_SEQ_W-1:0] cmd_cpl_seq;
  input wire [CSH_QPTR_W-1:0] cmd_cpl_head_slot;
  input wire cpl_cqe_ready;
  input wire cpl_irq_ready;

  localparam REC_AW = csh_clog2(NUM_CTX);
  localparam ROW_AW = csh_clog2(NUM_QUEUES);
  localparam REC_SHAPE = (NUM_CTX * CSH_CPL_REC_W <= CSH_FLOP_RAM_MAX_BITS) ? CSH_SHAPE_FLOP : CSH_SHAPE_RAM_256X128;
  localparam LINK_SHAPE = (NUM_CTX <= 16) ? CSH_SHAPE_FLOP : CSH_SHAPE_RAM_512X8;
  localparam ROW_SHAPE = (NUM_QUEUES <= 16) ? CSH_SHAPE_FLOP : CSH_SHAPE_RF_64X64;
  localparam CNT_W = csh_clog2(NUM_CTX + 1);
  localparam BASE_W = CSH_QROW_CQ_BASE_W;
  localparam OUT_W = 1 + 2 * CSH_QID_W + CSH_CTX_W + CSH_HADDR_W + CSH_CQE_W;

  localparam [CSH_CPL_OUT_CNT_W-1:0] OUT_ROOM = CSH_CPL_OUT_DEPTH;
  localparam [CSH_CPL_IRQ_CNT_W-1:0] IRQ_ROOM = CSH_CPL_IRQ_DEPTH;

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  reg                    cpl_run_q;

  reg [  NUM_QUEUES-1:0] cpl_list_valid_q;
  reg [  NUM_QUEUES-1:0] cpl_sq_busy_q;
  reg [  NUM_QUEUES-1:0] cpl_sq_wait_q;
  reg [  NUM_QUEUES-1:0] cpl_sq_ready_q;

  reg [  NUM_QUEUES-1:0] cpl_cq_busy_q;
  reg [  NUM_QUEUES-1:0] cpl_cq_parked_q;
  reg [  NUM_QUEUES-1:0] cpl_cq_fresh_q;

  reg [       CNT_W-1:0] cpl_rec_count_q;
  reg                    cpl_pick_first_q;

  reg                    cpl_valid_s1;
  reg [CSH_CPL_OP_W-1:0] cpl_op_s1;
  reg [   CSH_QID_W-1:0] cpl_sq_s1;
  reg [   CSH_QID_W-1:0] cpl_qid_s1;
  reg [   CSH_CTX_W-1:0] cpl_ctx_s1;
  reg [  CSH_QPTR_W-1:0] cpl_value_s1;
  reg                    cpl_join_s1;
  reg                    cpl_gone_s1;

  reg                    cpl_valid_s2;
  reg [CSH_CPL_OP_W-1:0] cpl_op_s2;
  reg [   CSH_QID_W-1:0] cpl_sq_s2;
  reg [   CSH_QID_W-1:0] cpl_cq_s2;
  reg [   CSH_CTX_W-1:0] cpl_ctx_s2;
  reg [CSH_CPL_SQ_W-1:0] cpl_row_s2;
  reg [  CSH_QPTR_W-1:0] cpl_value_s2;
  reg                    cpl_impl_s2;
  reg                    cpl_fresh_s2;
  reg                    cpl_gone_s2;

  reg                    cpl_done_valid_q;
  reg                    cpl_done_ok_q;

  reg                    cpl_free_valid_q;
  reg [   CSH_CTX_W-1:0] cpl_free_ctx_q;
  reg [   CSH_QID_W-1:0] cpl_free_sqid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_run_q <= 1'b0;
    end else begin
      cpl_run_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // CQ attribute copy and SQ set-up reads
  // ----------------------------------------------------------------------------
  wire [    NUM_QUEUES-1:0] cpl_attr_ok;
  wire                      cpl_attr_wake;
  wire [    NUM_QUEUES-1:0] cpl_sq_setup;
  wire                      cpl_attr_ren;
  wire [     CSH_QID_W-1:0] cpl_attr_raddr;
  wire [CSH_CPL_ATTR_W-1:0] cpl_attr_rdata;
  wire                      cpl_setup_valid;
  wire [     CSH_QID_W-1:0] cpl_setup_qid;
  wire [     CSH_QID_W-1:0] cpl_setup_cqid;
  wire [    CSH_QPTR_W-1:0] cpl_setup_size;
  wire                      cpl_setup_fire;

  csh_cpl_attr #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_attr (
    .clk              (clk),
    .rst_n            (rst_n),
    .qctx_evt_valid   (qctx_evt_valid),
    .qctx_evt_op      (qctx_evt_op),
    .qctx_evt_qid     (qctx_evt_qid),
    .cpl_qrd_valid    (cpl_qrd_valid),
    .cpl_qrd_ready    (cpl_qrd_ready),
    .cpl_qrd_qid      (cpl_qrd_qid),
    .qctx_cpl_rd_valid(qctx_cpl_rd_valid),
    .qctx_rd_row      (qctx_rd_row),
    .cpl_attr_ren     (cpl_attr_ren),
    .cpl_attr_raddr   (cpl_attr_raddr),
    .cpl_attr_rdata   (cpl_attr_rdata),
    .cpl_attr_ok      (cpl_attr_ok),
    .cpl_attr_wake    (cpl_attr_wake),
    .cpl_sq_setup     (cpl_sq_setup),
    .cpl_setup_valid  (cpl_setup_valid),
    .cpl_setup_qid    (cpl_setup_qid),
    .cpl_setup_cqid   (cpl_setup_cqid),
    .cpl_setup_size   (cpl_setup_size),
    .cpl_setup_take   (cpl_setup_fire)
  );

  // ----------------------------------------------------------------------------
  // Output queue, notifications and frees
  // ----------------------------------------------------------------------------
  wire                         cpl_out_push;
  wire [            OUT_W-1:0] cpl_out_wdata;
  wire                         cpl_out_valid;
  wire                         cpl_out_ready;
  wire [            OUT_W-1:0] cpl_out_rdata;
  wire [CSH_CPL_OUT_CNT_W-1:0] cpl_out_count;
  wire                         cpl_out_in_ready;

  csh_fifo #(
    .WIDTH(OUT_W),
    .DEPTH(CSH_CPL_OUT_DEPTH)
  ) u_out_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (cpl_out_push),
    .in_ready  (cpl_out_in_ready),
    .in_data   (cpl_out_wdata),
    .out_valid (cpl_out_valid),
    .out_ready (cpl_out_ready),
    .out_data  (cpl_out_rdata),
    .fifo_count(cpl_out_count)
  );

  wire                 cpl_out_impl = cpl_out_rdata[OUT_W-1];
  wire [CSH_QID_W-1:0] cpl_out_cq = cpl_out_rdata[OUT_W-2-:CSH_QID_W];
  wire [CSH_QID_W-1:0] cpl_out_sq = cpl_out_rdata[OUT_W-2-CSH_QID_W-:CSH_QID_W];
  wire [CSH_CTX_W-1:0] cpl_out_ctx = cpl_out_rdata[CSH_HADDR_W+CSH_CQE_W+:CSH_CTX_W];

  wire                 cpl_out_pop = cpl_out_valid && (cpl_out_impl || cpl_cqe_ready);
  wire                 cpl_irq_push = cpl_out_pop && !cpl_out_impl;

  assign cpl_out_ready = cpl_out_impl || cpl_cqe_ready;
  assign cpl_cqe_valid = cpl_out_valid && !cpl_out_impl;
  assign cpl_cqe_addr  = cpl_out_rdata[CSH_CQE_W+:CSH_HADDR_W];
  assign cpl_cqe_data  = cpl_out_rdata[CSH_CQE_W-1:0];

  wire                         cpl_irq_in_ready;
  wire [CSH_CPL_IRQ_CNT_W-1:0] cpl_irq_count;

  csh_fifo #(
    .WIDTH(CSH_QID_W),
    .DEPTH(CSH_CPL_IRQ_DEPTH)
  ) u_irq_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (cpl_irq_push),
    .in_ready  (cpl_irq_in_ready),
    .in_data   (cpl_out_cq),
    .out_valid (cpl_irq_valid),
    .out_ready (cpl_irq_ready),
    .out_data  (cpl_irq_cqid),
    .fifo_count(cpl_irq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_free_valid_q <= 1'b0;
      cpl_free_ctx_q   <= {CSH_CTX_W{1'b0}};
      cpl_free_sqid_q  <= {CSH_QID_W{1'b0}};
    end else begin
      cpl_free_valid_q <= cpl_out_pop;
      if (cpl_out_pop) begin
        cpl_free_ctx_q  <= cpl_out_ctx;
        cpl_free_sqid_q <= cpl_out_sq;
      end
    end
  end

  assign cpl_free_valid = cpl_free_valid_q;
  assign cpl_free_ctx   = cpl_free_ctx_q;
  assign cpl_free_sqid  = cpl_free_sqid_q;

  // ----------------------------------------------------------------------------
  // Post admission
  // ----------------------------------------------------------------------------
  // A post enters only with a place reserved in the output queue and in the
  // notification FIFO, so no stage ever waits on a message.
  wire cpl_post_s1 = cpl_valid_s1 && (cpl_op_s1 == CSH_CPL_OP_POST);
  wire cpl_post_s2 = cpl_valid_s2 && (cpl_op_s2 == CSH_CPL_OP_POST);
  wire [CSH_CPL_IRQ_CNT_W-1:0] cpl_post_flight = {{(CSH_CPL_IRQ_CNT_W - 1) {1'b0}}, cpl_post_s1} +
                                                 {{(CSH_CPL_IRQ_CNT_W - 1) {1'b0}}, cpl_post_s2} +
                                                 {{(CSH_CPL_IRQ_CNT_W - CSH_CPL_OUT_CNT_W) {1'b0}},
                                                  cpl_out_count};
  wire                         cpl_post_room = (cpl_post_flight < {{(CSH_CPL_IRQ_CNT_W - CSH_CPL_OUT_CNT_W) {1'b0}}, OUT_ROOM}) &&
                                               ((cpl_post_flight + cpl_irq_count) < IRQ_ROOM);

  // ----------------------------------------------------------------------------
  // Scheduler
  // ----------------------------------------------------------------------------
  // A deleting SQ, or any SQ while the controller stops, drains without CQ
  // space and ignores its wait bit.
  wire [NUM_QUEUES-1:0] cpl_sq_impl = qctx_sq_deleting | {NUM_QUEUES{regs_ctrl_stop}};
  wire [NUM_QUEUES-1:0] cpl_elig    = cpl_list_valid_q & ~cpl_sq_busy_q & cpl_sq_ready_q &
                                      ~cpl_sq_setup & (~cpl_sq_wait_q | cpl_sq_impl);

  wire cpl_setup_want = cpl_run_q && cpl_setup_valid && !cpl_sq_busy_q[cpl_setup_qid];

  // A waiting doorbell stops new posts, so the post in S1 that blocks it is
  // the last one.
  wire cpl_db_clear = !cpl_post_s1 && !cpl_cq_busy_q[regs_cq_db_qid] &&
                      (cpl_attr_ok[regs_cq_db_qid] || !qctx_cq_valid[regs_cq_db_qid]);
  assign regs_cq_db_ready = cpl_run_q && !cpl_setup_want && cpl_db_clear;
  wire cpl_db_fire = regs_cq_db_valid && regs_cq_db_ready;

  wire cpl_pick_any = |cpl_elig;
  wire cpl_pick_want = cpl_run_q && cpl_pick_any && cpl_post_room && !cpl_setup_want && !regs_cq_db_valid;

  // The record is written in the issue cycle, and a post in S1 reads the
  // record RAM in that cycle, so a link waits one cycle behind it.
  assign cmd_cpl_ready = cpl_run_q && !cpl_setup_want && !cpl_db_fire && !cpl_post_s1 &&
                         !cpl_sq_busy_q[cmd_cpl_sqid] && cpl_sq_ready_q[cmd_cpl_sqid] &&
                         !cpl_sq_setup[cmd_cpl_sqid] && !(cpl_pick_first_q && cpl_pick_want);
  wire cpl_link_fire = cmd_cpl_valid && cmd_cpl_ready;
  wire cpl_pick_fire = cpl_pick_want && !cpl_link_fire;

  assign cpl_setup_fire = cpl_setup_want;

  wire [NUM_QUEUES-1:0] cpl_grant;

  csh_rr_arb #(
    .NUM(NUM_QUEUES)
  ) u_pick_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (cpl_elig),
    .arb_grant (cpl_grant),
    .arb_accept(cpl_pick_fire)
  );

  reg     [CSH_QID_W-1:0] cpl_pick_sq;
  integer                 pick_bit;

  always @(*) begin
    cpl_pick_sq = {CSH_QID_W{1'b0}};
    for (pick_bit = 0; pick_bit < NUM_QUEUES; pick_bit = pick_bit + 1) begin
      if (cpl_grant[pick_bit]) begin
        cpl_pick_sq = cpl_pick_sq | pick_bit[CSH_QID_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_pick_first_q <= 1'b0;
    end else if (cpl_pick_fire || !cpl_pick_want) begin
      cpl_pick_first_q <= 1'b0;
    end else if (cpl_link_fire) begin
      cpl_pick_first_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Issue to S1
  // ----------------------------------------------------------------------------
  wire                 cpl_issue = cpl_setup_fire || cpl_db_fire || cpl_link_fire || cpl_pick_fire;
  wire [CSH_QID_W-1:0] cpl_issue_sq = cpl_setup_fire ? cpl_setup_qid : cpl_link_fire ? cmd_cpl_sqid : cpl_pick_sq;
  wire                 cpl_sq_hold = cpl_setup_fire || cpl_link_fire || cpl_pick_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_s1 <= 1'b0;
      cpl_op_s1    <= CSH_CPL_OP_LINK;
      cpl_sq_s1    <= {CSH_QID_W{1'b0}};
      cpl_qid_s1   <= {CSH_QID_W{1'b0}};
      cpl_ctx_s1   <= {CSH_CTX_W{1'b0}};
      cpl_value_s1 <= {CSH_QPTR_W{1'b0}};
      cpl_join_s1  <= 1'b0;
      cpl_gone_s1  <= 1'b0;
    end else begin
      cpl_valid_s1 <= cpl_issue;
      if (cpl_setup_fire) begin
        cpl_op_s1    <= CSH_CPL_OP_SETUP;
        cpl_sq_s1    <= cpl_setup_qid;
        cpl_qid_s1   <= cpl_setup_cqid;
        cpl_value_s1 <= cpl_setup_size;
      end else if (cpl_db_fire) begin
        cpl_op_s1    <= CSH_CPL_OP_DB;
        cpl_qid_s1   <= regs_cq_db_qid;
        cpl_value_s1 <= regs_cq_db_value;
        cpl_gone_s1  <= !qctx_cq_valid[regs_cq_db_qid];
      end else if (cpl_link_fire) begin
        cpl_op_s1    <= CSH_CPL_OP_LINK;
        cpl_sq_s1    <= cmd_cpl_sqid;
        cpl_ctx_s1   <= cmd_cpl_ctx;
        cpl_value_s1 <= cmd_cpl_head_slot;
        cpl_join_s1  <= cpl_list_valid_q[cmd_cpl_sqid];
      end else if (cpl_pick_fire) begin
        cpl_op_s1 <= CSH_CPL_OP_POST;
        cpl_sq_s1 <= cpl_pick_sq;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // SQ rows
  // ----------------------------------------------------------------------------
  wire [CSH_CPL_SQ_W-1:0] cpl_sqrow_rdata;
  wire                    cpl_sqrow_wen;
  wire [CSH_CPL_SQ_W-1:0] cpl_sqrow_wdata;
  wire [CSH_CPL_SQ_W-1:0] cpl_sqrow_wmask;

  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_CPL_SQ_W),
    .SHAPE(ROW_SHAPE)
  ) u_sq_rows (
    .clk      (clk),
    .ram_ren  (cpl_sq_hold),
    .ram_raddr(cpl_issue_sq[ROW_AW-1:0]),
    .ram_rdata(cpl_sqrow_rdata),
    .ram_wen  (cpl_sqrow_wen),
    .ram_waddr(cpl_sq_s2[ROW_AW-1:0]),
    .ram_wdata(cpl_sqrow_wdata),
    .ram_wmask(cpl_sqrow_wmask)
  );

  // ----------------------------------------------------------------------------
  // S1 SQ row fields
  // ----------------------------------------------------------------------------
  wire [   CSH_CTX_W-1:0] cpl_lhead_s1 = cpl_sqrow_rdata[CSH_CPL_SQ_LHEAD_LSB+:CSH_CTX_W];
  wire [   CSH_CTX_W-1:0] cpl_ltail_s1 = cpl_sqrow_rdata[CSH_CPL_SQ_LTAIL_LSB+:CSH_CTX_W];
  wire [   CSH_QID_W-1:0] cpl_cqid_s1 = cpl_sqrow_rdata[CSH_CPL_SQ_CQID_LSB+:CSH_QID_W];
  wire [  CSH_QPTR_W-1:0] cpl_size_s1 = cpl_sqrow_rdata[CSH_CPL_SQ_SIZE_LSB+:CSH_QPTR_W];

  // ----------------------------------------------------------------------------
  // S1 link
  // ----------------------------------------------------------------------------
  // Stamps of one SQ arrive in the order csh_cmd made them and never go
  // backwards, so the head copy takes every stamp without a compare
  wire                    cpl_link_s1 = cpl_valid_s1 && (cpl_op_s1 == CSH_CPL_OP_LINK);
  wire [  CSH_QPTR_W-1:0] cpl_past_s1 = (cpl_value_s1 == cpl_size_s1) ? {CSH_QPTR_W{1'b0}} : cpl_value_s1 + 1'b1;

  reg  [CSH_CPL_SQ_W-1:0] cpl_link_row_s1;

  always @(*) begin
    cpl_link_row_s1                                  = cpl_sqrow_rdata;
    cpl_link_row_s1[CSH_CPL_SQ_LTAIL_LSB+:CSH_CTX_W] = cpl_ctx_s1;
    if (!cpl_join_s1) begin
      cpl_link_row_s1[CSH_CPL_SQ_LHEAD_LSB+:CSH_CTX_W] = cpl_ctx_s1;
    end
    cpl_link_row_s1[CSH_CPL_SQ_HEAD_LSB+:CSH_QPTR_W] = cpl_past_s1;
  end

  reg [CSH_CPL_SQ_W-1:0] cpl_setup_row_s1;

  always @(*) begin
    cpl_setup_row_s1                                  = {CSH_CPL_SQ_W{1'b0}};
    cpl_setup_row_s1[CSH_CPL_SQ_CQID_LSB+:CSH_QID_W]  = cpl_qid_s1;
    cpl_setup_row_s1[CSH_CPL_SQ_SIZE_LSB+:CSH_QPTR_W] = cpl_value_s1;
  end

  // ----------------------------------------------------------------------------
  // S1 post and doorbell claims
  // ----------------------------------------------------------------------------
  wire cpl_db_s1 = cpl_valid_s1 && (cpl_op_s1 == CSH_CPL_OP_DB);
  wire cpl_impl_s1 = cpl_sq_impl[cpl_sq_s1];
  wire                 cpl_cq_free   = !cpl_cq_busy_q[cpl_cqid_s1] && !cpl_cq_parked_q[cpl_cqid_s1] &&
                                       cpl_attr_ok[cpl_cqid_s1] && qctx_cq_valid[cpl_cqid_s1];
  wire cpl_hold_s1 = cpl_post_s1 && !cpl_impl_s1 && cpl_cq_free;
  wire cpl_abort_s1 = cpl_post_s1 && !cpl_impl_s1 && !cpl_cq_free;
  wire cpl_pass_s1 = cpl_valid_s1 && !cpl_abort_s1;
  wire cpl_cq_read = cpl_hold_s1 || (cpl_db_s1 && !cpl_gone_s1);
  wire [CSH_QID_W-1:0] cpl_cq_s1 = cpl_db_s1 ? cpl_qid_s1 : cpl_cqid_s1;

  assign cpl_attr_ren   = cpl_cq_read;
  assign cpl_attr_raddr = cpl_cq_s1;

  wire [CSH_CPL_CQ_W-1:0] cpl_cqrow_rdata;
  wire                    cpl_cqrow_wen;
  wire [CSH_CPL_CQ_W-1:0] cpl_cqrow_wdata;

  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_CPL_CQ_W),
    .SHAPE(ROW_SHAPE)
  ) u_cq_rows (
    .clk      (clk),
    .ram_ren  (cpl_cq_read),
    .ram_raddr(cpl_cq_s1[ROW_AW-1:0]),
    .ram_rdata(cpl_cqrow_rdata),
    .ram_wen  (cpl_cqrow_wen),
    .ram_waddr(cpl_cq_s2[ROW_AW-1:0]),
    .ram_wdata(cpl_cqrow_wdata),
    .ram_wmask({CSH_CPL_CQ_W{1'b1}})
  );

  // ----------------------------------------------------------------------------
  // Record and link RAMs
  // ----------------------------------------------------------------------------
  // Both are used in one cycle per operation: a link writes its record at
  // issue and its list link in S1, a post reads both in S1.
  wire [CSH_CPL_REC_W-1:0] cpl_rec_rdata;
  wire [CSH_CPL_REC_W-1:0] cpl_rec_wdata;
  wire [    CSH_CTX_W-1:0] cpl_rec_addr = cpl_link_fire ? cmd_cpl_ctx : cpl_lhead_s1;

  assign cpl_rec_wdata[CSH_CPL_REC_DW0_LSB+:CSH_DW_W]        = cmd_cpl_dw0;
  assign cpl_rec_wdata[CSH_CPL_REC_DW1_LSB+:CSH_DW_W]        = cmd_cpl_dw1;
  assign cpl_rec_wdata[CSH_CPL_REC_CID_LSB+:CSH_CID_W]       = cmd_cpl_cid;
  assign cpl_rec_wdata[CSH_CPL_REC_STATUS_LSB+:CSH_STATUS_W] = cmd_cpl_status;

  csh_ram_sp #(
    .DEPTH(NUM_CTX),
    .WIDTH(CSH_CPL_REC_W),
    .SHAPE(REC_SHAPE)
  ) u_rec (
    .clk      (clk),
    .ram_ce   (cpl_link_fire || cpl_post_s1),
    .ram_we   (cpl_link_fire),
    .ram_addr (cpl_rec_addr[REC_AW-1:0]),
    .ram_wdata(cpl_rec_wdata),
    .ram_rdata(cpl_rec_rdata)
  );

  wire [CSH_CTX_W-1:0] cpl_link_rdata;
  wire                 cpl_link_we = cpl_link_s1 && cpl_join_s1;
  wire [CSH_CTX_W-1:0] cpl_link_addr = cpl_link_s1 ? cpl_ltail_s1 : cpl_lhead_s1;

  csh_ram_sp #(
    .DEPTH(NUM_CTX),
    .WIDTH(CSH_CTX_W),
    .SHAPE(LINK_SHAPE)
  ) u_link (
    .clk      (clk),
    .ram_ce   (cpl_link_we || cpl_post_s1),
    .ram_we   (cpl_link_we),
    .ram_addr (cpl_link_addr[REC_AW-1:0]),
    .ram_wdata(cpl_ctx_s1),
    .ram_rdata(cpl_link_rdata)
  );

  // ----------------------------------------------------------------------------
  // S1 to S2
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_s2 <= 1'b0;
      cpl_op_s2    <= CSH_CPL_OP_LINK;
      cpl_sq_s2    <= {CSH_QID_W{1'b0}};
      cpl_cq_s2    <= {CSH_QID_W{1'b0}};
      cpl_ctx_s2   <= {CSH_CTX_W{1'b0}};
      cpl_row_s2   <= {CSH_CPL_SQ_W{1'b0}};
      cpl_value_s2 <= {CSH_QPTR_W{1'b0}};
      cpl_impl_s2  <= 1'b0;
      cpl_fresh_s2 <= 1'b0;
      cpl_gone_s2  <= 1'b0;
    end else begin
      cpl_valid_s2 <= cpl_pass_s1;
      if (cpl_pass_s1) begin
        cpl_op_s2    <= cpl_op_s1;
        cpl_sq_s2    <= cpl_sq_s1;
        cpl_cq_s2    <= cpl_cq_s1;
        cpl_ctx_s2   <= cpl_post_s1 ? cpl_lhead_s1 : cpl_ctx_s1;
        cpl_value_s2 <= cpl_value_s1;
        cpl_impl_s2  <= cpl_post_s1 && cpl_impl_s1;
        cpl_fresh_s2 <= cpl_cq_fresh_q[cpl_cq_s1];
        cpl_gone_s2  <= cpl_gone_s1;
        case (cpl_op_s1)
          CSH_CPL_OP_LINK:  cpl_row_s2 <= cpl_link_row_s1;
          CSH_CPL_OP_SETUP: cpl_row_s2 <= cpl_setup_row_s1;
          default:          cpl_row_s2 <= cpl_sqrow_rdata;
        endcase
      end
    end
  end

  // ----------------------------------------------------------------------------
  // S2 CQ row, fresh rows read as empty
  // ----------------------------------------------------------------------------
  wire [CSH_QPTR_W-1:0] cpl_tail_s2  = cpl_fresh_s2 ? {CSH_QPTR_W{1'b0}} :
                                       cpl_cqrow_rdata[CSH_CPL_CQ_TAIL_LSB+:CSH_QPTR_W];
  wire cpl_phase_s2 = cpl_fresh_s2 || cpl_cqrow_rdata[CSH_CPL_CQ_PHASE_BIT];
  wire [CSH_QPTR_W-1:0] cpl_head_s2  = cpl_fresh_s2 ? {CSH_QPTR_W{1'b0}} :
                                       cpl_cqrow_rdata[CSH_CPL_CQ_HEAD_LSB+:CSH_QPTR_W];
  wire [BASE_W-1:0] cpl_base_s2 = cpl_attr_rdata[CSH_CPL_ATTR_BASE_LSB+:BASE_W];
  wire [CSH_QPTR_W-1:0] cpl_csize_s2 = cpl_attr_rdata[CSH_CPL_ATTR_SIZE_LSB+:CSH_QPTR_W];

  wire cpl_wrap_s2 = (cpl_tail_s2 == cpl_csize_s2);
  wire [CSH_QPTR_W-1:0] cpl_next_tail_s2 = cpl_wrap_s2 ? {CSH_QPTR_W{1'b0}} : cpl_tail_s2 + 1'b1;
  wire cpl_full_s2 = (cpl_next_tail_s2 == cpl_head_s2);

  // ----------------------------------------------------------------------------
  // S2 post
  // ----------------------------------------------------------------------------
  wire cpl_commit_s2 = cpl_post_s2 && (cpl_impl_s2 || !cpl_full_s2);
  wire cpl_park_s2 = cpl_post_s2 && !cpl_impl_s2 && cpl_full_s2;
  wire cpl_held_s2 = cpl_post_s2 && !cpl_impl_s2;
  wire cpl_last_s2 = (cpl_row_s2[CSH_CPL_SQ_LHEAD_LSB+:CSH_CTX_W] == cpl_row_s2[CSH_CPL_SQ_LTAIL_LSB+:CSH_CTX_W]);

  // CQ entry address: the base is 4 KiB aligned, so only the tail bits above
  // the page offset are added to it.
  localparam TAIL_HI_W = CSH_QPTR_W + CSH_CPL_CQE_SHIFT - CSH_CPL_ADDR_OFS_W;

  wire [BASE_W-1:0] cpl_page_s2 = cpl_base_s2 +
                                  {{(BASE_W - TAIL_HI_W) {1'b0}},
                                   cpl_tail_s2[CSH_QPTR_W-1:CSH_QPTR_W-TAIL_HI_W]};
  wire [CSH_HADDR_W-1:0] cpl_addr_s2 = {cpl_page_s2, cpl_tail_s2[CSH_QPTR_W-TAIL_HI_W-1:0], {CSH_CPL_CQE_SHIFT{1'b0}}};

  wire [CSH_CQE_W-1:0] cpl_entry_s2;

  assign cpl_entry_s2[CSH_CQE_DW0_LSB+:CSH_CQE_DW0_W] = cpl_rec_rdata[CSH_CPL_REC_DW0_LSB+:CSH_DW_W];
  assign cpl_entry_s2[CSH_CQE_DW1_LSB+:CSH_CQE_DW1_W] = cpl_rec_rdata[CSH_CPL_REC_DW1_LSB+:CSH_DW_W];
  assign cpl_entry_s2[CSH_CQE_SQHD_LSB+:CSH_CQE_SQHD_W] = {
    {(CSH_CQE_SQHD_W - CSH_QPTR_W) {1'b0}}, cpl_row_s2[CSH_CPL_SQ_HEAD_LSB+:CSH_QPTR_W]
  };
  assign cpl_entry_s2[CSH_CQE_SQID_LSB+:CSH_CQE_SQID_W] = {{(CSH_CQE_SQID_W - CSH_QID_W) {1'b0}}, cpl_sq_s2};
  assign cpl_entry_s2[CSH_CQE_CID_LSB+:CSH_CQE_CID_W] = cpl_rec_rdata[CSH_CPL_REC_CID_LSB+:CSH_CID_W];
  assign cpl_entry_s2[CSH_CQE_PHASE_LSB] = cpl_phase_s2;
  assign cpl_entry_s2[CSH_CQE_STATUS_LSB+:CSH_CQE_STATUS_W] = cpl_rec_rdata[CSH_CPL_REC_STATUS_LSB+:CSH_STATUS_W];

  assign cpl_out_push = cpl_commit_s2;
  assign cpl_out_wdata = {cpl_impl_s2, cpl_cq_s2, cpl_sq_s2, cpl_ctx_s2, cpl_addr_s2, cpl_entry_s2};

  // ----------------------------------------------------------------------------
  // S2 doorbell check
  // ----------------------------------------------------------------------------
  // The value must lie on the ring from the head to the tail, tail included
  wire cpl_db_s2 = cpl_valid_s2 && (cpl_op_s2 == CSH_CPL_OP_DB);
  wire [CSH_QPTR_W:0] cpl_ring_s2 = {1'b0, cpl_csize_s2} + 1'b1;
  wire [CSH_QPTR_W:0]   cpl_used_s2  = (cpl_tail_s2 >= cpl_head_s2) ?
                                       {1'b0, cpl_tail_s2 - cpl_head_s2} :
                                       {1'b0, cpl_tail_s2} + cpl_ring_s2 - {1'b0, cpl_head_s2};
  wire [CSH_QPTR_W:0]   cpl_step_s2  = (cpl_value_s2 >= cpl_head_s2) ?
                                       {1'b0, cpl_value_s2 - cpl_head_s2} :
                                       {1'b0, cpl_value_s2} + cpl_ring_s2 - {1'b0, cpl_head_s2};
  wire cpl_db_ok_s2 = cpl_gone_s2 || (cpl_step_s2 <= cpl_used_s2);
  wire cpl_db_set_s2 = cpl_db_s2 && !cpl_gone_s2 && cpl_db_ok_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_done_valid_q <= 1'b0;
      cpl_done_ok_q    <= 1'b0;
    end else begin
      cpl_done_valid_q <= cpl_db_s2;
      if (cpl_db_s2) begin
        cpl_done_ok_q <= cpl_db_ok_s2;
      end
    end
  end

  assign cpl_cq_db_done_valid = cpl_done_valid_q;
  assign cpl_cq_db_done_ok    = cpl_done_ok_q;

  // ----------------------------------------------------------------------------
  // S2 row writes
  // ----------------------------------------------------------------------------
  reg [CSH_CPL_SQ_W-1:0] cpl_pop_row_s2;

  always @(*) begin
    cpl_pop_row_s2                                  = cpl_row_s2;
    cpl_pop_row_s2[CSH_CPL_SQ_LHEAD_LSB+:CSH_CTX_W] = cpl_link_rdata;
  end

  wire cpl_sq_write_s2 = cpl_valid_s2 && ((cpl_op_s2 == CSH_CPL_OP_LINK) ||
                                          (cpl_op_s2 == CSH_CPL_OP_SETUP) ||
                                          (cpl_commit_s2 && !cpl_last_s2));

  // Set-up keeps the list fields, which a record linked before a Create SQ
  // may already hold.
  assign cpl_sqrow_wen = cpl_sq_write_s2;
  assign cpl_sqrow_wdata = cpl_post_s2 ? cpl_pop_row_s2 : cpl_row_s2;
  assign cpl_sqrow_wmask = (cpl_op_s2 == CSH_CPL_OP_SETUP) ?
                           ({CSH_CPL_SQ_W{1'b1}} << CSH_CPL_SQ_HEAD_LSB) : {CSH_CPL_SQ_W{1'b1}};

  reg [CSH_CPL_CQ_W-1:0] cpl_cq_new_s2;

  always @(*) begin
    cpl_cq_new_s2                                  = {CSH_CPL_CQ_W{1'b0}};
    cpl_cq_new_s2[CSH_CPL_CQ_TAIL_LSB+:CSH_QPTR_W] = cpl_db_s2 ? cpl_tail_s2 : cpl_next_tail_s2;
    cpl_cq_new_s2[CSH_CPL_CQ_PHASE_BIT]            = (cpl_db_s2 || !cpl_wrap_s2) ? cpl_phase_s2 : !cpl_phase_s2;
    cpl_cq_new_s2[CSH_CPL_CQ_HEAD_LSB+:CSH_QPTR_W] = cpl_db_s2 ? cpl_value_s2 : cpl_head_s2;
  end

  assign cpl_cqrow_wen   = (cpl_commit_s2 && !cpl_impl_s2) || cpl_db_set_s2;
  assign cpl_cqrow_wdata = cpl_cq_new_s2;

  // ----------------------------------------------------------------------------
  // Per-SQ flags
  // ----------------------------------------------------------------------------
  // Any CQ that frees up or wakes clears every wait bit, and a clear wins over
  // a wait set in the same cycle, so no wake is lost.
  wire cpl_wake = (cpl_commit_s2 && !cpl_impl_s2) || cpl_db_s2 || qctx_cpl_rd_valid || cpl_attr_wake || qctx_evt_valid;

  genvar g;
  generate
    for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_sq
      wire cpl_hold_hit = cpl_sq_hold && (cpl_issue_sq == g);
      wire cpl_s1_hit = cpl_abort_s1 && (cpl_sq_s1 == g);
      wire cpl_s2_hit = cpl_valid_s2 && (cpl_op_s2 != CSH_CPL_OP_DB) && (cpl_sq_s2 == g);
      wire cpl_add_hit = cpl_valid_s2 && (cpl_op_s2 == CSH_CPL_OP_LINK) && (cpl_sq_s2 == g);
      wire cpl_empty_hit = cpl_commit_s2 && cpl_last_s2 && (cpl_sq_s2 == g);
      wire cpl_wait_hit = (cpl_s1_hit || (cpl_park_s2 && (cpl_sq_s2 == g)));
      wire cpl_ready_hit = cpl_valid_s2 && (cpl_op_s2 == CSH_CPL_OP_SETUP) && (cpl_sq_s2 == g);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cpl_list_valid_q[g] <= 1'b0;
          cpl_sq_busy_q[g]    <= 1'b0;
          cpl_sq_wait_q[g]    <= 1'b0;
          cpl_sq_ready_q[g]   <= 1'b0;
        end else begin
          if (cpl_add_hit) begin
            cpl_list_valid_q[g] <= 1'b1;
          end else if (cpl_empty_hit) begin
            cpl_list_valid_q[g] <= 1'b0;
          end

          if (cpl_hold_hit) begin
            cpl_sq_busy_q[g] <= 1'b1;
          end else if (cpl_s1_hit || cpl_s2_hit) begin
            cpl_sq_busy_q[g] <= 1'b0;
          end

          if (cpl_wake) begin
            cpl_sq_wait_q[g] <= 1'b0;
          end else if (cpl_wait_hit) begin
            cpl_sq_wait_q[g] <= 1'b1;
          end

          if (cpl_ready_hit) begin
            cpl_sq_ready_q[g] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Per-CQ flags
  // ----------------------------------------------------------------------------
  generate
    for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_cq
      wire cpl_create = qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_CQ) && (qctx_evt_qid == g);
      wire cpl_db_hit = cpl_db_fire && (regs_cq_db_qid == g);
      wire cpl_s1_hit = cpl_hold_s1 && (cpl_cqid_s1 == g);
      wire cpl_s2_hit = (cpl_held_s2 || cpl_db_s2) && (cpl_cq_s2 == g);
      wire cpl_wr_hit = cpl_cqrow_wen && (cpl_cq_s2 == g);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cpl_cq_busy_q[g]   <= 1'b0;
          cpl_cq_parked_q[g] <= 1'b0;
          cpl_cq_fresh_q[g]  <= 1'b1;
        end else begin
          if (cpl_db_hit || cpl_s1_hit) begin
            cpl_cq_busy_q[g] <= 1'b1;
          end else if (cpl_s2_hit) begin
            cpl_cq_busy_q[g] <= 1'b0;
          end

          if (cpl_create) begin
            cpl_cq_parked_q[g] <= 1'b0;
          end else if (cpl_park_s2 && (cpl_cq_s2 == g)) begin
            cpl_cq_parked_q[g] <= 1'b1;
          end else if (cpl_db_set_s2 && (cpl_cq_s2 == g)) begin
            cpl_cq_parked_q[g] <= 1'b0;
          end

          if (cpl_create) begin
            cpl_cq_fresh_q[g] <= 1'b1;
          end else if (cpl_wr_hit) begin
            cpl_cq_fresh_q[g] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Record count and idle
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_rec_count_q <= {CNT_W{1'b0}};
    end else begin
      if (cpl_link_fire && !cpl_out_pop) begin
        cpl_rec_count_q <= cpl_rec_count_q + 1'b1;
      end else if (!cpl_link_fire && cpl_out_pop) begin
        cpl_rec_count_q <= cpl_rec_count_q - 1'b1;
      end
    end
  end

  assign cpl_idle = (cpl_rec_count_q == {CNT_W{1'b0}}) && !cpl_valid_s1 && !cpl_valid_s2 &&
                    !cpl_out_valid && !cpl_free_valid_q && !cpl_irq_valid;

endmodule
