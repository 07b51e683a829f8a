// ============================================================================
// wjr_tests_stream.svh : Stream-mode tests of the top-level testbench
// ============================================================================

`include "wjr_test_stream_lib.svh"
`include "wjr_test_stream_single.svh"
`include "wjr_test_stream_eight.svh"
`include "wjr_test_stream_order.svh"
`include "wjr_test_stream_flow.svh"
`include "wjr_test_stream_xmask.svh"
`include "wjr_test_stream_proto.svh"
`include "wjr_test_stream_abort.svh"
`include "wjr_test_stream_reset.svh"

// Runs the named test and sets known, or leaves known low for a name that
// belongs to another area
task automatic run_stream_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "stream_single":          test_stream_single();
    "stream_eight":           test_stream_eight();
    "stream_reorder":         test_stream_reorder();
    "stream_mask_queue":      test_stream_mask_queue();
    "stream_dry_last":        test_stream_dry_last();
    "stream_egress_full":     test_stream_egress_full();
    "stream_empty_start":     test_stream_empty_start();
    "stream_drain_end":       test_stream_drain_end();
    "stream_xmask":           test_stream_xmask();
    "stream_proto":           test_stream_proto();
    "stream_abort_shift":     test_stream_abort_shift();
    "stream_abort_pulse":     test_stream_abort_pulse();
    "stream_abort_discard":   test_stream_abort_discard();
    "stream_reset_core":      test_stream_reset_core();
    "stream_reset_func":      test_stream_reset_func();
    "stream_func_clock_stop": test_stream_func_clock_stop();
    default:                  known = 1'b0;
  endcase
endtask
