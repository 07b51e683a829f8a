// ============================================================================
// wjr_cov_tb_cc.sv : Cover modules of the central-compute testbench
// ============================================================================

`include "wjr_cov_session_bind.svh"
`include "wjr_cov_weight_bind.svh"

`WJR_COV_SESSION_BIND(wjr_lbist_cc_tb)
`WJR_COV_WEIGHT_BIND(wjr_lbist_cc_tb)

bind wjr_lbist_cc_tb wjr_cov_stream u_cov_stream (
  .i_core_clk   (core_clk),
  .i_core_rst_n (core_rst_n),
  .i_s_tvalid   (s_tvalid),
  .i_s_tready   (s_tready),
  .i_s_tdata    (s_tdata),
  .i_s_tlast    (s_tlast),
  .i_m_tvalid   (m_tvalid),
  .i_m_tready   (m_tready),
  .i_apb_psel   (apb_psel),
  .i_apb_penable(apb_penable),
  .i_apb_pwrite (apb_pwrite),
  .i_apb_pready (apb_pready),
  .i_apb_paddr  (apb_paddr),
  .i_apb_prdata (apb_prdata)
);

bind wjr_lbist_cc_tb wjr_cov_compare u_cov_compare (
  .i_core_clk   (core_clk),
  .i_core_rst_n (core_rst_n),
  .i_test_mode  (test_mode),
  .i_s_tvalid   (s_tvalid),
  .i_s_tready   (s_tready),
  .i_s_tdata    (s_tdata),
  .i_s_tlast    (s_tlast),
  .i_apb_psel   (apb_psel),
  .i_apb_penable(apb_penable),
  .i_apb_pwrite (apb_pwrite),
  .i_apb_pready (apb_pready),
  .i_apb_pslverr(apb_pslverr),
  .i_apb_paddr  (apb_paddr),
  .i_apb_pwdata (apb_pwdata),
  .i_apb_prdata (apb_prdata)
);
