// ============================================================================
// csh_mut_agg_box.v
// Black-box interrupt aggregation for equivalence proofs
// ============================================================================

// The aggregation logic never sees the MSI-X access port, so it is boxed
// like the RAMs to keep the number of partitions down.
(* blackbox *)
module csh_irq_agg (
  clk,
  rst_n,
  cpl_irq_valid,
  cpl_irq_ready,
  cpl_irq_cqid,
  cpl_cqe_valid,
  cpl_cqe_ready,
  irq_qrd_valid,
  irq_qrd_ready,
  irq_qrd_qid,
  qctx_irq_rd_valid,
  qctx_rd_row,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  fw_agg_tick,
  irq_resend_valid,
  irq_resend_vector,
  irq_resend_take,
  irq_token_valid,
  irq_token_ready,
  irq_token_vector
);

  parameter NUM_QUEUES = 33;

  `include "csh_params.vh"
  `include "csh_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire cpl_irq_valid;
  output wire cpl_irq_ready;
  input wire [CSH_QID_W-1:0] cpl_irq_cqid;
  input wire cpl_cqe_valid;
  input wire cpl_cqe_ready;
  output wire irq_qrd_valid;
  input wire irq_qrd_ready;
  output wire [CSH_QID_W-1:0] irq_qrd_qid;
  input wire qctx_irq_rd_valid;
  input wire [CSH_QROW_W-1:0] qctx_rd_row;
  input wire qctx_evt_valid;
  input wire [CSH_QOP_W-1:0] qctx_evt_op;
  input wire [CSH_QID_W-1:0] qctx_evt_qid;
  input wire [CSH_TICK_W-1:0] fw_agg_tick;
  input wire irq_resend_valid;
  input wire [CSH_IV_W-1:0] irq_resend_vector;
  output wire irq_resend_take;
  output wire irq_token_valid;
  input wire irq_token_ready;
  output wire [CSH_IV_W-1:0] irq_token_vector;

endmodule
