// ============================================================================
// csh_cpl_formal.sv
// Completion proof wrapper and environment rules
// ============================================================================

module csh_cpl_formal #(
    parameter int NCTX = 8
) (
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
  // Queues of 2 to 4 entries wrap within a few entries, so wraps and full
  // queues come early in the traces.
  logic [NQ*QPTR_W-1:0] size_q = {NQ{12'd1}};

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (cq_create && (qctx_evt_qid == 6'(q))) begin
        size_q[q*QPTR_W+:QPTR_W] <= {8'd0, size_next};
      end
    end
  end

  always_comb begin
    assume (size_next >= 4'd1 && size_next <= 4'd3);
    if (qctx_cpl_rd_valid) begin
      assume (rst_n);
      assume (u_cpl.u_attr.cpl_arq_wait_q);
      assume (qctx_rd_row[124+:QPTR_W] == size_q[u_cpl.u_attr.cpl_arq_qid_q[1:0]*QPTR_W+:QPTR_W]);
      assume (qctx_rd_row[64+:6] < NQ);
      assume (qctx_rd_row[52+:QPTR_W] >= 12'd1 && qctx_rd_row[52+:QPTR_W] <= 12'd3);
    end
  end

  // ----------------------------------------------------------------------------
  // CQ head doorbells
  // ----------------------------------------------------------------------------
  // The register file has already checked the queue and the value against
  // the size, so any value up to the size field reaches the unit.
  always_comb begin
    if (regs_cq_db_valid) begin
      assume (rst_n);
      assume (qctx_cq_valid[regs_cq_db_qid[1:0]]);
      assume (regs_cq_db_value <= size_q[regs_cq_db_qid[1:0]*QPTR_W+:QPTR_W]);
    end
  end

  // ----------------------------------------------------------------------------
  // Induction lemmas
  // ----------------------------------------------------------------------------
  // Rows held in the RAM models agree with the reference of csh_cpl_props
  // whenever no operation is between their read and their write.
  function automatic logic [QPTR_W-1:0] past(input logic [QPTR_W-1:0] slot, input logic [QPTR_W-1:0] size);
    past = (slot == size) ? '0 : slot + 1'b1;
  endfunction

  logic [NQ-1:0] lemma_attr;
  logic [NQ-1:0] lemma_cq;
  logic [NQ-1:0] lemma_sq;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      lemma_attr[q] = (!u_cpl.cpl_attr_ok[q] ||
                       (u_cpl.u_csh_cpl_props.cq_known_q[q] &&
                        (u_cpl.u_attr.u_attr.mem[q][52+:QPTR_W] == u_cpl.u_csh_cpl_props.cq_size_q[q*QPTR_W+:QPTR_W]) &&
                        (u_cpl.u_attr.u_attr.mem[q][0+:52] == u_cpl.u_csh_cpl_props.cq_base_q[q*52+:52]))) &&
                      (u_cpl.u_csh_cpl_props.cq_known_q[q] ||
                       (u_cpl.cpl_cq_fresh_q[q] && !u_cpl.cpl_cq_parked_q[q] &&
                        (u_cpl.u_csh_cpl_props.cq_tail_q[q*QPTR_W+:QPTR_W] == '0) &&
                        (u_cpl.u_csh_cpl_props.cq_head_q[q*QPTR_W+:QPTR_W] == '0))) &&
                      (!u_cpl.u_csh_cpl_props.cq_known_q[q] ||
                       ((u_cpl.u_csh_cpl_props.cq_size_q[q*QPTR_W+:QPTR_W] == size_q[q*QPTR_W+:QPTR_W]) &&
                        (u_cpl.u_csh_cpl_props.cq_tail_q[q*QPTR_W+:QPTR_W] <= size_q[q*QPTR_W+:QPTR_W]) &&
                        (u_cpl.u_csh_cpl_props.cq_head_q[q*QPTR_W+:QPTR_W] <= size_q[q*QPTR_W+:QPTR_W])));
      lemma_cq[q] = u_cpl.cpl_cq_fresh_q[q] ?
                    ((u_cpl.u_csh_cpl_props.cq_tail_q[q*QPTR_W+:QPTR_W] == '0) && (u_cpl.u_csh_cpl_props.cq_head_q[q*QPTR_W+:QPTR_W] == '0) &&
                     u_cpl.u_csh_cpl_props.cq_phase_q[q]) :
                    ((u_cpl.u_cq_rows.mem[q][0+:QPTR_W] == u_cpl.u_csh_cpl_props.cq_tail_q[q*QPTR_W+:QPTR_W]) &&
                     (u_cpl.u_cq_rows.mem[q][12] == u_cpl.u_csh_cpl_props.cq_phase_q[q]) &&
                     (u_cpl.u_cq_rows.mem[q][13+:QPTR_W] == u_cpl.u_csh_cpl_props.cq_head_q[q*QPTR_W+:QPTR_W]));
      lemma_sq[q] = (!u_cpl.cpl_sq_ready_q[q] || u_cpl.u_csh_cpl_props.sq_known_q[q]) &&
                    (!u_cpl.u_csh_cpl_props.sq_known_q[q] ||
                     ((u_cpl.u_csh_cpl_props.sq_size_q[q*QPTR_W+:QPTR_W] >= 12'd1) && (u_cpl.u_csh_cpl_props.sq_size_q[q*QPTR_W+:QPTR_W] <= 12'd3) &&
                      (u_cpl.u_csh_cpl_props.sq_cqid_q[q*6+:6] < NQ) &&
                      (u_cpl.u_csh_cpl_props.sq_head_q[q*QPTR_W+:QPTR_W] <= u_cpl.u_csh_cpl_props.sq_size_q[q*QPTR_W+:QPTR_W]))) &&
                    (!u_cpl.u_csh_cpl_props.sq_known_q[q] || u_cpl.cpl_sq_setup[q] || u_cpl.cpl_sq_busy_q[q] ||
                     ((u_cpl.u_sq_rows.mem[q][16+:QPTR_W] == u_cpl.u_csh_cpl_props.sq_head_q[q*QPTR_W+:QPTR_W]) &&
                      (u_cpl.u_sq_rows.mem[q][28+:6] == u_cpl.u_csh_cpl_props.sq_cqid_q[q*6+:6]) &&
                      (u_cpl.u_sq_rows.mem[q][34+:QPTR_W] == u_cpl.u_csh_cpl_props.sq_size_q[q*QPTR_W+:QPTR_W])));
    end
  end

  // Checked in reset too, because the sizes are not reset
  logic [NQ-1:0] lemma_size;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      lemma_size[q] = (size_q[q*QPTR_W+:QPTR_W] >= 12'd1) && (size_q[q*QPTR_W+:QPTR_W] <= 12'd3);
    end
  end

  a_lemma_size :
  assert property (@(posedge clk) &lemma_size);

  a_lemma_attr :
  assert property (@(posedge clk) !rst_n || &lemma_attr);

  a_lemma_cq :
  assert property (@(posedge clk) !rst_n || &lemma_cq);

  a_lemma_sq :
  assert property (@(posedge clk) !rst_n || &lemma_sq);

  // A pending or running attribute read is for a CQ whose copy is not valid
  a_lemma_attr_read :
  assert property (@(posedge clk) !rst_n || !(u_cpl.u_attr.cpl_arq_valid_q || u_cpl.u_attr.cpl_arq_wait_q) ||
      u_cpl.u_attr.cpl_arq_sq_q || !u_cpl.cpl_attr_ok[u_cpl.u_attr.cpl_arq_qid_q[1:0]]);

  a_lemma_attr_one :
  assert property (@(posedge clk) !rst_n || (!(u_cpl.u_attr.cpl_arq_valid_q && u_cpl.u_attr.cpl_arq_wait_q) &&
      !((u_cpl.u_attr.cpl_arq_valid_q || u_cpl.u_attr.cpl_arq_wait_q) && u_cpl.u_attr.cpl_arq_sq_q &&
        u_cpl.u_attr.cpl_setup_valid_q)));

  a_lemma_attr_pend :
  assert property (@(posedge clk) !rst_n || ((u_cpl.u_attr.cpl_attr_pend_q & u_cpl.cpl_attr_ok) == '0));

  // The registered attribute write follows its landing with no read running,
  // and a write that sets the valid bit carries the reference row
  wire [1:0] attr_waddr = u_cpl.u_attr.cpl_attr_waddr_q[1:0];

  a_lemma_attr_write :
  assert property (@(posedge clk) !rst_n ||
      ((!u_cpl.u_attr.cpl_attr_wen_q || !(u_cpl.u_attr.cpl_arq_valid_q || u_cpl.u_attr.cpl_arq_wait_q)) &&
       (!u_cpl.u_attr.cpl_attr_set_q ||
        (u_cpl.u_attr.cpl_attr_wen_q && (u_cpl.u_attr.cpl_attr_waddr_q < NQ) &&
         !u_cpl.u_attr.cpl_attr_pend_q[attr_waddr] && u_cpl.u_csh_cpl_props.cq_known_q[attr_waddr] &&
         (u_cpl.u_attr.cpl_attr_wdata_q[52+:QPTR_W] == u_cpl.u_csh_cpl_props.cq_size_q[attr_waddr*QPTR_W+:QPTR_W]) &&
         (u_cpl.u_attr.cpl_attr_wdata_q[0+:52] == u_cpl.u_csh_cpl_props.cq_base_q[attr_waddr*52+:52])))));

  a_lemma_ids :
  assert property (@(posedge clk) !rst_n ||
      ((u_cpl.u_attr.cpl_arq_qid_q < NQ) && (u_cpl.u_attr.cpl_setup_qid_q < NQ) && (u_cpl.cpl_sq_s1 < NQ) &&
       (u_cpl.cpl_qid_s1 < NQ) && (u_cpl.cpl_sq_s2 < NQ)));

  // A set-up waiting or in the pipeline carries the reference row, unless a
  // later Create SQ of the same queue has already replaced it
  wire [1:0] setup_sq = u_cpl.u_attr.cpl_setup_qid_q[1:0];

  a_lemma_setup_wait :
  assert property (@(posedge clk) !rst_n || !u_cpl.u_attr.cpl_setup_valid_q ||
      (u_cpl.u_csh_cpl_props.sq_known_q[setup_sq] && (u_cpl.u_csh_cpl_props.sq_head_q[setup_sq*QPTR_W+:QPTR_W] == '0) &&
       (u_cpl.u_attr.cpl_setup_cqid_q == u_cpl.u_csh_cpl_props.sq_cqid_q[setup_sq*6+:6]) &&
       (u_cpl.u_attr.cpl_setup_size_q == u_cpl.u_csh_cpl_props.sq_size_q[setup_sq*QPTR_W+:QPTR_W])));

  wire [NQ*64-1:0]  attr_rows = {u_cpl.u_attr.u_attr.mem[3], u_cpl.u_attr.u_attr.mem[2],
                                 u_cpl.u_attr.u_attr.mem[1], u_cpl.u_attr.u_attr.mem[0]};
  wire [NQ*46-1:0]  sq_rows   = {u_cpl.u_sq_rows.mem[3], u_cpl.u_sq_rows.mem[2],
                                 u_cpl.u_sq_rows.mem[1], u_cpl.u_sq_rows.mem[0]};
  wire [1:0]        s1_sq    = u_cpl.cpl_sq_s1[1:0];
  wire [1:0]        s2_sq    = u_cpl.cpl_sq_s2[1:0];
  wire [1:0]        s1_qid   = u_cpl.cpl_qid_s1[1:0];
  wire [1:0]        s2_cq    = u_cpl.cpl_cq_s2[1:0];
  wire [QPTR_W-1:0] s1_size  = u_cpl.u_csh_cpl_props.sq_size_q[s1_sq*QPTR_W+:QPTR_W];
  wire [1:0]        s1_op    = u_cpl.cpl_op_s1;
  wire [1:0]        s2_op    = u_cpl.cpl_op_s2;
  wire [45:0]       s1_row   = u_cpl.cpl_sqrow_rdata;
  wire [45:0]       s2_row   = u_cpl.cpl_row_s2;
  wire [29:0]       s1_ref   = {s1_size, u_cpl.u_csh_cpl_props.sq_cqid_q[s1_sq*6+:6],
                               u_cpl.u_csh_cpl_props.sq_head_q[s1_sq*QPTR_W+:QPTR_W]};
  wire [29:0]       s2_ref   = {u_cpl.u_csh_cpl_props.sq_size_q[s2_sq*QPTR_W+:QPTR_W],
                               u_cpl.u_csh_cpl_props.sq_cqid_q[s2_sq*6+:6],
                               u_cpl.u_csh_cpl_props.sq_head_q[s2_sq*QPTR_W+:QPTR_W]};

  a_lemma_s1 :
  assert property (@(posedge clk) !rst_n || !u_cpl.cpl_valid_s1 ||
      ((s1_op == 2'd0) ?
       (u_cpl.u_csh_cpl_props.sq_known_q[s1_sq] && (s1_row[28+:6] == u_cpl.u_csh_cpl_props.sq_cqid_q[s1_sq*6+:6]) &&
        (s1_row[34+:QPTR_W] == s1_size) && (u_cpl.cpl_value_s1 <= s1_size) &&
        (past(u_cpl.cpl_value_s1, s1_size) == u_cpl.u_csh_cpl_props.sq_head_q[s1_sq*QPTR_W+:QPTR_W])) :
       (s1_op == 2'd1) ?
       (u_cpl.u_csh_cpl_props.sq_known_q[s1_sq] && u_cpl.cpl_sq_ready_q[s1_sq] && !u_cpl.cpl_sq_setup[s1_sq] &&
        (sq_rows[s1_sq*46+16+:30] == s1_ref)) :
       (s1_op == 2'd2) ?
       (!u_cpl.cpl_gone_s1 && u_cpl.u_csh_cpl_props.cq_known_q[s1_qid] &&
        (u_cpl.cpl_value_s1 <= u_cpl.u_csh_cpl_props.cq_size_q[s1_qid*QPTR_W+:QPTR_W]) &&
        (attr_rows[s1_qid*64+52+:QPTR_W] == u_cpl.u_csh_cpl_props.cq_size_q[s1_qid*QPTR_W+:QPTR_W]) &&
        (attr_rows[s1_qid*64+:52] == u_cpl.u_csh_cpl_props.cq_base_q[s1_qid*52+:52])) :
       (u_cpl.cpl_sq_setup[s1_sq] && u_cpl.u_csh_cpl_props.sq_known_q[s1_sq] ||
        u_cpl.u_csh_cpl_props.sq_known_q[s1_sq] && (u_cpl.u_csh_cpl_props.sq_head_q[s1_sq*QPTR_W+:QPTR_W] == '0) &&
        (u_cpl.cpl_qid_s1 == u_cpl.u_csh_cpl_props.sq_cqid_q[s1_sq*6+:6]) && (u_cpl.cpl_value_s1 == s1_size))));

  a_lemma_s2 :
  assert property (@(posedge clk) !rst_n || !u_cpl.cpl_valid_s2 ||
      ((s2_op == 2'd2) ?
       (!u_cpl.cpl_gone_s2 && (u_cpl.cpl_cq_s2 < NQ) && u_cpl.u_csh_cpl_props.cq_known_q[s2_cq] &&
        (u_cpl.cpl_value_s2 <= u_cpl.u_csh_cpl_props.cq_size_q[s2_cq*QPTR_W+:QPTR_W]) &&
        (u_cpl.cpl_fresh_s2 == u_cpl.cpl_cq_fresh_q[s2_cq])) :
       (((s2_op == 2'd3) && u_cpl.cpl_sq_setup[s2_sq] && u_cpl.u_csh_cpl_props.sq_known_q[s2_sq]) ||
        u_cpl.u_csh_cpl_props.sq_known_q[s2_sq] &&
        (s2_row[16+:QPTR_W] == u_cpl.u_csh_cpl_props.sq_head_q[s2_sq*QPTR_W+:QPTR_W]) &&
        (s2_row[28+:6] == u_cpl.u_csh_cpl_props.sq_cqid_q[s2_sq*6+:6]) &&
        (s2_row[34+:QPTR_W] == u_cpl.u_csh_cpl_props.sq_size_q[s2_sq*QPTR_W+:QPTR_W]) &&
        (!u_cpl.cpl_impl_s2 || (s2_op == 2'd1)) &&
        ((s2_op != 2'd1) || (!u_cpl.cpl_sq_setup[s2_sq] && (sq_rows[s2_sq*46+16+:30] == s2_ref))) &&
        (!u_cpl.cpl_held_s2 ||
         ((u_cpl.cpl_cq_s2 == u_cpl.u_csh_cpl_props.sq_cqid_q[s2_sq*6+:6]) && u_cpl.u_csh_cpl_props.cq_known_q[s2_cq] &&
          (u_cpl.cpl_fresh_s2 == u_cpl.cpl_cq_fresh_q[s2_cq]))))));

  // ----------------------------------------------------------------------------
  // Record lemmas
  // ----------------------------------------------------------------------------
  // A shadow of each SQ list numbers its records in the order they were taken,
  // so that the list rows, the link RAM and the output queue can be tied to
  // the reference lists of csh_cpl_props. They need the record and link RAMs
  // held in flops, so only the record induction tasks read them.
`ifdef CPL_RECORD_LEMMAS
  localparam int SEQ_W = 4;
  localparam int CTX_W = $clog2(NCTX);

  wire [NCTX-1:0]      p_held    = u_cpl.u_csh_cpl_props.held_q;
  wire [NCTX-1:0]      p_posted  = u_cpl.u_csh_cpl_props.posted_q;
  wire [NCTX-1:0]      p_excused = u_cpl.u_csh_cpl_props.excused_q;
  wire [NCTX*6-1:0]    p_sqid    = u_cpl.u_csh_cpl_props.sqid_q;
  wire [NCTX*16-1:0]   p_cid     = u_cpl.u_csh_cpl_props.cid_q;
  wire [NCTX*15-1:0]   p_status  = u_cpl.u_csh_cpl_props.status_q;
  wire [NCTX*64-1:0]   p_dw      = u_cpl.u_csh_cpl_props.dw_q;
  wire [NCTX*8-1:0]    p_next    = u_cpl.u_csh_cpl_props.next_q;
  wire [NQ*8-1:0]      p_lhead   = u_cpl.u_csh_cpl_props.lhead_q;
  wire [NQ*8-1:0]      p_ltail   = u_cpl.u_csh_cpl_props.ltail_q;
  wire [NQ*9-1:0]      p_count   = u_cpl.u_csh_cpl_props.count_q;

  logic [NCTX-1:0]       listed_q;
  logic [NCTX*SEQ_W-1:0] lseq_q;
  logic [NQ*SEQ_W-1:0]   hseq_q;
  logic [NQ*SEQ_W-1:0]   tseq_q;

  wire             take     = cmd_cpl_valid && cmd_cpl_ready;
  wire             push     = u_cpl.cpl_out_push;
  wire [1:0]       push_sq  = u_cpl.cpl_sq_s2[1:0];
  wire [CTX_W-1:0] push_ctx = u_cpl.cpl_ctx_s2[CTX_W-1:0];
  wire [1:0]       take_sq  = cmd_cpl_sqid[1:0];
  wire [CTX_W-1:0] take_ctx = cmd_cpl_ctx[CTX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed_q <= '0;
      lseq_q   <= '0;
      hseq_q   <= '0;
      tseq_q   <= '0;
    end else begin
      if (take) begin
        listed_q[take_ctx]              <= 1'b1;
        lseq_q[take_ctx*SEQ_W+:SEQ_W]   <= tseq_q[take_sq*SEQ_W+:SEQ_W];
        tseq_q[take_sq*SEQ_W+:SEQ_W]    <= tseq_q[take_sq*SEQ_W+:SEQ_W] + 1'b1;
      end
      if (push) begin
        listed_q[push_ctx]              <= 1'b0;
        hseq_q[push_sq*SEQ_W+:SEQ_W]    <= hseq_q[push_sq*SEQ_W+:SEQ_W] + 1'b1;
      end
    end
  end

  function automatic logic [SEQ_W-1:0] seq_of(input int c);
    seq_of = lseq_q[c*SEQ_W+:SEQ_W];
  endfunction

  function automatic logic [8:0] seq_gap(input logic [SEQ_W-1:0] later, input logic [SEQ_W-1:0] earlier);
    logic [SEQ_W-1:0] gap;
    gap     = later - earlier;
    seq_gap = {{(9 - SEQ_W) {1'b0}}, gap};
  endfunction

  function automatic logic [1:0] sq_of(input int c);
    sq_of = p_sqid[c*6+:2];
  endfunction

  function automatic logic [94:0] rec_of(input int c);
    rec_of = {p_status[c*15+:15], p_cid[c*16+:16], p_dw[c*64+:64]};
  endfunction

  // Output queue slots
  wire [1:0]       out_count = u_cpl.u_out_fifo.fifo_count_q;
  wire             out_rd    = u_cpl.u_out_fifo.fifo_rd_ptr;
  wire [212:0]     out_slot0 = u_cpl.u_out_fifo.fifo_mem[0];
  wire [212:0]     out_slot1 = u_cpl.u_out_fifo.fifo_mem[1];
  wire             out_used0 = (out_count == 2'd2) || ((out_count == 2'd1) && (out_rd == 1'b0));
  wire             out_used1 = (out_count == 2'd2) || ((out_count == 2'd1) && (out_rd == 1'b1));
  wire [CTX_W-1:0] out_ctx0  = out_slot0[192+:CTX_W];
  wire [CTX_W-1:0] out_ctx1  = out_slot1[192+:CTX_W];

  function automatic logic slot_ok(input logic [212:0] slot);
    int c;
    c = slot[192+:CTX_W];
    slot_ok = (slot[192+:8] < NCTX) && p_held[c] && !listed_q[c] && !p_posted[c] &&
              (slot[200+:6] == p_sqid[c*6+:6]) && (!slot[212] || p_excused[c]);
  endfunction

  function automatic logic slot_data_ok(input logic [212:0] slot);
    int c;
    c = slot[192+:CTX_W];
    slot_data_ok = (slot[80+:16] == 16'(p_sqid[c*6+:6])) && (slot[96+:16] == p_cid[c*16+:16]) &&
                   (slot[113+:15] == p_status[c*15+:15]) && (slot[63:0] == p_dw[c*64+:64]);
  endfunction

  a_rec_lemma_out_fifo :
  assert property (@(posedge clk) !rst_n ||
      ((out_count <= 2'd2) && (u_cpl.u_out_fifo.fifo_nonempty_q == (out_count != 2'd0)) &&
       (u_cpl.u_out_fifo.fifo_full_q == (out_count == 2'd2)) &&
       (u_cpl.u_out_fifo.fifo_wr_ptr == (out_rd ^ (out_count == 2'd1)))));

  a_rec_lemma_out_slots :
  assert property (@(posedge clk) !rst_n ||
      ((!out_used0 || slot_ok(out_slot0)) && (!out_used1 || slot_ok(out_slot1)) &&
       !(out_used0 && out_used1 && (out_ctx0 == out_ctx1))));

  // Record contents are data only. Their lemmas are kept apart so that the
  // list lemmas can be proved without them.
  logic [NCTX-1:0] lemma_rec;

  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      lemma_rec[c] = !p_held[c] || (u_cpl.u_rec.mem[c] == rec_of(c));
    end
  end

  a_rec_lemma_data_rows :
  assert property (@(posedge clk) !rst_n || &lemma_rec);

  a_rec_lemma_data_slots :
  assert property (@(posedge clk) !rst_n ||
      ((!out_used0 || slot_data_ok(out_slot0)) && (!out_used1 || slot_data_ok(out_slot1))));

  a_rec_lemma_data_s2 :
  assert property (@(posedge clk) !rst_n || !u_cpl.cpl_valid_s2 || (u_cpl.cpl_op_s2 != 2'd1) ||
      (u_cpl.cpl_rec_rdata == rec_of(u_cpl.cpl_ctx_s2[CTX_W-1:0])));

  // Free register
  wire [CTX_W-1:0] free_ctx = u_cpl.cpl_free_ctx_q[CTX_W-1:0];

  a_rec_lemma_free :
  assert property (@(posedge clk) !rst_n || !u_cpl.cpl_free_valid_q ||
      ((u_cpl.cpl_free_ctx_q < NCTX) && p_held[free_ctx] && !listed_q[free_ctx] &&
       (p_posted[free_ctx] || p_excused[free_ctx]) && (u_cpl.cpl_free_sqid_q == p_sqid[free_ctx*6+:6]) &&
       !(out_used0 && (out_ctx0 == free_ctx)) && !(out_used1 && (out_ctx1 == free_ctx))));

  // Per-context records and list links
  logic [NCTX-1:0] lemma_ctx;

  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      lemma_ctx[c] = (!p_posted[c] || !p_held[c] || (u_cpl.cpl_free_valid_q && (free_ctx == CTX_W'(c)))) &&
                     (!listed_q[c] ||
                      (p_held[c] && !p_posted[c] && (p_sqid[c*6+:6] < NQ) &&
                       (seq_gap(seq_of(c), hseq_q[sq_of(c)*SEQ_W+:SEQ_W]) < p_count[sq_of(c)*9+:9]) &&
                       ((p_ltail[sq_of(c)*8+:8] == 8'(c)) ||
                        (listed_q[p_next[c*8+:CTX_W]] && (p_next[c*8+:8] < NCTX) &&
                         (sq_of(p_next[c*8+:CTX_W]) == sq_of(c)) && (p_sqid[p_next[c*8+:CTX_W]*6+:6] == p_sqid[c*6+:6]) &&
                         (seq_of(p_next[c*8+:CTX_W]) == seq_of(c) + 1'b1) &&
                         ((u_cpl.u_link.mem[c] == p_next[c*8+:8]) ||
                          (u_cpl.cpl_valid_s1 && (u_cpl.cpl_op_s1 == 2'd0) && u_cpl.cpl_join_s1 &&
                           (u_cpl.cpl_ltail_s1 == 8'(c))))))));
      for (int d = 0; d < NCTX; d++) begin
        if (d != c) begin
          lemma_ctx[c] = lemma_ctx[c] &&
                         !(listed_q[c] && listed_q[d] && (sq_of(c) == sq_of(d)) && (seq_of(c) == seq_of(d)));
        end
      end
    end
  end

  a_rec_lemma_ctx :
  assert property (@(posedge clk) !rst_n || &lemma_ctx);

  // Per-SQ lists
  logic [NQ-1:0] lemma_list;

  always_comb begin
    for (int s = 0; s < NQ; s++) begin
      lemma_list[s] = (p_count[s*9+:9] == seq_gap(tseq_q[s*SEQ_W+:SEQ_W], hseq_q[s*SEQ_W+:SEQ_W])) &&
                      (p_count[s*9+:9] <= NCTX) &&
                      (!u_cpl.cpl_sq_setup[s] || (p_count[s*9+:9] == '0)) &&
                      ((p_count[s*9+:9] == '0) ||
                       ((p_lhead[s*8+:8] < NCTX) && (p_ltail[s*8+:8] < NCTX) &&
                        listed_q[p_lhead[s*8+:CTX_W]] && (p_sqid[p_lhead[s*8+:CTX_W]*6+:6] == 6'(s)) &&
                        (seq_of(p_lhead[s*8+:CTX_W]) == hseq_q[s*SEQ_W+:SEQ_W]) &&
                        listed_q[p_ltail[s*8+:CTX_W]] && (p_sqid[p_ltail[s*8+:CTX_W]*6+:6] == 6'(s)) &&
                        (seq_of(p_ltail[s*8+:CTX_W]) == tseq_q[s*SEQ_W+:SEQ_W] - 1'b1) &&
                        (u_cpl.cpl_sq_busy_q[s] ||
                         ((u_cpl.u_sq_rows.mem[s][0+:8] == p_lhead[s*8+:8]) &&
                          (u_cpl.u_sq_rows.mem[s][8+:8] == p_ltail[s*8+:8])))));
    end
  end

  a_rec_lemma_list :
  assert property (@(posedge clk) !rst_n || &lemma_list);

  // Lists in the pipeline
  wire [8:0] s1_count = p_count[s1_sq*9+:9];
  wire [8:0] s2_count = p_count[s2_sq*9+:9];

  // The list valid bit of an SQ in the pipeline is set at the end of a link
  a_rec_lemma_list_valid :
  assert property (@(posedge clk) !rst_n ||
      ((!u_cpl.cpl_valid_s1 || u_cpl.cpl_db_s1 ||
        (u_cpl.cpl_list_valid_q[s1_sq] == ((s1_op == 2'd0) ? (s1_count > 9'd1) : (s1_count != '0)))) &&
       (!u_cpl.cpl_valid_s2 || u_cpl.cpl_db_s2 ||
        (u_cpl.cpl_list_valid_q[s2_sq] == ((s2_op == 2'd0) ? (s2_count > 9'd1) : (s2_count != '0))))));

  // An SQ is set up only while it holds no record
  a_rec_lemma_list_setup :
  assert property (@(posedge clk) !rst_n ||
      ((!u_cpl.cpl_valid_s1 || (s1_op != 2'd3) || (s1_count == '0)) &&
       (!u_cpl.cpl_valid_s2 || (s2_op != 2'd3) || (s2_count == '0))));

  a_rec_lemma_list_post :
  assert property (@(posedge clk) !rst_n ||
      ((!u_cpl.cpl_valid_s1 || (s1_op != 2'd1) ||
        ((s1_count != '0) && (sq_rows[s1_sq*46+:16] == {p_ltail[s1_sq*8+:8], p_lhead[s1_sq*8+:8]}))) &&
       (!u_cpl.cpl_valid_s2 || (s2_op != 2'd1) ||
        ((s2_count != '0) && (sq_rows[s2_sq*46+:16] == {p_ltail[s2_sq*8+:8], p_lhead[s2_sq*8+:8]})))));

  a_rec_lemma_list_s1 :
  assert property (@(posedge clk) !rst_n || !u_cpl.cpl_valid_s1 || (s1_op != 2'd0) ||
      ((u_cpl.cpl_ctx_s1 < NCTX) && (u_cpl.cpl_ctx_s1 == p_ltail[s1_sq*8+:8]) && (s1_count != '0) &&
       (u_cpl.cpl_join_s1 == (s1_count > 9'd1)) &&
       (!u_cpl.cpl_join_s1 ||
        ((u_cpl.cpl_lhead_s1 == p_lhead[s1_sq*8+:8]) && (u_cpl.cpl_ltail_s1 < NCTX) &&
         listed_q[u_cpl.cpl_ltail_s1[CTX_W-1:0]] && (sq_of(u_cpl.cpl_ltail_s1[CTX_W-1:0]) == s1_sq) &&
         (p_next[u_cpl.cpl_ltail_s1[CTX_W-1:0]*8+:8] == u_cpl.cpl_ctx_s1) &&
         (seq_of(u_cpl.cpl_ltail_s1[CTX_W-1:0]) == tseq_q[s1_sq*SEQ_W+:SEQ_W] - 4'd2)))));

  a_rec_lemma_list_s2 :
  assert property (@(posedge clk) !rst_n || !u_cpl.cpl_valid_s2 ||
      ((s2_op == 2'd0) ?
       ((s2_row[0+:8] == p_lhead[s2_sq*8+:8]) && (s2_row[8+:8] == p_ltail[s2_sq*8+:8]) && (s2_count != '0)) :
       (s2_op == 2'd1) ?
       ((s2_count != '0) && (u_cpl.cpl_ctx_s2 == p_lhead[s2_sq*8+:8]) &&
        (s2_row[0+:8] == p_lhead[s2_sq*8+:8]) && (s2_row[8+:8] == p_ltail[s2_sq*8+:8]) &&
        (!u_cpl.cpl_impl_s2 || p_excused[u_cpl.cpl_ctx_s2[CTX_W-1:0]])) :
       1'b1));
`endif

  // ----------------------------------------------------------------------------
  // Cover guide
  // ----------------------------------------------------------------------------
  // The cover task keeps to SQs 0 and 1 and CQ 0 with 2-entry queues and
  // fixed record contents, so that a second wrap of the CQ falls within reach
  // of the solver. A cover reached under
  // these extra rules is also reachable without them.
`ifdef CPL_COVER_GUIDE
  always_comb begin
    assume (regs_cq_db_qid == '0);
    assume (cmd_cpl_sqid < 6'd2);
    assume (qctx_evt_qid < 6'd2);
    assume (size_next == 4'd1);
    assume (qctx_rd_row == ((256'd1 << 124) | (256'd1 << 52)));
    assume (cmd_cpl_cid == '0 && cmd_cpl_status == '0 && cmd_cpl_dw0 == '0 && cmd_cpl_dw1 == '0);
    assume (cmd_cpl_head_slot <= 12'd1);
    assume (cpl_qrd_ready && cpl_cqe_ready && cpl_irq_ready);
    assume (!regs_ctrl_stop);
  end
`endif

endmodule
