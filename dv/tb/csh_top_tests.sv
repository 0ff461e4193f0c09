// ============================================================================
// csh_top_tests.sv
// Top-level test selection and watchdog statistics
// ============================================================================

`timescale 1ns / 1ps

module csh_top_tests;
  import csh_tb_pkg::*;

  string       test_name;
  int unsigned seed = 1;

  // --------------------------------------------------------------------------
  // Test owners
  // --------------------------------------------------------------------------
  function automatic int unsigned owners(input string name);
    return int'(csh_tb_top.u_read_tests.owns(name)) + int'(csh_tb_top.u_corner_tests.owns(name)) +
           int'(csh_tb_top.u_feature_tests.owns(name)) + int'(csh_tb_top.u_error_tests.owns(name)) +
           int'(csh_tb_top.u_random_tests.owns(name)) + int'(csh_tb_top.u_review_tests.owns(name)) +
           int'(csh_tb_top.u_path_tests.owns(name)) +
           int'(csh_tb_top.u_stop_tests.owns(name)) + int'(csh_tb_top.u_release_tests.owns(name)) +
           int'(csh_tb_top.u_abort_tests.owns(name));
  endfunction

  // The watchdog reports the window of the module that runs the test
  function automatic void print_stats(string label);
    if (csh_tb_top.u_read_tests.owns(test_name)) csh_tb_top.u_read_tests.print_stats(label);
    else if (csh_tb_top.u_corner_tests.owns(test_name)) csh_tb_top.u_corner_tests.print_stats(label);
    else if (csh_tb_top.u_feature_tests.owns(test_name)) csh_tb_top.u_feature_tests.print_stats(label);
    else if (csh_tb_top.u_error_tests.owns(test_name)) csh_tb_top.u_error_tests.print_stats(label);
    else if (csh_tb_top.u_random_tests.owns(test_name)) csh_tb_top.u_random_tests.print_stats(label);
    else if (csh_tb_top.u_review_tests.owns(test_name)) csh_tb_top.u_review_tests.print_stats(label);
    else if (csh_tb_top.u_path_tests.owns(test_name)) csh_tb_top.u_path_tests.print_stats(label);
    else if (csh_tb_top.u_stop_tests.owns(test_name)) csh_tb_top.u_stop_tests.print_stats(label);
    else if (csh_tb_top.u_release_tests.owns(test_name)) csh_tb_top.u_release_tests.print_stats(label);
    else if (csh_tb_top.u_abort_tests.owns(test_name)) csh_tb_top.u_abort_tests.print_stats(label);
  endfunction

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("ERROR no +TEST=<name> given");
      $finish;
    end
    void'($value$plusargs("SEED=%d", seed));
    tb_info($sformatf("test %s seed %0d", test_name, seed));
    case (owners(test_name))
      1:       ;
      0:       begin
        $display("ERROR unknown test %s", test_name);
        $finish;
      end
      default: begin
        $display("ERROR test %s is owned by more than one test module", test_name);
        $finish;
      end
    endcase
  end

endmodule
