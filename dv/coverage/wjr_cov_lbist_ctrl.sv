// ============================================================================
// wjr_cov_lbist_ctrl.sv : Session control cover points
// ============================================================================

module wjr_cov_lbist_ctrl (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_tap_reset_in_session
);

  c_tap_reset_in_session :
  cover property (@(posedge i_clk) i_rst_n && i_tap_reset_in_session);

endmodule

bind wjr_lbist_ctrl wjr_cov_lbist_ctrl u_cov (
  .i_clk                 (i_clk),
  .i_rst_n               (i_rst_n),
  .i_tap_reset_in_session((state_r == S_RUN) && tester && i_tap_reset)
);
