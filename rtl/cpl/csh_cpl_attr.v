// ============================================================================
// csh_cpl_attr.v
// Copy of CQ base and size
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
  cpl_attr_ok
);

  parameter NUM_QUEUES = 33;

`include "csh_params.vh"
`include "csh_msg.vh"
`include "csh_ram_shapes.vh"
`include "csh_cpl_defs.vh"
`include "csh_clog2.vh"

  localparam ATTR_AW    = csh_clog2(NUM_QUEUES);
  localparam ATTR_SHAPE = (NUM_QUEUES * CSH_CPL_ATTR_W <= CSH_FLOP_RAM_MAX_BITS) ?
                          CSH_SHAPE_FLOP : CSH_SHAPE_RF_64X64;

  input  wire                      clk;
  input  wire                      rst_n;
  input  wire                      qctx_evt_valid;
  input  wire [CSH_QOP_W-1:0]      qctx_evt_op;
  input  wire [CSH_QID_W-1:0]      qctx_evt_qid;
  output wire                      cpl_qrd_valid;
  input  wire                      cpl_qrd_ready;
  output wire [CSH_QID_W-1:0]      cpl_qrd_qid;
  input  wire                      qctx_cpl_rd_valid;
  input  wire [CSH_QROW_W-1:0]     qctx_rd_row;
  input  wire                      cpl_attr_ren;
  input  wire [CSH_QID_W-1:0]      cpl_attr_raddr;
  output wire [CSH_CPL_ATTR_W-1:0] cpl_attr_rdata;
  output wire [NUM_QUEUES-1:0]     cpl_attr_ok;

  reg                   cpl_run_q;
  reg  [NUM_QUEUES-1:0] cpl_attr_pend_q;
  reg  [NUM_QUEUES-1:0] cpl_attr_ok_q;
  reg                   cpl_arq_valid_q;
  reg                   cpl_arq_wait_q;
  reg  [CSH_QID_W-1:0]  cpl_arq_qid_q;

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
  wire                  cpl_pend_found;
  wire [NUM_QUEUES-1:0] cpl_pend_onehot;
  wire [CSH_QID_W-1:0]  cpl_pend_index;

  csh_ffs #(
    .WIDTH (NUM_QUEUES)
  ) u_pend_ffs (
    .ffs_in     (cpl_attr_pend_q),
    .ffs_found  (cpl_pend_found),
    .ffs_onehot (cpl_pend_onehot),
    .ffs_index  (cpl_pend_index)
  );

  wire cpl_arq_load = cpl_run_q && !cpl_arq_valid_q && !cpl_arq_wait_q && cpl_pend_found;
  wire cpl_arq_fire = cpl_arq_valid_q && cpl_qrd_ready;

  assign cpl_qrd_valid = cpl_arq_valid_q;
  assign cpl_qrd_qid   = cpl_arq_qid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_arq_valid_q <= 1'b0;
      cpl_arq_wait_q  <= 1'b0;
      cpl_arq_qid_q   <= {CSH_QID_W{1'b0}};
    end else begin
      if (cpl_arq_load) begin
        cpl_arq_valid_q <= 1'b1;
        cpl_arq_qid_q   <= cpl_pend_index;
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
  wire cpl_evt_drop   = qctx_evt_valid && ((qctx_evt_op == CSH_QOP_DELETE_CQ) ||
                                           (qctx_evt_op == CSH_QOP_INVALIDATE));
  wire cpl_attr_land  = qctx_cpl_rd_valid && cpl_arq_wait_q;

  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_cq
      wire cpl_evt_hit = (qctx_evt_qid == q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cpl_attr_pend_q[q] <= 1'b0;
          cpl_attr_ok_q[q]   <= 1'b0;
        end else begin
          if (cpl_evt_create && cpl_evt_hit) begin
            cpl_attr_pend_q[q] <= 1'b1;
          end else if (cpl_arq_load && cpl_pend_onehot[q]) begin
            cpl_attr_pend_q[q] <= 1'b0;
          end

          if ((cpl_evt_create || cpl_evt_drop) && (cpl_evt_hit ||
              (qctx_evt_op == CSH_QOP_INVALIDATE))) begin
            cpl_attr_ok_q[q] <= 1'b0;
          end else if (cpl_attr_land && (cpl_arq_qid_q == q) && !cpl_attr_pend_q[q]) begin
            cpl_attr_ok_q[q] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  assign cpl_attr_ok = cpl_attr_ok_q;

  // ----------------------------------------------------------------------------
  // Attribute copy
  // ----------------------------------------------------------------------------
  wire [CSH_CPL_ATTR_W-1:0] cpl_attr_wdata;

  assign cpl_attr_wdata[CSH_CPL_ATTR_BASE_LSB+:CSH_QROW_CQ_BASE_W] =
      qctx_rd_row[CSH_QROW_CQ_BASE_LSB+:CSH_QROW_CQ_BASE_W];
  assign cpl_attr_wdata[CSH_CPL_ATTR_SIZE_LSB+:CSH_QPTR_W] =
      qctx_rd_row[CSH_QROW_CQ_SIZE_LSB+:CSH_QPTR_W];

  csh_ram_1r1w #(
    .DEPTH (NUM_QUEUES),
    .WIDTH (CSH_CPL_ATTR_W),
    .SHAPE (ATTR_SHAPE)
  ) u_attr (
    .clk       (clk),
    .ram_ren   (cpl_attr_ren),
    .ram_raddr (cpl_attr_raddr[ATTR_AW-1:0]),
    .ram_rdata (cpl_attr_rdata),
    .ram_wen   (cpl_attr_land),
    .ram_waddr (cpl_arq_qid_q[ATTR_AW-1:0]),
    .ram_wdata (cpl_attr_wdata),
    .ram_wmask ({CSH_CPL_ATTR_W{1'b1}})
  );

endmodule
