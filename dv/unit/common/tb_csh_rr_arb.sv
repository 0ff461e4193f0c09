// ============================================================================
// tb_csh_rr_arb.sv
// Random testbench for csh_rr_arb
// ============================================================================

module tb_csh_rr_arb #(
    parameter int NUM    = 5,
    parameter int CYCLES = 20000
);

  logic           clk = 1'b0;
  logic           rst_n = 1'b1;
  logic [NUM-1:0] arb_req = '0;
  logic [NUM-1:0] arb_grant;
  logic           arb_accept = 1'b0;

  string          test_name = "csh_rr_arb";
  int unsigned    seed = 1;
  int             errors = 0;
  int             accepts = 0;
  int             next_pri = 0;
  int             wait_count[NUM];
  int             wait_max = 0;
  int unsigned    req_pct = 30;
  int unsigned    drop_pct = 2;
  int unsigned    accept_pct = 70;
  logic [NUM-1:0] arb_grant_last = '0;

  always @(posedge clk) arb_grant_last <= arb_grant;

  always #5 clk = ~clk;

  csh_rr_arb #(
      .NUM(NUM)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .arb_req   (arb_req),
      .arb_grant (arb_grant),
      .arb_accept(arb_accept)
  );

  task automatic fail(input string reason);
    errors++;
    if (errors <= 5) begin
      $display("ERROR %s: %s at %0t", test_name, reason, $time);
    end
  endtask

  // Circular search from the priority pointer
  function automatic logic [NUM-1:0] model_grant(input logic [NUM-1:0] req, input int pri);
    for (int step = 0; step < NUM; step++) begin
      int idx = (pri + step) % NUM;
      if (req[idx]) return NUM'(1) << idx;
    end
    return '0;
  endfunction

  function automatic int onehot_index(input logic [NUM-1:0] value);
    for (int i = 0; i < NUM; i++) begin
      if (value[i]) return i;
    end
    return -1;
  endfunction

  // ----------------------------------------------------------------------------
  // Reference model and fairness count
  // ----------------------------------------------------------------------------
  logic [NUM-1:0] expected;

  always @(posedge clk) begin
    if (rst_n) begin
      expected = model_grant(arb_req, next_pri);
      if (arb_grant !== expected) begin
        fail($sformatf("grant %b for req %b, expected %b", arb_grant, arb_req, expected));
      end
      if (arb_accept && expected != '0) begin
        accepts++;
        next_pri = (onehot_index(expected) + 1) % NUM;
        for (int i = 0; i < NUM; i++) begin
          if (arb_req[i] && !expected[i]) begin
            wait_count[i]++;
            if (wait_count[i] > wait_max) wait_max = wait_count[i];
          end else begin
            wait_count[i] = 0;
          end
        end
      end
      for (int i = 0; i < NUM; i++) begin
        if (!arb_req[i]) wait_count[i] = 0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------
  task automatic drive_cycle();
    logic [NUM-1:0] taken;
    @(negedge clk);
    taken = arb_accept ? arb_grant_last : '0;
    for (int i = 0; i < NUM; i++) begin
      if (taken[i] || !arb_req[i]) begin
        arb_req[i] = ($urandom_range(99) < req_pct);
      end else if ($urandom_range(99) < drop_pct) begin
        arb_req[i] = 1'b0;
      end
    end
    #1;
    arb_accept = (arb_grant != '0) && ($urandom_range(99) < accept_pct);
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n      = 1'b0;
    arb_req    = '0;
    arb_accept = 1'b0;
    next_pri   = 0;
    for (int i = 0; i < NUM; i++) wait_count[i] = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    // Asynchronous reset flops only see reset on its falling edge
    #1 rst_n = 1'b0;
    for (int i = 0; i < NUM; i++) wait_count[i] = 0;

    apply_reset(3);

    // Request and accept in the first cycle after reset
    arb_req    = '1;
    #1;
    arb_accept = 1'b1;
    @(negedge clk);
    arb_req    = '0;
    arb_accept = 1'b0;

    // Light, heavy and saturated load
    for (int phase = 0; phase < 4; phase++) begin
      req_pct    = (phase == 0) ? 10 : (phase == 1) ? 60 : 100;
      drop_pct   = (phase == 3) ? 0 : 2;
      accept_pct = (phase == 2) ? 30 : 75;
      repeat (CYCLES / 8) drive_cycle();
    end

    // Reset in mid-traffic, then the pointer must restart at requester 0
    apply_reset(2);
    arb_req = '1;
    #1;
    if (arb_grant != NUM'(1)) fail($sformatf("grant %b after reset, expected requester 0", arb_grant));
    req_pct = 100;
    repeat (CYCLES / 4) drive_cycle();

    if (wait_max > NUM - 1) fail($sformatf("a requester waited %0d grants", wait_max));
    if (accepts < CYCLES / 4) fail($sformatf("only %0d grants accepted", accepts));

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d mismatches", test_name, errors);
    $finish;
  end

endmodule
