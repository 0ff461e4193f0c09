// ============================================================================
// csh_fetch.v
// Submission queue fetch arbiter
// ============================================================================

module csh_fetch #(
  parameter NUM_QUEUES = 33,
  parameter NUM_CTX    = 256
) (
  clk,
  rst_n,
  fetch_qrd_valid,
  fetch_qrd_qid,
  fetch_sqt_rd_valid,
  fetch_sqt_rd_qid,
  fetch_sq_idle,
  fetch_idle,
  fetch_fatal,
  fetch_hrd_valid,
  fetch_hrd_addr,
  fetch_hrd_beats,
  fetch_hrd_cookie,
  fetch_cmd_valid,
  fetch_cmd_sqe,
  fetch_cmd_sqid,
  fetch_cmd_seq,
  fetch_cmd_slot,
  fetch_seq_next,
  fetch_qrd_ready,
  qctx_fetch_rd_valid,
  qctx_rd_row,
  qctx_sq_valid,
  qctx_sq_deleting,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  regs_sqt_rd_data,
  regs_sq_db_valid,
  regs_sq_db_qid,
  regs_fetch_enable,
  regs_arb_wrr,
  fetch_hrd_ready,
  dma_fetch_rsp_valid,
  dma_rsp_cookie,
  dma_rsp_beat,
  dma_rsp_data,
  dma_rsp_err,
  dma_rsp_last,
  fw_arb_burst,
  fw_arb_lpw,
  fw_arb_mpw,
  fw_arb_hpw,
  cpl_free_valid,
  cpl_free_ctx,
  cpl_free_sqid,
  fetch_cmd_ready
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_fetch_defs.vh"
  `include "csh_ram_shapes.vh"

  input wire clk;
  input wire rst_n;

  output wire fetch_qrd_valid;
  output wire [CSH_QID_W-1:0] fetch_qrd_qid;
  output wire fetch_sqt_rd_valid;
  output wire [CSH_QID_W-1:0] fetch_sqt_rd_qid;
  output wire [NUM_QUEUES-1:0] fetch_sq_idle;
  output wire fetch_idle;
  output wire fetch_fatal;
  output wire fetch_hrd_valid;
  output wire [CSH_HADDR_W-1:0] fetch_hrd_addr;
  output wire [CSH_RD_BEATS_W-1:0] fetch_hrd_beats;
  output wire [CSH_COOKIE_W-1:0] fetch_hrd_cookie;
  output wire fetch_cmd_valid;
  output wire [CSH_SQE_W-1:0] fetch_cmd_sqe;
  output wire [CSH_QID_W-1:0] fetch_cmd_sqid;
  output wire [CSH_SEQ_W-1:0] fetch_cmd_seq;
  output wire [CSH_QPTR_W-1:0] fetch_cmd_slot;
  output wire [CSH_SEQ_W-1:0] fetch_seq_next;

  input wire fetch_qrd_ready;
  input wire qctx_fetch_rd_valid;
  input wire [CSH_QROW_W-1:0] qctx_rd_row;
  input wire [NUM_QUEUES-1:0] qctx_sq_valid;
  input wire [NUM_QUEUES-1:0] qctx_sq_deleting;
  input wire qctx_evt_valid;
  input wire [CSH_QOP_W-1:0] qctx_evt_op;
  input wire [CSH_QID_W-1:0] qctx_evt_qid;
  input wire [CSH_QPTR_W-1:0] regs_sqt_rd_data;
  input wire regs_sq_db_valid;
  input wire [CSH_QID_W-1:0] regs_sq_db_qid;
  input wire regs_fetch_enable;
  input wire regs_arb_wrr;
  input wire fetch_hrd_ready;
  input wire dma_fetch_rsp_valid;
  input wire [CSH_COOKIE_W-1:0] dma_rsp_cookie;
  input wire [CSH_BEAT_IDX_W-1:0] dma_rsp_beat;
  input wire [CSH_HDATA_W-1:0] dma_rsp_data;
  input wire dma_rsp_err;
  input wire dma_rsp_last;
  input wire [CSH_AB_W-1:0] fw_arb_burst;
  input wire [CSH_WEIGHT_W-1:0] fw_arb_lpw;
  input wire [CSH_WEIGHT_W-1:0] fw_arb_mpw;
  input wire [CSH_WEIGHT_W-1:0] fw_arb_hpw;
  input wire cpl_free_valid;
  input wire [CSH_CTX_W-1:0] cpl_free_ctx;
  input wire [CSH_QID_W-1:0] cpl_free_sqid;
  input wire fetch_cmd_ready;

  // Small formal configurations keep a quarter of the contexts for the admin queue
  localparam CSH_FETCH_RESERVE = (NUM_CTX > 4 * CSH_ADMIN_RESERVE) ? CSH_ADMIN_RESERVE : (NUM_CTX / 4);
  localparam CSH_FETCH_IO_LIMIT = NUM_CTX - CSH_FETCH_RESERVE;

  // ----------------------------------------------------------------------------
  // Per-SQ flags
  // ----------------------------------------------------------------------------
  reg  [          NUM_QUEUES-1:0] fetch_pending_q;
  reg  [          NUM_QUEUES-1:0] fetch_busy_q;
  reg  [          NUM_QUEUES-1:0] fetch_recheck_q;
  reg  [          NUM_QUEUES-1:0] fetch_create_want_q;
  reg  [          NUM_QUEUES-1:0] fetch_owed_q;
  reg  [          NUM_QUEUES-1:0] fetch_urgent_q;
  reg  [          NUM_QUEUES-1:0] fetch_high_q;
  reg  [          NUM_QUEUES-1:0] fetch_medium_q;
  reg  [          NUM_QUEUES-1:0] fetch_low_q;
  reg  [     CSH_FETCH_CNT_W-1:0] fetch_credits_q;
  reg  [     CSH_FETCH_CNT_W-1:0] fetch_io_q;

  wire [          NUM_QUEUES-1:0] fetch_classed = fetch_urgent_q | fetch_high_q | fetch_medium_q | fetch_low_q;

  // ----------------------------------------------------------------------------
  // Row pipeline results
  // ----------------------------------------------------------------------------
  wire [          NUM_QUEUES-1:0] fetch_row_ready;
  wire [          CSH_PRIO_W-1:0] fetch_lookup_cls;
  wire                            fetch_c1_pick_q;
  wire                            fetch_c1_create_q;
  wire [           CSH_QID_W-1:0] fetch_c1_qid_q;
  wire [          CSH_QPTR_W-1:0] fetch_c1_ptr_q;
  wire [       CSH_FETCH_N_W-1:0] fetch_c1_burst_q;
  wire                            fetch_c2_issue;
  wire [       CSH_FETCH_N_W-1:0] fetch_c2_n;
  wire                            fetch_c2_empty;
  wire [      CSH_SQE_SLOT_W-1:0] fetch_c2_slot;
  wire [                     2:0] fetch_hrdq_count;
  wire [           CSH_QID_W-1:0] fetch_r1_qid_q;
  wire                            fetch_r1_zero;

  // ----------------------------------------------------------------------------
  // Arbitration
  // ----------------------------------------------------------------------------
  wire [CSH_FETCH_RING_PTR_W-1:0] fetch_ring_free;
  wire                            fetch_ring_empty;
  reg                             fetch_qrd_valid_q;
  reg  [           CSH_QID_W-1:0] fetch_qrd_qid_q;
  wire [                     2:0] fetch_pickq_count;
  wire                            fetch_pickq_in_ready;
  reg  [    CSH_FETCH_PEND_W-1:0] fetch_pend_q;

  // Every pick between the arbiter and C2 holds one context and one I/O
  // credit, so no pick reaches C2 with nothing left to fetch. A pick that
  // fetched nothing would still have moved the arbiter on and lost its turn.
  // Each pick also holds ring slots for a whole burst at its own burst
  // limit, so the ring never cuts a read. Holding a single slot instead
  // would refill a nearly full ring one entry per read.
  wire [     CSH_FETCH_CNT_W-1:0] fetch_pend_cnt = {{(CSH_FETCH_CNT_W - CSH_FETCH_PEND_W) {1'b0}}, fetch_pend_q};
  wire [     CSH_FETCH_CNT_W-1:0] fetch_io_left = CSH_FETCH_IO_LIMIT[CSH_FETCH_CNT_W-1:0] - fetch_io_q;
  wire [     CSH_FETCH_CNT_W-1:0] fetch_ring_cnt = {{(CSH_FETCH_CNT_W - CSH_FETCH_RING_PTR_W) {1'b0}}, fetch_ring_free};

  wire                            fetch_io_room = (fetch_io_left > fetch_pend_cnt);
  wire                            fetch_ctx_room = (fetch_credits_q > fetch_pend_cnt);
  reg  [       CSH_FETCH_N_W-1:0] fetch_burst_limit;

  always @(*) begin
    case (fw_arb_burst)
      3'd0:    fetch_burst_limit = 4'd1;
      3'd1:    fetch_burst_limit = 4'd2;
      3'd2:    fetch_burst_limit = 4'd4;
      default: fetch_burst_limit = CSH_FETCH_N_MAX;
    endcase
  end

  reg     [CSH_FETCH_CNT_W-1:0] fetch_ring_held_q;
  wire    [CSH_FETCH_CNT_W-1:0] fetch_burst_cnt = {{(CSH_FETCH_CNT_W - CSH_FETCH_N_W) {1'b0}}, fetch_burst_limit};
  wire                          fetch_ring_room = (fetch_ring_cnt >= fetch_ring_held_q + fetch_burst_cnt);

  reg     [     NUM_QUEUES-1:0] fetch_active;
  reg     [     NUM_QUEUES-1:0] fetch_cand;
  integer                       cand_index;

  always @(*) begin
    for (cand_index = 0; cand_index < NUM_QUEUES; cand_index = cand_index + 1) begin
      fetch_active[cand_index] = fetch_row_ready[cand_index] && fetch_pending_q[cand_index] &&
                                 qctx_sq_valid[cand_index] && !qctx_sq_deleting[cand_index] &&
                                 ((cand_index == 0) || fetch_classed[cand_index]);
      fetch_cand[cand_index]   = fetch_active[cand_index] && !fetch_busy_q[cand_index] &&
                                 ((cand_index == 0) || fetch_io_room);
    end
  end

  wire fetch_arb_valid;
  wire [CSH_QID_W-1:0] fetch_arb_qid;
  wire fetch_create_rd_req;
  wire fetch_qrd_free = !fetch_qrd_valid_q || fetch_qrd_ready;
  wire [3:0]           fetch_in_flight = {1'b0, fetch_hrdq_count} + {1'b0, fetch_pickq_count} +
                                         {3'd0, fetch_qrd_valid_q} + {3'd0, fetch_c1_pick_q};
  wire fetch_hrdq_room = (fetch_in_flight < CSH_FETCH_HRDQ_DEPTH[3:0]);
  wire                 fetch_can_pick  = regs_fetch_enable && fetch_ctx_room &&
                                         fetch_ring_room && fetch_qrd_free && fetch_pickq_in_ready &&
                                         !fetch_create_rd_req && fetch_hrdq_room;
  wire fetch_pick = fetch_can_pick && fetch_arb_valid;
  wire fetch_unclassed;

  csh_fetch_arb #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_arb (
    .clk            (clk),
    .rst_n          (rst_n),
    .arb_cand       (fetch_cand),
    .arb_active     (fetch_active),
    .arb_unclassed  (fetch_unclassed),
    .arb_urgent     (fetch_urgent_q),
    .arb_high       (fetch_high_q),
    .arb_medium     (fetch_medium_q),
    .arb_low        (fetch_low_q),
    .arb_wrr        (regs_arb_wrr),
    .arb_hpw        (fw_arb_hpw),
    .arb_mpw        (fw_arb_mpw),
    .arb_lpw        (fw_arb_lpw),
    .arb_used_n     (fetch_c2_n),
    .arb_used_high  (fetch_c2_issue && fetch_high_q[fetch_c1_qid_q]),
    .arb_used_medium(fetch_c2_issue && fetch_medium_q[fetch_c1_qid_q]),
    .arb_used_low   (fetch_c2_issue && fetch_low_q[fetch_c1_qid_q]),
    .arb_pick_valid (fetch_arb_valid),
    .arb_pick_qid   (fetch_arb_qid),
    .arb_pick_accept(fetch_pick)
  );

  // ----------------------------------------------------------------------------
  // Create SQ requests
  // ----------------------------------------------------------------------------
  wire                  fetch_create = qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_SQ);
  wire [ CSH_QID_W-1:0] fetch_create_qid;
  wire [NUM_QUEUES-1:0] fetch_create_onehot;
  wire                  fetch_create_found;

  csh_ffs #(
    .WIDTH(NUM_QUEUES)
  ) u_create_ffs (
    .ffs_in    (fetch_create_want_q),
    .ffs_found (fetch_create_found),
    .ffs_onehot(fetch_create_onehot),
    .ffs_index (fetch_create_qid)
  );

  // A second Create SQ can arrive in the cycle the first one's row read
  // leaves, so the next row read waits until the first has come back.
  assign fetch_create_rd_req = fetch_create_found && fetch_row_ready[fetch_create_qid] &&
                               !fetch_busy_q[fetch_create_qid] && fetch_qrd_free && fetch_pickq_in_ready;

  // ----------------------------------------------------------------------------
  // Queue row read request
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_qrd_valid_q <= 1'b0;
      fetch_qrd_qid_q   <= {CSH_QID_W{1'b0}};
    end else if (fetch_qrd_free) begin
      fetch_qrd_valid_q <= fetch_pick || fetch_create_rd_req;
      if (fetch_create_rd_req) begin
        fetch_qrd_qid_q <= fetch_create_qid;
      end else if (fetch_pick) begin
        fetch_qrd_qid_q <= fetch_arb_qid;
      end
    end
  end

  assign fetch_qrd_valid = fetch_qrd_valid_q;
  assign fetch_qrd_qid   = fetch_qrd_qid_q;

  // Rows come back in request order, so a FIFO of requests names each one
  localparam PICKQ_W = CSH_FETCH_N_W + CSH_QID_W + 1;

  wire fetch_pickq_out_valid;
  wire [PICKQ_W-1:0] fetch_pickq_out_data;
  wire fetch_row_kind = fetch_pickq_out_data[CSH_QID_W];
  wire [CSH_QID_W-1:0] fetch_row_qid = fetch_pickq_out_data[CSH_QID_W-1:0];
  wire [CSH_FETCH_N_W-1:0] fetch_row_burst = fetch_pickq_out_data[CSH_QID_W+1+:CSH_FETCH_N_W];

  wire [PICKQ_W-1:0] fetch_pickq_in_data = {
    fetch_burst_limit,
    fetch_create_rd_req ? {CSH_FETCH_RD_CREATE, fetch_create_qid} : {CSH_FETCH_RD_PICK, fetch_arb_qid}
  };

  csh_fifo #(
    .WIDTH(PICKQ_W),
    .DEPTH(CSH_FETCH_PICKQ_DEPTH)
  ) u_pickq (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (fetch_pick || fetch_create_rd_req),
    .in_ready  (fetch_pickq_in_ready),
    .in_data   (fetch_pickq_in_data),
    .out_valid (fetch_pickq_out_valid),
    .out_ready (qctx_fetch_rd_valid),
    .out_data  (fetch_pickq_out_data),
    .fifo_count(fetch_pickq_count)
  );

  // ----------------------------------------------------------------------------
  // Class lookup
  // ----------------------------------------------------------------------------
  // A queue that turns pending reads its class from its row before the
  // arbiter may see it. The lookup takes the row read port only in cycles
  // without a pick.
  reg                      fetch_lookup_valid_q;

  // The index feeds its own next value through the want mask, so Yosys
  // takes it for a state machine and enumerates every input of the
  // priority encoder. The attribute keeps the register as written.
  (* fsm_encoding = "none" *)
  reg     [ CSH_QID_W-1:0] fetch_lookup_qid_q;
  reg     [NUM_QUEUES-1:0] fetch_lookup_want;
  integer                  lookup_index;

  always @(*) begin
    for (lookup_index = 0; lookup_index < NUM_QUEUES; lookup_index = lookup_index + 1) begin
      fetch_lookup_want[lookup_index] = (lookup_index != 0) && fetch_row_ready[lookup_index] &&
          fetch_pending_q[lookup_index] &&
          !fetch_classed[lookup_index] && !fetch_busy_q[lookup_index] &&
          !fetch_create_want_q[lookup_index] && qctx_sq_valid[lookup_index] &&
          !qctx_sq_deleting[lookup_index] &&
          !(fetch_lookup_valid_q && (fetch_lookup_qid_q == lookup_index[CSH_QID_W-1:0]));
    end
  end

  wire                  fetch_lookup_found;
  wire [NUM_QUEUES-1:0] fetch_lookup_onehot;
  wire [ CSH_QID_W-1:0] fetch_lookup_qid;

  csh_ffs #(
    .WIDTH(NUM_QUEUES)
  ) u_lookup_ffs (
    .ffs_in    (fetch_lookup_want),
    .ffs_found (fetch_lookup_found),
    .ffs_onehot(fetch_lookup_onehot),
    .ffs_index (fetch_lookup_qid)
  );

  // Weighted picks wait for a class lookup, because the SQ may be urgent
  assign fetch_unclassed = (|fetch_lookup_want) || fetch_lookup_valid_q;

  wire fetch_row_pick = qctx_fetch_rd_valid && (fetch_row_kind == CSH_FETCH_RD_PICK);
  wire fetch_row_create = qctx_fetch_rd_valid && (fetch_row_kind == CSH_FETCH_RD_CREATE);
  wire fetch_lookup_go = fetch_lookup_found && !fetch_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_lookup_valid_q <= 1'b0;
      fetch_lookup_qid_q   <= {CSH_QID_W{1'b0}};
    end else begin
      fetch_lookup_valid_q <= fetch_lookup_go;
      if (fetch_lookup_go) begin
        fetch_lookup_qid_q <= fetch_lookup_qid;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // SQ tail read and picks in flight
  // ----------------------------------------------------------------------------
  assign fetch_sqt_rd_valid = fetch_pick;
  assign fetch_sqt_rd_qid   = fetch_arb_qid;

  // Picks between the arbiter and C2, and the ring slots they hold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pend_q <= {CSH_FETCH_PEND_W{1'b0}};
    end else if (fetch_pick != fetch_c1_pick_q) begin
      fetch_pend_q <= fetch_pick ? (fetch_pend_q + 1'b1) : (fetch_pend_q - 1'b1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ring_held_q <= {CSH_FETCH_CNT_W{1'b0}};
    end else if (fetch_pick || fetch_c1_pick_q) begin
      fetch_ring_held_q <= fetch_ring_held_q +
                           (fetch_pick ? fetch_burst_cnt : {CSH_FETCH_CNT_W{1'b0}}) -
                           (fetch_c1_pick_q ? {{(CSH_FETCH_CNT_W - CSH_FETCH_N_W) {1'b0}}, fetch_c1_burst_q} :
                                              {CSH_FETCH_CNT_W{1'b0}});
    end
  end

  // ----------------------------------------------------------------------------
  // Staging ring
  // ----------------------------------------------------------------------------
  wire                 fetch_drop_valid;
  wire [CSH_QID_W-1:0] fetch_drop_sqid;

  csh_fetch_ring u_ring (
    .clk                (clk),
    .rst_n              (rst_n),
    .ring_rsv_valid     (fetch_c2_issue),
    .ring_rsv_n         (fetch_c2_n),
    .ring_rsv_sqid      (fetch_c1_qid_q),
    .ring_rsv_ptr       (fetch_c1_ptr_q),
    .ring_rsv_slot      (fetch_c2_slot),
    .ring_free          (fetch_ring_free),
    .ring_empty         (fetch_ring_empty),
    .dma_fetch_rsp_valid(dma_fetch_rsp_valid),
    .dma_rsp_cookie     (dma_rsp_cookie),
    .dma_rsp_beat       (dma_rsp_beat),
    .dma_rsp_data       (dma_rsp_data),
    .dma_rsp_err        (dma_rsp_err),
    .fetch_cmd_valid    (fetch_cmd_valid),
    .fetch_cmd_ready    (fetch_cmd_ready),
    .fetch_cmd_sqe      (fetch_cmd_sqe),
    .fetch_cmd_sqid     (fetch_cmd_sqid),
    .fetch_cmd_seq      (fetch_cmd_seq),
    .fetch_cmd_slot     (fetch_cmd_slot),
    .fetch_seq_next     (fetch_seq_next),
    .ring_drop_ready    (!cpl_free_valid),
    .ring_drop_valid    (fetch_drop_valid),
    .ring_drop_sqid     (fetch_drop_sqid)
  );

  assign fetch_fatal = fetch_drop_valid;

  // ----------------------------------------------------------------------------
  // Row pipeline
  // ----------------------------------------------------------------------------
  // Frees take the retire port ahead of drops, which wait in the ring
  wire                 fetch_r0_valid = cpl_free_valid || fetch_drop_valid;
  wire [CSH_QID_W-1:0] fetch_r0_qid = cpl_free_valid ? cpl_free_sqid : fetch_drop_sqid;

  csh_fetch_row #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_row (
    .clk              (clk),
    .rst_n            (rst_n),
    .fetch_pick       (fetch_pick),
    .fetch_arb_qid    (fetch_arb_qid),
    .fetch_lookup_go  (fetch_lookup_go),
    .fetch_lookup_qid (fetch_lookup_qid),
    .regs_sqt_rd_data (regs_sqt_rd_data),
    .qctx_rd_row      (qctx_rd_row),
    .fetch_row_pick   (fetch_row_pick),
    .fetch_row_create (fetch_row_create),
    .fetch_row_qid    (fetch_row_qid),
    .fetch_row_burst  (fetch_row_burst),
    .regs_fetch_enable(regs_fetch_enable),
    .qctx_sq_valid    (qctx_sq_valid),
    .qctx_sq_deleting (qctx_sq_deleting),
    .fetch_pend_cnt   (fetch_pend_cnt),
    .fetch_credits_q  (fetch_credits_q),
    .fetch_io_left    (fetch_io_left),
    .fetch_c2_slot    (fetch_c2_slot),
    .fetch_hrd_ready  (fetch_hrd_ready),
    .fetch_r0_valid   (fetch_r0_valid),
    .fetch_r0_qid     (fetch_r0_qid),
    .fetch_row_ready  (fetch_row_ready),
    .fetch_lookup_cls (fetch_lookup_cls),
    .fetch_c1_pick_q  (fetch_c1_pick_q),
    .fetch_c1_create_q(fetch_c1_create_q),
    .fetch_c1_qid_q   (fetch_c1_qid_q),
    .fetch_c1_ptr_q   (fetch_c1_ptr_q),
    .fetch_c1_burst_q (fetch_c1_burst_q),
    .fetch_c2_issue   (fetch_c2_issue),
    .fetch_c2_n       (fetch_c2_n),
    .fetch_c2_empty   (fetch_c2_empty),
    .fetch_hrd_valid  (fetch_hrd_valid),
    .fetch_hrd_addr   (fetch_hrd_addr),
    .fetch_hrd_beats  (fetch_hrd_beats),
    .fetch_hrd_cookie (fetch_hrd_cookie),
    .fetch_hrdq_count (fetch_hrdq_count),
    .fetch_r1_qid_q   (fetch_r1_qid_q),
    .fetch_r1_zero    (fetch_r1_zero)
  );

  // ----------------------------------------------------------------------------
  // Per-SQ flag updates
  // ----------------------------------------------------------------------------
  wire    fetch_invalidate = qctx_evt_valid && (qctx_evt_op == CSH_QOP_INVALIDATE);
  wire    fetch_delete = qctx_evt_valid && (qctx_evt_op == CSH_QOP_DELETE_SQ);
  integer queue_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending_q     <= {NUM_QUEUES{1'b0}};
      fetch_busy_q        <= {NUM_QUEUES{1'b0}};
      fetch_recheck_q     <= {NUM_QUEUES{1'b0}};
      fetch_create_want_q <= {NUM_QUEUES{1'b0}};
      fetch_owed_q        <= {NUM_QUEUES{1'b0}};
      fetch_urgent_q      <= {NUM_QUEUES{1'b0}};
      fetch_high_q        <= {NUM_QUEUES{1'b0}};
      fetch_medium_q      <= {NUM_QUEUES{1'b0}};
      fetch_low_q         <= {NUM_QUEUES{1'b0}};
    end else begin
      for (queue_index = 0; queue_index < NUM_QUEUES; queue_index = queue_index + 1) begin
        // Class found
        if (fetch_lookup_valid_q && (fetch_lookup_qid_q == queue_index[CSH_QID_W-1:0]) &&
            fetch_pending_q[queue_index]) begin
          fetch_urgent_q[queue_index] <= (fetch_lookup_cls == CSH_PRIO_URGENT);
          fetch_high_q[queue_index]   <= (fetch_lookup_cls == CSH_PRIO_HIGH);
          fetch_medium_q[queue_index] <= (fetch_lookup_cls == CSH_PRIO_MEDIUM);
          fetch_low_q[queue_index]    <= (fetch_lookup_cls == CSH_PRIO_LOW);
        end

        // Release at C2; a doorbell since the pick keeps the queue pending
        if (fetch_c1_pick_q && (fetch_c1_qid_q == queue_index[CSH_QID_W-1:0])) begin
          fetch_busy_q[queue_index]    <= 1'b0;
          fetch_recheck_q[queue_index] <= 1'b0;
          if (fetch_c2_empty && !fetch_recheck_q[queue_index] &&
              !(regs_sq_db_valid && (regs_sq_db_qid == queue_index[CSH_QID_W-1:0]))) begin
            fetch_pending_q[queue_index] <= 1'b0;
            fetch_urgent_q[queue_index]  <= 1'b0;
            fetch_high_q[queue_index]    <= 1'b0;
            fetch_medium_q[queue_index]  <= 1'b0;
            fetch_low_q[queue_index]     <= 1'b0;
          end
        end

        if (fetch_c1_create_q && (fetch_c1_qid_q == queue_index[CSH_QID_W-1:0])) begin
          fetch_busy_q[queue_index] <= 1'b0;
        end

        if (fetch_pick && (fetch_arb_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_busy_q[queue_index]    <= 1'b1;
          fetch_recheck_q[queue_index] <= 1'b0;
        end

        if (fetch_create_rd_req && (fetch_create_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_busy_q[queue_index]        <= 1'b1;
          fetch_create_want_q[queue_index] <= 1'b0;
        end

        if (regs_sq_db_valid && (regs_sq_db_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_pending_q[queue_index] <= 1'b1;
          if (fetch_busy_q[queue_index] || (fetch_pick && (fetch_arb_qid == queue_index[CSH_QID_W-1:0]))) begin
            fetch_recheck_q[queue_index] <= 1'b1;
          end
        end

        if (fetch_create && (qctx_evt_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_pending_q[queue_index]     <= 1'b0;
          fetch_recheck_q[queue_index]     <= 1'b0;
          fetch_create_want_q[queue_index] <= 1'b1;
        end

        // A doorbell rung while the SQ was deleting leaves it pending, and
        // that bit must not outlive the SQ, or the SQ would be picked in the
        // cycle of its next Create SQ and fetch from its old row
        if (fetch_delete && (qctx_evt_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_pending_q[queue_index] <= 1'b0;
          fetch_recheck_q[queue_index] <= 1'b0;
        end

        if (fetch_invalidate || ((fetch_create || fetch_delete) && (qctx_evt_qid == queue_index[CSH_QID_W-1:0]))) begin
          fetch_urgent_q[queue_index] <= 1'b0;
          fetch_high_q[queue_index]   <= 1'b0;
          fetch_medium_q[queue_index] <= 1'b0;
          fetch_low_q[queue_index]    <= 1'b0;
        end

        if (fetch_invalidate) begin
          fetch_pending_q[queue_index] <= 1'b0;
          fetch_recheck_q[queue_index] <= 1'b0;
        end

        // Entries in flight
        if (fetch_c2_issue && (fetch_c1_qid_q == queue_index[CSH_QID_W-1:0])) begin
          fetch_owed_q[queue_index] <= 1'b1;
        end else if (fetch_r1_zero && (fetch_r1_qid_q == queue_index[CSH_QID_W-1:0])) begin
          fetch_owed_q[queue_index] <= 1'b0;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Context credits
  // ----------------------------------------------------------------------------
  wire fetch_free_io = cpl_free_valid && (cpl_free_sqid != {CSH_QID_W{1'b0}});
  wire fetch_drop_io = fetch_drop_valid && (fetch_drop_sqid != {CSH_QID_W{1'b0}});
  wire fetch_c2_io = fetch_c2_issue && (fetch_c1_qid_q != {CSH_QID_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_credits_q <= NUM_CTX[CSH_FETCH_CNT_W-1:0];
      fetch_io_q      <= {CSH_FETCH_CNT_W{1'b0}};
    end else begin
      fetch_credits_q <= fetch_credits_q -
                         (fetch_c2_issue ? {{(CSH_FETCH_CNT_W-CSH_FETCH_N_W){1'b0}}, fetch_c2_n} : {CSH_FETCH_CNT_W{1'b0}}) +
                         {{(CSH_FETCH_CNT_W-1){1'b0}}, cpl_free_valid} +
                         {{(CSH_FETCH_CNT_W-1){1'b0}}, fetch_drop_valid};
      fetch_io_q      <= fetch_io_q +
                         (fetch_c2_io ? {{(CSH_FETCH_CNT_W-CSH_FETCH_N_W){1'b0}}, fetch_c2_n} : {CSH_FETCH_CNT_W{1'b0}}) -
                         {{(CSH_FETCH_CNT_W-1){1'b0}}, fetch_free_io} -
                         {{(CSH_FETCH_CNT_W-1){1'b0}}, fetch_drop_io};
    end
  end

  // ----------------------------------------------------------------------------
  // Idle
  // ----------------------------------------------------------------------------
  assign fetch_sq_idle = ~fetch_busy_q & ~fetch_owed_q;

  assign fetch_idle = fetch_ring_empty && !fetch_hrd_valid && !fetch_c1_pick_q && !fetch_c1_create_q &&
                      !fetch_pickq_out_valid &&
                      !fetch_qrd_valid_q && !fetch_cmd_valid && (fetch_busy_q == {NUM_QUEUES{1'b0}});

endmodule
