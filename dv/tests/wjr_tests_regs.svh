// ============================================================================
// wjr_tests_regs.svh : Register tests of the central-compute build
// ============================================================================

`include "wjr_test_weight_regs_lib.svh"
`include "wjr_test_weight_regs.svh"
`include "wjr_test_irq_regs.svh"
`include "wjr_test_irq_latency.svh"

// ============================================================================
// Dispatch
// ============================================================================
`WJR_TEST("weight_regs", test_weight_regs())
`WJR_TEST("irq_regs", test_irq_regs())
`WJR_TEST("irq_latency", test_irq_latency())
