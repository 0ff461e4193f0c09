// ============================================================================
// csh_cpl_formal.sv
// Completion proof wrapper and environment rules
// ============================================================================

module csh_cpl_formal (
    input logic              clk,
    input logic [3:0]        size_next,
    input logic              cpl_qrd_ready,
    input logic              qctx_cpl_rd_valid,
    input logic [255:0]      qctx_rd_row,
    input logic [3:0]        qctx_cq_valid,
    input logic [3:0]        qctx_sq_deleting,
    input logic              qctx_evt_valid,
    input logic [2:0]        qctx_evt_op,
    input logic [5:0]        qctx_evt_qid,
    input logic              regs_cq_db_valid,
    input logic [5:0]        regs_cq_db_qid,
    input logic [11:0]       regs_cq_db_value,
    input logic              regs_ctrl_stop,
    input logic              cmd_cpl_valid,
    input logic [7:0]        cmd_cpl_ctx,
    input logic [5:0]        cmd_cpl_sqid,
    input logic [15:0]       cmd_cpl_cid,
    input logic [14:0]       cmd_cpl_status,
    input logic [31:0]       cmd_cpl_dw0,
    input logic [31:0]       cmd_cpl_dw1,
    input logic [11:0]       cmd_cpl_slot,
    input logic [15:0]       cmd_cpl_seq,
    input logic [11:0]       cmd_cpl_head_slot,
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
  wire                  regs_cq_db_ready;
  wire                  cpl_cq_db_done_valid;
  wire                  cpl_cq_db_done_ok;

  csh_cpl #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (NCTX)
  ) u_cpl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cpl_qrd_valid       (cpl_qrd_valid),
      .cpl_qrd_qid         (cpl_qrd_qid),
      .cpl_idle            (cpl_idle),
      .cpl_free_valid      (cpl_free_valid),
      .cpl_free_ctx        (cpl_free_ctx),
      .cpl_free_sqid       (cpl_free_sqid),
      .cmd_cpl_ready       (cmd_cpl_ready),
      .cpl_cqe_valid       (cpl_cqe_valid),
      .cpl_cqe_addr        (cpl_cqe_addr),
      .cpl_cqe_data        (cpl_cqe_data),
      .cpl_irq_valid       (cpl_irq_valid),
      .cpl_irq_cqid        (cpl_irq_cqid),
      .regs_cq_db_ready    (regs_cq_db_ready),
      .cpl_cq_db_done_valid(cpl_cq_db_done_valid),
      .cpl_cq_db_done_ok   (cpl_cq_db_done_ok),
      .cpl_qrd_ready       (cpl_qrd_ready),
      .qctx_cpl_rd_valid   (qctx_cpl_rd_valid),
      .qctx_rd_row         (qctx_rd_row),
      .qctx_cq_valid       (qctx_cq_valid),
      .qctx_sq_deleting    (qctx_sq_deleting),
      .qctx_evt_valid      (qctx_evt_valid),
      .qctx_evt_op         (qctx_evt_op),
      .qctx_evt_qid        (qctx_evt_qid),
      .regs_cq_db_valid    (regs_cq_db_valid),
      .regs_cq_db_qid      (regs_cq_db_qid),
      .regs_cq_db_value    (regs_cq_db_value),
      .regs_ctrl_stop      (regs_ctrl_stop),
      .cmd_cpl_valid       (cmd_cpl_valid),
      .cmd_cpl_ctx         (cmd_cpl_ctx),
      .cmd_cpl_sqid        (cmd_cpl_sqid),
      .cmd_cpl_cid         (cmd_cpl_cid),
      .cmd_cpl_status      (cmd_cpl_status),
      .cmd_cpl_dw0         (cmd_cpl_dw0),
      .cmd_cpl_dw1         (cmd_cpl_dw1),
      .cmd_cpl_slot        (cmd_cpl_slot),
      .cmd_cpl_seq         (cmd_cpl_seq),
      .cmd_cpl_head_slot   (cmd_cpl_head_slot),
      .cpl_cqe_ready       (cpl_cqe_ready),
      .cpl_irq_ready       (cpl_irq_ready)
  );

  // ----------------------------------------------------------------------------
  // IDs in range
  // ----------------------------------------------------------------------------
  always_comb begin
    assume (qctx_evt_qid < NQ);
    assume (regs_cq_db_qid < NQ);
    assume (cmd_cpl_sqid < NQ);
    assume (cmd_cpl_ctx < NCTX);
  end

  // ----------------------------------------------------------------------------
  // Queue creation
  // ----------------------------------------------------------------------------
  // A CQ is created only while it is invalid and the unit holds no record. An
  // SQ is created, and so remapped, only while it holds no record.
  wire cq_create = qctx_evt_valid && (qctx_evt_op == 3'd1);
  wire sq_create = qctx_evt_valid && (qctx_evt_op == 3'd0);

  function automatic logic sq_active(input int s);
    sq_active = u_cpl.cpl_list_valid_q[s] || u_cpl.cpl_sq_busy_q[s] ||
                (cmd_cpl_valid && (cmd_cpl_sqid == 6'(s)));
  endfunction

  always_comb begin
    if (rst_n && cq_create) begin
      assume (!qctx_cq_valid[qctx_evt_qid[1:0]]);
      assume (u_cpl.cpl_rec_count_q == '0);
      assume (!cmd_cpl_valid);
      assume (!u_cpl.cpl_valid_s1 && !u_cpl.cpl_valid_s2);
    end
    if (rst_n && sq_create) begin
      assume (!sq_active(qctx_evt_qid[1:0]));
    end
  end

  // ----------------------------------------------------------------------------
  // Queue sizes and attribute rows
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
      assume (qctx_rd_row[64+:6] < NQ);
      assume (qctx_rd_row[52+:QPTR_W] >= 12'd1 && qctx_rd_row[52+:QPTR_W] <= 12'd15);
    end
  end

  // ----------------------------------------------------------------------------
  // CQ head doorbells
  // ----------------------------------------------------------------------------
  // The register file has already checked the queue and the value against
  // the size, so any value below the size reaches the unit.
  always_comb begin
    if (regs_cq_db_valid) begin
      assume (rst_n);
      assume (qctx_cq_valid[regs_cq_db_qid[1:0]]);
      assume (regs_cq_db_value <= size_q[regs_cq_db_qid[1:0]*QPTR_W+:QPTR_W]);
    end
  end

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
  // Reachability
  // ----------------------------------------------------------------------------
  c_second_lap :
  cover property (@(posedge clk) rst_n && cpl_cqe_valid && cpl_cqe_ready && !cpl_cqe_data[112]);

  c_full :
  cover property (@(posedge clk) rst_n && u_cpl.cpl_park_s2);

  c_refused :
  cover property (@(posedge clk) rst_n && cpl_cq_db_done_valid && !cpl_cq_db_done_ok);

endmodule
