// ============================================================================
// wjr_tests_compare.svh : Compare-session tests of the top-level testbench
// ============================================================================

`include "wjr_test_compare_lib.svh"
`include "wjr_test_compare_session.svh"
`include "wjr_test_compare_defect.svh"
`include "wjr_test_compare_eff.svh"
`include "wjr_test_compare_last.svh"

// ============================================================================
// Dispatch
// ============================================================================
`WJR_TEST("compare_session", test_compare_session())
`WJR_TEST("compare_defect", test_compare_defect())
`WJR_TEST("compare_eff", test_compare_eff())
`WJR_TEST("compare_last", test_compare_last())

// Errors, resets, sequences and registers of compare sessions
`include "wjr_tests_compare_errors.svh"
