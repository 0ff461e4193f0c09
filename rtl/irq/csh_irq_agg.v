// ============================================================================
// csh_irq_agg.v
// Per-CQ interrupt aggregation and message tokens
// ============================================================================
module csh_irq_agg (
  clk,
  rst_n,
  cpl_irq_valid,
  cpl_irq_ready,
  cpl_irq_cqid,
  irq_qrd_valid,
  irq_qrd_ready,
  irq_qrd_qid,
  qctx_irq_rd_valid,
  qctx_rd_row,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  fw_agg_tick,
  irq_resend_valid,
  irq_resend_vector,
  irq_resend_take,
  irq_token_valid,
  irq_token_ready,
  irq_token_vector
);

  parameter NUM_QUEUES = 33;

`include "csh_params.vh"
`include "csh_msg.vh"
`include "csh_irq_defs.vh"

  localparam PEND_W = 1 + CSH_QID_W;

  input  wire                   clk;
  input  wire                   rst_n;
  input  wire                   cpl_irq_valid;
  output wire                   cpl_irq_ready;
  input  wire [CSH_QID_W-1:0]   cpl_irq_cqid;
  output wire                   irq_qrd_valid;
  input  wire                   irq_qrd_ready;
  output wire [CSH_QID_W-1:0]   irq_qrd_qid;
  input  wire                   qctx_irq_rd_valid;
  input  wire [CSH_QROW_W-1:0]  qctx_rd_row;
  input  wire                   qctx_evt_valid;
  input  wire [CSH_QOP_W-1:0]   qctx_evt_op;
  input  wire [CSH_QID_W-1:0]   qctx_evt_qid;
  input  wire [CSH_TICK_W-1:0]  fw_agg_tick;
  input  wire                   irq_resend_valid;
  input  wire [CSH_IV_W-1:0]    irq_resend_vector;
  output wire                   irq_resend_take;
  output wire                   irq_token_valid;
  input  wire                   irq_token_ready;
  output wire [CSH_IV_W-1:0]    irq_token_vector;

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  reg                          irq_run_q;
  reg  [CSH_AGG_W-1:0]         irq_count_q [0:NUM_QUEUES-1];
  reg  [CSH_AGG_W-1:0]         irq_timer_q [0:NUM_QUEUES-1];
  reg  [NUM_QUEUES-1:0]        irq_due_q;
  reg                          irq_due_busy_q;
  reg  [CSH_IRQ_TOKEN_CNT_W-1:0] irq_reserved_q;

  reg                          irq_rq_valid_q;
  reg                          irq_rq_kind_q;
  reg  [CSH_QID_W-1:0]         irq_rq_qid_q;

  reg                          irq_valid_s1;
  reg                          irq_kind_s1;
  reg  [CSH_QID_W-1:0]         irq_qid_s1;
  reg  [CSH_IV_W-1:0]          irq_iv_s1;
  reg                          irq_ien_s1;
  reg  [CSH_AGG_W-1:0]         irq_thr_s1;
  reg  [CSH_AGG_W-1:0]         irq_time_s1;
  reg                          irq_cd_s1;

  reg  [CSH_TICK_W-1:0]        irq_tick_set_q;
  reg  [CSH_TICK_W-1:0]        irq_tick_cnt_q;
  reg                          irq_tick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_run_q <= 1'b0;
    end else begin
      irq_run_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Aggregation tick
  // ----------------------------------------------------------------------------
  wire irq_tick_changed = (fw_agg_tick != irq_tick_set_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_tick_set_q <= {CSH_TICK_W{1'b0}};
      irq_tick_cnt_q <= {CSH_TICK_W{1'b0}};
      irq_tick_q     <= 1'b0;
    end else if (irq_tick_changed) begin
      irq_tick_set_q <= fw_agg_tick;
      irq_tick_cnt_q <= fw_agg_tick;
      irq_tick_q     <= 1'b0;
    end else if (irq_tick_cnt_q <= {{(CSH_TICK_W - 1) {1'b0}}, 1'b1}) begin
      irq_tick_cnt_q <= irq_tick_set_q;
      irq_tick_q     <= irq_tick_cnt_q[0];
    end else begin
      irq_tick_cnt_q <= irq_tick_cnt_q - 1'b1;
      irq_tick_q     <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Token FIFO and credits
  // ----------------------------------------------------------------------------
  // Each row read in flight holds one FIFO entry, because its answer cannot be
  // stalled.
  wire                           irq_token_push;
  wire [CSH_IV_W-1:0]            irq_token_push_vector;
  wire                           irq_token_in_ready;
  wire [CSH_IRQ_TOKEN_CNT_W-1:0] irq_token_count;

  csh_fifo #(
    .WIDTH (CSH_IV_W),
    .DEPTH (CSH_IRQ_TOKEN_DEPTH)
  ) u_token_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (irq_token_push),
    .in_ready   (irq_token_in_ready),
    .in_data    (irq_token_push_vector),
    .out_valid  (irq_token_valid),
    .out_ready  (irq_token_ready),
    .out_data   (irq_token_vector),
    .fifo_count (irq_token_count)
  );

  wire [CSH_IRQ_TOKEN_CNT_W:0] irq_credit_used = irq_reserved_q + irq_token_count;
  wire                         irq_credit_ok   = (irq_credit_used < CSH_IRQ_TOKEN_DEPTH);

  // ----------------------------------------------------------------------------
  // Row request
  // ----------------------------------------------------------------------------
  wire                  irq_due_found;
  wire [NUM_QUEUES-1:0] irq_due_onehot;
  wire [CSH_QID_W-1:0]  irq_due_index;

  csh_ffs #(
    .WIDTH (NUM_QUEUES)
  ) u_due_ffs (
    .ffs_in     (irq_due_q),
    .ffs_found  (irq_due_found),
    .ffs_onehot (irq_due_onehot),
    .ffs_index  (irq_due_index)
  );

  wire irq_rq_fire  = irq_rq_valid_q && irq_qrd_ready;
  wire irq_rq_free  = !irq_rq_valid_q || irq_rq_fire;
  wire irq_rq_open  = irq_run_q && irq_rq_free && irq_credit_ok;
  wire irq_due_sel  = irq_due_found && !irq_due_busy_q;
  wire irq_rq_load  = irq_rq_open && (irq_due_sel || cpl_irq_valid);

  assign cpl_irq_ready = irq_rq_open && !irq_due_sel;
  assign irq_qrd_valid = irq_rq_valid_q;
  assign irq_qrd_qid   = irq_rq_qid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_rq_valid_q <= 1'b0;
      irq_rq_kind_q  <= CSH_IRQ_KIND_NOTIFY;
      irq_rq_qid_q   <= {CSH_QID_W{1'b0}};
    end else if (irq_rq_load) begin
      irq_rq_valid_q <= 1'b1;
      irq_rq_kind_q  <= irq_due_sel ? CSH_IRQ_KIND_DUE : CSH_IRQ_KIND_NOTIFY;
      irq_rq_qid_q   <= irq_due_sel ? irq_due_index : cpl_irq_cqid;
    end else if (irq_rq_fire) begin
      irq_rq_valid_q <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Requests in flight
  // ----------------------------------------------------------------------------
  wire              irq_pend_in_ready;
  wire              irq_pend_valid;
  wire [PEND_W-1:0] irq_pend_data;
  wire [2:0]        irq_pend_count;

  csh_fifo #(
    .WIDTH (PEND_W),
    .DEPTH (CSH_IRQ_PEND_DEPTH)
  ) u_pend_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (irq_rq_fire),
    .in_ready   (irq_pend_in_ready),
    .in_data    ({irq_rq_kind_q, irq_rq_qid_q}),
    .out_valid  (irq_pend_valid),
    .out_ready  (qctx_irq_rd_valid),
    .out_data   (irq_pend_data),
    .fifo_count (irq_pend_count)
  );

  // ----------------------------------------------------------------------------
  // Row answer
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_valid_s1 <= 1'b0;
      irq_kind_s1  <= CSH_IRQ_KIND_NOTIFY;
      irq_qid_s1   <= {CSH_QID_W{1'b0}};
      irq_iv_s1    <= {CSH_IV_W{1'b0}};
      irq_ien_s1   <= 1'b0;
      irq_thr_s1   <= {CSH_AGG_W{1'b0}};
      irq_time_s1  <= {CSH_AGG_W{1'b0}};
      irq_cd_s1    <= 1'b0;
    end else begin
      irq_valid_s1 <= qctx_irq_rd_valid;
      if (qctx_irq_rd_valid) begin
        irq_kind_s1 <= irq_pend_data[PEND_W-1];
        irq_qid_s1  <= irq_pend_data[CSH_QID_W-1:0];
        irq_iv_s1   <= qctx_rd_row[CSH_QROW_CQ_IV_LSB+:CSH_IV_W];
        irq_ien_s1  <= qctx_rd_row[CSH_QROW_CQ_IEN_BIT];
        irq_thr_s1  <= qctx_rd_row[CSH_QROW_CQ_THR_LSB+:CSH_QROW_CQ_THR_W];
        irq_time_s1 <= qctx_rd_row[CSH_QROW_CQ_TIME_LSB+:CSH_QROW_CQ_TIME_W];
        irq_cd_s1   <= qctx_rd_row[CSH_QROW_CQ_CD_BIT];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Decision
  // ----------------------------------------------------------------------------
  // The admin CQ, a CQ with CD set and a CQ with TIME 0 signal every entry.
  wire [CSH_AGG_W-1:0] irq_count_s1 = irq_count_q[irq_qid_s1];
  wire                 irq_due_s1   = irq_due_q[irq_qid_s1];
  wire                 irq_plain_s1 = (irq_qid_s1 == {CSH_QID_W{1'b0}}) || irq_cd_s1 ||
                                      (irq_time_s1 == {CSH_AGG_W{1'b0}});
  wire                 irq_notify_s1 = irq_valid_s1 && (irq_kind_s1 == CSH_IRQ_KIND_NOTIFY) &&
                                       irq_ien_s1 && !irq_due_s1;
  wire                 irq_full_s1   = (irq_count_s1 >= irq_thr_s1);
  wire                 irq_send_s1   = irq_notify_s1 && (irq_plain_s1 || irq_full_s1);
  wire                 irq_inc_s1    = irq_notify_s1 && !irq_plain_s1 && !irq_full_s1;
  wire                 irq_done_s1   = irq_valid_s1 && (irq_kind_s1 == CSH_IRQ_KIND_DUE);
  wire                 irq_fire_s1   = irq_done_s1 && irq_due_s1 && irq_ien_s1;

  assign irq_token_push        = irq_send_s1 || irq_fire_s1 || irq_resend_take;
  assign irq_token_push_vector = irq_resend_take ? irq_resend_vector : irq_iv_s1;

  // Resent vectors take the FIFO only in a cycle without a row answer or a new
  // reservation, so they never use a reserved entry.
  assign irq_resend_take = irq_run_q && irq_resend_valid && !irq_send_s1 && !irq_fire_s1 &&
                           !irq_rq_load && irq_credit_ok;

  // ----------------------------------------------------------------------------
  // Reservations and the due request
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_reserved_q <= {CSH_IRQ_TOKEN_CNT_W{1'b0}};
      irq_due_busy_q <= 1'b0;
    end else begin
      if (irq_rq_load && !irq_valid_s1) begin
        irq_reserved_q <= irq_reserved_q + 1'b1;
      end else if (!irq_rq_load && irq_valid_s1) begin
        irq_reserved_q <= irq_reserved_q - 1'b1;
      end

      if (irq_rq_load && irq_due_sel) begin
        irq_due_busy_q <= 1'b1;
      end else if (irq_done_s1) begin
        irq_due_busy_q <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Per-CQ count, timer and due bit
  // ----------------------------------------------------------------------------
  wire irq_evt_all = qctx_evt_valid && (qctx_evt_op == CSH_QOP_INVALIDATE);
  wire irq_evt_one = qctx_evt_valid && ((qctx_evt_op == CSH_QOP_CREATE_CQ) ||
                                        (qctx_evt_op == CSH_QOP_DELETE_CQ));

  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_cq
      wire irq_hit    = (irq_qid_s1 == q);
      wire irq_armed  = (irq_count_q[q] != {CSH_AGG_W{1'b0}});
      wire irq_expire = irq_tick_q && irq_armed && !irq_due_q[q] &&
                        (irq_timer_q[q] <= {{(CSH_AGG_W - 1) {1'b0}}, 1'b1});
      wire irq_clear  = irq_evt_all || (irq_evt_one && (qctx_evt_qid == q));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          irq_count_q[q] <= {CSH_AGG_W{1'b0}};
          irq_timer_q[q] <= {CSH_AGG_W{1'b0}};
          irq_due_q[q]   <= 1'b0;
        end else if (irq_clear) begin
          irq_count_q[q] <= {CSH_AGG_W{1'b0}};
          irq_due_q[q]   <= 1'b0;
        end else begin
          if (irq_hit && irq_done_s1) begin
            irq_due_q[q] <= 1'b0;
          end

          if (irq_hit && irq_send_s1) begin
            irq_count_q[q] <= {CSH_AGG_W{1'b0}};
          end else if (irq_expire) begin
            irq_count_q[q] <= {CSH_AGG_W{1'b0}};
            irq_due_q[q]   <= 1'b1;
          end else if (irq_hit && irq_inc_s1) begin
            irq_count_q[q] <= irq_count_q[q] + 1'b1;
            if (!irq_armed) begin
              irq_timer_q[q] <= irq_time_s1;
            end else if (irq_tick_q) begin
              irq_timer_q[q] <= irq_timer_q[q] - 1'b1;
            end
          end else if (irq_tick_q && irq_armed) begin
            irq_timer_q[q] <= irq_timer_q[q] - 1'b1;
          end
        end
      end
    end
  endgenerate

endmodule
