// ============================================================================
// wjr_tests_cam.svh : Camera build tests and their dispatch
// ============================================================================

`include "wjr_test_cam_session.svh"
`include "wjr_test_cam_cubes.svh"
`include "wjr_test_cam_lbist.svh"
`include "wjr_test_cam_regs.svh"
`include "wjr_test_cam_abort.svh"
`include "wjr_test_cam_trst.svh"
`include "wjr_test_cam_pins.svh"
`include "wjr_test_cam_tap_states.svh"
`include "wjr_test_cam_clock.svh"
`include "wjr_test_cam_tap_groups.svh"
`include "wjr_test_cam_abort_phases.svh"
`include "wjr_test_cam_clock_reset.svh"

// ============================================================================
// Dispatch
// ============================================================================
`WJR_TEST("cam_cubes8", test_cam_cubes(8))
`WJR_TEST("cam_cubes4", test_cam_cubes(4))
`WJR_TEST("cam_cubes2", test_cam_cubes(2))
`WJR_TEST("cam_lbist", test_cam_lbist())
`WJR_TEST("cam_regs", test_cam_regs())
`WJR_TEST("cam_windows", test_cam_windows())
`WJR_TEST("cam_tap_reset", test_cam_tap_reset())
`WJR_TEST("cam_tester_clock", test_cam_tester_clock())
`WJR_TEST("cam_core_reset", test_cam_core_reset())
`WJR_TEST("cam_capture_miss", test_cam_capture_miss())
`WJR_TEST("cam_trst_powerup", test_cam_trst_powerup())
`WJR_TEST("cam_pin_map", test_cam_pin_map())
`WJR_TEST("cam_tap_states", test_cam_tap_states())
`WJR_TEST("cam_clock_race", test_cam_clock_race())
`WJR_TEST("cam_tap_groups", test_cam_tap_groups())
`WJR_TEST("cam_abort_phases", test_cam_abort_phases())
`WJR_TEST("cam_clock_reset", test_cam_clock_reset())
