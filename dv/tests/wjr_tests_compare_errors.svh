// ============================================================================
// wjr_tests_compare_errors.svh : Compare-session errors, resets and registers
// ============================================================================

`include "wjr_test_compare_steps.svh"
`include "wjr_test_compare_proto.svh"
`include "wjr_test_compare_abort.svh"
`include "wjr_test_compare_reset.svh"
`include "wjr_test_compare_seq.svh"
`include "wjr_test_compare_regs.svh"

// ============================================================================
// Dispatch
// ============================================================================
`WJR_TEST("compare_proto", test_compare_proto())
`WJR_TEST("compare_order", test_compare_order())
`WJR_TEST("compare_proto_phases", test_compare_proto_phases())
`WJR_TEST("compare_abort_shift", test_compare_abort_shift())
`WJR_TEST("compare_abort_capture", test_compare_abort_capture())
`WJR_TEST("compare_reset_core", test_compare_reset_core())
`WJR_TEST("compare_seq_modes", test_compare_seq_modes())
`WJR_TEST("compare_stall", test_compare_stall())
`WJR_TEST("compare_overflow", test_compare_overflow())
`WJR_TEST("compare_regs", test_compare_regs())
