// ============================================================================
// fakeregfile_32x46.v
// Simulation model of the fakeregfile_32x46 macro
// ============================================================================

module fakeregfile_32x46 (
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

  localparam BITS = 46;
  localparam WORDS = 32;
  localparam ADDR_W = 5;

  output reg [BITS-1:0] rdata_out;
  input wire [ADDR_W-1:0] raddr_in;
  input wire ren_in;
  input wire [BITS-1:0] wdata_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire wen_in;
  input wire [BITS-1:0] wmask_in;
  input wire rclk;
  input wire wclk;

  reg [BITS-1:0] mem[0:WORDS-1];

  // Random row, or all X with CSH_RAM_X, for power-up contents
  function [BITS-1:0] noise_row;
    input integer salt;
    integer        k;
    reg     [31:0] word;
    begin
      word = 32'd0;
      for (k = 0; k < BITS; k = k + 1) begin
        if (k[4:0] == 5'd0) begin
          word = $urandom ^ salt;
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
