// ============================================================================
// csh_fetch_formal.sv
// Fetch proof wrapper, environment rules and lemmas
// ============================================================================

module csh_fetch_formal (
    input logic                      clk,
    input logic [4*12-1:0]           tail_next_flat,
    input logic [3:0]                size_next,
    input logic                      fetch_qrd_ready,
    input logic                      qctx_fetch_rd_valid,
    input logic [255:0]              qctx_rd_row,
    input logic [3:0]                qctx_sq_valid,
    input logic [3:0]                qctx_sq_deleting,
    input logic                      qctx_evt_valid,
    input logic [2:0]                qctx_evt_op,
    input logic [5:0]                qctx_evt_qid,
    input logic                      regs_sq_db_valid,
    input logic [5:0]                regs_sq_db_qid,
    input logic                      regs_fetch_enable,
    input logic                      regs_arb_wrr,
    input logic                      fetch_hrd_ready,
    input logic                      dma_fetch_rsp_valid,
    input logic [9:0]                dma_rsp_cookie,
    input logic [3:0]                dma_rsp_beat,
    input logic [255:0]              dma_rsp_data,
    input logic                      dma_rsp_err,
    input logic                      dma_rsp_last,
    input logic [2:0]                fw_arb_burst,
    input logic [7:0]                fw_arb_lpw,
    input logic [7:0]                fw_arb_mpw,
    input logic [7:0]                fw_arb_hpw,
    input logic                      cpl_free_valid,
    input logic [7:0]                cpl_free_ctx,
    input logic [5:0]                cpl_free_sqid,
    input logic                      fetch_cmd_ready
);

  localparam int NQ     = 4;
  localparam int NCTX   = 8;
  localparam int QPTR_W = 12;
  localparam int SLOTS  = 32;
  localparam int ROW_W  = 23;
  localparam int CNT_W  = 9;
  localparam int MAXQ   = 16;
  localparam int RUN    = 8;

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  // ----------------------------------------------------------------------------
  // Unit under proof
  // ----------------------------------------------------------------------------
  wire                  fetch_qrd_valid;
  wire [5:0]            fetch_qrd_qid;
  wire                  fetch_sqt_rd_valid;
  wire [5:0]            fetch_sqt_rd_qid;
  wire [QPTR_W-1:0]     regs_sqt_rd_data;
  wire [NQ-1:0]         fetch_sq_idle;
  wire                  fetch_idle;
  wire                  fetch_fatal;
  wire                  fetch_hrd_valid;
  wire [63:0]           fetch_hrd_addr;
  wire [4:0]            fetch_hrd_beats;
  wire [9:0]            fetch_hrd_cookie;
  wire                  fetch_cmd_valid;
  wire [511:0]          fetch_cmd_sqe;
  wire [5:0]            fetch_cmd_sqid;
  wire [15:0]           fetch_cmd_seq;
  wire [QPTR_W-1:0]     fetch_cmd_slot;
  wire [15:0]           fetch_seq_next;
  logic [NQ*QPTR_W-1:0] tail_q;

  csh_fetch #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (NCTX)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_qrd_valid    (fetch_qrd_valid),
      .fetch_qrd_qid      (fetch_qrd_qid),
      .fetch_sqt_rd_valid (fetch_sqt_rd_valid),
      .fetch_sqt_rd_qid   (fetch_sqt_rd_qid),
      .fetch_sq_idle      (fetch_sq_idle),
      .fetch_idle         (fetch_idle),
      .fetch_fatal        (fetch_fatal),
      .fetch_hrd_valid    (fetch_hrd_valid),
      .fetch_hrd_addr     (fetch_hrd_addr),
      .fetch_hrd_beats    (fetch_hrd_beats),
      .fetch_hrd_cookie   (fetch_hrd_cookie),
      .fetch_cmd_valid    (fetch_cmd_valid),
      .fetch_cmd_sqe      (fetch_cmd_sqe),
      .fetch_cmd_sqid     (fetch_cmd_sqid),
      .fetch_cmd_seq      (fetch_cmd_seq),
      .fetch_cmd_slot     (fetch_cmd_slot),
      .fetch_seq_next     (fetch_seq_next),
      .fetch_qrd_ready    (fetch_qrd_ready),
      .qctx_fetch_rd_valid(qctx_fetch_rd_valid),
      .qctx_rd_row        (qctx_rd_row),
      .qctx_sq_valid      (qctx_sq_valid),
      .qctx_sq_deleting   (qctx_sq_deleting),
      .qctx_evt_valid     (qctx_evt_valid),
      .qctx_evt_op        (qctx_evt_op),
      .qctx_evt_qid       (qctx_evt_qid),
      .regs_sqt_rd_data   (regs_sqt_rd_data),
      .regs_sq_db_valid   (regs_sq_db_valid),
      .regs_sq_db_qid     (regs_sq_db_qid),
      .regs_fetch_enable  (regs_fetch_enable),
      .regs_arb_wrr       (regs_arb_wrr),
      .fetch_hrd_ready    (fetch_hrd_ready),
      .dma_fetch_rsp_valid(dma_fetch_rsp_valid),
      .dma_rsp_cookie     (dma_rsp_cookie),
      .dma_rsp_beat       (dma_rsp_beat),
      .dma_rsp_data       (dma_rsp_data),
      .dma_rsp_err        (dma_rsp_err),
      .dma_rsp_last       (dma_rsp_last),
      .fw_arb_burst       (fw_arb_burst),
      .fw_arb_lpw         (fw_arb_lpw),
      .fw_arb_mpw         (fw_arb_mpw),
      .fw_arb_hpw         (fw_arb_hpw),
      .cpl_free_valid     (cpl_free_valid),
      .cpl_free_ctx       (cpl_free_ctx),
      .cpl_free_sqid      (cpl_free_sqid),
      .fetch_cmd_ready    (fetch_cmd_ready)
  );

  // Entries from b forward to a in a queue of size_field + 1 entries
  function automatic logic [QPTR_W:0] span(input logic [QPTR_W-1:0] a, input logic [QPTR_W-1:0] b,
                                           input logic [QPTR_W-1:0] size_field);
    span = (a >= b) ? ({1'b0, a} - {1'b0, b}) : ({1'b0, a} + {1'b0, size_field} + 1'b1 - {1'b0, b});
  endfunction

  // Slot a + b in a queue of size_field + 1 entries, for a inside the queue
  function automatic logic [QPTR_W-1:0] advance(input logic [QPTR_W-1:0] a, input logic [QPTR_W-1:0] b,
                                               input logic [QPTR_W-1:0] size_field);
    logic [QPTR_W:0] sum;
    sum     = {1'b0, a} + {1'b0, b};
    advance = (sum > {1'b0, size_field}) ? QPTR_W'(sum - {1'b0, size_field} - 1'b1) : sum[QPTR_W-1:0];
  endfunction

  // ----------------------------------------------------------------------------
  // Queue IDs in range
  // ----------------------------------------------------------------------------
  always_comb begin
    assume (regs_sq_db_qid < NQ);
    assume (qctx_evt_qid < NQ);
    assume (cpl_free_sqid < NQ);
  end

  // ----------------------------------------------------------------------------
  // Queue sizes and creation
  // ----------------------------------------------------------------------------
  // A queue is created only while it is invalid and idle, which the SQ
  // deletion rule guarantees. Its size is any legal value, fixed until the
  // next creation. Before the first creation it is a free constant.
  wire create = qctx_evt_valid && (qctx_evt_op == 3'd0);
  logic [NQ*QPTR_W-1:0] size_q;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (create && (qctx_evt_qid == 6'(q))) begin
        size_q[q*QPTR_W+:QPTR_W] <= {8'd0, size_next};
      end
    end
  end

  always_comb begin
    if (rst_n && create) begin
      assume (!qctx_sq_valid[qctx_evt_qid[1:0]]);
      assume (fetch_sq_idle[qctx_evt_qid[1:0]]);
    end
  end

  // Sizes up to 16 entries keep the proof small and still wrap every path
  always_comb assume (size_next <= 4'd15);

  generate
    for (genvar gq = 0; gq < NQ; gq++) begin : g_size
      always_comb assume (size_q[gq*QPTR_W+:QPTR_W] <= 12'd15);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Queue attribute rows
  // ----------------------------------------------------------------------------
  // Rows return in request order, one per accepted request, with the size of
  // the queue they were read for.
  logic [2:0] rows_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_owed_q <= '0;
    end else begin
      rows_owed_q <= rows_owed_q + 3'(fetch_qrd_valid && fetch_qrd_ready) - 3'(qctx_fetch_rd_valid);
    end
  end

  always_comb begin
    if (rst_n && qctx_fetch_rd_valid) begin
      assume (rows_owed_q != 3'd0);
      assume (qctx_rd_row[52+:QPTR_W] == size_q[u_fetch.fetch_row_qid[1:0]*QPTR_W+:QPTR_W]);
    end
    if (!rst_n) begin
      assume (!qctx_fetch_rd_valid);
    end
  end

  // ----------------------------------------------------------------------------
  // Unit state used below
  // ----------------------------------------------------------------------------
  wire [NQ*QPTR_W-1:0] head_flat      = u_fetch.u_csh_fetch_props.head_q;
  wire [NQ*QPTR_W-1:0] tail_seen_flat = u_fetch.u_csh_fetch_props.tail_seen_q;
  wire [NQ*QPTR_W-1:0] known_size     = u_fetch.u_csh_fetch_props.size_q;
  wire [NQ-1:0]        known          = u_fetch.u_csh_fetch_props.known_q;
  wire [NQ*ROW_W-1:0]  ref_row        = u_fetch.u_csh_fetch_props.ref_row_q;
  wire [NQ*CNT_W-1:0]  ref_retired    = u_fetch.u_csh_fetch_props.ref_retired_q;
  wire [NQ*CNT_W-1:0]  ref_issued     = u_fetch.u_csh_fetch_props.ref_issued_q;
  wire [5:0]           last_pick_qid  = u_fetch.u_csh_fetch_props.pick_qid_q;
  wire [NQ-1:0]        ready          = u_fetch.fetch_row_ready;
  wire                 pop            = u_fetch.u_ring.ring_pop;
  wire [5:0]           pop_sqid       = u_fetch.u_ring.ring_head_sqid;
  wire                 leave          = u_fetch.u_ring.ring_leave;
  wire [QPTR_W-1:0]    leave_slot     = u_fetch.u_ring.ring_table_rdata - 12'(u_fetch.u_ring.ring_head_dist);

  // ----------------------------------------------------------------------------
  // SQ tail written by the host
  // ----------------------------------------------------------------------------
  // A new tail lies inside the queue and moves forward from the old tail
  // without reaching the consumed head, so no submitted entry is overwritten.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (create && (qctx_evt_qid == 6'(q))) begin
          tail_q[q*QPTR_W+:QPTR_W] <= '0;
        end else begin
          tail_q[q*QPTR_W+:QPTR_W] <= tail_next_flat[q*QPTR_W+:QPTR_W];
        end
      end
    end
  end

  generate
    for (genvar gq = 0; gq < NQ; gq++) begin : g_tail
      wire [QPTR_W-1:0] size      = size_q[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] tail      = tail_q[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] tail_next = tail_next_flat[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] head      = head_flat[gq*QPTR_W+:QPTR_W];

      always_comb begin
        assume (tail_next <= size);
        assume (span(tail_next, head, size) >= span(tail, head, size));
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // SQ tail RAM read port
  // ----------------------------------------------------------------------------
  // Data comes one cycle after the read, from the tail before any write in the
  // read cycle. In any other cycle it is a free value.
  logic              sqt_valid_q;
  logic [QPTR_W-1:0] sqt_data_q;
  (* anyseq *) logic [QPTR_W-1:0] sqt_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqt_valid_q <= 1'b0;
    end else begin
      sqt_valid_q <= fetch_sqt_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_sqt_rd_valid) begin
      sqt_data_q <= tail_q[fetch_sqt_rd_qid[1:0]*QPTR_W+:QPTR_W];
    end
  end

  assign regs_sqt_rd_data = sqt_valid_q ? sqt_data_q : sqt_free;

  always_comb begin
    if (rst_n && fetch_sqt_rd_valid) begin
      assume (fetch_sqt_rd_qid < NQ);
    end
  end

  // ----------------------------------------------------------------------------
  // SQ read data
  // ----------------------------------------------------------------------------
  // A beat lands only on a half slot of an accepted read that has not landed yet
  logic [SLOTS-1:0] owed_low_q;
  logic [SLOTS-1:0] owed_high_q;
  wire  [4:0]       land_slot = dma_rsp_cookie[4:0] + {1'b0, dma_rsp_beat[3:1]};
  wire              hrd_take  = fetch_hrd_valid && fetch_hrd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_low_q  <= '0;
      owed_high_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (hrd_take && (5'(s - fetch_hrd_cookie[4:0]) < 5'(fetch_hrd_beats[4:1])) &&
            (fetch_hrd_beats[4:1] != 4'd0)) begin
          owed_low_q[s]  <= 1'b1;
          owed_high_q[s] <= 1'b1;
        end
        if (dma_fetch_rsp_valid && (land_slot == 5'(s))) begin
          if (dma_rsp_beat[0]) owed_high_q[s] <= 1'b0;
          else owed_low_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (dma_fetch_rsp_valid) begin
      assume (rst_n);
      assume (dma_rsp_beat[0] ? owed_high_q[land_slot] : owed_low_q[land_slot]);
    end
  end

  // ----------------------------------------------------------------------------
  // Frees from the completion engine
  // ----------------------------------------------------------------------------
  // A context is freed only for an entry that left on fetch_cmd
  logic [NQ*4-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        held_q[q*4+:4] <= held_q[q*4+:4] +
                          4'(fetch_cmd_valid && fetch_cmd_ready && (fetch_cmd_sqid == 6'(q))) -
                          4'(cpl_free_valid && (cpl_free_sqid == 6'(q)));
      end
    end
  end

  always_comb begin
    if (cpl_free_valid) begin
      assume (rst_n);
      assume (held_q[cpl_free_sqid[1:0]*4+:4] != 4'd0);
    end
  end

  // ----------------------------------------------------------------------------
  // Submitted entries
  // ----------------------------------------------------------------------------
  // An entry is submitted when the tail moves over its slot and taken when the
  // consumed head moves over it. Every entry offered on fetch_cmd must be
  // submitted and not yet taken, so none is offered twice or skipped.
  logic [NQ*MAXQ-1:0] submitted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      submitted_q <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        for (int s = 0; s < MAXQ; s++) begin
          if (create && (qctx_evt_qid == 6'(q))) begin
            submitted_q[q*MAXQ+s] <= 1'b0;
          end else if (pop && (pop_sqid == 6'(q)) && (head_flat[q*QPTR_W+:QPTR_W] == 12'(s))) begin
            submitted_q[q*MAXQ+s] <= 1'b0;
          end else if ((12'(s) <= size_q[q*QPTR_W+:QPTR_W]) &&
                       (span(12'(s), tail_q[q*QPTR_W+:QPTR_W], size_q[q*QPTR_W+:QPTR_W]) <
                        span(tail_next_flat[q*QPTR_W+:QPTR_W], tail_q[q*QPTR_W+:QPTR_W],
                             size_q[q*QPTR_W+:QPTR_W]))) begin
            submitted_q[q*MAXQ+s] <= 1'b1;
          end
        end
      end
    end
  end

  a_offer_submitted :
  assert property (@(posedge clk) !rst_n || !leave ||
      ((leave_slot < 12'(MAXQ)) &&
       submitted_q[pop_sqid[1:0]*MAXQ+leave_slot[3:0]]));

  a_pop_submitted :
  assert property (@(posedge clk) !rst_n || !pop ||
      submitted_q[pop_sqid[1:0]*MAXQ+head_flat[pop_sqid[1:0]*QPTR_W+:4]]);

  // ============================================================================
  // Lemmas
  // ============================================================================
  // The lemmas below state the invariants that tie the pipeline, the rows and
  // the staging ring to the reference state, so that induction closes. Each
  // is asserted and proved with the properties.

  // ----------------------------------------------------------------------------
  // FIFO occupancy
  // ----------------------------------------------------------------------------
  a_pickq_shape :
  assert property (@(posedge clk) !rst_n ||
      ((u_fetch.u_pickq.fifo_count_q <= 3'd4) &&
       (u_fetch.u_pickq.fifo_wr_ptr == 2'(u_fetch.u_pickq.fifo_rd_ptr + u_fetch.u_pickq.fifo_count_q)) &&
       (u_fetch.u_pickq.fifo_full_q == (u_fetch.u_pickq.fifo_count_q == 3'd4)) &&
       (u_fetch.u_pickq.fifo_nonempty_q == (u_fetch.u_pickq.fifo_count_q != 3'd0))));

  a_pickd_shape :
  assert property (@(posedge clk) !rst_n ||
      ((u_fetch.u_row.u_pickd.fifo_count_q <= 3'd4) &&
       (u_fetch.u_row.u_pickd.fifo_wr_ptr == 2'(u_fetch.u_row.u_pickd.fifo_rd_ptr + u_fetch.u_row.u_pickd.fifo_count_q)) &&
       (u_fetch.u_row.u_pickd.fifo_full_q == (u_fetch.u_row.u_pickd.fifo_count_q == 3'd4)) &&
       (u_fetch.u_row.u_pickd.fifo_nonempty_q == (u_fetch.u_row.u_pickd.fifo_count_q != 3'd0))));

  wire [3:0] hrdq_end = 4'(u_fetch.u_row.u_hrdq.fifo_rd_ptr) + 4'(u_fetch.u_row.u_hrdq.fifo_count_q);

  a_hrdq_shape :
  assert property (@(posedge clk) !rst_n ||
      ((u_fetch.u_row.u_hrdq.fifo_count_q <= 3'd6) && (u_fetch.u_row.u_hrdq.fifo_rd_ptr <= 3'd5) &&
       (u_fetch.u_row.u_hrdq.fifo_wr_ptr == 3'((hrdq_end >= 4'd6) ? (hrdq_end - 4'd6) : hrdq_end)) &&
       (u_fetch.u_row.u_hrdq.fifo_full_q == (u_fetch.u_row.u_hrdq.fifo_count_q == 3'd6)) &&
       (u_fetch.u_row.u_hrdq.fifo_nonempty_q == (u_fetch.u_row.u_hrdq.fifo_count_q != 3'd0))));

  // ----------------------------------------------------------------------------
  // Row clear after reset
  // ----------------------------------------------------------------------------
  a_init_row :
  assert property (@(posedge clk) !rst_n ||
      (u_fetch.u_row.fetch_init_q ? (u_fetch.u_row.fetch_init_row_q < 6'd4) : (u_fetch.u_row.fetch_init_row_q == 6'd4)));

  // ----------------------------------------------------------------------------
  // Pick pipeline
  // ----------------------------------------------------------------------------
  wire [1:0] pq_rd    = u_fetch.u_pickq.fifo_rd_ptr;
  wire [2:0] pq_count = u_fetch.u_pickq.fifo_count_q;
  wire [1:0] pd_rd    = u_fetch.u_row.u_pickd.fifo_rd_ptr;
  wire [2:0] pd_count = u_fetch.u_row.u_pickd.fifo_count_q;
  wire       c1_pick   = u_fetch.fetch_c1_pick_q;
  wire       c1_create = u_fetch.fetch_c1_create_q;
  wire [5:0] c1_qid    = u_fetch.fetch_c1_qid_q;

  logic [6:0]  pq_entry [4];
  logic [32:0] pd_entry [4];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      pq_entry[k] = u_fetch.u_pickq.fifo_mem[k];
      pd_entry[k] = u_fetch.u_row.u_pickd.fifo_mem[k];
    end
  end

  // Position i of the request FIFO, oldest first, and its rank among picks
  logic [3:0]      pq_valid;
  logic [3:0]      pq_create;
  logic [4*6-1:0]  pq_qid;
  logic [4*3-1:0]  pq_rank;
  logic [2:0]      pq_picks;

  always_comb begin
    pq_picks = '0;
    for (int i = 0; i < 4; i++) begin
      pq_valid[i]       = (3'(i) < pq_count);
      pq_create[i]      = pq_entry[2'(pq_rd + 2'(i))][6];
      pq_qid[i*6+:6]    = pq_entry[2'(pq_rd + 2'(i))][5:0];
      pq_rank[i*3+:3]   = pq_picks;
      if (pq_valid[i] && !pq_create[i]) begin
        pq_picks = pq_picks + 1'b1;
      end
    end
  end

  a_pq_qid :
  assert property (@(posedge clk) !rst_n ||
      ((!pq_valid[0] || ((pq_qid[0+:6] < 6'd4) && ready[pq_qid[0+:2]])) &&
       (!pq_valid[1] || ((pq_qid[6+:6] < 6'd4) && ready[pq_qid[6+:2]])) &&
       (!pq_valid[2] || ((pq_qid[12+:6] < 6'd4) && ready[pq_qid[12+:2]])) &&
       (!pq_valid[3] || ((pq_qid[18+:6] < 6'd4) && ready[pq_qid[18+:2]]))));

  // The row of a pick cannot return before its tail and pointer are queued,
  // because its request is still waiting on the row read port.
  wire [1:0] pq_last = 2'(pq_count - 3'd1);

  a_pick_rd :
  assert property (@(posedge clk) !rst_n || !u_fetch.u_row.fetch_pick_rd_q ||
      (u_fetch.fetch_qrd_valid_q && (pq_count != 3'd0) && !pq_create[pq_last]));

  a_rows_owed :
  assert property (@(posedge clk) !rst_n || (32'(pq_count) == 32'(u_fetch.fetch_qrd_valid_q) + 32'(rows_owed_q)));

  a_pend_count :
  assert property (@(posedge clk) !rst_n || (32'(u_fetch.fetch_pend_q) == 32'(pq_picks) + 32'(c1_pick)));

  a_pickd_count :
  assert property (@(posedge clk) !rst_n || (32'(pd_count) + 32'(u_fetch.u_row.fetch_pick_rd_q) == 32'(pq_picks)));

  a_sqt_valid :
  assert property (@(posedge clk) !rst_n || (sqt_valid_q == u_fetch.u_row.fetch_pick_rd_q));

  a_c1_one :
  assert property (@(posedge clk) !rst_n || !(c1_pick && c1_create));

  a_c1_qid :
  assert property (@(posedge clk) !rst_n || !(c1_pick || c1_create) || ((c1_qid < 6'd4) && ready[c1_qid[1:0]]));

  a_hrdq_room :
  assert property (@(posedge clk) !rst_n || (32'(u_fetch.u_row.u_hrdq.fifo_count_q) + 32'(u_fetch.fetch_pend_q) <= 6));

  a_retire_qids :
  assert property (@(posedge clk) !rst_n ||
      ((!u_fetch.u_row.fetch_r1_valid_q || ((u_fetch.fetch_r1_qid_q < 6'd4) && ready[u_fetch.fetch_r1_qid_q[1:0]])) &&
       (!u_fetch.u_row.fetch_rw_valid_q || (u_fetch.u_row.fetch_rw_qid_q < 6'd4)) &&
       (!u_fetch.u_row.fetch_iw_valid_q || (u_fetch.u_row.fetch_iw_qid_q < 6'd4))));

  // Writes of the last cycle, kept for the retire bypass
  a_retire_bypass :
  assert property (@(posedge clk) !rst_n ||
      ((!u_fetch.u_row.fetch_rw_valid_q ||
        (u_fetch.u_row.fetch_rw_retired_q == ref_retired[u_fetch.u_row.fetch_rw_qid_q[1:0]*CNT_W+:CNT_W])) &&
       (!u_fetch.u_row.fetch_iw_valid_q ||
        (u_fetch.u_row.fetch_iw_issued_q == ref_issued[u_fetch.u_row.fetch_iw_qid_q[1:0]*CNT_W+:CNT_W]))));

  a_retire_read :
  assert property (@(posedge clk) !rst_n || !u_fetch.u_row.fetch_r1_valid_q ||
      (((u_fetch.u_row.fetch_rw_valid_q && (u_fetch.u_row.fetch_rw_qid_q == u_fetch.fetch_r1_qid_q)) ||
        (u_fetch.u_row.u_retired_ram.rdata_q == ref_retired[u_fetch.fetch_r1_qid_q[1:0]*CNT_W+:CNT_W])) &&
       ((u_fetch.u_row.fetch_iw_valid_q && (u_fetch.u_row.fetch_iw_qid_q == u_fetch.fetch_r1_qid_q)) ||
        (u_fetch.u_row.u_issued_ram.rdata_q == ref_issued[u_fetch.fetch_r1_qid_q[1:0]*CNT_W+:CNT_W]))));

  // ----------------------------------------------------------------------------
  // Staging ring
  // ----------------------------------------------------------------------------
  wire [5:0]          ring_head  = u_fetch.u_ring.ring_head_q;
  wire [5:0]          ring_tail  = u_fetch.u_ring.ring_tail_q;
  wire [5:0]          ring_used  = ring_tail - ring_head;
  wire [SLOTS-1:0]    ring_rsv   = u_fetch.u_ring.ring_rsv_q;
  wire [SLOTS-1:0]    ring_low   = u_fetch.u_ring.ring_low_q;
  wire [SLOTS-1:0]    ring_high  = u_fetch.u_ring.ring_high_q;
  wire [SLOTS-1:0]    ring_err   = u_fetch.u_ring.ring_err_q;
  wire [SLOTS*6-1:0]  ring_sqid  = u_fetch.u_ring.ring_sqid_q;
  wire [SLOTS*3-1:0]  ring_dist  = u_fetch.u_ring.ring_dist_q;
  wire [SLOTS*12-1:0] table_rows = u_fetch.u_ring.u_slot_table.mem_q;
  wire [1:0]          ring_state = u_fetch.u_ring.ring_state_q;
  wire                out_valid  = u_fetch.u_ring.ring_out_valid_q;

  a_ring_used :
  assert property (@(posedge clk) !rst_n || (ring_used <= 6'(NCTX)));

  // Every context credit is free, or held by a ring entry, the offered entry
  // or an entry downstream. Stated globally so that no window count is needed.
  a_ring_credits :
  assert property (@(posedge clk) !rst_n ||
      (32'(u_fetch.fetch_credits_q) + 32'(ring_used) + 32'(u_fetch.u_ring.ring_out_valid_q) + 32'(held_q[3:0]) +
       32'(held_q[7:4]) + 32'(held_q[11:8]) + 32'(held_q[15:12]) == NCTX));

  generate
    for (genvar gs = 0; gs < SLOTS; gs++) begin : g_slot
      wire [4:0] rel = 5'(gs) - ring_head[4:0];

      a_slot_reserved :
      assert property (@(posedge clk) !rst_n || (ring_rsv[gs] == ({1'b0, rel} < ring_used)));

      a_slot_clean :
      assert property (@(posedge clk) !rst_n || ring_rsv[gs] ||
          !(ring_low[gs] || ring_high[gs] || ring_err[gs] || owed_low_q[gs] || owed_high_q[gs]));

      a_slot_owed :
      assert property (@(posedge clk) !rst_n || !((owed_low_q[gs] && ring_low[gs]) || (owed_high_q[gs] && ring_high[gs])));
    end
  endgenerate

  // Entry at position i from the ring head, its SQ and its rank in that SQ
  logic [RUN-1:0]   run_valid;
  logic [RUN*5-1:0] run_slot;
  logic [RUN*2-1:0] run_sq;
  logic [RUN*4-1:0] run_rank;
  logic [NQ*4-1:0]  ring_count;

  always_comb begin
    ring_count = '0;
    for (int i = 0; i < RUN; i++) begin
      run_valid[i]      = (6'(i) < ring_used);
      run_slot[i*5+:5]  = ring_head[4:0] + 5'(i);
      run_sq[i*2+:2]    = ring_sqid[run_slot[i*5+:5]*6+:2];
      run_rank[i*4+:4]  = ring_count[run_sq[i*2+:2]*4+:4];
      if (run_valid[i]) begin
        ring_count[run_sq[i*2+:2]*4+:4] = ring_count[run_sq[i*2+:2]*4+:4] + 1'b1;
      end
    end
  end

  a_ring_total :
  assert property (@(posedge clk) !rst_n ||
      (6'(ring_count[3:0]) + 6'(ring_count[7:4]) + 6'(ring_count[11:8]) + 6'(ring_count[15:12]) == ring_used));

  generate
    for (genvar gi = 0; gi < RUN; gi++) begin : g_run
      wire [4:0]        slot  = run_slot[gi*5+:5];
      wire [1:0]        sq    = run_sq[gi*2+:2];
      wire [2:0]        gap   = ring_dist[slot*3+:3];
      wire [4:0]        last  = slot + 5'(gap);
      wire [4:0]        next  = slot + 5'd1;
      wire [QPTR_W-1:0] entry = table_rows[last*12+:12];
      wire [QPTR_W-1:0] size  = size_q[sq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] head  = head_flat[sq*QPTR_W+:QPTR_W];

      a_run_sqid :
      assert property (@(posedge clk) !rst_n || !run_valid[gi] || (ring_sqid[slot*6+:6] < 6'd4));

      // Entries of one read sit in consecutive slots, last one at distance 0
      a_run_group :
      assert property (@(posedge clk) !rst_n || !run_valid[gi] || (gap == 3'd0) ||
          ((6'(gi + 1) < ring_used) && (ring_sqid[next*6+:6] == ring_sqid[slot*6+:6]) &&
           (ring_dist[next*3+:3] == gap - 3'd1)));

      // The slot table row of a read names the SQ slot of every entry in it
      a_run_table :
      assert property (@(posedge clk) !rst_n || !run_valid[gi] ||
          ((entry <= size) && (entry >= 12'(gap)) && ((entry - 12'(gap)) == advance(head, 12'(run_rank[gi*4+:4]), size))));
    end
  endgenerate

  // Consumption of the head entry
  wire [2:0] head_dist = ring_dist[ring_head[4:0]*3+:3];

  a_ring_busy :
  assert property (@(posedge clk) !rst_n || (ring_state == 2'd0) ||
      ((ring_used != 6'd0) && ring_low[ring_head[4:0]] && ring_high[ring_head[4:0]] && !ring_err[ring_head[4:0]] &&
       !out_valid && (u_fetch.u_ring.u_slot_table.rdata_q == table_rows[5'(ring_head[4:0] + 5'(head_dist))*12+:12])));

  a_out_sqid :
  assert property (@(posedge clk) !rst_n || !out_valid || (u_fetch.u_ring.ring_out_sqid_q < 6'd4));

  // ----------------------------------------------------------------------------
  // Host reads waiting to issue
  // ----------------------------------------------------------------------------
  // The reads in the issue FIFO cover consecutive ring slots up to the ring
  // tail, and none of those slots is owed or landed yet.
  wire [2:0] hq_rd    = u_fetch.u_row.u_hrdq.fifo_rd_ptr;
  wire [2:0] hq_count = u_fetch.u_row.u_hrdq.fifo_count_q;

  logic [78:0] hq_entry [6];

  always_comb begin
    for (int k = 0; k < 6; k++) begin
      hq_entry[k] = u_fetch.u_row.u_hrdq.fifo_mem[k];
    end
  end

  logic [5:0]   hq_valid;
  logic [6*5-1:0] hq_start;
  logic [6*4-1:0] hq_n;
  logic [5:0]   hq_shape_ok;
  logic [SLOTS-1:0] hq_cover;
  logic [5:0]   hq_total;
  logic [4:0]   hq_next;

  always_comb begin
    hq_total    = '0;
    hq_cover    = '0;
    hq_next     = '0;
    hq_shape_ok = '1;
    for (int i = 0; i < 6; i++) begin
      logic [3:0]  pos;
      logic [78:0] entry;
      pos              = 4'(hq_rd) + 4'(i);
      if (pos >= 4'd6) pos = pos - 4'd6;
      entry            = hq_entry[pos[2:0]];
      hq_valid[i]      = (3'(i) < hq_count);
      hq_start[i*5+:5] = entry[4:0];
      hq_n[i*4+:4]     = entry[14:11];
      if (hq_valid[i]) begin
        if ((entry[9:5] != 5'd0) || entry[10] || (entry[14:11] == 4'd0) || (entry[14:11] > 4'd8) ||
            ((i != 0) && (entry[4:0] != hq_next))) begin
          hq_shape_ok[i] = 1'b0;
        end
        hq_next  = entry[4:0] + 5'(entry[14:11]);
        hq_total = hq_total + 6'(entry[14:11]);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      hq_cover[s] = (6'(5'(ring_tail[4:0] - 5'(s) - 5'd1)) < hq_total);
    end
  end

  a_hrdq_runs :
  assert property (@(posedge clk) !rst_n ||
      ((&hq_shape_ok) && (hq_total <= ring_used) &&
       ((hq_count == 3'd0) ? (hq_total == 6'd0) :
        ((hq_next == ring_tail[4:0]) && (hq_start[0+:5] == 5'(ring_tail[4:0] - hq_total[4:0]))))));

  a_hrdq_slots :
  assert property (@(posedge clk) !rst_n ||
      ((hq_cover & ~(ring_rsv & ~ring_low & ~ring_high & ~ring_err & ~owed_low_q & ~owed_high_q)) == '0));

  // ----------------------------------------------------------------------------
  // Per-SQ state
  // ----------------------------------------------------------------------------
  wire [NQ-1:0] busy        = u_fetch.fetch_busy_q;
  wire [NQ-1:0] owed        = u_fetch.fetch_owed_q;
  wire [NQ-1:0] create_want = u_fetch.fetch_create_want_q;
  wire [NQ-1:0] pending     = u_fetch.fetch_pending_q;
  wire [NQ-1:0] classed     = u_fetch.fetch_urgent_q | u_fetch.fetch_high_q | u_fetch.fetch_medium_q |
                              u_fetch.fetch_low_q;

  generate
    for (genvar gq = 0; gq < NQ; gq++) begin : g_queue
      wire [QPTR_W-1:0] size      = size_q[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] tail      = tail_q[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] head      = head_flat[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] seen      = tail_seen_flat[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] ptr       = ref_row[gq*ROW_W+:QPTR_W];
      wire [CNT_W-1:0]  issued    = ref_issued[gq*CNT_W+:CNT_W];
      wire [CNT_W-1:0]  retired   = ref_retired[gq*CNT_W+:CNT_W];
      wire              in_r1     = u_fetch.u_row.fetch_r1_valid_q && (u_fetch.fetch_r1_qid_q == 6'(gq));
      wire              in_cmd    = out_valid && (u_fetch.u_ring.ring_out_sqid_q == 6'(gq));
      wire [3:0]        held      = held_q[gq*4+:4];
      wire [3:0]        in_ring   = ring_count[gq*4+:4];

      // Operations of this SQ between its row request and C2
      logic [2:0] ops;
      logic       create_op;
      always_comb begin
        ops       = 3'(((c1_pick || c1_create) && (c1_qid == 6'(gq))));
        create_op = c1_create && (c1_qid == 6'(gq));
        for (int i = 0; i < 4; i++) begin
          if (pq_valid[i] && (pq_qid[i*6+:6] == 6'(gq))) begin
            ops = ops + 1'b1;
            if (pq_create[i]) create_op = 1'b1;
          end
        end
      end

      wire stale = create_want[gq] || create_op;
      wire live  = ready[gq] && !stale;

      a_rows_match :
      assert property (@(posedge clk) !rst_n || !ready[gq] ||
          ((u_fetch.u_row.u_row_ram.mem_q[gq*ROW_W+:ROW_W] == ref_row[gq*ROW_W+:ROW_W]) &&
           (u_fetch.u_row.u_retired_ram.mem_q[gq*CNT_W+:CNT_W] == retired) &&
           (u_fetch.u_row.u_issued_ram.mem_q[gq*CNT_W+:CNT_W] == issued)));

      a_busy_ops :
      assert property (@(posedge clk) !rst_n || ((busy[gq] == (ops != 3'd0)) && (ops <= 3'd1)));

      a_create_want :
      assert property (@(posedge clk) !rst_n || !create_want[gq] || !classed[gq]);

      a_lookup_want :
      assert property (@(posedge clk) !rst_n ||
          !(u_fetch.fetch_lookup_valid_q && (u_fetch.fetch_lookup_qid_q == 6'(gq)) && create_want[gq] && pending[gq]));

      a_not_ready :
      assert property (@(posedge clk) !rst_n || ready[gq] ||
          (!busy[gq] && !owed[gq] && !known[gq] && (head == '0) && (seen == '0)));

      // A created SQ has nothing in flight until its row is rewritten
      a_stale :
      assert property (@(posedge clk) !rst_n || !stale ||
          (!owed[gq] && !known[gq] && (head == '0) && (seen == '0)));

      a_in_flight :
      assert property (@(posedge clk) !rst_n || !ready[gq] ||
          (32'(CNT_W'(issued - retired)) - 32'(in_r1) == 32'(in_ring) + 32'(in_cmd) + 32'(held)));

      a_nothing_held :
      assert property (@(posedge clk) !rst_n || ready[gq] || ((in_ring == 4'd0) && !in_cmd && (held == 4'd0) && !in_r1));

      a_known_size :
      assert property (@(posedge clk) !rst_n || !known[gq] || (known_size[gq*QPTR_W+:QPTR_W] == size));

      a_known_used :
      assert property (@(posedge clk) !rst_n || known[gq] || ((in_ring == 4'd0) && !(c1_pick && (c1_qid == 6'(gq)))));

      // Head, fetch pointer, last tail read and tail stay in order
      a_ptr_order :
      assert property (@(posedge clk) !rst_n || !live ||
          ((ptr <= size) && (head <= size) && (seen <= size) && (tail <= size) &&
           (span(ptr, head, size) <= span(seen, head, size)) &&
           (span(seen, head, size) <= span(tail, head, size)) &&
           (span(ptr, head, size) == 13'(in_ring))));

      a_stale_tail :
      assert property (@(posedge clk) !rst_n || live || (tail <= size));

      a_ptr_tail :
      assert property (@(posedge clk) !rst_n || !live || (span(ptr, head, size) <= span(tail, head, size)));

      // Submitted entries lie between the consumed head and the tail
      for (genvar gs = 0; gs < MAXQ; gs++) begin : g_sub
        a_submitted :
        assert property (@(posedge clk) !rst_n ||
            (submitted_q[gq*MAXQ+gs] == ((12'(gs) <= size) && (span(12'(gs), head, size) < span(tail, head, size)))));
      end

      // Picks on the way to C2 carry the row and tail of their SQ
      for (genvar gi = 0; gi < 4; gi++) begin : g_pick
        wire [2:0]  rank  = pq_rank[gi*3+:3];
        wire [32:0] pd    = pd_entry[2'(pd_rd + rank[1:0])];
        wire        mine  = pq_valid[gi] && !pq_create[gi] && (pq_qid[gi*6+:6] == 6'(gq));
        wire [22:0] rdata = u_fetch.u_row.u_row_ram.rdata_q;

        a_pick_live :
        assert property (@(posedge clk) !rst_n || !mine || live);

        a_pick_queued :
        assert property (@(posedge clk) !rst_n || !mine || (rank >= 3'(pd_count)) ||
            ((pd[20:9] == ptr) && (pd[8:0] == ref_row[gq*ROW_W+14+:CNT_W]) && (pd[32:21] == seen)));

        a_pick_reading :
        assert property (@(posedge clk) !rst_n || !mine || (rank != 3'(pd_count)) ||
            (u_fetch.u_row.fetch_pick_rd_q && (last_pick_qid == 6'(gq)) && (rdata[11:0] == ptr) &&
             (rdata[22:14] == ref_row[gq*ROW_W+14+:CNT_W])));

        a_pick_tail :
        assert property (@(posedge clk) !rst_n || !mine || (rank != 3'(pd_count)) ||
            ((sqt_data_q <= size) && (span(ptr, head, size) <= span(sqt_data_q, head, size)) &&
             (span(sqt_data_q, head, size) <= span(tail, head, size))));
      end

      // C2 holds the row fields of its SQ
      a_c2_fields :
      assert property (@(posedge clk) !rst_n || !(c1_pick && (c1_qid == 6'(gq))) ||
          (live && (u_fetch.u_row.fetch_c1_size_q == size) &&
           (u_fetch.u_row.fetch_c1_to_wrap_q == {1'b0, size} + 13'd1 - {1'b0, u_fetch.fetch_c1_ptr_q}) &&
           (u_fetch.u_row.fetch_c1_diff_q == {1'b0, seen} - {1'b0, u_fetch.fetch_c1_ptr_q}) &&
           (u_fetch.u_row.fetch_c1_diff_wrap_q == u_fetch.u_row.fetch_c1_diff_q + {1'b0, size} + 13'd1)));

      a_held_max :
      assert property (@(posedge clk) !rst_n || (held <= 4'(NCTX)));
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  // Wraps of the consumed head of SQ 0
  logic [1:0] wraps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wraps_q <= '0;
    end else if (create && (qctx_evt_qid == 6'd0)) begin
      wraps_q <= '0;
    end else if (pop && (pop_sqid == 6'd0) && (head_flat[11:0] == size_q[11:0]) && (wraps_q != 2'd3)) begin
      wraps_q <= wraps_q + 1'b1;
    end
  end

  c_offer :
  cover property (@(posedge clk) rst_n && fetch_cmd_valid && fetch_cmd_ready);

  c_free :
  cover property (@(posedge clk) rst_n && cpl_free_valid && (CNT_W'(ref_issued[8:0] - ref_retired[8:0]) == 9'd1) &&
      (held_q[3:0] == 4'd1));

  c_head_wrap :
  cover property (@(posedge clk) rst_n && (wraps_q == 2'd1));

  c_head_wrap_twice :
  cover property (@(posedge clk) rst_n && (wraps_q == 2'd2));

endmodule
