// ============================================================================
// csh_ram_sp.v
// Single-port RAM wrapper over flops or macros
// ============================================================================

// Read data appears one cycle after ram_ce with ram_we low. After a cycle with
// ram_ce and ram_we high, ram_rdata is undefined until the next read (the
// simulation models return noise there). While ram_ce is low it holds.

module csh_ram_sp (
  clk,
  ram_ce,
  ram_we,
  ram_addr,
  ram_wdata,
  ram_rdata
);

  parameter DEPTH = 64;
  parameter WIDTH = 32;
  parameter SHAPE = 0;

  `include "csh_ram_shapes.vh"
  `include "csh_ram_shape_fn.vh"
  `include "csh_clog2.vh"

  localparam ADDR_W = csh_clog2(DEPTH);
  localparam SHAPE_WORDS = csh_shape_words(SHAPE);
  localparam SHAPE_BITS = csh_shape_bits(SHAPE);
  localparam WORDS = (SHAPE_WORDS > 0) ? SHAPE_WORDS : DEPTH;
  localparam BITS = (SHAPE_BITS > 0) ? SHAPE_BITS : WIDTH;
  localparam MACRO_AW = csh_clog2(WORDS);
  localparam COLS = (WIDTH + BITS - 1) / BITS;
  localparam ROWS = (DEPTH + WORDS - 1) / WORDS;
  localparam PAD_W = COLS * BITS;
  localparam ROW_W = (ADDR_W > MACRO_AW) ? (ADDR_W - MACRO_AW) : 1;

  input wire clk;
  input wire ram_ce;
  input wire ram_we;
  input wire [ADDR_W-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output wire [WIDTH-1:0] ram_rdata;

`ifndef SYNTHESIS
  // The noise generator starts from the simulator's initial value of
  // noise_state, so the noise follows the initial-value seed and never draws
  // from the random sequence of the testbench
  reg [31:0] noise_state;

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

  // Read data of a write cycle in simulation
  function [WIDTH-1:0] noise_row;
    input integer salt;
    integer        k;
    reg     [31:0] word;
    begin
      word = 32'd0;
      for (k = 0; k < WIDTH; k = k + 1) begin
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
`endif

  generate
    if (SHAPE == CSH_SHAPE_FLOP) begin : g_flop

      // ------------------------------------------------------------------------
      // Flop array
      // ------------------------------------------------------------------------
      if (DEPTH * WIDTH > CSH_FLOP_RAM_MAX_BITS) begin : g_too_large
        csh_ram_sp_flop_array_too_large u_error ();
      end

      reg [WIDTH-1:0] ram_mem     [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (ram_ce && ram_we) begin
          ram_mem[ram_addr] <= ram_wdata;
        end
      end

      always @(posedge clk) begin
        if (ram_ce) begin
`ifdef SYNTHESIS
          ram_rdata_q <= ram_mem[ram_addr];
`else
          ram_rdata_q <= ram_we ? noise_row(0) : ram_mem[ram_addr];
`endif
        end
      end

      assign ram_rdata = ram_rdata_q;

    end else begin : g_macro

      // ------------------------------------------------------------------------
      // Shape check
      // ------------------------------------------------------------------------
      if (csh_shape_is_sp(SHAPE) == 0) begin : g_bad_shape
        csh_ram_sp_shape_not_single_port u_error ();
      end

      // ------------------------------------------------------------------------
      // Column padding and macro address
      // ------------------------------------------------------------------------
      wire [   PAD_W-1:0] ram_wdata_pad;
      wire [MACRO_AW-1:0] ram_macro_addr;
      wire [   ROW_W-1:0] ram_row;
      wire [   PAD_W-1:0] ram_rdata_pad;

      if (PAD_W > WIDTH) begin : g_pad
        assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_no_pad
        assign ram_wdata_pad = ram_wdata;
      end

      if (ADDR_W > MACRO_AW) begin : g_row_addr
        assign ram_macro_addr = ram_addr[MACRO_AW-1:0];
        assign ram_row        = ram_addr[ADDR_W-1:MACRO_AW];
      end else if (ADDR_W == MACRO_AW) begin : g_full_addr
        assign ram_macro_addr = ram_addr;
        assign ram_row        = {ROW_W{1'b0}};
      end else begin : g_short_addr
        assign ram_macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, ram_addr};
        assign ram_row        = {ROW_W{1'b0}};
      end

      // ------------------------------------------------------------------------
      // Macro tiles
      // ------------------------------------------------------------------------
      wire [ROWS*PAD_W-1:0] ram_row_rdata;

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row;

        wire row_ce = ram_ce && (ram_row == ROW_ID);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          csh_ram_sp_macro #(
            .SHAPE (SHAPE),
            .ADDR_W(MACRO_AW),
            .BITS  (BITS)
          ) u_macro (
            .clk        (clk),
            .macro_ce   (row_ce),
            .macro_we   (ram_we),
            .macro_addr (ram_macro_addr),
            .macro_wdata(ram_wdata_pad[col*BITS+:BITS]),
            .macro_rdata(ram_row_rdata[row*PAD_W+col*BITS+:BITS])
          );
        end
      end

      // ------------------------------------------------------------------------
      // Read row select
      // ------------------------------------------------------------------------
      if (ROWS > 1) begin : g_row_mux
        reg [ROW_W-1:0] ram_row_q;

        always @(posedge clk) begin
          if (ram_ce) begin
            ram_row_q <= ram_row;
          end
        end

        assign ram_rdata_pad = ram_row_rdata[ram_row_q*PAD_W+:PAD_W];
      end else begin : g_one_row
        assign ram_rdata_pad = ram_row_rdata;
      end

      assign ram_rdata = ram_rdata_pad[WIDTH-1:0];

    end
  endgenerate

endmodule
