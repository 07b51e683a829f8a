// ============================================================================
// wjr_clk_part_out.sv : Shift gate status, scan enable and test mode
// ============================================================================

module wjr_clk_part_out
  import wjr_lbist_pkg::*;
(
  input  logic                      i_core_clk,
  input  logic                      i_rst_n,
  input  logic                      i_clk_shift,
  input  logic                      i_shift_rst_n,
  // Session state
  input  logic                      i_session,
  input  logic                      i_session_nxt,
  input  logic [   NUM_DOMAINS-1:0] i_ready,
  input  logic [   NUM_DOMAINS-1:0] i_late,
  input  logic                      i_shift_hold,
  input  logic                      i_div_phase,
  input  logic                      i_tester_on,
  input  logic [NUM_PARTITIONS-1:0] i_part_en,
  // Sequencer
  input  logic                      i_advance,
  input  logic                      i_scan_en,
  // Shift gates
  output logic                      o_shift_open,
  output logic [   NUM_DOMAINS-1:0] o_shift_en,
  output logic [   NUM_DOMAINS-1:0] o_shift_busy,
  output logic                      o_delivered,
  // Partitions
  output logic [NUM_PARTITIONS-1:0] o_scan_en,
  output logic [NUM_PARTITIONS-1:0] o_test_mode
);

  // ==========================================================================
  // Shift gate status
  // ==========================================================================
  // Tells the functional side whether a shift gate latch may still hold an
  // enable. A latch passes its enable while clk_shift is low and holds it
  // through the high phase, so the status clears one cycle after a low core
  // cycle with every enable off. The divided clock is seen through the
  // divider's phase register, and the tester clock through its sampling
  // synchronizer.
  // No reset is needed or wanted: it follows the latches it models, which a
  // reset does not clear either.
  logic                   shift_open;
  logic [NUM_DOMAINS-1:0] shift_en;
  logic [NUM_DOMAINS-1:0] shift_busy_r;

  assign shift_open = i_advance & i_session;
  assign shift_en   = {NUM_DOMAINS{shift_open}} & i_ready & ~i_late;

  always_ff @(posedge i_core_clk) begin
    shift_busy_r <= shift_en | (shift_busy_r & {NUM_DOMAINS{i_shift_hold}});
  end

  assign o_shift_open = shift_open;
  assign o_shift_en   = shift_en;
  assign o_shift_busy = shift_busy_r;

  // ==========================================================================
  // Delivered advance
  // ==========================================================================
  // Gate state of the last rising edge of clk_shift, which tells the
  // sequencer whether the partitions received that edge's advance. On the
  // divider the value is rebuilt in the core domain from the phase register:
  // open_rise_r follows the enable through the low phase as the gate latch
  // does, and open_high_r copies it in the high phase, so it never changes at
  // a rising edge of clk_shift and needs no core-to-shift hold margin.
  // The tester clock is asynchronous to the session flop, so there the
  // enable is sampled at the rising edge itself. That sample and the gate
  // latches can differ only for a session change inside the skew between
  // their clock pins, and the sample has a whole tester period to settle.
  // A tester session keeps the tester sample until a session starts on the
  // divider, because the divider can run before the mux passes it, and the
  // divider edges after a tester session come with the session flop low. A
  // lost tester clock leaves the tester branch while the session flop is
  // still high, so only the rise of the session flop ends the selection.
  logic open_rise_r;
  logic open_high_r;
  logic open_tester_r;

  always_ff @(posedge i_core_clk) begin
    if (!i_rst_n) begin
      open_rise_r <= 1'b0;
      open_high_r <= 1'b0;
    end else if (i_div_phase) begin
      open_high_r <= open_rise_r;
    end else begin
      open_rise_r <= shift_open;
    end
  end

  always_ff @(posedge i_clk_shift) begin
    if (!i_shift_rst_n) begin
      open_tester_r <= 1'b0;
    end else begin
      open_tester_r <= shift_open;
    end
  end

  logic tester_report_r;

  always_ff @(posedge i_core_clk) begin
    if (!i_rst_n) begin
      tester_report_r <= 1'b0;
    end else if (i_tester_on) begin
      tester_report_r <= 1'b1;
    end else if (i_session_nxt && !i_session) begin
      tester_report_r <= 1'b0;
    end
  end

  assign o_delivered = tester_report_r ? open_tester_r : open_high_r;

  // ==========================================================================
  // Scan enable
  // ==========================================================================
  logic scan_en_r;

  always_ff @(posedge i_clk_shift) begin
    if (!i_shift_rst_n) begin
      scan_en_r <= 1'b0;
    end else begin
      scan_en_r <= i_scan_en;
    end
  end

  // The scan enable gate follows the session flop one core cycle later, so
  // the shift gate enables always fall first. It is left without reset
  // because it must follow the session flop through a core reset instead of
  // falling at the same edge.
  logic [NUM_PARTITIONS-1:0] scan_gate_r;

  always_ff @(posedge i_core_clk) begin
    scan_gate_r <= {NUM_PARTITIONS{i_session}} & i_part_en;
  end

  assign o_scan_en = {NUM_PARTITIONS{scan_en_r}} & scan_gate_r;

  // ==========================================================================
  // Test mode
  // ==========================================================================
  logic [NUM_PARTITIONS-1:0] test_mode_r;

  always_ff @(posedge i_core_clk) begin
    if (!i_rst_n) begin
      test_mode_r <= '0;
    end else begin
      test_mode_r <= {NUM_PARTITIONS{i_session_nxt}} & i_part_en;
    end
  end

  assign o_test_mode = test_mode_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic check_off;

  wjr_assert_off #(
    .LOOK_BACK(1'b1),
    .IN_RESET (1'b1)
  ) u_assert_off (
    .i_clk  (i_core_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  // A late domain never has its shift gate enabled
  a_late_shift_closed :
  assert property (@(posedge i_core_clk) disable iff (check_off || !i_rst_n)
    (shift_busy_r & i_late) == '0);

  // Scan enable closes only one cycle behind the shift gate enables, also
  // through a core reset
  a_scan_gate_after_shift :
  assert property (@(posedge i_core_clk) disable iff (check_off) ($past(
      scan_gate_r
  ) & ~scan_gate_r) != '0 |-> !$past(
      i_session
  ) && !$past(
      shift_open
  ));
`endif

endmodule
