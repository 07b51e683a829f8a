// ============================================================================
// wjr_cov_tap_fsm.sv : TAP reset covergroup
// ============================================================================

module wjr_cov_tap_fsm
  import wjr_tap_pkg::*;
(
  input logic       i_tck,
  input logic       i_rst_n,
  input logic       i_tms,
  input tap_state_e i_state
);

  // State of the controller when a reset reaches it, by TRST or by TMS held
  // high into Test-Logic-Reset
  covergroup cg_reset with function sample (bit by_trst, tap_state_e state);
    cp_by: coverpoint by_trst {bins trst = {1}; bins tms = {0};}
    cp_group: coverpoint state {
      bins idle = {TAP_RESET, TAP_IDLE};
      bins dr_scan = {TAP_SELECT_DR, TAP_CAPTURE_DR, TAP_SHIFT_DR, TAP_EXIT1_DR, TAP_UPDATE_DR};
      bins dr_pause = {TAP_PAUSE_DR, TAP_EXIT2_DR};
      bins ir_scan = {TAP_SELECT_IR, TAP_CAPTURE_IR, TAP_SHIFT_IR, TAP_EXIT1_IR, TAP_UPDATE_IR};
      bins ir_pause = {TAP_PAUSE_IR, TAP_EXIT2_IR};
    }
    x_by_group : cross cp_by, cp_group;
  endgroup

  cg_reset     reset_cov = new();

  // The state is kept while reset is released, so the copy still holds the
  // state of the controller when TRST forces it to Test-Logic-Reset.
  tap_state_e  last_state = TAP_RESET;
  tap_state_e  run_start = TAP_RESET;
  int unsigned tms_ones = 0;

  always @(i_state) begin
    if (i_rst_n) last_state = i_state;
  end

  always @(negedge i_rst_n) reset_cov.sample(1'b1, last_state);

  // A run of TMS ones from any state other than Test-Logic-Reset ends there
  // after at most five edges
  always @(posedge i_tck) begin
    if (!i_rst_n) begin
      tms_ones = 0;
    end else if (i_state == TAP_RESET) begin
      if (tms_ones != 0) reset_cov.sample(1'b0, run_start);
      tms_ones = 0;
    end else if (i_tms) begin
      if (tms_ones == 0) run_start = i_state;
      tms_ones++;
    end else begin
      tms_ones = 0;
    end
  end

endmodule

bind wjr_tap_fsm wjr_cov_tap_fsm u_cov_tap_fsm (
  .i_tck  (i_tck),
  .i_rst_n(i_rst_n),
  .i_tms  (i_tms),
  .i_state(o_state)
);
