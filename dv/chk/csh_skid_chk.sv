// ============================================================================
// csh_skid_chk.sv
// Checker bound into csh_skid
// ============================================================================

module csh_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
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
  // Throughput
  // ----------------------------------------------------------------------------
  a_ready_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready |=> in_ready)
  else $error("csh_skid_chk: in_ready low after a cycle with out_ready");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_ready))
  else $error("csh_skid_chk: in_ready is X or Z");

  // ----------------------------------------------------------------------------
  // Order, content and occupancy
  // ----------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q.delete();
    end else begin
      if (pop) begin
        if (expect_q.size() == 0) begin
          $error("csh_skid_chk: pop with no entry stored");
        end else begin
          a_data_order :
          assert (out_data == expect_q[0])
          else $error("csh_skid_chk: out_data %h, expected %h", out_data, expect_q[0]);
          void'(expect_q.pop_front());
        end
      end
      if (push) begin
        expect_q.push_back(in_data);
      end
      a_occupancy :
      assert (expect_q.size() <= 2)
      else $error("csh_skid_chk: %0d entries held", expect_q.size());
    end
  end

endmodule
