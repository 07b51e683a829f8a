// ============================================================================
// wjr_tests_stream.svh : Stream-mode tests of the top-level testbench
// ============================================================================

`include "wjr_test_stream_lib.svh"
`include "wjr_test_stream_single.svh"
`include "wjr_test_stream_eight.svh"

// Runs the named test and sets known, or leaves known low for a name that
// belongs to another area
task automatic run_stream_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "stream_single": test_stream_single();
    "stream_eight":  test_stream_eight();
    default:         known = 1'b0;
  endcase
endtask
