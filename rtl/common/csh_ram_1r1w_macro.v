// ============================================================================
// csh_ram_1r1w_macro.v
// One register-file macro selected by shape code
// ============================================================================

module csh_ram_1r1w_macro (
  clk,
  macro_ren,
  macro_raddr,
  macro_rdata,
  macro_wen,
  macro_waddr,
  macro_wdata,
  macro_wmask
);

  parameter SHAPE = 18;
  parameter ADDR_W = 5;
  parameter BITS = 46;

  `include "csh_ram_shapes.vh"
  `include "csh_ram_shape_fn.vh"
  `include "csh_clog2.vh"

  localparam SHAPE_WORDS = csh_shape_words(SHAPE);
  localparam SHAPE_BITS = csh_shape_bits(SHAPE);
  localparam SHAPE_KIND_OK = csh_shape_is_rf(SHAPE);
  localparam SHAPE_AW = csh_clog2(SHAPE_WORDS);
  localparam GEOMETRY_OK = (SHAPE_KIND_OK != 0) && (SHAPE_BITS == BITS) && (SHAPE_AW == ADDR_W);

  input wire clk;
  input wire macro_ren;
  input wire [ADDR_W-1:0] macro_raddr;
  output wire [BITS-1:0] macro_rdata;
  input wire macro_wen;
  input wire [ADDR_W-1:0] macro_waddr;
  input wire [BITS-1:0] macro_wdata;
  input wire [BITS-1:0] macro_wmask;

  // ----------------------------------------------------------------------------
  // Geometry check
  // ----------------------------------------------------------------------------
  generate
    if (!GEOMETRY_OK) begin : g_bad_geometry
      csh_ram_1r1w_macro_geometry_mismatch u_error ();
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Macro instance
  // ----------------------------------------------------------------------------
  generate
    case (SHAPE)
      CSH_SHAPE_RF_128X64: begin : g_rf_128x64
        fakeregfile_128x64 u_macro (
          .rdata_out(macro_rdata),
          .raddr_in (macro_raddr),
          .ren_in   (macro_ren),
          .wdata_in (macro_wdata),
          .waddr_in (macro_waddr),
          .wen_in   (macro_wen),
          .wmask_in (macro_wmask),
          .rclk     (clk),
          .wclk     (clk)
        );
      end
      CSH_SHAPE_RF_64X64: begin : g_rf_64x64
        fakeregfile_64x64 u_macro (
          .rdata_out(macro_rdata),
          .raddr_in (macro_raddr),
          .ren_in   (macro_ren),
          .wdata_in (macro_wdata),
          .waddr_in (macro_waddr),
          .wen_in   (macro_wen),
          .wmask_in (macro_wmask),
          .rclk     (clk),
          .wclk     (clk)
        );
      end
      CSH_SHAPE_RF_32X46: begin : g_rf_32x46
        fakeregfile_32x46 u_macro (
          .rdata_out(macro_rdata),
          .raddr_in (macro_raddr),
          .ren_in   (macro_ren),
          .wdata_in (macro_wdata),
          .waddr_in (macro_waddr),
          .wen_in   (macro_wen),
          .wmask_in (macro_wmask),
          .rclk     (clk),
          .wclk     (clk)
        );
      end
      default:
      begin : g_unknown_shape
        csh_ram_1r1w_macro_unknown_shape u_error ();
      end
    endcase
  endgenerate

endmodule
