// ============================================================================
// csh_dma_ret_chk.sv
// Checker bound into csh_dma_ret
// ============================================================================

module csh_dma_ret_chk (
    input logic        clk,
    input logic        rst_n,

    // Chunk steering
    input logic        prp_chunk_valid,
    input logic        prp_chunk_ready,
    input logic        dma_rd_chunk_valid,
    input logic        dma_rd_chunk_ready,
    input logic        dma_wr_chunk_valid,
    input logic        dma_wr_chunk_ready,

    // Mover errors
    input logic        dma_rd_err_valid,
    input logic        dma_rd_err_ready,
    input logic [ 2:0] dma_rd_err_kind,
    input logic [63:0] dma_rd_err_addr,
    input logic [ 7:0] dma_rd_err_ctx,
    input logic [ 1:0] dma_rd_err_resp,
    input logic        dma_wr_err_valid,
    input logic        dma_wr_err_ready,
    input logic [ 2:0] dma_wr_err_kind,
    input logic [63:0] dma_wr_err_addr,
    input logic [ 7:0] dma_wr_err_ctx,
    input logic [ 1:0] dma_wr_err_resp,

    // Error capture event
    input logic        dma_err_valid,
    input logic [ 2:0] dma_err_kind,
    input logic [63:0] dma_err_addr,
    input logic [ 7:0] dma_err_ctx,
    input logic [ 1:0] dma_err_resp
);

  // ----------------------------------------------------------------------------
  // Chunk steering
  // ----------------------------------------------------------------------------
  // The split adds no register, so a chunk moves to one mover in the cycle of
  // its handshake with csh_prp
  a_steer_one :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(dma_rd_chunk_valid && dma_wr_chunk_valid) &&
                   ((dma_rd_chunk_valid || dma_wr_chunk_valid) == prp_chunk_valid))
  else $error("csh_dma_ret_chk: chunk offered to %0d movers", int'(dma_rd_chunk_valid) + int'(dma_wr_chunk_valid));

  a_steer_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (prp_chunk_valid && prp_chunk_ready) ==
                   ((dma_rd_chunk_valid && dma_rd_chunk_ready) || (dma_wr_chunk_valid && dma_wr_chunk_ready)))
  else $error("csh_dma_ret_chk: chunk handshake differs between csh_prp and the movers");

  // ----------------------------------------------------------------------------
  // Error captures
  // ----------------------------------------------------------------------------
  // One mover error is taken in every cycle in which either offers one, and
  // the capture event in the next cycle carries exactly that error. An error
  // that loses the arbitration stays offered, so no capture is lost.
  localparam int ERR_W = 3 + 64 + 8 + 2;

  logic             rd_take;
  logic             wr_take;
  logic             take_q;
  logic [ERR_W-1:0] take_data_q;

  assign rd_take = dma_rd_err_valid && dma_rd_err_ready;
  assign wr_take = dma_wr_err_valid && dma_wr_err_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q      <= 1'b0;
      take_data_q <= '0;
    end else begin
      take_q <= rd_take || wr_take;
      if (wr_take) take_data_q <= {dma_wr_err_kind, dma_wr_err_addr, dma_wr_err_ctx, dma_wr_err_resp};
      else if (rd_take) take_data_q <= {dma_rd_err_kind, dma_rd_err_addr, dma_rd_err_ctx, dma_rd_err_resp};
    end
  end

  a_err_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_take && wr_take))
  else $error("csh_dma_ret_chk: both mover errors taken in one cycle");

  a_err_take_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rd_err_valid || dma_wr_err_valid |-> rd_take || wr_take)
  else $error("csh_dma_ret_chk: a mover error is offered and none is taken");

  a_err_event :
  assert property (@(posedge clk) disable iff (!rst_n) dma_err_valid == take_q)
  else $error("csh_dma_ret_chk: capture event %0d without a taken error %0d", dma_err_valid, take_q);

  a_err_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_err_valid |-> {dma_err_kind, dma_err_addr, dma_err_ctx, dma_err_resp} == take_data_q)
  else $error("csh_dma_ret_chk: capture event kind %0d at %h differs from the error taken", dma_err_kind,
              dma_err_addr);

  c_err_both :
  cover property (@(posedge clk) disable iff (!rst_n) dma_rd_err_valid && dma_wr_err_valid);

  c_err_both_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
                  dma_rd_err_valid && dma_wr_err_valid ##1 dma_err_valid ##1 dma_err_valid);

endmodule
