// ============================================================================
// wjr_tap_fsm.sv : IEEE 1149.1 TAP controller state machine
// ============================================================================

module wjr_tap_fsm
  import wjr_tap_pkg::*;
(
  input  logic       i_tck,
  input  logic       i_rst_n,
  input  logic       i_tms,
  output tap_state_e o_state,
  output logic       o_in_reset
);

  tap_state_e state_r;
  tap_state_e state_nxt;
  logic       in_reset_r;

  // ==========================================================================
  // Next state
  // ==========================================================================
  always_comb begin
    unique case (state_r)
      TAP_RESET:      state_nxt = i_tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       state_nxt = i_tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  state_nxt = i_tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_nxt = i_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_nxt = i_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_nxt = i_tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_nxt = i_tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_nxt = i_tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_nxt = i_tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  state_nxt = i_tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_nxt = i_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_nxt = i_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_nxt = i_tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_nxt = i_tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_nxt = i_tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_nxt = i_tms ? TAP_SELECT_DR : TAP_IDLE;
      default:        state_nxt = TAP_RESET;
    endcase
  end

  // ==========================================================================
  // State and reset level
  // ==========================================================================
  // TRST acts without TCK, as IEEE 1149.1 requires. The reset level is its
  // own flop because it crosses into the core domain.
  always_ff @(posedge i_tck or negedge i_rst_n) begin
    if (!i_rst_n) begin
      state_r    <= TAP_RESET;
      in_reset_r <= 1'b1;
    end else begin
      state_r    <= state_nxt;
      in_reset_r <= (state_nxt == TAP_RESET);
    end
  end

  assign o_state    = state_r;
  assign o_in_reset = in_reset_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  a_reset_level :
  assert property (@(posedge i_tck) disable iff (!i_rst_n) in_reset_r == (state_r == TAP_RESET));

  // Five TMS ones reach Test-Logic-Reset from any state
  a_tms_reset :
  assert property (@(posedge i_tck) disable iff (!i_rst_n) i_tms [* 5] |=> state_r == TAP_RESET);
`endif
`endif

endmodule
