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
  cpl_cqe_valid,
  cpl_cqe_ready,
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
  `include "csh_ram_shapes.vh"
  `include "csh_irq_defs.vh"

  localparam PEND_W = 1 + CSH_QID_W;
  localparam TOKEN_W = 1 + CSH_QID_W + CSH_IV_W;
  localparam SEQ_W = CSH_IRQ_SEQ_W;
  localparam DL_W = CSH_IRQ_DEADLINE_W;
  localparam [CSH_QID_W-1:0] LAST_QID = NUM_QUEUES - 1;

  input wire clk;
  input wire rst_n;
  input wire cpl_irq_valid;
  output wire cpl_irq_ready;
  input wire [CSH_QID_W-1:0] cpl_irq_cqid;
  input wire cpl_cqe_valid;
  input wire cpl_cqe_ready;
  output wire irq_qrd_valid;
  input wire irq_qrd_ready;
  output wire [CSH_QID_W-1:0] irq_qrd_qid;
  input wire qctx_irq_rd_valid;
  input wire [CSH_QROW_W-1:0] qctx_rd_row;
  input wire qctx_evt_valid;
  input wire [CSH_QOP_W-1:0] qctx_evt_op;
  input wire [CSH_QID_W-1:0] qctx_evt_qid;
  input wire [CSH_TICK_W-1:0] fw_agg_tick;
  input wire irq_resend_valid;
  input wire [CSH_IV_W-1:0] irq_resend_vector;
  output wire irq_resend_take;
  output wire irq_token_valid;
  input wire irq_token_ready;
  output wire [CSH_IV_W-1:0] irq_token_vector;

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  reg                           irq_run_q;
  reg [         NUM_QUEUES-1:0] irq_armed_q;
  reg [         NUM_QUEUES-1:0] irq_due_q;
  reg [         NUM_QUEUES-1:0] irq_cover_q;
  reg [         NUM_QUEUES-1:0] irq_queued_q;
  reg [   NUM_QUEUES*SEQ_W-1:0] irq_mark_q;
  reg [              SEQ_W-1:0] irq_entry_seq_q;
  reg [              SEQ_W-1:0] irq_answer_seq_q;
  reg                           irq_due_busy_q;
  reg [CSH_IRQ_TOKEN_CNT_W-1:0] irq_reserved_q;

  reg                           irq_rq_valid_q;
  reg                           irq_rq_kind_q;
  reg [          CSH_QID_W-1:0] irq_rq_qid_q;

  reg                           irq_valid_s1;
  reg                           irq_kind_s1;
  reg [          CSH_QID_W-1:0] irq_qid_s1;
  reg [           CSH_IV_W-1:0] irq_iv_s1;
  reg                           irq_ien_s1;
  reg [          CSH_AGG_W-1:0] irq_thr_s1;
  reg [          CSH_AGG_W-1:0] irq_time_s1;
  reg                           irq_cd_s1;

  reg [         CSH_TICK_W-1:0] irq_tick_set_q;
  reg [         CSH_TICK_W-1:0] irq_tick_cnt_q;
  reg                           irq_tick_q;
  reg [               DL_W-1:0] irq_now_q;

  reg [          CSH_QID_W-1:0] irq_sweep_qid_q;
  reg                           irq_sweep_valid_s1;
  reg [          CSH_QID_W-1:0] irq_sweep_qid_s1;

  reg                           irq_fwd_valid_q;
  reg [          CSH_QID_W-1:0] irq_fwd_qid_q;
  reg [          CSH_AGG_W-1:0] irq_fwd_count_q;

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

  // Tick count, the time base of the deadlines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_now_q <= {DL_W{1'b0}};
    end else if (irq_tick_q) begin
      irq_now_q <= irq_now_q + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Token FIFO and credits
  // ----------------------------------------------------------------------------
  // Each row read in flight holds one FIFO entry, because its answer cannot be
  // stalled.
  wire                           irq_token_push;
  wire [            TOKEN_W-1:0] irq_token_push_data;
  wire                           irq_token_in_ready;
  wire [CSH_IRQ_TOKEN_CNT_W-1:0] irq_token_count;
  wire [            TOKEN_W-1:0] irq_token_head;
  wire                           irq_token_timed;
  wire [          CSH_QID_W-1:0] irq_token_qid;

  csh_fifo #(
    .WIDTH(TOKEN_W),
    .DEPTH(CSH_IRQ_TOKEN_DEPTH)
  ) u_token_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (irq_token_push),
    .in_ready  (irq_token_in_ready),
    .in_data   (irq_token_push_data),
    .out_valid (irq_token_valid),
    .out_ready (irq_token_ready),
    .out_data  (irq_token_head),
    .fifo_count(irq_token_count)
  );

  // A timed token carries its CQ, so that its entry into the host write queue
  // can be marked against the CQ entries queued ahead of it.
  assign {irq_token_timed, irq_token_qid, irq_token_vector} = irq_token_head;

  wire                         irq_token_take = irq_token_valid && irq_token_ready;

  wire [CSH_IRQ_TOKEN_CNT_W:0] irq_credit_used = irq_reserved_q + irq_token_count;
  wire                         irq_credit_ok = (irq_credit_used < CSH_IRQ_TOKEN_DEPTH);

  // ----------------------------------------------------------------------------
  // Row request
  // ----------------------------------------------------------------------------
  wire                         irq_due_found;
  wire [       NUM_QUEUES-1:0] irq_due_onehot;
  wire [        CSH_QID_W-1:0] irq_due_index;

  csh_ffs #(
    .WIDTH(NUM_QUEUES)
  ) u_due_ffs (
    .ffs_in    (irq_due_q),
    .ffs_found (irq_due_found),
    .ffs_onehot(irq_due_onehot),
    .ffs_index (irq_due_index)
  );

  wire irq_rq_fire = irq_rq_valid_q && irq_qrd_ready;
  wire irq_rq_free = !irq_rq_valid_q || irq_rq_fire;
  wire irq_rq_open = irq_run_q && irq_rq_free && irq_credit_ok;
  wire irq_due_sel = irq_due_found && !irq_due_busy_q;
  wire irq_rq_load = irq_rq_open && (irq_due_sel || cpl_irq_valid);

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
  wire [       2:0] irq_pend_count;

  csh_fifo #(
    .WIDTH(PEND_W),
    .DEPTH(CSH_IRQ_PEND_DEPTH)
  ) u_pend_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (irq_rq_fire),
    .in_ready  (irq_pend_in_ready),
    .in_data   ({irq_rq_kind_q, irq_rq_qid_q}),
    .out_valid (irq_pend_valid),
    .out_ready (qctx_irq_rd_valid),
    .out_data  (irq_pend_data),
    .fifo_count(irq_pend_count)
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
  // Count rows
  // ----------------------------------------------------------------------------
  // The count of a CQ is valid only while its armed bit is set, so clearing a
  // CQ touches flops alone and the rows need no reset.
  wire [CSH_QID_W-1:0] irq_pend_qid = irq_pend_data[CSH_QID_W-1:0];
  wire [CSH_AGG_W-1:0] irq_count_rdata;
  wire                 irq_count_wen;
  wire [CSH_AGG_W-1:0] irq_count_wdata;

  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_AGG_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_count_ram (
    .clk      (clk),
    .ram_ren  (qctx_irq_rd_valid),
    .ram_raddr(irq_pend_qid),
    .ram_rdata(irq_count_rdata),
    .ram_wen  (irq_count_wen),
    .ram_waddr(irq_qid_s1),
    .ram_wdata(irq_count_wdata),
    .ram_wmask({CSH_AGG_W{1'b1}})
  );

  // A row written in the cycle it was read comes from the forward register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_fwd_valid_q <= 1'b0;
      irq_fwd_qid_q   <= {CSH_QID_W{1'b0}};
      irq_fwd_count_q <= {CSH_AGG_W{1'b0}};
    end else begin
      irq_fwd_valid_q <= irq_count_wen;
      if (irq_count_wen) begin
        irq_fwd_qid_q   <= irq_qid_s1;
        irq_fwd_count_q <= irq_count_wdata;
      end
    end
  end

  wire irq_fwd_hit_s1 = irq_fwd_valid_q && (irq_fwd_qid_q == irq_qid_s1);

  // ----------------------------------------------------------------------------
  // Decision
  // ----------------------------------------------------------------------------
  // The admin CQ, a CQ with CD set and a CQ with TIME 0 signal every entry.
  // An entry of a CQ whose timed message is requested, or is queued behind
  // it, is signalled by that message and decides nothing.
  wire irq_armed_s1 = irq_armed_q[irq_qid_s1];
  wire [CSH_AGG_W-1:0] irq_row_count_s1 = irq_fwd_hit_s1 ? irq_fwd_count_q : irq_count_rdata;
  wire [CSH_AGG_W-1:0] irq_count_s1 = irq_armed_s1 ? irq_row_count_s1 : {CSH_AGG_W{1'b0}};
  wire irq_due_s1 = irq_due_q[irq_qid_s1];
  wire irq_covered_s1 = irq_due_s1 || irq_cover_q[irq_qid_s1];
  wire irq_plain_s1 = (irq_qid_s1 == {CSH_QID_W{1'b0}}) || irq_cd_s1 || (irq_time_s1 == {CSH_AGG_W{1'b0}});
  wire irq_notify_s1 = irq_valid_s1 && (irq_kind_s1 == CSH_IRQ_KIND_NOTIFY) && irq_ien_s1 && !irq_covered_s1;
  wire irq_full_s1 = (irq_count_s1 >= irq_thr_s1);
  wire irq_send_s1 = irq_notify_s1 && (irq_plain_s1 || irq_full_s1);
  wire irq_inc_s1 = irq_notify_s1 && !irq_plain_s1 && !irq_full_s1;
  wire irq_arm_s1 = irq_inc_s1 && !irq_armed_s1;
  wire irq_done_s1 = irq_valid_s1 && (irq_kind_s1 == CSH_IRQ_KIND_DUE);
  wire irq_fire_s1 = irq_done_s1 && irq_due_s1 && irq_ien_s1;
  wire irq_answer_s1 = irq_valid_s1 && (irq_kind_s1 == CSH_IRQ_KIND_NOTIFY);

  assign irq_count_wen = irq_inc_s1;
  assign irq_count_wdata = irq_count_s1 + 1'b1;

  assign irq_token_push = irq_send_s1 || irq_fire_s1 || irq_resend_take;
  assign irq_token_push_data = irq_resend_take ? {1'b0, {CSH_QID_W{1'b0}}, irq_resend_vector} :
                                                 {irq_fire_s1, irq_qid_s1, irq_iv_s1};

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
  // Deadline rows
  // ----------------------------------------------------------------------------
  // A tick in the arming cycle is not counted, so the deadline starts from the
  // tick count after this cycle.
  wire [DL_W-1:0] irq_now_next = irq_now_q + {{(DL_W - 1) {1'b0}}, irq_tick_q};
  wire [DL_W-1:0] irq_deadline_wdata = irq_now_next + {{(DL_W - CSH_AGG_W) {1'b0}}, irq_time_s1};
  wire [DL_W-1:0] irq_deadline_rdata;
  wire            irq_sweep_ren = irq_armed_q[irq_sweep_qid_q];

  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(DL_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_deadline_ram (
    .clk      (clk),
    .ram_ren  (irq_sweep_ren),
    .ram_raddr(irq_sweep_qid_q),
    .ram_rdata(irq_deadline_rdata),
    .ram_wen  (irq_arm_s1),
    .ram_waddr(irq_qid_s1),
    .ram_wdata(irq_deadline_wdata),
    .ram_wmask({DL_W{1'b1}})
  );

  // ----------------------------------------------------------------------------
  // Sweep
  // ----------------------------------------------------------------------------
  // The pointer steps every cycle and reads the row only of an armed CQ. A CQ
  // armed in the read cycle is skipped until the next pass, because its row is
  // being written then and the read would return the old deadline.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_sweep_qid_q    <= {CSH_QID_W{1'b0}};
      irq_sweep_valid_s1 <= 1'b0;
      irq_sweep_qid_s1   <= {CSH_QID_W{1'b0}};
    end else begin
      irq_sweep_qid_q    <= (irq_sweep_qid_q == LAST_QID) ? {CSH_QID_W{1'b0}} : irq_sweep_qid_q + 1'b1;
      irq_sweep_valid_s1 <= irq_sweep_ren;
      irq_sweep_qid_s1   <= irq_sweep_qid_q;
    end
  end

  // The deadline is reached when the tick count is at or past it, modulo the
  // deadline width. The CQ must still be armed, and a send in the same cycle
  // takes precedence.
  wire [DL_W-1:0] irq_sweep_late = irq_now_q - irq_deadline_rdata;
  wire irq_sweep_hit_s1 = irq_valid_s1 && (irq_qid_s1 == irq_sweep_qid_s1);
  wire            irq_expire_s1    = irq_sweep_valid_s1 && irq_armed_q[irq_sweep_qid_s1] &&
                                     !irq_sweep_late[DL_W-1] &&
                                     !(irq_sweep_hit_s1 && irq_send_s1);

  // ----------------------------------------------------------------------------
  // Entries ahead of a timed token
  // ----------------------------------------------------------------------------
  // Each CQ entry enters the host write queue in the cycle its notification is
  // queued, and notifications are answered in that order. Counting both
  // tells, when a timed token enters the queue, how many answers are still
  // owed to entries ahead of it.
  wire irq_entry_take = cpl_cqe_valid && cpl_cqe_ready;
  wire [SEQ_W-1:0] irq_answer_seq_next = irq_answer_seq_q + {{(SEQ_W - 1) {1'b0}}, irq_answer_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_entry_seq_q  <= {SEQ_W{1'b0}};
      irq_answer_seq_q <= {SEQ_W{1'b0}};
    end else begin
      if (irq_entry_take) begin
        irq_entry_seq_q <= irq_entry_seq_q + 1'b1;
      end
      irq_answer_seq_q <= irq_answer_seq_next;
    end
  end

  // ----------------------------------------------------------------------------
  // Per-CQ armed, due and cover bits
  // ----------------------------------------------------------------------------
  // The cover bit is set by the answer of the due request and held until the
  // token has entered the host write queue and every entry ahead of it has
  // been answered.
  wire irq_evt_all = qctx_evt_valid && (qctx_evt_op == CSH_QOP_INVALIDATE);
  wire irq_evt_one = qctx_evt_valid && ((qctx_evt_op == CSH_QOP_CREATE_CQ) || (qctx_evt_op == CSH_QOP_DELETE_CQ));

  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_cq
      wire irq_hit = (irq_qid_s1 == q);
      wire irq_expire = irq_expire_s1 && (irq_sweep_qid_s1 == q);
      wire irq_clear = irq_evt_all || (irq_evt_one && (qctx_evt_qid == q));
      wire irq_token_hit = irq_token_take && irq_token_timed && (irq_token_qid == q) && irq_cover_q[q];
      wire irq_caught_up = irq_queued_q[q] && (irq_answer_seq_next == irq_mark_q[q*SEQ_W+:SEQ_W]);
      wire irq_owed = (irq_answer_seq_next != irq_entry_seq_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          irq_cover_q[q]             <= 1'b0;
          irq_queued_q[q]            <= 1'b0;
          irq_mark_q[q*SEQ_W+:SEQ_W] <= {SEQ_W{1'b0}};
        end else if (irq_clear) begin
          irq_cover_q[q]  <= 1'b0;
          irq_queued_q[q] <= 1'b0;
        end else if (irq_hit && irq_fire_s1) begin
          irq_cover_q[q]  <= 1'b1;
          irq_queued_q[q] <= 1'b0;
        end else if (irq_token_hit) begin
          irq_cover_q[q]             <= irq_owed;
          irq_queued_q[q]            <= irq_owed;
          irq_mark_q[q*SEQ_W+:SEQ_W] <= irq_entry_seq_q;
        end else if (irq_caught_up) begin
          irq_cover_q[q]  <= 1'b0;
          irq_queued_q[q] <= 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          irq_armed_q[q] <= 1'b0;
          irq_due_q[q]   <= 1'b0;
        end else if (irq_clear) begin
          irq_armed_q[q] <= 1'b0;
          irq_due_q[q]   <= 1'b0;
        end else begin
          if (irq_hit && irq_done_s1) begin
            irq_due_q[q] <= 1'b0;
          end

          if (irq_hit && irq_send_s1) begin
            irq_armed_q[q] <= 1'b0;
          end else if (irq_expire) begin
            irq_armed_q[q] <= 1'b0;
            irq_due_q[q]   <= 1'b1;
          end else if (irq_hit && irq_arm_s1) begin
            irq_armed_q[q] <= 1'b1;
          end
        end
      end
    end
  endgenerate

endmodule
