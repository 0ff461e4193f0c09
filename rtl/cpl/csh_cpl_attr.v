// ============================================================================
// csh_cpl_attr.v
// CQ attribute copy and SQ row set-up reads
// ============================================================================
module csh_cpl_attr (
  clk,
  rst_n,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  cpl_qrd_valid,
  cpl_qrd_ready,
  cpl_qrd_qid,
  qctx_cpl_rd_valid,
  qctx_rd_row,
  cpl_attr_ren,
  cpl_attr_raddr,
  cpl_attr_rdata,
  cpl_attr_ok,
  cpl_attr_wake,
  cpl_sq_setup,
  cpl_setup_valid,
  cpl_setup_qid,
  cpl_setup_cqid,
  cpl_setup_size,
  cpl_setup_take
);

  parameter NUM_QUEUES = 33;

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_cpl_defs.vh"
  `include "csh_clog2.vh"

  localparam ATTR_AW = csh_clog2(NUM_QUEUES);
  localparam ATTR_SHAPE = (NUM_QUEUES <= 16) ? CSH_SHAPE_FLOP : CSH_SHAPE_RF_64X64;

  input wire clk;
  input wire rst_n;
  input wire qctx_evt_valid;
  input wire [CSH_QOP_W-1:0] qctx_evt_op;
  input wire [CSH_QID_W-1:0] qctx_evt_qid;
  output wire cpl_qrd_valid;
  input wire cpl_qrd_ready;
  output wire [CSH_QID_W-1:0] cpl_qrd_qid;
  input wire qctx_cpl_rd_valid;
  input wire [CSH_QROW_W-1:0] qctx_rd_row;
  input wire cpl_attr_ren;
  input wire [CSH_QID_W-1:0] cpl_attr_raddr;
  output wire [CSH_CPL_ATTR_W-1:0] cpl_attr_rdata;
  output wire [NUM_QUEUES-1:0] cpl_attr_ok;
  output wire cpl_attr_wake;
  output wire [NUM_QUEUES-1:0] cpl_sq_setup;
  output wire cpl_setup_valid;
  output wire [CSH_QID_W-1:0] cpl_setup_qid;
  output wire [CSH_QID_W-1:0] cpl_setup_cqid;
  output wire [CSH_QPTR_W-1:0] cpl_setup_size;
  input wire cpl_setup_take;

  reg                      cpl_run_q;
  reg [    NUM_QUEUES-1:0] cpl_attr_pend_q;
  reg [    NUM_QUEUES-1:0] cpl_sq_pend_q;
  reg [    NUM_QUEUES-1:0] cpl_attr_ok_q;
  reg                      cpl_arq_valid_q;
  reg                      cpl_arq_wait_q;
  reg                      cpl_arq_sq_q;
  reg [     CSH_QID_W-1:0] cpl_arq_qid_q;
  reg                      cpl_setup_valid_q;
  reg [     CSH_QID_W-1:0] cpl_setup_qid_q;
  reg [     CSH_QID_W-1:0] cpl_setup_cqid_q;
  reg [    CSH_QPTR_W-1:0] cpl_setup_size_q;
  reg                      cpl_attr_wen_q;
  reg [     CSH_QID_W-1:0] cpl_attr_waddr_q;
  reg [CSH_CPL_ATTR_W-1:0] cpl_attr_wdata_q;
  reg                      cpl_attr_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_run_q <= 1'b0;
    end else begin
      cpl_run_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Row requests
  // ----------------------------------------------------------------------------
  wire                  cpl_cq_found;
  wire [NUM_QUEUES-1:0] cpl_cq_onehot;
  wire [ CSH_QID_W-1:0] cpl_cq_index;
  wire                  cpl_sq_found;
  wire [NUM_QUEUES-1:0] cpl_sq_onehot;
  wire [ CSH_QID_W-1:0] cpl_sq_index;

  csh_ffs #(
    .WIDTH(NUM_QUEUES)
  ) u_cq_ffs (
    .ffs_in    (cpl_attr_pend_q),
    .ffs_found (cpl_cq_found),
    .ffs_onehot(cpl_cq_onehot),
    .ffs_index (cpl_cq_index)
  );

  csh_ffs #(
    .WIDTH(NUM_QUEUES)
  ) u_sq_ffs (
    .ffs_in    (cpl_sq_pend_q),
    .ffs_found (cpl_sq_found),
    .ffs_onehot(cpl_sq_onehot),
    .ffs_index (cpl_sq_index)
  );

  // An SQ read waits until the previous set-up has entered the row pipeline
  wire cpl_arq_free = cpl_run_q && !cpl_arq_valid_q && !cpl_arq_wait_q;
  wire cpl_cq_load = cpl_arq_free && cpl_cq_found;
  wire cpl_sq_load = cpl_arq_free && !cpl_cq_found && cpl_sq_found && !cpl_setup_valid_q;
  wire cpl_arq_fire = cpl_arq_valid_q && cpl_qrd_ready;

  assign cpl_qrd_valid = cpl_arq_valid_q;
  assign cpl_qrd_qid   = cpl_arq_qid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_arq_valid_q <= 1'b0;
      cpl_arq_wait_q  <= 1'b0;
      cpl_arq_sq_q    <= 1'b0;
      cpl_arq_qid_q   <= {CSH_QID_W{1'b0}};
    end else begin
      if (cpl_cq_load || cpl_sq_load) begin
        cpl_arq_valid_q <= 1'b1;
        cpl_arq_sq_q    <= cpl_sq_load;
        cpl_arq_qid_q   <= cpl_cq_load ? cpl_cq_index : cpl_sq_index;
      end else if (cpl_arq_fire) begin
        cpl_arq_valid_q <= 1'b0;
      end

      if (cpl_arq_fire) begin
        cpl_arq_wait_q <= 1'b1;
      end else if (qctx_cpl_rd_valid) begin
        cpl_arq_wait_q <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Pending and valid bits
  // ----------------------------------------------------------------------------
  wire cpl_evt_create = qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_CQ);
  wire cpl_evt_sq = qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_SQ);
  wire cpl_evt_drop = qctx_evt_valid && ((qctx_evt_op == CSH_QOP_DELETE_CQ) || (qctx_evt_op == CSH_QOP_INVALIDATE));
  wire cpl_attr_land = qctx_cpl_rd_valid && cpl_arq_wait_q && !cpl_arq_sq_q;
  wire cpl_sq_land = qctx_cpl_rd_valid && cpl_arq_wait_q && cpl_arq_sq_q;

  wire [NUM_QUEUES-1:0] cpl_attr_clear;

  // An event that clears the CQ in the landing cycle also cancels the valid
  // bit that the registered write would set.
  wire cpl_attr_take = cpl_attr_land && !cpl_attr_pend_q[cpl_arq_qid_q] && !cpl_attr_clear[cpl_arq_qid_q];

  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_cq
      wire cpl_evt_hit = (qctx_evt_qid == q);

      assign cpl_attr_clear[q] = (cpl_evt_create || cpl_evt_drop) && (cpl_evt_hit || (qctx_evt_op == CSH_QOP_INVALIDATE));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cpl_attr_pend_q[q] <= 1'b0;
          cpl_sq_pend_q[q]   <= 1'b0;
          cpl_attr_ok_q[q]   <= 1'b0;
        end else begin
          if (cpl_evt_create && cpl_evt_hit) begin
            cpl_attr_pend_q[q] <= 1'b1;
          end else if (cpl_cq_load && cpl_cq_onehot[q]) begin
            cpl_attr_pend_q[q] <= 1'b0;
          end

          if (cpl_evt_sq && cpl_evt_hit) begin
            cpl_sq_pend_q[q] <= 1'b1;
          end else if (cpl_sq_load && cpl_sq_onehot[q]) begin
            cpl_sq_pend_q[q] <= 1'b0;
          end

          if (cpl_attr_clear[q]) begin
            cpl_attr_ok_q[q] <= 1'b0;
          end else if (cpl_attr_set_q && (cpl_attr_waddr_q == q)) begin
            cpl_attr_ok_q[q] <= 1'b1;
          end
        end
      end

      assign cpl_sq_setup[q] = cpl_sq_pend_q[q] ||
                               ((cpl_arq_valid_q || cpl_arq_wait_q) && cpl_arq_sq_q &&
                                (cpl_arq_qid_q == q)) ||
                               (cpl_setup_valid_q && (cpl_setup_qid_q == q));
    end
  endgenerate

  assign cpl_attr_ok = cpl_attr_ok_q;

  // ----------------------------------------------------------------------------
  // SQ set-up hand-off
  // ----------------------------------------------------------------------------
  // A Create SQ that arrives again while its row is read is served by the
  // next read, so this landing is dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_setup_valid_q <= 1'b0;
      cpl_setup_qid_q   <= {CSH_QID_W{1'b0}};
      cpl_setup_cqid_q  <= {CSH_QID_W{1'b0}};
      cpl_setup_size_q  <= {CSH_QPTR_W{1'b0}};
    end else begin
      if (cpl_sq_land && !cpl_sq_pend_q[cpl_arq_qid_q]) begin
        cpl_setup_valid_q <= 1'b1;
        cpl_setup_qid_q   <= cpl_arq_qid_q;
        cpl_setup_cqid_q  <= qctx_rd_row[CSH_QROW_SQ_CQID_LSB+:CSH_QID_W];
        cpl_setup_size_q  <= qctx_rd_row[CSH_QROW_SQ_SIZE_LSB+:CSH_QPTR_W];
      end else if (cpl_setup_take) begin
        cpl_setup_valid_q <= 1'b0;
      end
    end
  end

  assign cpl_setup_valid = cpl_setup_valid_q;
  assign cpl_setup_qid   = cpl_setup_qid_q;
  assign cpl_setup_cqid  = cpl_setup_cqid_q;
  assign cpl_setup_size  = cpl_setup_size_q;

  // ----------------------------------------------------------------------------
  // Attribute copy
  // ----------------------------------------------------------------------------
  // The landing row is registered ahead of the RAM, so the path from the port
  // ends in a flop (hold at the fast corner). The valid bit of the CQ is set
  // with the write a cycle later, so no read sees the old row, and the wait
  // bits are cleared again in the write cycle.
  wire [CSH_CPL_ATTR_W-1:0] cpl_attr_wdata;

  assign cpl_attr_wdata[CSH_CPL_ATTR_BASE_LSB+:CSH_QROW_CQ_BASE_W] =
      qctx_rd_row[CSH_QROW_CQ_BASE_LSB+:CSH_QROW_CQ_BASE_W];
  assign cpl_attr_wdata[CSH_CPL_ATTR_SIZE_LSB+:CSH_QPTR_W] = qctx_rd_row[CSH_QROW_CQ_SIZE_LSB+:CSH_QPTR_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_attr_wen_q   <= 1'b0;
      cpl_attr_set_q   <= 1'b0;
      cpl_attr_waddr_q <= {CSH_QID_W{1'b0}};
      cpl_attr_wdata_q <= {CSH_CPL_ATTR_W{1'b0}};
    end else begin
      cpl_attr_wen_q <= cpl_attr_land;
      cpl_attr_set_q <= cpl_attr_take;
      if (cpl_attr_land) begin
        cpl_attr_waddr_q <= cpl_arq_qid_q;
        cpl_attr_wdata_q <= cpl_attr_wdata;
      end
    end
  end

  assign cpl_attr_wake = cpl_attr_set_q;

  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_CPL_ATTR_W),
    .SHAPE(ATTR_SHAPE)
  ) u_attr (
    .clk      (clk),
    .ram_ren  (cpl_attr_ren),
    .ram_raddr(cpl_attr_raddr[ATTR_AW-1:0]),
    .ram_rdata(cpl_attr_rdata),
    .ram_wen  (cpl_attr_wen_q),
    .ram_waddr(cpl_attr_waddr_q[ATTR_AW-1:0]),
    .ram_wdata(cpl_attr_wdata_q),
    .ram_wmask({CSH_CPL_ATTR_W{1'b1}})
  );

endmodule
