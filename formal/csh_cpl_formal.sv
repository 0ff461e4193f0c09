// ============================================================================
// csh_cpl_formal.sv
// Completion proof wrapper and environment rules
// ============================================================================

module csh_cpl_formal (
    input logic              clk,
    input logic [4*12-1:0]   head_next_flat,
    input logic [3:0]        size_next,
    input logic              cpl_qrd_ready,
    input logic              qctx_cpl_rd_valid,
    input logic [255:0]      qctx_rd_row,
    input logic [3:0]        qctx_cq_valid,
    input logic [3:0]        qctx_sq_deleting,
    input logic              qctx_evt_valid,
    input logic [2:0]        qctx_evt_op,
    input logic [5:0]        qctx_evt_qid,
    input logic [5:0]        qctx_evt_cqid,
    input logic              regs_cq_db_valid,
    input logic [5:0]        regs_cq_db_qid,
    input logic              regs_ctrl_stop,
    input logic [4*12-1:0]   fetch_sq_head_flat,
    input logic              cmd_cpl_valid,
    input logic [7:0]        cmd_cpl_ctx,
    input logic [5:0]        cmd_cpl_sqid,
    input logic [15:0]       cmd_cpl_cid,
    input logic [14:0]       cmd_cpl_status,
    input logic [31:0]       cmd_cpl_dw0,
    input logic [31:0]       cmd_cpl_dw1,
    input logic              cpl_cqe_ready,
    input logic              cpl_irq_ready
);

  localparam int NQ     = 4;
  localparam int NCTX   = 8;
  localparam int QPTR_W = 12;

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  // ----------------------------------------------------------------------------
  // Unit under proof
  // ----------------------------------------------------------------------------
  wire                  cpl_qrd_valid;
  wire [5:0]            cpl_qrd_qid;
  wire [NQ*QPTR_W-1:0]  cpl_cq_tail_flat;
  wire                  cpl_idle;
  wire                  cpl_free_valid;
  wire [7:0]            cpl_free_ctx;
  wire [5:0]            cpl_free_sqid;
  wire                  cmd_cpl_ready;
  wire                  cpl_cqe_valid;
  wire [63:0]           cpl_cqe_addr;
  wire [127:0]          cpl_cqe_data;
  wire                  cpl_irq_valid;
  wire [5:0]            cpl_irq_cqid;
  logic [NQ*QPTR_W-1:0] head_q;

  csh_cpl #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (NCTX)
  ) u_cpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_qrd_valid     (cpl_qrd_valid),
      .cpl_qrd_qid       (cpl_qrd_qid),
      .cpl_cq_tail_flat  (cpl_cq_tail_flat),
      .cpl_idle          (cpl_idle),
      .cpl_free_valid    (cpl_free_valid),
      .cpl_free_ctx      (cpl_free_ctx),
      .cpl_free_sqid     (cpl_free_sqid),
      .cmd_cpl_ready     (cmd_cpl_ready),
      .cpl_cqe_valid     (cpl_cqe_valid),
      .cpl_cqe_addr      (cpl_cqe_addr),
      .cpl_cqe_data      (cpl_cqe_data),
      .cpl_irq_valid     (cpl_irq_valid),
      .cpl_irq_cqid      (cpl_irq_cqid),
      .cpl_qrd_ready     (cpl_qrd_ready),
      .qctx_cpl_rd_valid (qctx_cpl_rd_valid),
      .qctx_rd_row       (qctx_rd_row),
      .qctx_cq_valid     (qctx_cq_valid),
      .qctx_sq_deleting  (qctx_sq_deleting),
      .qctx_evt_valid    (qctx_evt_valid),
      .qctx_evt_op       (qctx_evt_op),
      .qctx_evt_qid      (qctx_evt_qid),
      .qctx_evt_cqid     (qctx_evt_cqid),
      .regs_cq_head_flat (head_q),
      .regs_cq_db_valid  (regs_cq_db_valid),
      .regs_cq_db_qid    (regs_cq_db_qid),
      .regs_ctrl_stop    (regs_ctrl_stop),
      .fetch_sq_head_flat(fetch_sq_head_flat),
      .cmd_cpl_valid     (cmd_cpl_valid),
      .cmd_cpl_ctx       (cmd_cpl_ctx),
      .cmd_cpl_sqid      (cmd_cpl_sqid),
      .cmd_cpl_cid       (cmd_cpl_cid),
      .cmd_cpl_status    (cmd_cpl_status),
      .cmd_cpl_dw0       (cmd_cpl_dw0),
      .cmd_cpl_dw1       (cmd_cpl_dw1),
      .cpl_cqe_ready     (cpl_cqe_ready),
      .cpl_irq_ready     (cpl_irq_ready)
  );

  // ----------------------------------------------------------------------------
  // IDs in range
  // ----------------------------------------------------------------------------
  always_comb begin
    assume (qctx_evt_qid < NQ);
    assume (qctx_evt_cqid < NQ);
    assume (regs_cq_db_qid < NQ);
    assume (cmd_cpl_sqid < NQ);
    assume (cmd_cpl_ctx < NCTX);
  end

  // ----------------------------------------------------------------------------
  // Queue creation
  // ----------------------------------------------------------------------------
  // A CQ is created only while it is invalid and no SQ with records maps to
  // it. An SQ is created, and so remapped, only while it holds no record.
  wire cq_create = qctx_evt_valid && (qctx_evt_op == 3'd1);
  wire sq_create = qctx_evt_valid && (qctx_evt_op == 3'd0);
  wire ap_take   = cmd_cpl_valid && cmd_cpl_ready;

  function automatic logic sq_active(input int s);
    sq_active = u_cpl.cpl_list_valid_q[s] || u_cpl.cpl_sq_busy_q[s] ||
                (u_cpl.cpl_valid_s2 && (u_cpl.cpl_sq_s2 == 6'(s))) ||
                (u_cpl.cpl_valid_s3 && (u_cpl.cpl_sq_s3 == 6'(s))) ||
                (cmd_cpl_valid && (cmd_cpl_sqid == 6'(s)));
  endfunction

  always_comb begin
    if (rst_n && cq_create) begin
      assume (!qctx_cq_valid[qctx_evt_qid[1:0]]);
      for (int s = 0; s < NQ; s++) begin
        if (u_cpl.cpl_sq_cq_q[s] == qctx_evt_qid) assume (!sq_active(s));
      end
      assume (!(u_cpl.cpl_valid_s2 && (u_cpl.cpl_cq_s2 == qctx_evt_qid)));
      assume (!(u_cpl.cpl_valid_s3 && (u_cpl.cpl_cq_s3 == qctx_evt_qid)));
    end
    if (rst_n && sq_create) begin
      assume (!sq_active(qctx_evt_qid[1:0]));
    end
  end

  // ----------------------------------------------------------------------------
  // CQ sizes and attribute rows
  // ----------------------------------------------------------------------------
  // Sizes up to 16 entries keep the proof small and still wrap every path
  logic [NQ*QPTR_W-1:0] size_q;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (cq_create && (qctx_evt_qid == 6'(q))) begin
        size_q[q*QPTR_W+:QPTR_W] <= {8'd0, size_next};
      end
    end
  end

  always_comb begin
    assume (size_next >= 4'd1);
    if (qctx_cpl_rd_valid) begin
      assume (rst_n);
      assume (u_cpl.u_attr.cpl_arq_wait_q);
      assume (qctx_rd_row[124+:QPTR_W] == size_q[u_cpl.u_attr.cpl_arq_qid_q[1:0]*QPTR_W+:QPTR_W]);
    end
  end

  // ----------------------------------------------------------------------------
  // CQ head written by the host
  // ----------------------------------------------------------------------------
  // The head stays inside the queue and moves forward only over posted entries
  function automatic logic [QPTR_W:0] span(input logic [QPTR_W-1:0] a, input logic [QPTR_W-1:0] b,
                                           input logic [QPTR_W-1:0] size_field);
    span = (a >= b) ? ({1'b0, a} - {1'b0, b}) : ({1'b0, a} + {1'b0, size_field} + 1'b1 - {1'b0, b});
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (cq_create && (qctx_evt_qid == 6'(q))) begin
          head_q[q*QPTR_W+:QPTR_W] <= '0;
        end else begin
          head_q[q*QPTR_W+:QPTR_W] <= head_next_flat[q*QPTR_W+:QPTR_W];
        end
      end
    end
  end

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq++) begin : g_head
      wire [QPTR_W-1:0] size      = size_q[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] head      = head_q[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] head_next = head_next_flat[gq*QPTR_W+:QPTR_W];
      wire [QPTR_W-1:0] tail      = cpl_cq_tail_flat[gq*QPTR_W+:QPTR_W];

      always_comb begin
        assume (head_next <= size);
        assume (span(head_next, head, size) <= span(tail, head, size));
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Records from the command unit
  // ----------------------------------------------------------------------------
  // A context is handed over again only after its free
  always_comb begin
    if (cmd_cpl_valid) begin
      assume (rst_n);
      assume (!u_cpl.u_csh_cpl_props.held_q[cmd_cpl_ctx[2:0]]);
    end
  end

  // ----------------------------------------------------------------------------
  // Tail lemma
  // ----------------------------------------------------------------------------
  generate
    for (gq = 0; gq < NQ; gq++) begin : g_tail
      a_tail_model :
      assert property (@(posedge clk) !rst_n || !u_cpl.u_csh_cpl_props.known_q[gq] ||
          ((cpl_cq_tail_flat[gq*QPTR_W+:QPTR_W] == u_cpl.u_csh_cpl_props.tail_q[gq*QPTR_W+:QPTR_W]) &&
           (u_cpl.cpl_cq_phase_q[gq] == u_cpl.u_csh_cpl_props.phase_q[gq]) &&
           (u_cpl.cpl_cq_tail_q[gq] <= size_q[gq*QPTR_W+:QPTR_W])));
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  c_second_lap :
  cover property (@(posedge clk) rst_n && cpl_cqe_valid && cpl_cqe_ready && !cpl_cqe_data[112]);

  c_full :
  cover property (@(posedge clk) rst_n && u_cpl.cpl_park_s2);

endmodule
