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
`include "wjr_test_stream_modes.svh"
`include "wjr_test_stream_egress_last.svh"

// ============================================================================
// Dispatch
// ============================================================================
`WJR_TEST("stream_single", test_stream_single())
`WJR_TEST("stream_eight", test_stream_eight())
`WJR_TEST("stream_reorder", test_stream_reorder())
`WJR_TEST("stream_mask_queue", test_stream_mask_queue())
`WJR_TEST("stream_dry_last", test_stream_dry_last())
`WJR_TEST("stream_egress_full", test_stream_egress_full())
`WJR_TEST("stream_empty_start", test_stream_empty_start())
`WJR_TEST("stream_drain_end", test_stream_drain_end())
`WJR_TEST("stream_xmask", test_stream_xmask())
`WJR_TEST("stream_proto", test_stream_proto())
`WJR_TEST("stream_abort_shift", test_stream_abort_shift())
`WJR_TEST("stream_abort_pulse", test_stream_abort_pulse())
`WJR_TEST("stream_abort_discard", test_stream_abort_discard())
`WJR_TEST("stream_reset_core", test_stream_reset_core())
`WJR_TEST("stream_reset_func", test_stream_reset_func())
`WJR_TEST("stream_func_clock_stop", test_stream_func_clock_stop())
`WJR_TEST("stream_modes", test_stream_modes())
`WJR_TEST("stream_egress_last", test_stream_egress_last())
