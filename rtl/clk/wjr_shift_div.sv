// ============================================================================
// wjr_shift_div.sv : Shift clock divider with stop and restart
// ============================================================================

module wjr_shift_div
  import wjr_lbist_pkg::*;
(
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  logic       i_force_div2,
  input  shift_div_e i_ratio,
  input  logic       i_stop,
  output logic       o_clk,
  output logic       o_phase
);

  localparam int unsigned PHASE_CNT_WIDTH = 2;

  typedef logic [PHASE_CNT_WIDTH-1:0] phase_cnt_t;

  // ==========================================================================
  // Phase length
  // ==========================================================================
  phase_cnt_t phase_last;

  always_comb begin
    phase_last = '0;
    if (!i_force_div2) begin
      case (i_ratio)
        SHIFT_DIV_4: phase_last = phase_cnt_t'(1);
        SHIFT_DIV_8: phase_last = phase_cnt_t'(3);
        default:     phase_last = '0;
      endcase
    end
  end

  // ==========================================================================
  // Divider
  // ==========================================================================
  logic       clk_r;
  logic       phase_r;
  logic       level_nxt;
  logic       rst_seen_r;
  phase_cnt_t phase_cnt_r;
  phase_cnt_t phase_cnt_nxt;
  logic       restart;
  logic       reset_first;

  // The first edge of a reset and the first edge after it each start a fresh
  // low phase. The reset edge gives the shift domain a clock of known phase
  // for its own reset. A four-state simulation from unknown register values
  // sees that edge only if the reset was first sampled high.
  assign restart     = i_rst_n & ~rst_seen_r;
  assign reset_first = ~i_rst_n & rst_seen_r;

  // Reset follower
  always_ff @(posedge i_clk) begin
    rst_seen_r <= i_rst_n;
  end

  // The reset branch keeps the clock toggling at ratio 2, because the shift
  // domain takes its own reset from this clock. The next level is worked out
  // from the phase register only, so the clock register drives nothing but
  // the clock tree.
  // The forced low level is kept apart from the toggle and ANDed last, so
  // that a restart gives a known level also in a four-state simulation that
  // starts with an unknown phase. Synthesis otherwise folds the restart into
  // terms of the phase register that only cancel in two-state logic.
  (* keep *)logic force_low;
  (* keep *)logic level_run;
  logic toggle;

  assign force_low = reset_first | restart | (i_rst_n & i_stop);
  assign toggle    = ~i_rst_n | (phase_cnt_r >= phase_last);
  assign level_run = phase_r ^ toggle;
  assign level_nxt = level_run & ~force_low;

  always_comb begin
    phase_cnt_nxt = phase_cnt_r + 1'b1;
    if (force_low || toggle) begin
      phase_cnt_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    phase_cnt_r <= phase_cnt_nxt;
  end

  // Clock and phase registers. Both carry keep, because synthesis would
  // otherwise merge the two and put the core-domain data loads back on the
  // root of the shift clock tree.
  (* keep *)
  always_ff @(posedge i_clk) begin
    clk_r <= level_nxt;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    phase_r <= level_nxt;
  end

  assign o_clk   = clk_r;
  assign o_phase = phase_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Low at the first reset edge, then toggling through the reset
  a_reset_low :
  assert property (@(posedge i_clk) reset_first |=> !phase_r);

  a_toggle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && !rst_seen_r |=> phase_r != $past(phase_r));

  // Low one edge after a stop and held low
  a_stop_low :
  assert property (@(posedge i_clk) i_rst_n && i_stop |=> !clk_r);

  // The phase equals the clock from the first edge on
  a_phase_copy :
  assert property (@(posedge i_clk) 1'b1 |=> phase_r == clk_r);
`endif

endmodule
