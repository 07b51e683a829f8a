// ============================================================================
// wjr_cov_tester.sv : Tester-side abort events of the camera build
// ============================================================================

module wjr_cov_tester
  import wjr_lbist_regs_pkg::*;
  import wjr_cov_pkg::*;
#(
  parameter int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS
) (
  input logic                      i_core_clk,
  input logic                      i_tck,
  input logic                      i_trst_n,
  input logic                      i_tms,
  input logic                      i_tester_clk,
  input logic [NUM_PARTITIONS-1:0] i_scan_en,
  input logic [NUM_PARTITIONS-1:0] i_test_mode
);

  localparam int unsigned TESTER_CLOCK_LIMIT = 12;

  // ==========================================================================
  // TAP reset
  // ==========================================================================
  // TRST falling, or the controller entering Test-Logic-Reset on TMS. The
  // follower ignores TMS on the first two edges after TRST rises, as the
  // controller does.
  typedef enum int {
    TLR,
    IDLE,
    SEL_DR,
    CAP_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPD_DR,
    SEL_IR,
    CAP_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPD_IR
  } tap_e;

  tap_e        tap = TLR;
  int unsigned ignore = 0;

  function automatic tap_e tap_next(tap_e state, logic tms);
    case (state)
      TLR:      return tms ? TLR : IDLE;
      IDLE:     return tms ? SEL_DR : IDLE;
      SEL_DR:   return tms ? SEL_IR : CAP_DR;
      CAP_DR:   return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: return tms ? UPD_DR : PAUSE_DR;
      PAUSE_DR: return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: return tms ? UPD_DR : SHIFT_DR;
      UPD_DR:   return tms ? SEL_DR : IDLE;
      SEL_IR:   return tms ? TLR : CAP_IR;
      CAP_IR:   return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: return tms ? UPD_IR : PAUSE_IR;
      PAUSE_IR: return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: return tms ? UPD_IR : SHIFT_IR;
      default:  return tms ? SEL_DR : IDLE;
    endcase
  endfunction

  always @(negedge i_trst_n) begin
    note_event(CAUSE_TAP_RESET);
    tap    = TLR;
    ignore = 2;
  end

  always @(posedge i_tck) begin
    if (!i_trst_n) begin
      tap = TLR;
    end else if (ignore != 0) begin
      ignore--;
    end else begin
      if (tap != TLR && tap_next(tap, i_tms) == TLR) note_event(CAUSE_TAP_RESET);
      tap = tap_next(tap, i_tms);
    end
  end

  // ==========================================================================
  // Tester clock and tester windows
  // ==========================================================================
  // The tester clock counts as stopped after TESTER_CLOCK_LIMIT core cycles
  // without a rising edge. A tester window is exactly WINDOW_MIN cycles, so
  // a capture program still running then has missed it.
  int unsigned core_since_edge = 0;
  longint      window_edges = -1;

  always @(posedge i_tester_clk) begin
    core_since_edge = 0;
    if (window_edges >= 0) begin
      window_edges++;
      if (window_edges == 64'(session_window_min) && capture_pending && !session_frozen)
        note_event(CAUSE_CAPTURE_MISS);
    end
  end

  always @(posedge i_core_clk) begin
    if (|i_test_mode) begin
      core_since_edge++;
      if (core_since_edge == TESTER_CLOCK_LIMIT) note_event(CAUSE_TESTER_CLOCK);
    end else begin
      core_since_edge = 0;
    end
  end

  wire shifting = |(i_scan_en & i_test_mode);

  always @(negedge shifting) window_edges = 0;
  always @(posedge shifting) window_edges = -1;

endmodule
