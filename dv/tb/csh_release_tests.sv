// ============================================================================
// csh_release_tests.sv
// Top-level tests of reset readies, aggregation, shutdown and firmware DMA
// ============================================================================

`timescale 1ns / 1ps

module csh_release_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      default: tb_error($sformatf("release test %s has no body", name));
    endcase
  endtask

  initial begin
    string name;
    if ($value$plusargs("TEST=%s", name) && owns(name)) begin
      void'($value$plusargs("SEED=%d", seed));
      void'($urandom(seed));
      run_test(name);
    end
  end

endmodule
