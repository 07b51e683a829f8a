// ============================================================================
// wjr_tests_lbist.svh : LBIST-mode tests of the top-level testbench
// ============================================================================

`include "wjr_test_lbist_single.svh"

// Runs the named test and sets known, or leaves known low for a name that
// belongs to another area
task automatic run_lbist_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "lbist_single": test_lbist_single();
    default:        known = 1'b0;
  endcase
endtask
