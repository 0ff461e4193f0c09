// ============================================================================
// csh_gl_cells.v
// ASAP7 sequential cell models for Verilator
// ============================================================================

`timescale 1ns / 10ps

// ----------------------------------------------------------------------------
// Flop, no reset
// ----------------------------------------------------------------------------
module DFFHQx4_ASAP7_75t_R (
  Q,
  D,
  CLK
);

  output reg Q;
  input wire D;
  input wire CLK;

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

// ----------------------------------------------------------------------------
// Flop, asynchronous set and reset
// ----------------------------------------------------------------------------
// SETN wins over RESETN, and both act on level. A release of SETN while
// RESETN is still low must leave the flop reset, so the rising edge of SETN
// is an event too. set_held tells that edge apart from a clock edge.
module DFFASRHQNx1_ASAP7_75t_R (
  QN,
  D,
  RESETN,
  SETN,
  CLK
);

  output reg QN;
  input wire D;
  input wire RESETN;
  input wire SETN;
  input wire CLK;

  reg set_held;

  always @(posedge CLK or negedge RESETN or negedge SETN or posedge SETN) begin
    if (!SETN) begin
      QN       <= 1'b0;
      set_held <= 1'b1;
    end else if (!RESETN) begin
      QN       <= 1'b1;
      set_held <= 1'b0;
    end else if (set_held) begin
      set_held <= 1'b0;
    end else begin
      QN <= ~D;
    end
  end

endmodule
