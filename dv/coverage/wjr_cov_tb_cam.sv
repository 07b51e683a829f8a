// ============================================================================
// wjr_cov_tb_cam.sv : Cover modules of the camera testbench
// ============================================================================

bind wjr_lbist_cam_tb wjr_cov_session u_cov_session (
  .i_core_clk   (core_clk),
  .i_part_clk   (part_clk),
  .i_scan_en    (scan_en),
  .i_test_mode  (test_mode),
  .i_func_clk   (func_clk),
  .i_func_rst_n (func_rst_n),
  .i_sm_req     (sm_req),
  .i_sm_gnt     (sm_gnt),
  .i_sm_done    (sm_done),
  .i_apb_psel   (apb_psel),
  .i_apb_penable(apb_penable),
  .i_apb_pwrite (apb_pwrite),
  .i_apb_pready (apb_pready),
  .i_apb_pslverr(apb_pslverr),
  .i_apb_paddr  (apb_paddr),
  .i_apb_pwdata (apb_pwdata)
);

bind wjr_lbist_cam_tb wjr_cov_tester u_cov_tester (
  .i_core_clk  (core_clk),
  .i_tck       (tck),
  .i_trst_n    (trst_n),
  .i_tms       (tms),
  .i_tester_clk(tester_clk),
  .i_scan_en   (scan_en),
  .i_test_mode (test_mode)
);
