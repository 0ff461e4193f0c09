// ============================================================================
// tb_csh_fifo.sv
// Random testbench for csh_fifo
// ============================================================================

module tb_csh_fifo #(
    parameter int WIDTH  = 16,
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic             clk = 1'b0;
  logic             rst_n = 1'b1;
  logic             in_valid = 1'b0;
  logic             in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic             out_valid;
  logic             out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] fifo_count;

  string            test_name = "csh_fifo";
  int unsigned      seed = 1;
  int               errors = 0;
  int               pops = 0;
  int               pushes_after_reset = 0;
  logic [WIDTH-1:0] model_q[$];

  // Traffic weights in percent, changed per phase
  int unsigned      push_pct = 50;
  int unsigned      ready_pct = 50;

  // The offer stays up until taken, as valid/ready requires
  logic             in_ready_taken = 1'b0;
  always @(posedge clk) in_ready_taken <= in_valid && in_ready;

  always #5 clk = ~clk;

  csh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   (in_data),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .fifo_count(fifo_count)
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
    if (rst_n) begin
      if (out_valid != (model_q.size() != 0)) begin
        fail($sformatf("out_valid %b with %0d entries", out_valid, model_q.size()));
      end
      if (32'(fifo_count) != model_q.size()) begin
        fail($sformatf("count %0d, model %0d", fifo_count, model_q.size()));
      end
      if (in_ready != ((model_q.size() < DEPTH) || out_ready)) begin
        fail($sformatf("in_ready %b with %0d entries and out_ready %b", in_ready, model_q.size(),
                       out_ready));
      end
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
    end
  end

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------
  task automatic drive_cycle();
    @(negedge clk);
    if (!in_valid || in_ready_taken) begin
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

    // Push in the first cycle after reset
    in_valid = 1'b1;
    in_data  = WIDTH'(32'h5a5a_0001);
    @(negedge clk);
    if (fifo_count != CNT_W'(1)) fail("first push after reset not taken");

    // Mixed traffic with backpressure
    for (int phase = 0; phase < 4; phase++) begin
      push_pct  = (phase == 0) ? 80 : (phase == 1) ? 20 : 55;
      ready_pct = (phase == 0) ? 20 : (phase == 1) ? 80 : 50;
      repeat (CYCLES / 8) drive_cycle();
    end

    // Reset in mid-traffic, with the FIFO partly full
    push_pct  = 90;
    ready_pct = 10;
    repeat (DEPTH + 2) drive_cycle();
    apply_reset(2);
    in_valid = 1'b1;
    in_data  = WIDTH'(32'hc0de_0002);
    out_ready = 1'b0;
    @(negedge clk);
    if (fifo_count != CNT_W'(1)) fail("first push after mid-traffic reset not taken");

    // Full throughput: fill, then push and pop every cycle
    push_pct  = 100;
    ready_pct = 0;
    repeat (DEPTH + 2) drive_cycle();
    if (fifo_count != CNT_W'(DEPTH)) fail("FIFO did not fill");
    push_pct   = 100;
    ready_pct  = 100;
    start_pops = pops;
    repeat (200) drive_cycle();
    if (pops - start_pops < 199) fail($sformatf("%0d pops in 200 full-rate cycles", pops - start_pops));
    if (fifo_count != CNT_W'(DEPTH)) fail("occupancy changed at full rate");

    // Drain
    push_pct  = 0;
    ready_pct = 100;
    repeat (DEPTH + 4) drive_cycle();
    if (model_q.size() != 0) fail("FIFO did not drain");

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d mismatches", test_name, errors);
    $finish;
  end

endmodule
