// ============================================================================
// tb_csh_ram_sp.sv
// Random testbench for csh_ram_sp
// ============================================================================

// The wrapper has no reset and no backpressure. Its contents must survive a
// reset of the surrounding logic, which the idle gap in the middle stands for.

module tb_csh_ram_sp #(
    parameter int DEPTH  = 48,
    parameter int WIDTH  = 40,
    parameter int SHAPE  = 0,
    parameter int CYCLES = 20000
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              clk = 1'b0;
  logic              ram_ce = 1'b0;
  logic              ram_we = 1'b0;
  logic [ADDR_W-1:0] ram_addr = '0;
  logic [ WIDTH-1:0] ram_wdata = '0;
  logic [ WIDTH-1:0] ram_rdata;

  string             test_name = "csh_ram_sp";
  int unsigned       seed = 1;
  int                errors = 0;
  int                checked_reads = 0;
  logic [ WIDTH-1:0] model_mem[DEPTH];
  bit                model_written[DEPTH];

  // Expected read data of the previous cycle
  bit                expect_valid = 1'b0;
  bit                expect_hold = 1'b0;
  logic [ WIDTH-1:0] expect_data = '0;

  always #5 clk = ~clk;

  csh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .SHAPE(SHAPE)
  ) u_dut (
      .clk      (clk),
      .ram_ce   (ram_ce),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  task automatic fail(input string reason);
    errors++;
    if (errors <= 5) begin
      $display("ERROR %s: %s at %0t", test_name, reason, $time);
    end
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i++) begin
      value[i] = 1'($urandom);
    end
    return value;
  endfunction

  // ----------------------------------------------------------------------------
  // Reference model and checks
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    // Data of the previous read, or held data across idle cycles
    if (expect_valid || expect_hold) begin
      if (ram_rdata !== expect_data) begin
        fail($sformatf("read data %h, expected %h", ram_rdata, expect_data));
      end
      checked_reads++;
    end

    if (ram_ce && ram_we) begin
      model_mem[ram_addr]     <= ram_wdata;
      model_written[ram_addr] <= 1'b1;
      expect_valid            <= 1'b0;
      expect_hold             <= 1'b0;
    end else if (ram_ce) begin
      expect_valid <= model_written[ram_addr];
      expect_hold  <= 1'b0;
      expect_data  <= model_mem[ram_addr];
    end else begin
      // A known read result holds while the RAM is idle
      expect_hold  <= expect_valid || expect_hold;
      expect_valid <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------
  task automatic do_op(input int unsigned op, input int unsigned addr);
    @(negedge clk);
    ram_ce    = (op != 0);
    ram_we    = (op == 2);
    ram_addr  = ADDR_W'(addr);
    ram_wdata = random_word();
  endtask

  function automatic int unsigned pick_addr(input int unsigned hot_base);
    if ($urandom_range(99) < 60) begin
      return (hot_base + $urandom_range(7)) % DEPTH;
    end
    return $urandom_range(DEPTH - 1);
  endfunction

  initial begin
    int unsigned hot_base;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    for (int i = 0; i < DEPTH; i++) model_written[i] = 1'b0;

    // Fill every row, then read every row back
    for (int i = 0; i < DEPTH; i++) do_op(2, i);
    for (int i = 0; i < DEPTH; i++) do_op(1, i);

    // Random reads, writes and idle cycles around a moving hot spot
    hot_base = 0;
    for (int n = 0; n < CYCLES; n++) begin
      if (n % 500 == 0) hot_base = $urandom_range(DEPTH - 1);
      do_op($urandom_range(2), pick_addr(hot_base));
    end

    // Idle gap, then a read in the first active cycle
    do_op(1, 0);
    repeat (20) do_op(0, 0);
    do_op(1, DEPTH - 1);
    do_op(0, 0);
    do_op(0, 0);

    if (checked_reads < CYCLES / 4) fail($sformatf("only %0d reads checked", checked_reads));

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d mismatches", test_name, errors);
    $finish;
  end

endmodule
