// ============================================================================
// tb_csh_skid.sv
// Random testbench for csh_skid
// ============================================================================

module tb_csh_skid #(
    parameter int WIDTH  = 16,
    parameter int CYCLES = 20000
);

  logic             clk = 1'b0;
  logic             rst_n = 1'b1;
  logic             in_valid = 1'b0;
  logic             in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic             out_valid;
  logic             out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;

  string            test_name = "csh_skid";
  int unsigned      seed = 1;
  int               errors = 0;
  int               pops = 0;
  logic [WIDTH-1:0] model_q[$];
  int unsigned      push_pct = 50;
  int unsigned      ready_pct = 50;
  logic             in_taken = 1'b0;
  logic             out_stalled = 1'b0;
  logic [WIDTH-1:0] out_data_last = '0;

  always #5 clk = ~clk;

  csh_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  task automatic fail(input string reason);
    errors++;
    if (errors <= 5) begin
      $display("ERROR %s: %s at %0t", test_name, reason, $time);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Reference model and checks
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    in_taken <= in_valid && in_ready;
    if (rst_n) begin
      if (model_q.size() > 2) begin
        fail($sformatf("%0d entries held", model_q.size()));
      end
      if (out_valid != (model_q.size() != 0)) begin
        fail($sformatf("out_valid %b with %0d entries", out_valid, model_q.size()));
      end
      // The skid entry is the second one, so ready is low exactly when two are held
      if (in_ready != (model_q.size() < 2)) begin
        fail($sformatf("in_ready %b with %0d entries", in_ready, model_q.size()));
      end
      if (out_stalled && out_data != out_data_last) begin
        fail("out_data changed while stalled");
      end
      out_stalled   <= out_valid && !out_ready;
      out_data_last <= out_data;
      if (out_valid && out_ready) begin
        if (model_q.size() == 0) begin
          fail("pop from empty model");
        end else begin
          if (out_data != model_q[0]) begin
            fail($sformatf("out_data %h, expected %h", out_data, model_q[0]));
          end
          void'(model_q.pop_front());
          pops++;
        end
      end
      if (in_valid && in_ready) begin
        model_q.push_back(in_data);
      end
    end else begin
      out_stalled <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------
  task automatic drive_cycle();
    @(negedge clk);
    if (!in_valid || in_taken) begin
      in_valid = ($urandom_range(99) < push_pct);
      in_data  = WIDTH'({$urandom, $urandom});
    end
    out_ready = ($urandom_range(99) < ready_pct);
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    model_q.delete();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int start_pops;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    // Asynchronous reset flops only see reset on its falling edge
    #1 rst_n = 1'b0;

    apply_reset(3);

    // Offer in the first cycle after reset
    in_valid = 1'b1;
    in_data  = WIDTH'(32'h1234_0001);
    @(negedge clk);
    if (!out_valid) fail("first offer after reset not taken");

    // Mixed traffic with backpressure
    for (int phase = 0; phase < 4; phase++) begin
      push_pct  = (phase == 0) ? 80 : (phase == 1) ? 20 : 55;
      ready_pct = (phase == 0) ? 20 : (phase == 1) ? 80 : 50;
      repeat (CYCLES / 8) drive_cycle();
    end

    // Reset in mid-traffic with both entries full
    push_pct  = 100;
    ready_pct = 0;
    repeat (4) drive_cycle();
    apply_reset(2);
    in_valid = 1'b1;
    in_data  = WIDTH'(32'hbeef_0002);
    @(negedge clk);
    if (!out_valid) fail("first offer after mid-traffic reset not taken");

    // Full throughput
    push_pct   = 100;
    ready_pct  = 100;
    start_pops = pops;
    repeat (200) drive_cycle();
    if (pops - start_pops < 198) fail($sformatf("%0d pops in 200 full-rate cycles", pops - start_pops));

    // Drain
    push_pct = 0;
    repeat (6) drive_cycle();
    if (model_q.size() != 0) fail("skid buffer did not drain");

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d mismatches", test_name, errors);
    $finish;
  end

endmodule
