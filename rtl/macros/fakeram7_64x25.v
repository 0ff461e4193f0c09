// ============================================================================
// fakeram7_64x25.v
// Simulation model of the fakeram7_64x25 macro
// ============================================================================

module fakeram7_64x25 (
  rd_out,
  addr_in,
  we_in,
  wd_in,
  clk,
  ce_in
);

  localparam BITS = 25;
  localparam WORDS = 64;
  localparam ADDR_W = 6;

  output reg [BITS-1:0] rd_out;
  input wire [ADDR_W-1:0] addr_in;
  input wire we_in;
  input wire [BITS-1:0] wd_in;
  input wire clk;
  input wire ce_in;

  reg [BITS-1:0] mem         [0:WORDS-1];

  // The noise generator starts from the simulator's initial value of
  // noise_state, so the noise follows the initial-value seed and never draws
  // from the random sequence of the testbench
  reg [    31:0] noise_state;

  function [31:0] noise_word;
    input integer salt;
    reg [31:0] mix;
    begin
      noise_state = noise_state + 32'h9E37_79B9;
      mix         = noise_state ^ salt;
      mix         = (mix ^ (mix >> 16)) * 32'h85EB_CA6B;
      mix         = (mix ^ (mix >> 13)) * 32'hC2B2_AE35;
      noise_word  = mix ^ (mix >> 16);
    end
  endfunction

  // Random row, or all X with CSH_RAM_X, for power-up and write-cycle reads
  function [BITS-1:0] noise_row;
    input integer salt;
    integer        k;
    reg     [31:0] word;
    begin
      word = 32'd0;
      for (k = 0; k < BITS; k = k + 1) begin
        if (k[4:0] == 5'd0) begin
          word = noise_word(salt);
        end
`ifdef CSH_RAM_X
        noise_row[k] = 1'bx;
`else
        noise_row[k] = word[k[4:0]];
`endif
      end
    end
  endfunction

`ifndef SYNTHESIS
  integer row;
  initial begin
    for (row = 0; row < WORDS; row = row + 1) begin
      mem[row] = noise_row(row);
    end
  end
`endif

  // Read data is undefined after a write cycle and holds while ce_in is low
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= noise_row(0);
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
