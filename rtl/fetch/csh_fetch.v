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
  `include "csh_clog2.vh"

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
  localparam [CSH_FETCH_N_W-1:0] CSH_FETCH_N_MAX = CSH_FETCH_MAX;
  localparam ROW_AW = csh_clog2(NUM_QUEUES);
  localparam LAST_ROW = NUM_QUEUES - 1;

  // ----------------------------------------------------------------------------
  // Per-SQ flags
  // ----------------------------------------------------------------------------
  reg     [     NUM_QUEUES-1:0] fetch_pending_q;
  reg     [     NUM_QUEUES-1:0] fetch_busy_q;
  reg     [     NUM_QUEUES-1:0] fetch_recheck_q;
  reg     [     NUM_QUEUES-1:0] fetch_create_want_q;
  reg     [     NUM_QUEUES-1:0] fetch_owed_q;
  reg     [     NUM_QUEUES-1:0] fetch_urgent_q;
  reg     [     NUM_QUEUES-1:0] fetch_high_q;
  reg     [     NUM_QUEUES-1:0] fetch_medium_q;
  reg     [     NUM_QUEUES-1:0] fetch_low_q;
  reg     [CSH_FETCH_CNT_W-1:0] fetch_credits_q;
  reg     [CSH_FETCH_CNT_W-1:0] fetch_io_q;

  wire    [     NUM_QUEUES-1:0] fetch_classed = fetch_urgent_q | fetch_high_q | fetch_medium_q | fetch_low_q;

  // ----------------------------------------------------------------------------
  // Row clear after reset
  // ----------------------------------------------------------------------------
  // The row RAMs have no reset, so each row is written with a zero pointer and
  // zero counts before a pick, lookup or Create SQ may use it. The clear takes
  // the write ports only in cycles that no operation needs them.
  reg                           fetch_init_q;
  reg     [      CSH_QID_W-1:0] fetch_init_row_q;
  reg     [     NUM_QUEUES-1:0] fetch_row_ready;
  wire                          fetch_init_go;
  reg                           fetch_r1_valid_q;
  integer                       ready_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_init_q     <= 1'b1;
      fetch_init_row_q <= {CSH_QID_W{1'b0}};
    end else if (fetch_init_go) begin
      fetch_init_row_q <= fetch_init_row_q + 1'b1;
      if (fetch_init_row_q == LAST_ROW[CSH_QID_W-1:0]) begin
        fetch_init_q <= 1'b0;
      end
    end
  end

  always @(*) begin
    for (ready_index = 0; ready_index < NUM_QUEUES; ready_index = ready_index + 1) begin
      fetch_row_ready[ready_index] = !fetch_init_q || (ready_index[CSH_QID_W-1:0] < fetch_init_row_q);
    end
  end

  // ----------------------------------------------------------------------------
  // Arbitration
  // ----------------------------------------------------------------------------
  wire [CSH_FETCH_RING_PTR_W-1:0] fetch_ring_free;
  wire                            fetch_ring_empty;
  reg                             fetch_qrd_valid_q;
  reg  [           CSH_QID_W-1:0] fetch_qrd_qid_q;
  reg                             fetch_c1_pick_q;
  reg                             fetch_c1_create_q;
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
  wire [2:0] fetch_hrdq_count;
  wire [3:0]           fetch_in_flight = {1'b0, fetch_hrdq_count} + {1'b0, fetch_pickq_count} +
                                         {3'd0, fetch_qrd_valid_q} + {3'd0, fetch_c1_pick_q};
  wire fetch_hrdq_room = (fetch_in_flight < CSH_FETCH_HRDQ_DEPTH[3:0]);
  wire                 fetch_can_pick  = regs_fetch_enable && fetch_ctx_room &&
                                         fetch_ring_room && fetch_qrd_free && fetch_pickq_in_ready &&
                                         !fetch_create_rd_req && fetch_hrdq_room;
  wire fetch_pick = fetch_can_pick && fetch_arb_valid;
  wire fetch_unclassed;
  wire fetch_c2_issue;
  wire [CSH_FETCH_N_W-1:0] fetch_c2_n;
  reg [CSH_QID_W-1:0] fetch_c1_qid_q;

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
  // Pick row RAM and SQ tail read
  // ----------------------------------------------------------------------------
  // A pick reads its row and its SQ tail in the pick cycle. The data waits in
  // a FIFO beside the request FIFO until the queue row comes back, which is at
  // least two cycles after the pick.
  wire                       fetch_row_wen;
  wire [         ROW_AW-1:0] fetch_row_waddr;
  wire [CSH_FETCH_ROW_W-1:0] fetch_row_wdata;
  wire [CSH_FETCH_ROW_W-1:0] fetch_row_wmask;
  wire [CSH_FETCH_ROW_W-1:0] fetch_row_rdata;
  wire [      CSH_QID_W-1:0] fetch_row_raddr = fetch_pick ? fetch_arb_qid : fetch_lookup_qid;

  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_FETCH_ROW_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_row_ram (
    .clk      (clk),
    .ram_ren  (fetch_pick || fetch_lookup_go),
    .ram_raddr(fetch_row_raddr[ROW_AW-1:0]),
    .ram_rdata(fetch_row_rdata),
    .ram_wen  (fetch_row_wen),
    .ram_waddr(fetch_row_waddr),
    .ram_wdata(fetch_row_wdata),
    .ram_wmask(fetch_row_wmask)
  );

  assign fetch_sqt_rd_valid = fetch_pick;
  assign fetch_sqt_rd_qid   = fetch_arb_qid;

  reg fetch_pick_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pick_rd_q <= 1'b0;
    end else begin
      fetch_pick_rd_q <= fetch_pick;
    end
  end

  localparam PICKD_W = 2 * CSH_QPTR_W + CSH_FETCH_CNT_W;

  wire               fetch_pickd_in_ready;
  wire               fetch_pickd_out_valid;
  wire [PICKD_W-1:0] fetch_pickd_out_data;
  wire [        2:0] fetch_pickd_count;

  csh_fifo #(
    .WIDTH(PICKD_W),
    .DEPTH(CSH_FETCH_PICKQ_DEPTH)
  ) u_pickd (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(fetch_pick_rd_q),
    .in_ready(fetch_pickd_in_ready),
    .in_data({
      regs_sqt_rd_data,
      fetch_row_rdata[CSH_FETCH_ROW_PTR_LSB+:CSH_QPTR_W],
      fetch_row_rdata[CSH_FETCH_ROW_ISSUED_LSB+:CSH_FETCH_CNT_W]
    }),
    .out_valid(fetch_pickd_out_valid),
    .out_ready(fetch_row_pick),
    .out_data(fetch_pickd_out_data),
    .fifo_count(fetch_pickd_count)
  );

  // ----------------------------------------------------------------------------
  // Stage C1: row fields and pointer differences
  // ----------------------------------------------------------------------------
  reg [CSH_QPTR_W-1:0] fetch_c1_ptr_q;
  reg [CSH_QPTR_W-1:0] fetch_c1_size_q;
  reg [CSH_QPTR_W:0] fetch_c1_diff_q;
  reg [CSH_QPTR_W:0] fetch_c1_diff_wrap_q;
  reg [CSH_QPTR_W:0] fetch_c1_to_wrap_q;
  reg [CSH_FETCH_N_W-1:0] fetch_c1_burst_q;
  reg [CSH_FETCH_N_W-1:0] fetch_c1_to_page_q;
  reg [CSH_QROW_SQ_BASE_W-1:0] fetch_c1_base_q;
  reg [CSH_FETCH_CNT_W-1:0] fetch_c1_issued_q;
  reg [CSH_PRIO_W-1:0] fetch_c1_cls_q;

  wire [CSH_QPTR_W-1:0] fetch_row_size = qctx_rd_row[CSH_QROW_SQ_SIZE_LSB+:CSH_QPTR_W];
  wire [CSH_QPTR_W-1:0] fetch_row_tail = fetch_pickd_out_data[CSH_QPTR_W+CSH_FETCH_CNT_W+:CSH_QPTR_W];
  wire [CSH_QPTR_W-1:0] fetch_row_ptr = fetch_pickd_out_data[CSH_FETCH_CNT_W+:CSH_QPTR_W];
  wire [CSH_FETCH_CNT_W-1:0] fetch_row_issued = fetch_pickd_out_data[CSH_FETCH_CNT_W-1:0];
  wire [CSH_QPTR_W:0] fetch_row_diff = {1'b0, fetch_row_tail} - {1'b0, fetch_row_ptr};
  wire [CSH_QPTR_W:0] fetch_row_to_wrap = {1'b0, fetch_row_size} + 1'b1 - {1'b0, fetch_row_ptr};
  wire [CSH_FETCH_ENTRY_SHIFT:0] fetch_row_to_page = CSH_FETCH_PAGE_ENTRIES[CSH_FETCH_ENTRY_SHIFT:0] -
                                                     {1'b0, fetch_row_ptr[CSH_FETCH_ENTRY_SHIFT-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_c1_pick_q   <= 1'b0;
      fetch_c1_create_q <= 1'b0;
      fetch_c1_qid_q    <= {CSH_QID_W{1'b0}};
    end else begin
      fetch_c1_pick_q   <= fetch_row_pick;
      fetch_c1_create_q <= fetch_row_create;
      fetch_c1_qid_q    <= fetch_row_qid;
    end
  end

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

  always @(posedge clk) begin
    if (fetch_row_pick) begin
      fetch_c1_ptr_q <= fetch_row_ptr;
      fetch_c1_size_q <= fetch_row_size;
      fetch_c1_diff_q <= fetch_row_diff;
      fetch_c1_diff_wrap_q <= fetch_row_diff + {1'b0, fetch_row_size} + 1'b1;
      fetch_c1_to_wrap_q <= fetch_row_to_wrap;
      fetch_c1_burst_q <= fetch_row_burst;
      fetch_c1_to_page_q   <= (fetch_row_to_page > {3'd0, CSH_FETCH_N_MAX}) ? CSH_FETCH_N_MAX :
                              fetch_row_to_page[CSH_FETCH_N_W-1:0];
      fetch_c1_base_q <= qctx_rd_row[CSH_QROW_SQ_BASE_LSB+:CSH_QROW_SQ_BASE_W];
      fetch_c1_issued_q <= fetch_row_issued;
    end
    if (fetch_row_create) begin
      fetch_c1_cls_q <= qctx_rd_row[CSH_QROW_SQ_PRIO_LSB+:CSH_PRIO_W];
    end
  end

  // ----------------------------------------------------------------------------
  // Stage C2: entry count, reservation and row write
  // ----------------------------------------------------------------------------
  function [CSH_FETCH_N_W-1:0] sat_n;
    input [CSH_QPTR_W:0] value;
    begin
      sat_n = (value > {{(CSH_QPTR_W+1-CSH_FETCH_N_W){1'b0}}, CSH_FETCH_N_MAX}) ? CSH_FETCH_N_MAX :
              value[CSH_FETCH_N_W-1:0];
    end
  endfunction

  function [CSH_FETCH_N_W-1:0] min_n;
    input [CSH_FETCH_N_W-1:0] first;
    input [CSH_FETCH_N_W-1:0] second;
    begin
      min_n = (first < second) ? first : second;
    end
  endfunction

  wire [CSH_QPTR_W:0] fetch_c2_avail = fetch_c1_diff_q[CSH_QPTR_W] ? fetch_c1_diff_wrap_q : fetch_c1_diff_q;
  // Contexts left once the other picks in flight keep one each. Both results
  // are formed from flops, and the pick of this cycle only selects. The ring
  // needs no limit here, because this pick holds slots for its whole burst.
  function [CSH_FETCH_CNT_W-1:0] left_after;
    input [CSH_FETCH_CNT_W-1:0] total;
    input [CSH_FETCH_CNT_W-1:0] held;
    begin
      left_after = (total > held) ? (total - held) : {CSH_FETCH_CNT_W{1'b0}};
    end
  endfunction

  function [CSH_FETCH_N_W-1:0] res_limit;
    input io;
    input [CSH_FETCH_CNT_W-1:0] held;
    input [CSH_FETCH_CNT_W-1:0] credits;
    input [CSH_FETCH_CNT_W-1:0] io_left;
    reg [CSH_FETCH_N_W-1:0] ctx_n;
    begin
      ctx_n = sat_n({{(CSH_QPTR_W + 1 - CSH_FETCH_CNT_W) {1'b0}}, left_after(credits, held)});
      if (io) begin
        ctx_n = min_n(ctx_n, sat_n({{(CSH_QPTR_W + 1 - CSH_FETCH_CNT_W) {1'b0}}, left_after(io_left, held)}));
      end
      res_limit = ctx_n;
    end
  endfunction

  wire fetch_c1_io = (fetch_c1_qid_q != {CSH_QID_W{1'b0}});
  wire [CSH_FETCH_CNT_W-1:0] fetch_held_others = fetch_pend_cnt - 1'b1;
  wire [CSH_FETCH_N_W-1:0] fetch_c2_res_alone = res_limit(
      fetch_c1_io, fetch_held_others, fetch_credits_q, fetch_io_left
  );
  wire [CSH_FETCH_N_W-1:0] fetch_c2_res_pick = res_limit(fetch_c1_io, fetch_pend_cnt, fetch_credits_q, fetch_io_left);
  wire [CSH_FETCH_N_W-1:0] fetch_c2_queue_n = min_n(
      min_n(sat_n(fetch_c2_avail), sat_n(fetch_c1_to_wrap_q)), min_n(fetch_c1_burst_q, fetch_c1_to_page_q)
  );
  wire [CSH_FETCH_N_W-1:0] fetch_c2_res_n = fetch_pick ? fetch_c2_res_pick : fetch_c2_res_alone;
  wire fetch_c2_allowed = regs_fetch_enable && qctx_sq_valid[fetch_c1_qid_q] && !qctx_sq_deleting[fetch_c1_qid_q];

  wire fetch_hrdq_in_ready;
  assign fetch_c2_n     = fetch_c2_allowed ? min_n(fetch_c2_queue_n, fetch_c2_res_n) : {CSH_FETCH_N_W{1'b0}};
  assign fetch_c2_issue = fetch_c1_pick_q && (fetch_c2_n != {CSH_FETCH_N_W{1'b0}});
  wire fetch_c2_empty = fetch_c1_pick_q && (fetch_c2_avail == {(CSH_QPTR_W + 1) {1'b0}});
  wire [CSH_QPTR_W:0] fetch_c2_next = {1'b0, fetch_c1_ptr_q} + {{(CSH_QPTR_W + 1 - CSH_FETCH_N_W) {1'b0}}, fetch_c2_n};
  wire fetch_c2_wrap = (fetch_c2_next == {1'b0, fetch_c1_size_q} + 1'b1);
  wire [CSH_QPTR_W-1:0] fetch_c2_ptr_new = fetch_c2_wrap ? {CSH_QPTR_W{1'b0}} : fetch_c2_next[CSH_QPTR_W-1:0];
  wire [CSH_FETCH_CNT_W-1:0] fetch_c2_issued_new = fetch_c1_issued_q +
                                                   {{(CSH_FETCH_CNT_W-CSH_FETCH_N_W){1'b0}}, fetch_c2_n};
  wire [CSH_SQE_SLOT_W-1:0] fetch_c2_slot;

  // Create SQ sets the pointer and class and keeps the issued count
  localparam [CSH_FETCH_ROW_W-1:0] ROW_CREATE_MASK = {
    {(CSH_FETCH_ROW_W - CSH_FETCH_ROW_ISSUED_LSB) {1'b0}}, {CSH_FETCH_ROW_ISSUED_LSB{1'b1}}
  };

  assign fetch_init_go = fetch_init_q && !fetch_c2_issue && !fetch_c1_create_q && !fetch_r1_valid_q;
  assign fetch_row_wen = fetch_init_go || fetch_c2_issue || fetch_c1_create_q;
  assign fetch_row_waddr = fetch_init_go ? fetch_init_row_q[ROW_AW-1:0] : fetch_c1_qid_q[ROW_AW-1:0];
  assign fetch_row_wdata = fetch_init_go ? {CSH_FETCH_ROW_W{1'b0}} :
                           fetch_c1_create_q ? {{CSH_FETCH_CNT_W{1'b0}}, fetch_c1_cls_q, {CSH_QPTR_W{1'b0}}} :
                           {fetch_c2_issued_new, {CSH_PRIO_W{1'b0}}, fetch_c2_ptr_new};
  assign fetch_row_wmask = fetch_init_go ? {CSH_FETCH_ROW_W{1'b1}} :
                           fetch_c1_create_q ? ROW_CREATE_MASK :
                           ~({{(CSH_FETCH_ROW_W-CSH_FETCH_ROW_ISSUED_LSB){1'b0}}, {CSH_PRIO_W{1'b1}},
                              {CSH_QPTR_W{1'b0}}});

  // C2 never stalls, because a pick is taken only while the issue FIFO has room
  // for every pick already in flight
  wire [CSH_HADDR_W-1:0] fetch_c2_addr = {fetch_c1_base_q, {CSH_PAGE_OFS_W{1'b0}}} +
                                         {{(CSH_HADDR_W-CSH_QPTR_W-CSH_FETCH_ENTRY_SHIFT){1'b0}},
                                          fetch_c1_ptr_q, {CSH_FETCH_ENTRY_SHIFT{1'b0}}};

  wire fetch_hrdq_out_valid;
  wire [CSH_HADDR_W+CSH_RD_BEATS_W+CSH_COOKIE_W-1:0] fetch_hrdq_out_data;

  csh_fifo #(
    .WIDTH(CSH_HADDR_W + CSH_RD_BEATS_W + CSH_COOKIE_W),
    .DEPTH(CSH_FETCH_HRDQ_DEPTH)
  ) u_hrdq (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (fetch_c2_issue),
    .in_ready  (fetch_hrdq_in_ready),
    .in_data   ({fetch_c2_addr, {fetch_c2_n, 1'b0}, {{(CSH_COOKIE_W - CSH_SQE_SLOT_W) {1'b0}}, fetch_c2_slot}}),
    .out_valid (fetch_hrdq_out_valid),
    .out_ready (fetch_hrd_ready),
    .out_data  (fetch_hrdq_out_data),
    .fifo_count(fetch_hrdq_count)
  );

  assign fetch_hrd_valid                                     = fetch_hrdq_out_valid;
  assign {fetch_hrd_addr, fetch_hrd_beats, fetch_hrd_cookie} = fetch_hrdq_out_data;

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
  // Count pipeline
  // ----------------------------------------------------------------------------
  // The in-flight count of an SQ is its issued count, kept in the pick row,
  // less its retired count, kept in a row of its own. Retirements (frees and
  // drops) read the retired count and a copy of the issued count in stage R0
  // and write the retired count in stage R1, one per cycle.
  wire                       fetch_r0_valid = cpl_free_valid || fetch_drop_valid;
  wire [      CSH_QID_W-1:0] fetch_r0_qid = cpl_free_valid ? cpl_free_sqid : fetch_drop_sqid;

  reg  [      CSH_QID_W-1:0] fetch_r1_qid_q;
  wire [CSH_FETCH_CNT_W-1:0] fetch_retired_rdata;
  wire [CSH_FETCH_CNT_W-1:0] fetch_issued_rdata;
  wire [CSH_FETCH_CNT_W-1:0] fetch_r1_retired_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_r1_valid_q <= 1'b0;
      fetch_r1_qid_q   <= {CSH_QID_W{1'b0}};
    end else begin
      fetch_r1_valid_q <= fetch_r0_valid;
      fetch_r1_qid_q   <= fetch_r0_qid;
    end
  end

  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_FETCH_CNT_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_retired_ram (
    .clk      (clk),
    .ram_ren  (fetch_r0_valid),
    .ram_raddr(fetch_r0_qid[ROW_AW-1:0]),
    .ram_rdata(fetch_retired_rdata),
    .ram_wen  (fetch_init_go || fetch_r1_valid_q),
    .ram_waddr(fetch_init_go ? fetch_init_row_q[ROW_AW-1:0] : fetch_r1_qid_q[ROW_AW-1:0]),
    .ram_wdata(fetch_init_go ? {CSH_FETCH_CNT_W{1'b0}} : fetch_r1_retired_new),
    .ram_wmask({CSH_FETCH_CNT_W{1'b1}})
  );

  // Copy of the issued count for the retire read port, written with the pick row
  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_FETCH_CNT_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_issued_ram (
    .clk      (clk),
    .ram_ren  (fetch_r0_valid),
    .ram_raddr(fetch_r0_qid[ROW_AW-1:0]),
    .ram_rdata(fetch_issued_rdata),
    .ram_wen  (fetch_init_go || fetch_c2_issue),
    .ram_waddr(fetch_row_waddr),
    .ram_wdata(fetch_init_go ? {CSH_FETCH_CNT_W{1'b0}} : fetch_c2_issued_new),
    .ram_wmask({CSH_FETCH_CNT_W{1'b1}})
  );

  // A read in the cycle of a write to its row returns the old value, so the
  // writes of that cycle are kept for R1
  reg                       fetch_rw_valid_q;
  reg [      CSH_QID_W-1:0] fetch_rw_qid_q;
  reg [CSH_FETCH_CNT_W-1:0] fetch_rw_retired_q;
  reg                       fetch_iw_valid_q;
  reg [      CSH_QID_W-1:0] fetch_iw_qid_q;
  reg [CSH_FETCH_CNT_W-1:0] fetch_iw_issued_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_rw_valid_q <= 1'b0;
      fetch_iw_valid_q <= 1'b0;
    end else begin
      fetch_rw_valid_q <= fetch_r1_valid_q;
      fetch_iw_valid_q <= fetch_c2_issue;
    end
  end

  always @(posedge clk) begin
    if (fetch_r1_valid_q) begin
      fetch_rw_qid_q     <= fetch_r1_qid_q;
      fetch_rw_retired_q <= fetch_r1_retired_new;
    end
    if (fetch_c2_issue) begin
      fetch_iw_qid_q    <= fetch_c1_qid_q;
      fetch_iw_issued_q <= fetch_c2_issued_new;
    end
  end

  wire [CSH_FETCH_CNT_W-1:0] fetch_r1_retired = (fetch_rw_valid_q && (fetch_rw_qid_q == fetch_r1_qid_q)) ?
                                                fetch_rw_retired_q : fetch_retired_rdata;
  wire [CSH_FETCH_CNT_W-1:0] fetch_r1_issued  = (fetch_iw_valid_q && (fetch_iw_qid_q == fetch_r1_qid_q)) ?
                                                fetch_iw_issued_q : fetch_issued_rdata;

  assign fetch_r1_retired_new = fetch_r1_retired + 1'b1;

  // The last retirement of an SQ clears its owed bit, unless an issue to the
  // same SQ sets it again in that cycle
  wire                     fetch_r1_zero = fetch_r1_valid_q && (fetch_r1_retired_new == fetch_r1_issued);

  // ----------------------------------------------------------------------------
  // Per-SQ flag updates
  // ----------------------------------------------------------------------------
  wire                     fetch_invalidate = qctx_evt_valid && (qctx_evt_op == CSH_QOP_INVALIDATE);
  wire                     fetch_delete = qctx_evt_valid && (qctx_evt_op == CSH_QOP_DELETE_SQ);
  wire    [CSH_PRIO_W-1:0] fetch_lookup_cls = fetch_row_rdata[CSH_FETCH_ROW_CLS_LSB+:CSH_PRIO_W];
  integer                  queue_index;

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

  assign fetch_idle = fetch_ring_empty && !fetch_hrdq_out_valid && !fetch_c1_pick_q && !fetch_c1_create_q &&
                      !fetch_pickq_out_valid &&
                      !fetch_qrd_valid_q && !fetch_cmd_valid && (fetch_busy_q == {NUM_QUEUES{1'b0}});

endmodule
