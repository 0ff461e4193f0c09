// ============================================================================
// csh_axil_chk.sv
// AXI4-Lite slave port protocol checker
// ============================================================================

module csh_axil_chk #(
    parameter int ADDR_W = 14,
    parameter int DATA_W = 32
) (
    input logic                clk,
    input logic                rst_n,
    // Write address
    input logic                awvalid,
    input logic                awready,
    input logic [  ADDR_W-1:0] awaddr,
    // Write data
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    // Write response
    input logic                bvalid,
    input logic                bready,
    input logic [         1:0] bresp,
    // Read address
    input logic                arvalid,
    input logic                arready,
    input logic [  ADDR_W-1:0] araddr,
    // Read data
    input logic                rvalid,
    input logic                rready,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp
);

  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  // ----------------------------------------------------------------------------
  // Channel handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(ADDR_W)
  ) u_aw_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data (awaddr)
  );

  csh_vr_chk #(
      .WIDTH(DATA_W + DATA_W / 8)
  ) u_w_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb})
  );

  csh_vr_chk #(
      .WIDTH(2)
  ) u_b_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bvalid),
      .ready(bready),
      .data (bresp)
  );

  csh_vr_chk #(
      .WIDTH(ADDR_W)
  ) u_ar_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data (araddr)
  );

  csh_vr_chk #(
      .WIDTH(DATA_W + 2)
  ) u_r_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rvalid),
      .ready(rready),
      .data ({rdata, rresp})
  );

  // ----------------------------------------------------------------------------
  // Slave side in reset
  // ----------------------------------------------------------------------------
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(awready || wready || arready))
  else $error("csh_axil_chk: ready asserted while in reset");

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown({rdata, rresp}))
  else $error("csh_axil_chk: read data or response is X or Z");

  a_bresp_known :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !$isunknown(bresp))
  else $error("csh_axil_chk: write response is X or Z");

  // ----------------------------------------------------------------------------
  // Responses only for accepted requests
  // ----------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      if (bvalid && bready) begin
        a_b_after_request :
        assert (b_count < aw_count && b_count < w_count)
        else $error("csh_axil_chk: B without an accepted address and data");
        b_count <= b_count + 1;
      end
      if (rvalid && rready) begin
        a_r_after_request :
        assert (r_count < ar_count)
        else $error("csh_axil_chk: R without an accepted read address");
        r_count <= r_count + 1;
      end
      if (awvalid && awready) begin
        aw_count <= aw_count + 1;
      end
      if (wvalid && wready) begin
        w_count <= w_count + 1;
      end
      if (arvalid && arready) begin
        ar_count <= ar_count + 1;
      end
    end
  end

endmodule
