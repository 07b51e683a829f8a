// ============================================================================
// wjr_cov_weight_bind.svh : Weighted-phase cover module bind into a testbench
// ============================================================================

`ifndef WJR_COV_WEIGHT_BIND_SVH
`define WJR_COV_WEIGHT_BIND_SVH

`define WJR_COV_WEIGHT_BIND(TESTBENCH)              \
  bind TESTBENCH wjr_cov_weight_phase u_cov_weight ( \
    .i_core_clk   (core_clk),                      \
    .i_part_clk   (part_clk),                      \
    .i_scan_en    (scan_en),                       \
    .i_test_mode  (test_mode),                     \
    .i_apb_psel   (apb_psel),                      \
    .i_apb_penable(apb_penable),                   \
    .i_apb_pwrite (apb_pwrite),                    \
    .i_apb_pready (apb_pready),                    \
    .i_apb_pslverr(apb_pslverr),                   \
    .i_apb_paddr  (apb_paddr),                     \
    .i_apb_pwdata (apb_pwdata)                     \
  );

`endif
