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
  cpl_cq_tail_flat,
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
  cpl_qrd_ready,
  qctx_cpl_rd_valid,
  qctx_rd_row,
  qctx_cq_valid,
  qctx_sq_deleting,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  qctx_evt_cqid,
  regs_cq_head_flat,
  regs_cq_db_valid,
  regs_cq_db_qid,
  regs_ctrl_stop,
  fetch_sq_head_flat,
  cmd_cpl_valid,
  cmd_cpl_ctx,
  cmd_cpl_sqid,
  cmd_cpl_cid,
  cmd_cpl_status,
  cmd_cpl_dw0,
  cmd_cpl_dw1,
  cpl_cqe_ready,
  cpl_irq_ready
);

`include "csh_params.vh"
`include "csh_nvme_defs.vh"
`include "csh_msg.vh"
`include "csh_ram_shapes.vh"
`include "csh_clog2.vh"
`include "csh_cpl_defs.vh"

  input  wire clk;
  input  wire rst_n;

  output wire cpl_qrd_valid;
  output wire [CSH_QID_W-1:0] cpl_qrd_qid;
  output wire [NUM_QUEUES*CSH_QPTR_W-1:0] cpl_cq_tail_flat;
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

  input  wire cpl_qrd_ready;
  input  wire qctx_cpl_rd_valid;
  input  wire [CSH_QROW_W-1:0] qctx_rd_row;
  input  wire [NUM_QUEUES-1:0] qctx_cq_valid;
  input  wire [NUM_QUEUES-1:0] qctx_sq_deleting;
  input  wire qctx_evt_valid;
  input  wire [CSH_QOP_W-1:0] qctx_evt_op;
  input  wire [CSH_QID_W-1:0] qctx_evt_qid;
  input  wire [CSH_QID_W-1:0] qctx_evt_cqid;
  input  wire [NUM_QUEUES*CSH_QPTR_W-1:0] regs_cq_head_flat;
  input  wire regs_cq_db_valid;
  input  wire [CSH_QID_W-1:0] regs_cq_db_qid;
  input  wire regs_ctrl_stop;
  input  wire [NUM_QUEUES*CSH_QPTR_W-1:0] fetch_sq_head_flat;
  input  wire cmd_cpl_valid;
  input  wire [CSH_CTX_W-1:0] cmd_cpl_ctx;
  input  wire [CSH_QID_W-1:0] cmd_cpl_sqid;
  input  wire [CSH_CID_W-1:0] cmd_cpl_cid;
  input  wire [CSH_STATUS_W-1:0] cmd_cpl_status;
  input  wire [CSH_DW_W-1:0] cmd_cpl_dw0;
  input  wire [CSH_DW_W-1:0] cmd_cpl_dw1;
  input  wire cpl_cqe_ready;
  input  wire cpl_irq_ready;

  localparam REC_AW    = csh_clog2(NUM_CTX);
  localparam REC_SHAPE = (NUM_CTX * CSH_CPL_REC_W <= CSH_FLOP_RAM_MAX_BITS) ?
                         CSH_SHAPE_FLOP : CSH_SHAPE_RAM_256X128;
  localparam CNT_W     = csh_clog2(NUM_CTX + 1);
  localparam BASE_W    = CSH_QROW_CQ_BASE_W;
  localparam SPAN      = CSH_CPL_QID_SPAN;

  localparam [CSH_CPL_IRQ_CNT_W-1:0] IRQ_ROOM = CSH_CPL_IRQ_DEPTH - 2;

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  reg                        cpl_run_q;

  reg  [NUM_QUEUES-1:0]      cpl_list_valid_q;
  reg  [CSH_CTX_W-1:0]       cpl_list_head_q [0:NUM_QUEUES-1];
  reg  [CSH_CTX_W-1:0]       cpl_list_tail_q [0:NUM_QUEUES-1];
  reg  [CSH_QID_W-1:0]       cpl_sq_cq_q     [0:NUM_QUEUES-1];
  reg  [NUM_QUEUES-1:0]      cpl_sq_busy_q;

  reg  [CSH_QPTR_W-1:0]      cpl_cq_tail_q   [0:NUM_QUEUES-1];
  reg  [NUM_QUEUES-1:0]      cpl_cq_phase_q;
  reg  [NUM_QUEUES-1:0]      cpl_cq_busy_q;
  reg  [NUM_QUEUES-1:0]      cpl_cq_recheck_q;
  reg  [NUM_QUEUES-1:0]      cpl_cq_parked_q;

  reg  [CNT_W-1:0]           cpl_rec_count_q;
  reg                        cpl_pick_first_q;

  reg  [CSH_CPL_AP_W-1:0]    cpl_ap_state_q;
  reg  [CSH_CTX_W-1:0]       cpl_ap_tail_q;
  reg  [CSH_CTX_W-1:0]       cpl_ap_new_q;

  reg                        cpl_valid_s2;
  reg  [CSH_QID_W-1:0]       cpl_sq_s2;
  reg  [CSH_QID_W-1:0]       cpl_cq_s2;
  reg  [CSH_CTX_W-1:0]       cpl_ctx_s2;
  reg                        cpl_held_s2;
  reg  [CSH_QPTR_W-1:0]      cpl_tail_s2;
  reg                        cpl_phase_s2;
  reg  [CSH_QPTR_W-1:0]      cpl_head_s2;

  reg                        cpl_valid_s3;
  reg                        cpl_impl_s3;
  reg                        cpl_held_s3;
  reg  [CSH_QID_W-1:0]       cpl_sq_s3;
  reg  [CSH_QID_W-1:0]       cpl_cq_s3;
  reg  [CSH_CTX_W-1:0]       cpl_ctx_s3;
  reg  [CSH_CTX_W-1:0]       cpl_link_s3;
  reg  [CSH_QPTR_W-1:0]      cpl_next_tail_s3;
  reg                        cpl_wrap_s3;
  reg  [CSH_HADDR_W-1:0]     cpl_addr_s3;
  reg  [CSH_CQE_W-1:0]       cpl_data_s3;

  reg                        cpl_free_valid_q;
  reg  [CSH_CTX_W-1:0]       cpl_free_ctx_q;
  reg  [CSH_QID_W-1:0]       cpl_free_sqid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_run_q <= 1'b0;
    end else begin
      cpl_run_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Flat vectors
  // ----------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_flat
      assign cpl_cq_tail_flat[g*CSH_QPTR_W+:CSH_QPTR_W] = cpl_cq_tail_q[g];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // CQ attribute copy
  // ----------------------------------------------------------------------------
  wire [NUM_QUEUES-1:0]      cpl_attr_ok;
  wire                       cpl_attr_ren;
  wire [CSH_QID_W-1:0]       cpl_attr_raddr;
  wire [CSH_CPL_ATTR_W-1:0]  cpl_attr_rdata;

  csh_cpl_attr #(
    .NUM_QUEUES (NUM_QUEUES)
  ) u_attr (
    .clk               (clk),
    .rst_n             (rst_n),
    .qctx_evt_valid    (qctx_evt_valid),
    .qctx_evt_op       (qctx_evt_op),
    .qctx_evt_qid      (qctx_evt_qid),
    .cpl_qrd_valid     (cpl_qrd_valid),
    .cpl_qrd_ready     (cpl_qrd_ready),
    .cpl_qrd_qid       (cpl_qrd_qid),
    .qctx_cpl_rd_valid (qctx_cpl_rd_valid),
    .qctx_rd_row       (qctx_rd_row),
    .cpl_attr_ren      (cpl_attr_ren),
    .cpl_attr_raddr    (cpl_attr_raddr),
    .cpl_attr_rdata    (cpl_attr_rdata),
    .cpl_attr_ok       (cpl_attr_ok)
  );

  // ----------------------------------------------------------------------------
  // Interrupt notifications
  // ----------------------------------------------------------------------------
  wire                         cpl_irq_push;
  wire                         cpl_irq_in_ready;
  wire [CSH_CPL_IRQ_CNT_W-1:0] cpl_irq_count;

  csh_fifo #(
    .WIDTH (CSH_QID_W),
    .DEPTH (CSH_CPL_IRQ_DEPTH)
  ) u_irq_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (cpl_irq_push),
    .in_ready   (cpl_irq_in_ready),
    .in_data    (cpl_cq_s3),
    .out_valid  (cpl_irq_valid),
    .out_ready  (cpl_irq_ready),
    .out_data   (cpl_irq_cqid),
    .fifo_count (cpl_irq_count)
  );

  // ----------------------------------------------------------------------------
  // Claim stage completion
  // ----------------------------------------------------------------------------
  wire cpl_done_s3  = cpl_valid_s3 && (cpl_impl_s3 || cpl_cqe_ready);
  wire cpl_post_s3  = cpl_done_s3 && !cpl_impl_s3;

  assign cpl_irq_push  = cpl_post_s3;
  assign cpl_cqe_valid = cpl_valid_s3 && !cpl_impl_s3;
  assign cpl_cqe_addr  = cpl_addr_s3;
  assign cpl_cqe_data  = cpl_data_s3;

  // ----------------------------------------------------------------------------
  // Scheduler
  // ----------------------------------------------------------------------------
  // An SQ that is deleting, or any SQ while the controller stops, drains
  // without CQ space and without the CQ busy bit.
  wire [SPAN-1:0]       cpl_cq_open = {{(SPAN - NUM_QUEUES) {1'b0}},
                                       ~cpl_cq_busy_q & ~cpl_cq_parked_q & cpl_attr_ok &
                                       qctx_cq_valid};
  wire [NUM_QUEUES-1:0] cpl_sq_impl = qctx_sq_deleting | {NUM_QUEUES{regs_ctrl_stop}};
  wire [NUM_QUEUES-1:0] cpl_elig;

  generate
    for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_elig
      assign cpl_elig[g] = cpl_list_valid_q[g] && !cpl_sq_busy_q[g] &&
                           (cpl_sq_impl[g] || cpl_cq_open[cpl_sq_cq_q[g]]);
    end
  endgenerate

  wire cpl_ap_idle  = (cpl_ap_state_q == CSH_CPL_AP_IDLE);
  wire cpl_pick_any = |cpl_elig;

  // The pipeline takes a pick only when S2 is empty and S3 drains this cycle,
  // so a record never waits in S2 and the RAM data is used as it arrives.
  wire cpl_pick_room = cpl_run_q && cpl_ap_idle && !cpl_valid_s2 &&
                       (!cpl_valid_s3 || cpl_done_s3) && (cpl_irq_count <= IRQ_ROOM);
  wire cpl_pick_want = cpl_pick_room && cpl_pick_any;

  wire cpl_ap_take;
  wire cpl_pick_fire = cpl_pick_want && !cpl_ap_take;

  wire [NUM_QUEUES-1:0] cpl_grant;

  csh_rr_arb #(
    .NUM (NUM_QUEUES)
  ) u_pick_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .arb_req    (cpl_elig),
    .arb_grant  (cpl_grant),
    .arb_accept (cpl_pick_fire)
  );

  reg [CSH_QID_W-1:0] cpl_pick_sq;
  integer             pick_bit;

  always @(*) begin
    cpl_pick_sq = {CSH_QID_W{1'b0}};
    for (pick_bit = 0; pick_bit < NUM_QUEUES; pick_bit = pick_bit + 1) begin
      if (cpl_grant[pick_bit]) begin
        cpl_pick_sq = cpl_pick_sq | pick_bit[CSH_QID_W-1:0];
      end
    end
  end

  wire [CSH_QID_W-1:0]  cpl_pick_cq   = cpl_sq_cq_q[cpl_pick_sq];
  wire [CSH_CTX_W-1:0]  cpl_pick_ctx  = cpl_list_head_q[cpl_pick_sq];
  wire                  cpl_pick_held = !cpl_sq_impl[cpl_pick_sq];
  wire                  cpl_pick_hold = cpl_pick_fire && cpl_pick_held;

  assign cpl_attr_ren   = cpl_pick_fire;
  assign cpl_attr_raddr = cpl_pick_cq;

  // ----------------------------------------------------------------------------
  // Record append
  // ----------------------------------------------------------------------------
  // A record is not linked onto a list whose head is in the claim pipeline,
  // because the pop uses the link read at the pick. No pick starts while a link
  // is being written, for the same reason. A pick that lost the record port to
  // an append wins it in the next cycle.
  assign cmd_cpl_ready = cpl_run_q && cpl_ap_idle && !cpl_sq_busy_q[cmd_cpl_sqid] &&
                         !cpl_pick_first_q;
  assign cpl_ap_take   = cmd_cpl_valid && cmd_cpl_ready;

  wire cpl_ap_join = cpl_list_valid_q[cmd_cpl_sqid];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_ap_state_q   <= CSH_CPL_AP_IDLE;
      cpl_ap_tail_q    <= {CSH_CTX_W{1'b0}};
      cpl_ap_new_q     <= {CSH_CTX_W{1'b0}};
      cpl_pick_first_q <= 1'b0;
    end else begin
      case (cpl_ap_state_q)
        CSH_CPL_AP_IDLE: begin
          if (cpl_ap_take && cpl_ap_join) begin
            cpl_ap_state_q <= CSH_CPL_AP_READ;
            cpl_ap_tail_q  <= cpl_list_tail_q[cmd_cpl_sqid];
            cpl_ap_new_q   <= cmd_cpl_ctx;
          end
        end
        CSH_CPL_AP_READ: begin
          cpl_ap_state_q <= CSH_CPL_AP_LINK;
        end
        default: begin
          cpl_ap_state_q <= CSH_CPL_AP_IDLE;
        end
      endcase

      if (cpl_pick_fire || !cpl_pick_any) begin
        cpl_pick_first_q <= 1'b0;
      end else if (cpl_pick_want && cpl_ap_take) begin
        cpl_pick_first_q <= 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Record RAM
  // ----------------------------------------------------------------------------
  wire [CSH_CPL_REC_W-1:0] cpl_rec_rdata;
  reg  [CSH_CPL_REC_W-1:0] cpl_rec_wdata;
  reg                      cpl_rec_ce;
  reg                      cpl_rec_we;
  reg  [CSH_CTX_W-1:0]     cpl_rec_addr;

  always @(*) begin
    cpl_rec_ce    = 1'b0;
    cpl_rec_we    = 1'b0;
    cpl_rec_addr  = cpl_pick_ctx;
    cpl_rec_wdata = cpl_rec_rdata;
    cpl_rec_wdata[CSH_CPL_REC_NEXT_LSB+:CSH_CTX_W] = cpl_ap_new_q;

    case (cpl_ap_state_q)
      CSH_CPL_AP_READ: begin
        cpl_rec_ce   = 1'b1;
        cpl_rec_addr = cpl_ap_tail_q;
      end
      CSH_CPL_AP_LINK: begin
        cpl_rec_ce   = 1'b1;
        cpl_rec_we   = 1'b1;
        cpl_rec_addr = cpl_ap_tail_q;
      end
      default: begin
        if (cpl_ap_take) begin
          cpl_rec_ce   = 1'b1;
          cpl_rec_we   = 1'b1;
          cpl_rec_addr = cmd_cpl_ctx;
          cpl_rec_wdata[CSH_CPL_REC_DW0_LSB+:CSH_DW_W]          = cmd_cpl_dw0;
          cpl_rec_wdata[CSH_CPL_REC_DW1_LSB+:CSH_DW_W]          = cmd_cpl_dw1;
          cpl_rec_wdata[CSH_CPL_REC_CID_LSB+:CSH_CID_W]         = cmd_cpl_cid;
          cpl_rec_wdata[CSH_CPL_REC_STATUS_LSB+:CSH_STATUS_W]   = cmd_cpl_status;
          cpl_rec_wdata[CSH_CPL_REC_SQID_LSB+:CSH_QID_W]        = cmd_cpl_sqid;
          cpl_rec_wdata[CSH_CPL_REC_NEXT_LSB+:CSH_CTX_W]        = {CSH_CTX_W{1'b0}};
        end else if (cpl_pick_fire) begin
          cpl_rec_ce = 1'b1;
        end
      end
    endcase
  end

  csh_ram_sp #(
    .DEPTH (NUM_CTX),
    .WIDTH (CSH_CPL_REC_W),
    .SHAPE (REC_SHAPE)
  ) u_rec (
    .clk       (clk),
    .ram_ce    (cpl_rec_ce),
    .ram_we    (cpl_rec_we),
    .ram_addr  (cpl_rec_addr[REC_AW-1:0]),
    .ram_wdata (cpl_rec_wdata),
    .ram_rdata (cpl_rec_rdata)
  );

  // ----------------------------------------------------------------------------
  // S1 to S2
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_s2 <= 1'b0;
      cpl_sq_s2    <= {CSH_QID_W{1'b0}};
      cpl_cq_s2    <= {CSH_QID_W{1'b0}};
      cpl_ctx_s2   <= {CSH_CTX_W{1'b0}};
      cpl_held_s2  <= 1'b0;
      cpl_tail_s2  <= {CSH_QPTR_W{1'b0}};
      cpl_phase_s2 <= 1'b0;
      cpl_head_s2  <= {CSH_QPTR_W{1'b0}};
    end else begin
      cpl_valid_s2 <= cpl_pick_fire;
      if (cpl_pick_fire) begin
        cpl_sq_s2    <= cpl_pick_sq;
        cpl_cq_s2    <= cpl_pick_cq;
        cpl_ctx_s2   <= cpl_pick_ctx;
        cpl_held_s2  <= cpl_pick_held;
        cpl_tail_s2  <= cpl_cq_tail_q[cpl_pick_cq];
        cpl_phase_s2 <= cpl_cq_phase_q[cpl_pick_cq];
        cpl_head_s2  <= regs_cq_head_flat[cpl_pick_cq*CSH_QPTR_W+:CSH_QPTR_W];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // S2 full check
  // ----------------------------------------------------------------------------
  wire [BASE_W-1:0]     cpl_base_s2 = cpl_attr_rdata[CSH_CPL_ATTR_BASE_LSB+:BASE_W];
  wire [CSH_QPTR_W-1:0] cpl_size_s2 = cpl_attr_rdata[CSH_CPL_ATTR_SIZE_LSB+:CSH_QPTR_W];

  wire                  cpl_wrap_s2      = (cpl_tail_s2 == cpl_size_s2);
  wire [CSH_QPTR_W-1:0] cpl_next_tail_s2 = cpl_wrap_s2 ? {CSH_QPTR_W{1'b0}} : cpl_tail_s2 + 1'b1;
  wire                  cpl_full_s2      = (cpl_next_tail_s2 == cpl_head_s2);
  wire                  cpl_impl_s2      = qctx_sq_deleting[cpl_sq_s2] || regs_ctrl_stop;
  wire                  cpl_db_s2        = regs_cq_db_valid && (regs_cq_db_qid == cpl_cq_s2);

  wire cpl_pass_s2   = cpl_valid_s2 && (cpl_impl_s2 || (cpl_held_s2 && !cpl_full_s2));
  wire cpl_retire_s2 = cpl_valid_s2 && !cpl_pass_s2;
  wire cpl_retry_s2  = cpl_retire_s2 && cpl_held_s2 &&
                       (cpl_cq_recheck_q[cpl_cq_s2] || cpl_db_s2);
  wire cpl_park_s2   = cpl_retire_s2 && cpl_held_s2 && !cpl_retry_s2;

  // CQ entry address: the base is 4 KiB aligned, so only the tail bits above
  // the page offset are added to it.
  localparam TAIL_HI_W = CSH_QPTR_W + CSH_CPL_CQE_SHIFT - CSH_CPL_ADDR_OFS_W;

  wire [BASE_W-1:0] cpl_page_s2 = cpl_base_s2 +
                                  {{(BASE_W - TAIL_HI_W) {1'b0}},
                                   cpl_tail_s2[CSH_QPTR_W-1:CSH_QPTR_W-TAIL_HI_W]};

  wire [CSH_CQE_W-1:0] cpl_entry_s2;

  assign cpl_entry_s2[CSH_CQE_DW0_LSB+:CSH_CQE_DW0_W] =
      cpl_rec_rdata[CSH_CPL_REC_DW0_LSB+:CSH_DW_W];
  assign cpl_entry_s2[CSH_CQE_DW1_LSB+:CSH_CQE_DW1_W] =
      cpl_rec_rdata[CSH_CPL_REC_DW1_LSB+:CSH_DW_W];
  assign cpl_entry_s2[CSH_CQE_SQHD_LSB+:CSH_CQE_SQHD_W] =
      {{(CSH_CQE_SQHD_W - CSH_QPTR_W) {1'b0}},
       fetch_sq_head_flat[cpl_sq_s2*CSH_QPTR_W+:CSH_QPTR_W]};
  assign cpl_entry_s2[CSH_CQE_SQID_LSB+:CSH_CQE_SQID_W] =
      {{(CSH_CQE_SQID_W - CSH_QID_W) {1'b0}}, cpl_sq_s2};
  assign cpl_entry_s2[CSH_CQE_CID_LSB+:CSH_CQE_CID_W] =
      cpl_rec_rdata[CSH_CPL_REC_CID_LSB+:CSH_CID_W];
  assign cpl_entry_s2[CSH_CQE_PHASE_LSB] = cpl_phase_s2;
  assign cpl_entry_s2[CSH_CQE_STATUS_LSB+:CSH_CQE_STATUS_W] =
      cpl_rec_rdata[CSH_CPL_REC_STATUS_LSB+:CSH_STATUS_W];

  // ----------------------------------------------------------------------------
  // S2 to S3
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_s3     <= 1'b0;
      cpl_impl_s3      <= 1'b0;
      cpl_held_s3      <= 1'b0;
      cpl_sq_s3        <= {CSH_QID_W{1'b0}};
      cpl_cq_s3        <= {CSH_QID_W{1'b0}};
      cpl_ctx_s3       <= {CSH_CTX_W{1'b0}};
      cpl_link_s3      <= {CSH_CTX_W{1'b0}};
      cpl_next_tail_s3 <= {CSH_QPTR_W{1'b0}};
      cpl_wrap_s3      <= 1'b0;
      cpl_addr_s3      <= {CSH_HADDR_W{1'b0}};
      cpl_data_s3      <= {CSH_CQE_W{1'b0}};
    end else begin
      if (cpl_pass_s2) begin
        cpl_valid_s3     <= 1'b1;
        cpl_impl_s3      <= cpl_impl_s2;
        cpl_held_s3      <= cpl_held_s2;
        cpl_sq_s3        <= cpl_sq_s2;
        cpl_cq_s3        <= cpl_cq_s2;
        cpl_ctx_s3       <= cpl_ctx_s2;
        cpl_link_s3      <= cpl_rec_rdata[CSH_CPL_REC_NEXT_LSB+:CSH_CTX_W];
        cpl_next_tail_s3 <= cpl_next_tail_s2;
        cpl_wrap_s3      <= cpl_wrap_s2;
        cpl_addr_s3      <= {cpl_page_s2,
                             cpl_tail_s2[CSH_QPTR_W-TAIL_HI_W-1:0],
                             {CSH_CPL_CQE_SHIFT{1'b0}}};
        cpl_data_s3      <= cpl_entry_s2;
      end else if (cpl_done_s3) begin
        cpl_valid_s3 <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Per-SQ lists and busy bits
  // ----------------------------------------------------------------------------
  generate
    for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_sq
      wire cpl_ap_hit   = cpl_ap_take && (cmd_cpl_sqid == g);
      wire cpl_pop_hit  = cpl_done_s3 && (cpl_sq_s3 == g);
      wire cpl_pick_hit = cpl_pick_fire && (cpl_pick_sq == g);
      wire cpl_s2_hit   = cpl_retire_s2 && (cpl_sq_s2 == g);
      wire cpl_map_hit  = qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_SQ) &&
                          (qctx_evt_qid == g);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cpl_list_valid_q[g] <= 1'b0;
          cpl_list_head_q[g]  <= {CSH_CTX_W{1'b0}};
          cpl_list_tail_q[g]  <= {CSH_CTX_W{1'b0}};
          cpl_sq_busy_q[g]    <= 1'b0;
          cpl_sq_cq_q[g]      <= {CSH_QID_W{1'b0}};
        end else begin
          if (cpl_ap_hit) begin
            cpl_list_valid_q[g] <= 1'b1;
            cpl_list_tail_q[g]  <= cmd_cpl_ctx;
            if (!cpl_list_valid_q[g]) begin
              cpl_list_head_q[g] <= cmd_cpl_ctx;
            end
          end else if (cpl_pop_hit) begin
            if (cpl_list_head_q[g] == cpl_list_tail_q[g]) begin
              cpl_list_valid_q[g] <= 1'b0;
            end else begin
              cpl_list_head_q[g] <= cpl_link_s3;
            end
          end

          if (cpl_pick_hit) begin
            cpl_sq_busy_q[g] <= 1'b1;
          end else if (cpl_pop_hit || cpl_s2_hit) begin
            cpl_sq_busy_q[g] <= 1'b0;
          end

          if (cpl_map_hit) begin
            cpl_sq_cq_q[g] <= qctx_evt_cqid;
          end
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Per-CQ tail, phase, busy, recheck and park
  // ----------------------------------------------------------------------------
  generate
    for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_cq
      wire cpl_create   = qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_CQ) &&
                          (qctx_evt_qid == g);
      wire cpl_db_hit   = regs_cq_db_valid && (regs_cq_db_qid == g);
      wire cpl_pick_hit = cpl_pick_hold && (cpl_pick_cq == g);
      wire cpl_post_hit = cpl_post_s3 && (cpl_cq_s3 == g);
      wire cpl_free_hit = cpl_done_s3 && cpl_held_s3 && (cpl_cq_s3 == g);
      wire cpl_s2_hit   = (cpl_retry_s2 || cpl_park_s2) && (cpl_cq_s2 == g);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cpl_cq_tail_q[g]    <= {CSH_QPTR_W{1'b0}};
          cpl_cq_phase_q[g]   <= 1'b1;
          cpl_cq_busy_q[g]    <= 1'b0;
          cpl_cq_recheck_q[g] <= 1'b0;
          cpl_cq_parked_q[g]  <= 1'b0;
        end else begin
          if (cpl_create) begin
            cpl_cq_tail_q[g]  <= {CSH_QPTR_W{1'b0}};
            cpl_cq_phase_q[g] <= 1'b1;
          end else if (cpl_post_hit) begin
            cpl_cq_tail_q[g] <= cpl_next_tail_s3;
            if (cpl_wrap_s3) begin
              cpl_cq_phase_q[g] <= !cpl_cq_phase_q[g];
            end
          end

          if (cpl_pick_hit) begin
            cpl_cq_busy_q[g] <= 1'b1;
          end else if (cpl_free_hit || cpl_s2_hit) begin
            cpl_cq_busy_q[g] <= 1'b0;
          end

          // A doorbell in the pick cycle also sets recheck, because the pick
          // may have read the head before the doorbell moved it.
          if (cpl_create) begin
            cpl_cq_recheck_q[g] <= 1'b0;
          end else if (cpl_db_hit && (cpl_cq_busy_q[g] || cpl_pick_hit)) begin
            cpl_cq_recheck_q[g] <= 1'b1;
          end else if (cpl_pick_hit) begin
            cpl_cq_recheck_q[g] <= 1'b0;
          end

          if (cpl_create) begin
            cpl_cq_parked_q[g] <= 1'b0;
          end else if (cpl_park_s2 && (cpl_cq_s2 == g)) begin
            cpl_cq_parked_q[g] <= 1'b1;
          end else if (cpl_db_hit && !cpl_cq_busy_q[g] && !cpl_pick_hit) begin
            cpl_cq_parked_q[g] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Record count and free
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_rec_count_q  <= {CNT_W{1'b0}};
      cpl_free_valid_q <= 1'b0;
      cpl_free_ctx_q   <= {CSH_CTX_W{1'b0}};
      cpl_free_sqid_q  <= {CSH_QID_W{1'b0}};
    end else begin
      if (cpl_ap_take && !cpl_done_s3) begin
        cpl_rec_count_q <= cpl_rec_count_q + 1'b1;
      end else if (!cpl_ap_take && cpl_done_s3) begin
        cpl_rec_count_q <= cpl_rec_count_q - 1'b1;
      end

      cpl_free_valid_q <= cpl_done_s3;
      if (cpl_done_s3) begin
        cpl_free_ctx_q  <= cpl_ctx_s3;
        cpl_free_sqid_q <= cpl_sq_s3;
      end
    end
  end

  assign cpl_free_valid = cpl_free_valid_q;
  assign cpl_free_ctx   = cpl_free_ctx_q;
  assign cpl_free_sqid  = cpl_free_sqid_q;

  assign cpl_idle = (cpl_rec_count_q == {CNT_W{1'b0}}) && !cpl_valid_s2 && !cpl_valid_s3 &&
                    cpl_ap_idle && !cpl_free_valid_q && !cpl_irq_valid;

endmodule
