// ============================================================================
// csh_fetch_formal.sv
// Fetch proof wrapper and environment rules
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
  logic [NQ*QPTR_W-1:0] head_q;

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
  // deletion rule guarantees. Its size is any legal value fixed until then.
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
  // Consumed head
  // ----------------------------------------------------------------------------
  // An entry is consumed when it leaves the staging ring, or is dropped there
  wire       ring_pop  = u_fetch.u_ring.ring_pop;
  wire [5:0] ring_sqid = u_fetch.u_ring.ring_head_sqid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (create && (qctx_evt_qid == 6'(q))) begin
          head_q[q*QPTR_W+:QPTR_W] <= '0;
        end else if (ring_pop && (ring_sqid == 6'(q))) begin
          head_q[q*QPTR_W+:QPTR_W] <= (head_q[q*QPTR_W+:QPTR_W] == size_q[q*QPTR_W+:QPTR_W]) ? '0 :
                                      head_q[q*QPTR_W+:QPTR_W] + 1'b1;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // SQ tail written by the host
  // ----------------------------------------------------------------------------
  // A new tail lies inside the queue and moves forward from the old tail
  // without reaching the consumed head, so no submitted entry is overwritten.
  function automatic logic [QPTR_W:0] span(input logic [QPTR_W-1:0] a, input logic [QPTR_W-1:0] b,
                                           input logic [QPTR_W-1:0] size_field);
    span = (a >= b) ? ({1'b0, a} - {1'b0, b}) : ({1'b0, a} + {1'b0, size_field} + 1'b1 - {1'b0, b});
  endfunction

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

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq++) begin : g_tail
      wire [QPTR_W-1:0] size      = size_q[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] tail      = tail_q[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] tail_next = tail_next_flat[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] head      = head_q[gq*QPTR_W+:QPTR_W];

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
  // Row contents
  // ----------------------------------------------------------------------------
  wire                 init     = u_fetch.fetch_init_q;
  wire [NQ-1:0]        ready    = u_fetch.fetch_row_ready;
  wire                 r1_valid = u_fetch.fetch_r1_valid_q;
  wire [5:0]           r1_qid   = u_fetch.fetch_r1_qid_q;
  logic [NQ*QPTR_W-1:0] ptr_flat;
  logic [NQ*CNT_W-1:0]  inflight_flat;

  generate
    for (gq = 0; gq < NQ; gq++) begin : g_row
      wire [ROW_W-1:0] row     = u_fetch.u_row_ram.mem_q[gq*ROW_W+:ROW_W];
      wire [CNT_W-1:0] issued  = row[14+:CNT_W];
      wire [CNT_W-1:0] copy    = u_fetch.u_issued_ram.mem_q[gq*CNT_W+:CNT_W];
      wire [CNT_W-1:0] retired = u_fetch.u_retired_ram.mem_q[gq*CNT_W+:CNT_W];

      assign ptr_flat[gq*QPTR_W+:QPTR_W]     = row[0+:QPTR_W];
      assign inflight_flat[gq*CNT_W+:CNT_W] = issued - retired - CNT_W'(r1_valid && (r1_qid == 6'(gq)));

      // The issued copy follows the pick row
      a_issued_copy :
      assert property (@(posedge clk) !rst_n || !ready[gq] || (copy == issued));

      // An SQ whose owed bit is clear has retired every entry it issued
      a_owed_zero :
      assert property (@(posedge clk) !rst_n || !ready[gq] || u_fetch.fetch_owed_q[gq] ||
          ((issued == retired) && !(r1_valid && (r1_qid == 6'(gq)))));
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Accounting lemmas
  // ----------------------------------------------------------------------------
  // The in-flight count of an SQ (issued less retired, less a retirement in
  // stage R1) equals its ring entries, its entry on fetch_cmd and its entries
  // downstream. Stated here to make the proof close.
  generate
    for (gq = 0; gq < NQ; gq++) begin : g_count
      logic [5:0] ring_count;
      always_comb begin
        ring_count = '0;
        for (int s = 0; s < SLOTS; s++) begin
          ring_count = ring_count + 6'(u_fetch.u_ring.ring_rsv_q[s] &&
                                       (u_fetch.u_ring.ring_sqid_q[s*6+:6] == 6'(gq)));
        end
      end

      a_inflight_exact :
      assert property (@(posedge clk) !rst_n || !ready[gq] ||
          (inflight_flat[gq*CNT_W+:CNT_W] ==
           9'(ring_count) + 9'(fetch_cmd_valid && (fetch_cmd_sqid == 6'(gq))) + 9'(held_q[gq*4+:4])));
    end
  endgenerate

  // Ring slots between the ring pointers are exactly the reserved ones, and
  // the slot being read out is one of them.
  wire [5:0] ring_used = u_fetch.u_ring.ring_tail_q - u_fetch.u_ring.ring_head_q;

  generate
    for (gq = 0; gq < SLOTS; gq++) begin : g_slot
      wire [4:0] rel = 5'(gq) - u_fetch.u_ring.ring_head_q[4:0];
      a_slot_reserved :
      assert property (@(posedge clk) !rst_n ||
          (u_fetch.u_ring.ring_rsv_q[gq] == ({1'b0, rel} < ring_used)));
    end
  endgenerate

  a_credit_sum :
  assert property (@(posedge clk) !rst_n || init ||
      (32'(u_fetch.fetch_credits_q) + 32'(inflight_flat[0+:9]) + 32'(inflight_flat[9+:9]) +
       32'(inflight_flat[18+:9]) + 32'(inflight_flat[27+:9]) == NCTX));

  a_ring_used :
  assert property (@(posedge clk) !rst_n || (ring_used <= 6'd32));

  a_ring_read :
  assert property (@(posedge clk) !rst_n || (u_fetch.u_ring.ring_state_q == 2'd0) ||
      (u_fetch.u_ring.ring_head_ready && !u_fetch.u_ring.ring_head_err && !fetch_cmd_valid));

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  csh_fetch_props #(
      .NUM_QUEUES(NQ),
      .QID_W     (6),
      .QPTR_W    (QPTR_W),
      .SLOTS     (SLOTS)
  ) u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .row_ready     (ready),
      .create        (create),
      .create_qid    (qctx_evt_qid),
      .row_pick      (u_fetch.fetch_row_pick),
      .row_qid       (u_fetch.fetch_row_qid),
      .row_size      (u_fetch.fetch_row_size),
      .tail_flat     (tail_q),
      .ptr_flat      (ptr_flat),
      .head_flat     (head_q),
      .sq_idle       (fetch_sq_idle),
      .ring_rsv      (u_fetch.u_ring.ring_rsv_q),
      .ring_sqid_flat(u_fetch.u_ring.ring_sqid_q),
      .cmd_valid     (fetch_cmd_valid),
      .cmd_sqid      (fetch_cmd_sqid),
      .leave         (u_fetch.u_ring.ring_leave),
      .leave_sqid    (ring_sqid),
      .leave_slot    (u_fetch.u_ring.ring_table_rdata - 12'(u_fetch.u_ring.ring_head_dist))
  );

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  c_slot_wrap :
  cover property (@(posedge clk) rst_n && u_fetch.u_ring.ring_leave && (size_q[QPTR_W-1:0] != '0) &&
      (ring_sqid == 6'd0) && (head_q[QPTR_W-1:0] == size_q[QPTR_W-1:0]));

  c_free :
  cover property (@(posedge clk) rst_n && !init && cpl_free_valid && (inflight_flat[8:0] == 9'd1));

endmodule
