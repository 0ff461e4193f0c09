// ============================================================================
// csh_fifo_chk.sv
// Checker bound into csh_fifo
// ============================================================================

module csh_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] fifo_count
);

  logic             push;
  logic             pop;
  logic [WIDTH-1:0] expect_q[$];

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ----------------------------------------------------------------------------
  // Output handshake
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(WIDTH)
  ) u_out_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  // ----------------------------------------------------------------------------
  // Occupancy
  // ----------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) <= DEPTH)
  else $error("csh_fifo_chk: count %0d above depth %0d", fifo_count, DEPTH);

  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (fifo_count != '0))
  else $error("csh_fifo_chk: out_valid disagrees with count %0d", fifo_count);

  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_ready == ((fifo_count != CNT_W'(DEPTH)) || out_ready))
  else $error("csh_fifo_chk: in_ready wrong at count %0d", fifo_count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   1'b1 |=> fifo_count == $past(fifo_count) + CNT_W'($past(push)) - CNT_W'($past(pop)))
  else $error("csh_fifo_chk: count does not follow push and pop");

  a_in_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_valid)
  else $error("csh_fifo_chk: out_valid asserted while in reset");

  // ----------------------------------------------------------------------------
  // Order and content
  // ----------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q.delete();
    end else begin
      if (pop) begin
        if (expect_q.size() == 0) begin
          $error("csh_fifo_chk: pop with no entry stored");
        end else begin
          a_data_order :
          assert (out_data == expect_q[0])
          else $error("csh_fifo_chk: out_data %h, expected %h", out_data, expect_q[0]);
          void'(expect_q.pop_front());
        end
      end
      if (push) begin
        expect_q.push_back(in_data);
      end
    end
  end

endmodule
