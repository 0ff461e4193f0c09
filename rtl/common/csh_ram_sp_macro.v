// ============================================================================
// csh_ram_sp_macro.v
// One single-port macro selected by shape code
// ============================================================================

module csh_ram_sp_macro (
  clk,
  macro_ce,
  macro_we,
  macro_addr,
  macro_wdata,
  macro_rdata
);

  parameter SHAPE = 1;
  parameter ADDR_W = 8;
  parameter BITS = 256;

  `include "csh_ram_shapes.vh"
  `include "csh_ram_shape_fn.vh"
  `include "csh_clog2.vh"

  localparam SHAPE_WORDS = csh_shape_words(SHAPE);
  localparam SHAPE_BITS = csh_shape_bits(SHAPE);
  localparam SHAPE_KIND_OK = csh_shape_is_sp(SHAPE);
  localparam SHAPE_AW = csh_clog2(SHAPE_WORDS);
  localparam GEOMETRY_OK = (SHAPE_KIND_OK != 0) && (SHAPE_BITS == BITS) && (SHAPE_AW == ADDR_W);

  input wire clk;
  input wire macro_ce;
  input wire macro_we;
  input wire [ADDR_W-1:0] macro_addr;
  input wire [BITS-1:0] macro_wdata;
  output wire [BITS-1:0] macro_rdata;

  // ----------------------------------------------------------------------------
  // Geometry check
  // ----------------------------------------------------------------------------
  generate
    if (!GEOMETRY_OK) begin : g_bad_geometry
      csh_ram_sp_macro_geometry_mismatch u_error ();
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Macro instance
  // ----------------------------------------------------------------------------
  generate
    case (SHAPE)
      CSH_SHAPE_RAM7_256X256: begin : g_ram7_256x256
        fakeram7_256x256 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM7_64X256: begin : g_ram7_64x256
        fakeram7_64x256 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM7_256X32: begin : g_ram7_256x32
        fakeram7_256x32 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM7_256X34: begin : g_ram7_256x34
        fakeram7_256x34 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM7_128X64: begin : g_ram7_128x64
        fakeram7_128x64 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM7_2048X39: begin : g_ram7_2048x39
        fakeram7_2048x39 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM7_64X21: begin : g_ram7_64x21
        fakeram7_64x21 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM7_64X25: begin : g_ram7_64x25
        fakeram7_64x25 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM7_64X28: begin : g_ram7_64x28
        fakeram7_64x28 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM_256X128: begin : g_ram_256x128
        fakeram_256x128 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM_256X64: begin : g_ram_256x64
        fakeram_256x64 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM_512X8: begin : g_ram_512x8
        fakeram_512x8 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM_32X46: begin : g_ram_32x46
        fakeram_32x46 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM_64X20: begin : g_ram_64x20
        fakeram_64x20 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      CSH_SHAPE_RAM_64X22: begin : g_ram_64x22
        fakeram_64x22 u_macro (
          .rd_out (macro_rdata),
          .addr_in(macro_addr),
          .we_in  (macro_we),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (macro_ce)
        );
      end
      default:
      begin : g_unknown_shape
        csh_ram_sp_macro_unknown_shape u_error ();
      end
    endcase
  endgenerate

endmodule
