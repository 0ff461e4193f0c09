// ============================================================================
// fakeregfile_64x64.v
// Simulation model of the fakeregfile_64x64 macro
// ============================================================================

module fakeregfile_64x64 (
  rdata_out,
  raddr_in,
  ren_in,
  wdata_in,
  waddr_in,
  wen_in,
  wmask_in,
  rclk,
  wclk
);

  localparam BITS = 64;
  localparam WORDS = 64;
  localparam ADDR_W = 6;

  output reg [BITS-1:0] rdata_out;
  input wire [ADDR_W-1:0] raddr_in;
  input wire ren_in;
  input wire [BITS-1:0] wdata_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire wen_in;
  input wire [BITS-1:0] wmask_in;
  input wire rclk;
  input wire wclk;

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

  // Random row, or all X with CSH_RAM_X, for power-up contents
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

  // Masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read of the row being written returns the old data, as rclk and wclk share
  // one clock in this design; read data holds while ren_in is low
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
