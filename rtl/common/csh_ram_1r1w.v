// ============================================================================
// csh_ram_1r1w.v
// One-read one-write RAM wrapper over flops or macros
// ============================================================================

// Read data appears one cycle after ram_ren and holds while ram_ren is low. A
// read and a write of the same address in one cycle return the old row. Write
// mask bits of 1 select the bits that are written.

module csh_ram_1r1w (
  clk,
  ram_ren,
  ram_raddr,
  ram_rdata,
  ram_wen,
  ram_waddr,
  ram_wdata,
  ram_wmask
);

  parameter DEPTH = 32;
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
  input wire ram_ren;
  input wire [ADDR_W-1:0] ram_raddr;
  output wire [WIDTH-1:0] ram_rdata;
  input wire ram_wen;
  input wire [ADDR_W-1:0] ram_waddr;
  input wire [WIDTH-1:0] ram_wdata;
  input wire [WIDTH-1:0] ram_wmask;

  generate
    if (SHAPE == CSH_SHAPE_FLOP) begin : g_flop

      // ------------------------------------------------------------------------
      // Flop array
      // ------------------------------------------------------------------------
      if (DEPTH * WIDTH > CSH_FLOP_RAM_MAX_BITS) begin : g_too_large
        csh_ram_1r1w_flop_array_too_large u_error ();
      end

      reg [WIDTH-1:0] ram_mem     [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (ram_wen) begin
          ram_mem[ram_waddr] <= (ram_mem[ram_waddr] & ~ram_wmask) | (ram_wdata & ram_wmask);
        end
      end

      always @(posedge clk) begin
        if (ram_ren) begin
          ram_rdata_q <= ram_mem[ram_raddr];
        end
      end

      assign ram_rdata = ram_rdata_q;

    end else begin : g_macro

      // ------------------------------------------------------------------------
      // Shape check
      // ------------------------------------------------------------------------
      if (csh_shape_is_rf(SHAPE) == 0) begin : g_bad_shape
        csh_ram_1r1w_shape_not_register_file u_error ();
      end

      // ------------------------------------------------------------------------
      // Column padding and macro addresses
      // ------------------------------------------------------------------------
      wire [   PAD_W-1:0] ram_wdata_pad;
      wire [   PAD_W-1:0] ram_wmask_pad;
      wire [MACRO_AW-1:0] ram_macro_raddr;
      wire [MACRO_AW-1:0] ram_macro_waddr;
      wire [   ROW_W-1:0] ram_rrow;
      wire [   ROW_W-1:0] ram_wrow;
      wire [   PAD_W-1:0] ram_rdata_pad;

      if (PAD_W > WIDTH) begin : g_pad
        assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
        assign ram_wmask_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wmask};
      end else begin : g_no_pad
        assign ram_wdata_pad = ram_wdata;
        assign ram_wmask_pad = ram_wmask;
      end

      if (ADDR_W > MACRO_AW) begin : g_row_addr
        assign ram_macro_raddr = ram_raddr[MACRO_AW-1:0];
        assign ram_macro_waddr = ram_waddr[MACRO_AW-1:0];
        assign ram_rrow        = ram_raddr[ADDR_W-1:MACRO_AW];
        assign ram_wrow        = ram_waddr[ADDR_W-1:MACRO_AW];
      end else if (ADDR_W == MACRO_AW) begin : g_full_addr
        assign ram_macro_raddr = ram_raddr;
        assign ram_macro_waddr = ram_waddr;
        assign ram_rrow        = {ROW_W{1'b0}};
        assign ram_wrow        = {ROW_W{1'b0}};
      end else begin : g_short_addr
        assign ram_macro_raddr = {{(MACRO_AW - ADDR_W) {1'b0}}, ram_raddr};
        assign ram_macro_waddr = {{(MACRO_AW - ADDR_W) {1'b0}}, ram_waddr};
        assign ram_rrow        = {ROW_W{1'b0}};
        assign ram_wrow        = {ROW_W{1'b0}};
      end

      // ------------------------------------------------------------------------
      // Macro tiles
      // ------------------------------------------------------------------------
      wire [ROWS*PAD_W-1:0] ram_row_rdata;

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row;

        wire row_ren = ram_ren && (ram_rrow == ROW_ID);
        wire row_wen = ram_wen && (ram_wrow == ROW_ID);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          csh_ram_1r1w_macro #(
            .SHAPE (SHAPE),
            .ADDR_W(MACRO_AW),
            .BITS  (BITS)
          ) u_macro (
            .clk        (clk),
            .macro_ren  (row_ren),
            .macro_raddr(ram_macro_raddr),
            .macro_rdata(ram_row_rdata[row*PAD_W+col*BITS+:BITS]),
            .macro_wen  (row_wen),
            .macro_waddr(ram_macro_waddr),
            .macro_wdata(ram_wdata_pad[col*BITS+:BITS]),
            .macro_wmask(ram_wmask_pad[col*BITS+:BITS])
          );
        end
      end

      // ------------------------------------------------------------------------
      // Read row select
      // ------------------------------------------------------------------------
      if (ROWS > 1) begin : g_row_mux
        reg [ROW_W-1:0] ram_rrow_q;

        always @(posedge clk) begin
          if (ram_ren) begin
            ram_rrow_q <= ram_rrow;
          end
        end

        assign ram_rdata_pad = ram_row_rdata[ram_rrow_q*PAD_W+:PAD_W];
      end else begin : g_one_row
        assign ram_rdata_pad = ram_row_rdata;
      end

      assign ram_rdata = ram_rdata_pad[WIDTH-1:0];

    end
  endgenerate

endmodule
