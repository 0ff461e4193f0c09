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
    input logic [7:0]                dma_rsp_cookie,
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
  wire [NQ-1:0]         fetch_sq_idle;
  wire                  fetch_idle;
  wire                  fetch_fatal;
  wire                  fetch_hrd_valid;
  wire [63:0]           fetch_hrd_addr;
  wire [4:0]            fetch_hrd_beats;
  wire [7:0]            fetch_hrd_cookie;
  wire                  fetch_cmd_valid;
  wire [511:0]          fetch_cmd_sqe;
  wire [5:0]            fetch_cmd_sqid;
  wire [15:0]           fetch_cmd_seq;
  wire [NQ*QPTR_W-1:0]  fetch_sq_head_flat;
  wire [15:0]           fetch_seq_next;
  logic [NQ*QPTR_W-1:0] tail_q;
  logic [NQ*QPTR_W-1:0] row_fixed;

  csh_fetch #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (NCTX)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_qrd_valid    (fetch_qrd_valid),
      .fetch_qrd_qid      (fetch_qrd_qid),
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
      .fetch_sq_head_flat (fetch_sq_head_flat),
      .fetch_seq_next     (fetch_seq_next),
      .fetch_qrd_ready    (fetch_qrd_ready),
      .qctx_fetch_rd_valid(qctx_fetch_rd_valid),
      .qctx_rd_row        (qctx_rd_row),
      .qctx_sq_valid      (qctx_sq_valid),
      .qctx_sq_deleting   (qctx_sq_deleting),
      .qctx_evt_valid     (qctx_evt_valid),
      .qctx_evt_op        (qctx_evt_op),
      .qctx_evt_qid       (qctx_evt_qid),
      .regs_sq_tail_flat  (tail_q),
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
      wire [QPTR_W-1:0] head      = fetch_sq_head_flat[gq*QPTR_W+:QPTR_W];

      always_comb begin
        assume (tail_next <= size);
        assume (span(tail_next, head, size) >= span(tail, head, size));
      end
    end
  endgenerate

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
  // Accounting lemmas
  // ----------------------------------------------------------------------------
  // The in-flight count of an SQ equals its ring entries, its entry on
  // fetch_cmd and its entries downstream. Stated here to make the proof close.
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
      assert property (@(posedge clk) !rst_n ||
          (u_fetch.fetch_inflight_q[gq*9+:9] ==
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
  assert property (@(posedge clk) !rst_n ||
      (32'(u_fetch.fetch_credits_q) + 32'(u_fetch.fetch_inflight_q[0+:9]) + 32'(u_fetch.fetch_inflight_q[9+:9]) +
       32'(u_fetch.fetch_inflight_q[18+:9]) + 32'(u_fetch.fetch_inflight_q[27+:9]) == NCTX));

  a_ring_used :
  assert property (@(posedge clk) !rst_n || (ring_used <= 6'd32));

  a_ring_read :
  assert property (@(posedge clk) !rst_n || (u_fetch.u_ring.ring_state_q == 2'd0) ||
      (u_fetch.u_ring.ring_head_ready && !u_fetch.u_ring.ring_head_err && !fetch_cmd_valid));

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  c_head_wrap :
  cover property (@(posedge clk) rst_n && u_fetch.fetch_adv_valid && u_fetch.fetch_adv_wrap);

  c_free :
  cover property (@(posedge clk) rst_n && cpl_free_valid && (u_fetch.fetch_inflight_q[8:0] == 9'd1));

endmodule
