// ============================================================================
// wjr_cov_pulse_gen.sv : Capture pulse cover points
// ============================================================================

module wjr_cov_pulse_gen (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_abort_in_double
);

  c_abort_in_double :
  cover property (@(posedge i_clk) i_rst_n && i_abort_in_double);

endmodule

// The first of two pulses has been given and the take request has fallen
bind wjr_pulse_gen wjr_cov_pulse_gen u_cov (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_abort_in_double(train_r && (remaining_r == '0) && (i_pulses_m1 == PULSE_CNT_WIDTH'(1))
                     && !i_armed)
);
