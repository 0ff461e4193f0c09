// ============================================================================
// tb_csh_ram_1r1w.sv
// Random testbench for csh_ram_1r1w
// ============================================================================

// The wrapper has no reset and no backpressure. Its contents must survive a
// reset of the surrounding logic, which the idle gap in the middle stands for.

module tb_csh_ram_1r1w #(
    parameter int DEPTH  = 20,
    parameter int WIDTH  = 50,
    parameter int SHAPE  = 0,
    parameter int CYCLES = 20000
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              clk = 1'b0;
  logic              ram_ren = 1'b0;
  logic [ADDR_W-1:0] ram_raddr = '0;
  logic [ WIDTH-1:0] ram_rdata;
  logic              ram_wen = 1'b0;
  logic [ADDR_W-1:0] ram_waddr = '0;
  logic [ WIDTH-1:0] ram_wdata = '0;
  logic [ WIDTH-1:0] ram_wmask = '0;

  string             test_name = "csh_ram_1r1w";
  int unsigned       seed = 1;
  int                errors = 0;
  int                checked_reads = 0;
  int                collisions = 0;
  logic [ WIDTH-1:0] model_mem[DEPTH];
  logic [ WIDTH-1:0] model_known[DEPTH];

  // Expected read data and the bits of it that are known
  logic [ WIDTH-1:0] expect_data = '0;
  logic [ WIDTH-1:0] expect_known = '0;

  always #5 clk = ~clk;

  csh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .SHAPE(SHAPE)
  ) u_dut (
      .clk      (clk),
      .ram_ren  (ram_ren),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .ram_wen  (ram_wen),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata),
      .ram_wmask(ram_wmask)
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
    if (expect_known != '0) begin
      if (((ram_rdata ^ expect_data) & expect_known) != '0) begin
        fail($sformatf("read data %h, expected %h under %h", ram_rdata, expect_data, expect_known));
      end
      checked_reads++;
    end

    // The read sees the row before this cycle's write
    if (ram_ren) begin
      expect_data  <= model_mem[ram_raddr];
      expect_known <= model_known[ram_raddr];
      if (ram_wen && ram_waddr == ram_raddr) collisions++;
    end

    if (ram_wen) begin
      model_mem[ram_waddr]   <= (model_mem[ram_waddr] & ~ram_wmask) | (ram_wdata & ram_wmask);
      model_known[ram_waddr] <= model_known[ram_waddr] | ram_wmask;
    end
  end

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------
  function automatic int unsigned pick_addr(input int unsigned hot_base);
    if ($urandom_range(99) < 70) begin
      return (hot_base + $urandom_range(3)) % DEPTH;
    end
    return $urandom_range(DEPTH - 1);
  endfunction

  function automatic logic [WIDTH-1:0] random_mask();
    case ($urandom_range(3))
      0: return '1;
      1: return random_word();
      2: return random_word() & random_word();
      default: begin
        // One contiguous byte-lane style field
        int lo = $urandom_range(WIDTH - 1);
        int hi = $urandom_range(WIDTH - 1, lo);
        logic [WIDTH-1:0] mask = '0;
        for (int i = lo; i <= hi; i++) mask[i] = 1'b1;
        return mask;
      end
    endcase
  endfunction

  task automatic drive(input bit ren, input int unsigned raddr, input bit wen,
                       input int unsigned waddr, input logic [WIDTH-1:0] wmask);
    @(negedge clk);
    ram_ren   = ren;
    ram_raddr = ADDR_W'(raddr);
    ram_wen   = wen;
    ram_waddr = ADDR_W'(waddr);
    ram_wdata = random_word();
    ram_wmask = wmask;
  endtask

  initial begin
    int unsigned hot_base;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    for (int i = 0; i < DEPTH; i++) begin
      model_mem[i]   = '0;
      model_known[i] = '0;
    end

    // Fill every row with a full mask, then read every row back
    for (int i = 0; i < DEPTH; i++) drive(1'b0, 0, 1'b1, i, '1);
    for (int i = 0; i < DEPTH; i++) drive(1'b1, i, 1'b0, 0, '0);

    // Independent random read and masked write ports around a hot spot
    hot_base = 0;
    for (int n = 0; n < CYCLES; n++) begin
      if (n % 500 == 0) hot_base = $urandom_range(DEPTH - 1);
      drive($urandom_range(99) < 70, pick_addr(hot_base), $urandom_range(99) < 60,
            pick_addr(hot_base), random_mask());
    end

    // Same-address read and write returns the old row
    for (int n = 0; n < 50; n++) begin
      hot_base = $urandom_range(DEPTH - 1);
      drive(1'b1, hot_base, 1'b1, hot_base, random_mask());
    end

    // Idle gap, then a read in the first active cycle; read data holds meanwhile
    drive(1'b1, 0, 1'b0, 0, '0);
    repeat (20) drive(1'b0, 0, 1'b0, 0, '0);
    drive(1'b1, DEPTH - 1, 1'b0, 0, '0);
    drive(1'b0, 0, 1'b0, 0, '0);
    drive(1'b0, 0, 1'b0, 0, '0);

    if (checked_reads < CYCLES / 4) fail($sformatf("only %0d reads checked", checked_reads));
    if (collisions < 50) fail($sformatf("only %0d same-address collisions", collisions));

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d mismatches", test_name, errors);
    $finish;
  end

endmodule
