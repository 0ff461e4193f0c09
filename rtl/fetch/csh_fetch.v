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
  fetch_sq_head_flat,
  fetch_seq_next,
  fetch_qrd_ready,
  qctx_fetch_rd_valid,
  qctx_rd_row,
  qctx_sq_valid,
  qctx_sq_deleting,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  regs_sq_tail_flat,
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

  input  wire clk;
  input  wire rst_n;

  output wire                             fetch_qrd_valid;
  output wire [CSH_QID_W-1:0]             fetch_qrd_qid;
  output wire [NUM_QUEUES-1:0]            fetch_sq_idle;
  output wire                             fetch_idle;
  output wire                             fetch_fatal;
  output wire                             fetch_hrd_valid;
  output wire [CSH_HADDR_W-1:0]           fetch_hrd_addr;
  output wire [CSH_RD_BEATS_W-1:0]        fetch_hrd_beats;
  output wire [CSH_COOKIE_W-1:0]          fetch_hrd_cookie;
  output wire                             fetch_cmd_valid;
  output wire [CSH_SQE_W-1:0]             fetch_cmd_sqe;
  output wire [CSH_QID_W-1:0]             fetch_cmd_sqid;
  output wire [CSH_SEQ_W-1:0]             fetch_cmd_seq;
  output wire [NUM_QUEUES*CSH_QPTR_W-1:0] fetch_sq_head_flat;
  output wire [CSH_SEQ_W-1:0]             fetch_seq_next;

  input  wire                             fetch_qrd_ready;
  input  wire                             qctx_fetch_rd_valid;
  input  wire [CSH_QROW_W-1:0]            qctx_rd_row;
  input  wire [NUM_QUEUES-1:0]            qctx_sq_valid;
  input  wire [NUM_QUEUES-1:0]            qctx_sq_deleting;
  input  wire                             qctx_evt_valid;
  input  wire [CSH_QOP_W-1:0]             qctx_evt_op;
  input  wire [CSH_QID_W-1:0]             qctx_evt_qid;
  input  wire [NUM_QUEUES*CSH_QPTR_W-1:0] regs_sq_tail_flat;
  input  wire                             regs_sq_db_valid;
  input  wire [CSH_QID_W-1:0]             regs_sq_db_qid;
  input  wire                             regs_fetch_enable;
  input  wire                             regs_arb_wrr;
  input  wire                             fetch_hrd_ready;
  input  wire                             dma_fetch_rsp_valid;
  input  wire [CSH_COOKIE_W-1:0]          dma_rsp_cookie;
  input  wire [CSH_BEAT_IDX_W-1:0]        dma_rsp_beat;
  input  wire [CSH_HDATA_W-1:0]           dma_rsp_data;
  input  wire                             dma_rsp_err;
  input  wire                             dma_rsp_last;
  input  wire [CSH_AB_W-1:0]              fw_arb_burst;
  input  wire [CSH_WEIGHT_W-1:0]          fw_arb_lpw;
  input  wire [CSH_WEIGHT_W-1:0]          fw_arb_mpw;
  input  wire [CSH_WEIGHT_W-1:0]          fw_arb_hpw;
  input  wire                             cpl_free_valid;
  input  wire [CSH_CTX_W-1:0]             cpl_free_ctx;
  input  wire [CSH_QID_W-1:0]             cpl_free_sqid;
  input  wire                             fetch_cmd_ready;

  // Small formal configurations keep a quarter of the contexts for the admin queue
  localparam CSH_FETCH_RESERVE  = (NUM_CTX > 4 * CSH_ADMIN_RESERVE) ? CSH_ADMIN_RESERVE : (NUM_CTX / 4);
  localparam CSH_FETCH_IO_LIMIT = NUM_CTX - CSH_FETCH_RESERVE;
  localparam [CSH_FETCH_N_W-1:0] CSH_FETCH_N_MAX = CSH_FETCH_MAX;

  // ----------------------------------------------------------------------------
  // Per-SQ state
  // ----------------------------------------------------------------------------
  reg [NUM_QUEUES-1:0]             fetch_pending_q;
  reg [NUM_QUEUES-1:0]             fetch_busy_q;
  reg [NUM_QUEUES-1:0]             fetch_recheck_q;
  reg [NUM_QUEUES*CSH_QPTR_W-1:0]  fetch_ptr_q;
  reg [NUM_QUEUES*CSH_QPTR_W-1:0]  fetch_head_q;
  reg [NUM_QUEUES*CSH_FETCH_CNT_W-1:0] fetch_inflight_q;
  reg [NUM_QUEUES*CSH_PRIO_W-1:0]  fetch_prio_q;
  reg [CSH_FETCH_CNT_W-1:0]            fetch_credits_q;
  reg [CSH_FETCH_CNT_W-1:0]            fetch_io_q;

  assign fetch_sq_head_flat = fetch_head_q;

  // ----------------------------------------------------------------------------
  // Arbitration
  // ----------------------------------------------------------------------------
  wire [CSH_FETCH_RING_PTR_W-1:0] fetch_ring_free;
  wire                        fetch_ring_empty;
  reg                         fetch_qrd_valid_q;
  reg                         fetch_c1_valid_q;
  reg  [CSH_QID_W-1:0]        fetch_qrd_qid_q;
  wire [2:0]                  fetch_pickq_count;
  wire                        fetch_pickq_in_ready;
  wire                        fetch_io_room = (fetch_io_q < CSH_FETCH_IO_LIMIT[CSH_FETCH_CNT_W-1:0]);
  wire                        fetch_ctx_room = (fetch_credits_q != {CSH_FETCH_CNT_W{1'b0}});
  wire                        fetch_ring_room = (fetch_ring_free != {CSH_FETCH_RING_PTR_W{1'b0}});

  reg  [NUM_QUEUES-1:0] fetch_cand;
  integer               cand_index;

  always @(*) begin
    for (cand_index = 0; cand_index < NUM_QUEUES; cand_index = cand_index + 1) begin
      fetch_cand[cand_index] = fetch_pending_q[cand_index] && !fetch_busy_q[cand_index] &&
                               qctx_sq_valid[cand_index] && !qctx_sq_deleting[cand_index] &&
                               ((cand_index == 0) || fetch_io_room);
    end
  end

  wire                 fetch_arb_valid;
  wire [CSH_QID_W-1:0] fetch_arb_qid;
  wire                 fetch_prio_rd_req;
  wire                 fetch_qrd_free = !fetch_qrd_valid_q || fetch_qrd_ready;
  wire [2:0]           fetch_hrdq_count;
  wire [3:0]           fetch_in_flight = {1'b0, fetch_hrdq_count} + {1'b0, fetch_pickq_count} +
                                         {3'd0, fetch_qrd_valid_q} + {3'd0, fetch_c1_valid_q};
  wire                 fetch_hrdq_room = (fetch_in_flight < CSH_FETCH_HRDQ_DEPTH[3:0]);
  wire                 fetch_can_pick = regs_fetch_enable && fetch_ctx_room && fetch_ring_room &&
                                        fetch_qrd_free && fetch_pickq_in_ready && !fetch_prio_rd_req &&
                                        fetch_hrdq_room;
  wire                 fetch_pick = fetch_can_pick && fetch_arb_valid;

  csh_fetch_arb #(
    .NUM_QUEUES (NUM_QUEUES)
  ) u_arb (
    .clk             (clk),
    .rst_n           (rst_n),
    .arb_cand        (fetch_cand),
    .arb_prio_flat   (fetch_prio_q),
    .arb_wrr         (regs_arb_wrr),
    .arb_hpw         (fw_arb_hpw),
    .arb_mpw         (fw_arb_mpw),
    .arb_lpw         (fw_arb_lpw),
    .arb_pick_valid  (fetch_arb_valid),
    .arb_pick_qid    (fetch_arb_qid),
    .arb_pick_accept (fetch_pick)
  );

  // ----------------------------------------------------------------------------
  // Priority capture at SQ creation
  // ----------------------------------------------------------------------------
  reg [NUM_QUEUES-1:0] fetch_prio_want_q;
  wire                 fetch_create = qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_SQ);
  wire [CSH_QID_W-1:0] fetch_prio_qid;
  wire [NUM_QUEUES-1:0] fetch_prio_onehot;
  wire                 fetch_prio_found;

  csh_ffs #(
    .WIDTH (NUM_QUEUES)
  ) u_prio_ffs (
    .ffs_in     (fetch_prio_want_q),
    .ffs_found  (fetch_prio_found),
    .ffs_onehot (fetch_prio_onehot),
    .ffs_index  (fetch_prio_qid)
  );

  assign fetch_prio_rd_req = fetch_prio_found && fetch_qrd_free && fetch_pickq_in_ready;

  // ----------------------------------------------------------------------------
  // Row read request
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_qrd_valid_q <= 1'b0;
      fetch_qrd_qid_q   <= {CSH_QID_W{1'b0}};
    end else if (fetch_qrd_free) begin
      fetch_qrd_valid_q <= fetch_pick || fetch_prio_rd_req;
      if (fetch_prio_rd_req) begin
        fetch_qrd_qid_q <= fetch_prio_qid;
      end else if (fetch_pick) begin
        fetch_qrd_qid_q <= fetch_arb_qid;
      end
    end
  end

  assign fetch_qrd_valid = fetch_qrd_valid_q;
  assign fetch_qrd_qid   = fetch_qrd_qid_q;

  // Rows come back in request order, so a FIFO of requests names each one
  wire                 fetch_pickq_out_valid;
  wire [CSH_QID_W:0]   fetch_pickq_out_data;
  wire                 fetch_row_kind = fetch_pickq_out_data[CSH_QID_W];
  wire [CSH_QID_W-1:0] fetch_row_qid  = fetch_pickq_out_data[CSH_QID_W-1:0];

  csh_fifo #(
    .WIDTH (CSH_QID_W + 1),
    .DEPTH (CSH_FETCH_PICKQ_DEPTH)
  ) u_pickq (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (fetch_pick || fetch_prio_rd_req),
    .in_ready   (fetch_pickq_in_ready),
    .in_data    (fetch_prio_rd_req ? {CSH_FETCH_RD_PRIO, fetch_prio_qid} : {CSH_FETCH_RD_PICK, fetch_arb_qid}),
    .out_valid  (fetch_pickq_out_valid),
    .out_ready  (qctx_fetch_rd_valid),
    .out_data   (fetch_pickq_out_data),
    .fifo_count (fetch_pickq_count)
  );

  // ----------------------------------------------------------------------------
  // Stage C1: row fields and pointer differences
  // ----------------------------------------------------------------------------
  reg  [CSH_QID_W-1:0]         fetch_c1_qid_q;
  reg  [CSH_QPTR_W-1:0]        fetch_c1_ptr_q;
  reg  [CSH_QPTR_W-1:0]        fetch_c1_size_q;
  reg  [CSH_QPTR_W:0]          fetch_c1_diff_q;
  reg  [CSH_QPTR_W:0]          fetch_c1_diff_wrap_q;
  reg  [CSH_QPTR_W:0]          fetch_c1_to_wrap_q;
  reg  [CSH_FETCH_N_W-1:0]         fetch_c1_burst_q;
  reg  [CSH_FETCH_N_W-1:0]         fetch_c1_to_page_q;
  reg  [CSH_QROW_SQ_BASE_W-1:0] fetch_c1_base_q;

  wire [CSH_QPTR_W-1:0] fetch_row_size = qctx_rd_row[CSH_QROW_SQ_SIZE_LSB +: CSH_QPTR_W];
  wire [CSH_QPTR_W-1:0] fetch_row_tail = regs_sq_tail_flat[fetch_row_qid*CSH_QPTR_W +: CSH_QPTR_W];
  wire [CSH_QPTR_W-1:0] fetch_row_ptr  = fetch_ptr_q[fetch_row_qid*CSH_QPTR_W +: CSH_QPTR_W];
  wire [CSH_QPTR_W:0]   fetch_row_diff = {1'b0, fetch_row_tail} - {1'b0, fetch_row_ptr};
  wire [CSH_QPTR_W:0]   fetch_row_to_wrap = {1'b0, fetch_row_size} + 1'b1 - {1'b0, fetch_row_ptr};
  wire [CSH_FETCH_ENTRY_SHIFT:0] fetch_row_to_page = CSH_FETCH_PAGE_ENTRIES[CSH_FETCH_ENTRY_SHIFT:0] -
                                                 {1'b0, fetch_row_ptr[CSH_FETCH_ENTRY_SHIFT-1:0]};
  wire fetch_row_pick = qctx_fetch_rd_valid && (fetch_row_kind == CSH_FETCH_RD_PICK);
  wire fetch_row_prio = qctx_fetch_rd_valid && (fetch_row_kind == CSH_FETCH_RD_PRIO);

  reg [CSH_FETCH_N_W-1:0] fetch_burst_limit;

  always @(*) begin
    case (fw_arb_burst)
      3'd0:    fetch_burst_limit = 4'd1;
      3'd1:    fetch_burst_limit = 4'd2;
      3'd2:    fetch_burst_limit = 4'd4;
      default: fetch_burst_limit = CSH_FETCH_N_MAX;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_c1_valid_q <= 1'b0;
      fetch_c1_qid_q   <= {CSH_QID_W{1'b0}};
    end else begin
      fetch_c1_valid_q <= fetch_row_pick;
      fetch_c1_qid_q   <= fetch_row_qid;
    end
  end

  always @(posedge clk) begin
    if (fetch_row_pick) begin
      fetch_c1_ptr_q       <= fetch_row_ptr;
      fetch_c1_size_q      <= fetch_row_size;
      fetch_c1_diff_q      <= fetch_row_diff;
      fetch_c1_diff_wrap_q <= fetch_row_diff + {1'b0, fetch_row_size} + 1'b1;
      fetch_c1_to_wrap_q   <= fetch_row_to_wrap;
      fetch_c1_burst_q     <= fetch_burst_limit;
      fetch_c1_to_page_q   <= (fetch_row_to_page > {3'd0, CSH_FETCH_N_MAX}) ? CSH_FETCH_N_MAX :
                              fetch_row_to_page[CSH_FETCH_N_W-1:0];
      fetch_c1_base_q      <= qctx_rd_row[CSH_QROW_SQ_BASE_LSB +: CSH_QROW_SQ_BASE_W];
    end
  end

  // ----------------------------------------------------------------------------
  // Stage C2: entry count, reservation and pointer update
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
  wire [CSH_FETCH_CNT_W-1:0] fetch_io_left = CSH_FETCH_IO_LIMIT[CSH_FETCH_CNT_W-1:0] - fetch_io_q;
  wire [CSH_FETCH_N_W-1:0] fetch_c2_ctx_lim = (fetch_c1_qid_q == {CSH_QID_W{1'b0}}) ?
                                          sat_n({{(CSH_QPTR_W+1-CSH_FETCH_CNT_W){1'b0}}, fetch_credits_q}) :
                                          min_n(sat_n({{(CSH_QPTR_W+1-CSH_FETCH_CNT_W){1'b0}}, fetch_credits_q}),
                                                sat_n({{(CSH_QPTR_W+1-CSH_FETCH_CNT_W){1'b0}}, fetch_io_left}));
  wire [CSH_FETCH_N_W-1:0] fetch_c2_ring_lim = sat_n({{(CSH_QPTR_W+1-CSH_FETCH_RING_PTR_W){1'b0}}, fetch_ring_free});
  wire [CSH_FETCH_N_W-1:0] fetch_c2_queue_n = min_n(min_n(sat_n(fetch_c2_avail), sat_n(fetch_c1_to_wrap_q)),
                                                min_n(fetch_c1_burst_q, fetch_c1_to_page_q));
  wire [CSH_FETCH_N_W-1:0] fetch_c2_res_n = min_n(fetch_c2_ctx_lim, fetch_c2_ring_lim);
  wire                 fetch_c2_allowed = regs_fetch_enable && qctx_sq_valid[fetch_c1_qid_q] &&
                                          !qctx_sq_deleting[fetch_c1_qid_q];

  wire                  fetch_hrdq_in_ready;
  wire                  fetch_c2_go    = fetch_c1_valid_q;
  wire [CSH_FETCH_N_W-1:0]  fetch_c2_n     = fetch_c2_allowed ? min_n(fetch_c2_queue_n, fetch_c2_res_n) :
                                         {CSH_FETCH_N_W{1'b0}};
  wire                  fetch_c2_issue = fetch_c2_go && (fetch_c2_n != {CSH_FETCH_N_W{1'b0}});
  wire                  fetch_c2_empty = fetch_c2_go && (fetch_c2_avail == {(CSH_QPTR_W+1){1'b0}});
  wire [CSH_QPTR_W:0]   fetch_c2_next  = {1'b0, fetch_c1_ptr_q} + {{(CSH_QPTR_W+1-CSH_FETCH_N_W){1'b0}}, fetch_c2_n};
  wire                  fetch_c2_wrap  = (fetch_c2_next == {1'b0, fetch_c1_size_q} + 1'b1);
  wire [CSH_QPTR_W-1:0] fetch_c2_ptr_new = fetch_c2_wrap ? {CSH_QPTR_W{1'b0}} : fetch_c2_next[CSH_QPTR_W-1:0];
  wire [CSH_SQE_SLOT_W-1:0] fetch_c2_slot;

  // C2 never stalls, because a pick is taken only while the issue FIFO has room
  // for every pick already in flight
  wire [CSH_HADDR_W-1:0] fetch_c2_addr = {fetch_c1_base_q, {CSH_PAGE_OFS_W{1'b0}}} +
                                         {{(CSH_HADDR_W-CSH_QPTR_W-CSH_FETCH_ENTRY_SHIFT){1'b0}},
                                          fetch_c1_ptr_q, {CSH_FETCH_ENTRY_SHIFT{1'b0}}};

  wire fetch_hrdq_out_valid;
  wire [CSH_HADDR_W+CSH_RD_BEATS_W+CSH_COOKIE_W-1:0] fetch_hrdq_out_data;

  csh_fifo #(
    .WIDTH (CSH_HADDR_W + CSH_RD_BEATS_W + CSH_COOKIE_W),
    .DEPTH (CSH_FETCH_HRDQ_DEPTH)
  ) u_hrdq (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (fetch_c2_issue),
    .in_ready   (fetch_hrdq_in_ready),
    .in_data    ({fetch_c2_addr,
                  {fetch_c2_n, 1'b0},
                  {{(CSH_COOKIE_W-CSH_SQE_SLOT_W){1'b0}}, fetch_c2_slot}}),
    .out_valid  (fetch_hrdq_out_valid),
    .out_ready  (fetch_hrd_ready),
    .out_data   (fetch_hrdq_out_data),
    .fifo_count (fetch_hrdq_count)
  );

  assign fetch_hrd_valid = fetch_hrdq_out_valid;
  assign {fetch_hrd_addr, fetch_hrd_beats, fetch_hrd_cookie} = fetch_hrdq_out_data;

  // ----------------------------------------------------------------------------
  // Staging ring
  // ----------------------------------------------------------------------------
  wire                 fetch_adv_valid;
  wire [CSH_QID_W-1:0] fetch_adv_sqid;
  wire                 fetch_adv_wrap;
  wire                 fetch_drop_valid;
  wire [CSH_QID_W-1:0] fetch_drop_sqid;

  csh_fetch_ring u_ring (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ring_rsv_valid      (fetch_c2_issue),
    .ring_rsv_n          (fetch_c2_n),
    .ring_rsv_sqid       (fetch_c1_qid_q),
    .ring_rsv_wrap_last  (fetch_c2_wrap),
    .ring_rsv_slot       (fetch_c2_slot),
    .ring_free           (fetch_ring_free),
    .ring_empty          (fetch_ring_empty),
    .dma_fetch_rsp_valid (dma_fetch_rsp_valid),
    .dma_rsp_cookie      (dma_rsp_cookie),
    .dma_rsp_beat        (dma_rsp_beat),
    .dma_rsp_data        (dma_rsp_data),
    .dma_rsp_err         (dma_rsp_err),
    .fetch_cmd_valid     (fetch_cmd_valid),
    .fetch_cmd_ready     (fetch_cmd_ready),
    .fetch_cmd_sqe       (fetch_cmd_sqe),
    .fetch_cmd_sqid      (fetch_cmd_sqid),
    .fetch_cmd_seq       (fetch_cmd_seq),
    .fetch_seq_next      (fetch_seq_next),
    .ring_adv_valid      (fetch_adv_valid),
    .ring_adv_sqid       (fetch_adv_sqid),
    .ring_adv_wrap       (fetch_adv_wrap),
    .ring_drop_valid     (fetch_drop_valid),
    .ring_drop_sqid      (fetch_drop_sqid)
  );

  assign fetch_fatal = fetch_drop_valid;

  // ----------------------------------------------------------------------------
  // Per-SQ bit updates
  // ----------------------------------------------------------------------------
  wire fetch_invalidate = qctx_evt_valid && (qctx_evt_op == CSH_QOP_INVALIDATE);
  integer queue_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending_q   <= {NUM_QUEUES{1'b0}};
      fetch_busy_q      <= {NUM_QUEUES{1'b0}};
      fetch_recheck_q   <= {NUM_QUEUES{1'b0}};
      fetch_prio_want_q <= {NUM_QUEUES{1'b0}};
    end else begin
      for (queue_index = 0; queue_index < NUM_QUEUES; queue_index = queue_index + 1) begin
        // Release at C2; a doorbell since the pick keeps the queue pending
        if (fetch_c2_go && (fetch_c1_qid_q == queue_index[CSH_QID_W-1:0])) begin
          fetch_busy_q[queue_index]    <= 1'b0;
          fetch_recheck_q[queue_index] <= 1'b0;
          if (fetch_c2_empty && !fetch_recheck_q[queue_index] &&
              !(regs_sq_db_valid && (regs_sq_db_qid == queue_index[CSH_QID_W-1:0]))) begin
            fetch_pending_q[queue_index] <= 1'b0;
          end
        end

        if (fetch_pick && (fetch_arb_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_busy_q[queue_index]    <= 1'b1;
          fetch_recheck_q[queue_index] <= 1'b0;
        end

        if (regs_sq_db_valid && (regs_sq_db_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_pending_q[queue_index] <= 1'b1;
          if (fetch_busy_q[queue_index] || (fetch_pick && (fetch_arb_qid == queue_index[CSH_QID_W-1:0]))) begin
            fetch_recheck_q[queue_index] <= 1'b1;
          end
        end

        if (fetch_create && (qctx_evt_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_pending_q[queue_index]   <= 1'b0;
          fetch_recheck_q[queue_index]   <= 1'b0;
          fetch_prio_want_q[queue_index] <= 1'b1;
        end else if (fetch_prio_rd_req && (fetch_prio_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_prio_want_q[queue_index] <= 1'b0;
        end

        if (fetch_invalidate) begin
          fetch_pending_q[queue_index] <= 1'b0;
          fetch_recheck_q[queue_index] <= 1'b0;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Per-SQ pointers, counts and priorities
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr_q      <= {(NUM_QUEUES*CSH_QPTR_W){1'b0}};
      fetch_head_q     <= {(NUM_QUEUES*CSH_QPTR_W){1'b0}};
      fetch_inflight_q <= {(NUM_QUEUES*CSH_FETCH_CNT_W){1'b0}};
      fetch_prio_q     <= {(NUM_QUEUES*CSH_PRIO_W){1'b0}};
    end else begin
      for (queue_index = 0; queue_index < NUM_QUEUES; queue_index = queue_index + 1) begin
        if (fetch_create && (qctx_evt_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_ptr_q[queue_index*CSH_QPTR_W +: CSH_QPTR_W]  <= {CSH_QPTR_W{1'b0}};
          fetch_head_q[queue_index*CSH_QPTR_W +: CSH_QPTR_W] <= {CSH_QPTR_W{1'b0}};
        end else begin
          if (fetch_c2_issue && (fetch_c1_qid_q == queue_index[CSH_QID_W-1:0])) begin
            fetch_ptr_q[queue_index*CSH_QPTR_W +: CSH_QPTR_W] <= fetch_c2_ptr_new;
          end
          if (fetch_adv_valid && (fetch_adv_sqid == queue_index[CSH_QID_W-1:0])) begin
            fetch_head_q[queue_index*CSH_QPTR_W +: CSH_QPTR_W] <=
                fetch_adv_wrap ? {CSH_QPTR_W{1'b0}} :
                fetch_head_q[queue_index*CSH_QPTR_W +: CSH_QPTR_W] + 1'b1;
          end
        end

        fetch_inflight_q[queue_index*CSH_FETCH_CNT_W +: CSH_FETCH_CNT_W] <=
            fetch_inflight_q[queue_index*CSH_FETCH_CNT_W +: CSH_FETCH_CNT_W] +
            ((fetch_c2_issue && (fetch_c1_qid_q == queue_index[CSH_QID_W-1:0])) ?
             {{(CSH_FETCH_CNT_W-CSH_FETCH_N_W){1'b0}}, fetch_c2_n} : {CSH_FETCH_CNT_W{1'b0}}) -
            {{(CSH_FETCH_CNT_W-1){1'b0}}, (cpl_free_valid && (cpl_free_sqid == queue_index[CSH_QID_W-1:0]))} -
            {{(CSH_FETCH_CNT_W-1){1'b0}}, (fetch_drop_valid && (fetch_drop_sqid == queue_index[CSH_QID_W-1:0]))};

        if (fetch_row_prio && (fetch_row_qid == queue_index[CSH_QID_W-1:0])) begin
          fetch_prio_q[queue_index*CSH_PRIO_W +: CSH_PRIO_W] <=
              qctx_rd_row[CSH_QROW_SQ_PRIO_LSB +: CSH_PRIO_W];
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Context credits
  // ----------------------------------------------------------------------------
  wire fetch_free_io = cpl_free_valid && (cpl_free_sqid != {CSH_QID_W{1'b0}});
  wire fetch_drop_io = fetch_drop_valid && (fetch_drop_sqid != {CSH_QID_W{1'b0}});
  wire fetch_c2_io   = fetch_c2_issue && (fetch_c1_qid_q != {CSH_QID_W{1'b0}});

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
  genvar idle_index;

  generate
    for (idle_index = 0; idle_index < NUM_QUEUES; idle_index = idle_index + 1) begin : g_idle
      assign fetch_sq_idle[idle_index] = !fetch_busy_q[idle_index] &&
          (fetch_inflight_q[idle_index*CSH_FETCH_CNT_W +: CSH_FETCH_CNT_W] == {CSH_FETCH_CNT_W{1'b0}});
    end
  endgenerate

  assign fetch_idle = fetch_ring_empty && !fetch_hrdq_out_valid && !fetch_c1_valid_q &&
                      !fetch_pickq_out_valid && !fetch_qrd_valid_q && !fetch_cmd_valid &&
                      (fetch_busy_q == {NUM_QUEUES{1'b0}});

endmodule
