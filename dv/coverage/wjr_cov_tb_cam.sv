// ============================================================================
// wjr_cov_tb_cam.sv : Cover modules of the camera testbench
// ============================================================================

`include "wjr_cov_session_bind.svh"
`include "wjr_cov_weight_bind.svh"

`WJR_COV_SESSION_BIND(wjr_lbist_cam_tb)
`WJR_COV_WEIGHT_BIND(wjr_lbist_cam_tb)

bind wjr_lbist_cam_tb wjr_cov_tester u_cov_tester (
  .i_core_clk  (core_clk),
  .i_tck       (tck),
  .i_trst_n    (trst_n),
  .i_tms       (tms),
  .i_tester_clk(tester_clk),
  .i_scan_en   (scan_en),
  .i_test_mode (test_mode)
);
