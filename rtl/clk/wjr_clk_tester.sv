// ============================================================================
// wjr_clk_tester.sv : Tester clock mux and tester clock watch
// ============================================================================

module wjr_clk_tester (
  input  logic i_core_clk,
  input  logic i_rst_n,
  input  logic i_core_rst_n,
  input  logic i_div_clk,
  input  logic i_tester_clk,
  input  logic i_tester_sel,
  input  logic i_in_session,
  input  logic i_shift_open,
  output logic o_clk_shift,
  output logic o_source_ok,
  output logic o_tester_on,
  output logic o_tester_rise,
  output logic o_tester_hold,
  output logic o_tester_clk_lost
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned TESTER_CLOCK_LIMIT = 12;
  localparam int unsigned TESTER_CNT_WIDTH = $clog2(TESTER_CLOCK_LIMIT + 1);
  localparam int unsigned OPEN_GUARD_CYCLES = 4;
  localparam int unsigned GUARD_CNT_WIDTH = $clog2(OPEN_GUARD_CYCLES + 1);

  // ==========================================================================
  // Clock mux
  // ==========================================================================
  // The raw pin reset returns the mux to the divider without a tester edge
  logic                        mux_sel_r;
  logic                        div_active;
  logic                        tester_active;
  logic                        div_on;
  logic                        tester_on;
  logic                        tester_lost_r;
  logic [TESTER_CNT_WIDTH-1:0] quiet_r;

  // Tester clock only from the take to the release or abort, so that the
  // clear step always runs on the divider. The selection changes only
  // after the previous switch has completed, except on a lost clock, whose
  // forced release needs no edge.
  logic                        switch_done;

  assign switch_done = mux_sel_r ? (tester_on & ~div_on) : (div_on & ~tester_on);

  always_ff @(posedge i_core_clk) begin
    if (!i_rst_n || tester_lost_r) begin
      mux_sel_r <= 1'b0;
    end else if (switch_done) begin
      mux_sel_r <= i_tester_sel & i_in_session;
    end
  end

  // An abort leaves the tester branch through the glitch-free switch. Only
  // a lost tester clock forces it off, which needs no tester edge.
  wjr_clk_mux2 u_shift_mux (
    .i_clk0       (i_div_clk),
    .i_clk1       (i_tester_clk),
    .i_sel        (mux_sel_r),
    .i_arst_n     (i_core_rst_n),
    .i_force_off  (i_tester_sel & tester_lost_r),
    .o_clk        (o_clk_shift),
    .o_sel0_active(div_active),
    .o_sel1_active(tester_active)
  );

  wjr_sync_bit #(
    .WIDTH      (2),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(2'b00)
  ) u_active_sync (
    .i_clk  (i_core_clk),
    .i_rst_n(i_rst_n),
    .i_d    ({tester_active, div_active}),
    .o_q    ({tester_on, div_on})
  );

  assign o_source_ok = mux_sel_r ? tester_on : div_on & ~tester_on;
  assign o_tester_on = tester_on;

  // ==========================================================================
  // Tester clock detector
  // ==========================================================================
  // The core sees the tester clock only through a register that toggles on
  // each of its rising edges. A tester period spans more than two core
  // cycles, so every edge shows as one change of the synchronized toggle.
  logic tester_rst_n;
  logic tester_toggle_r;
  logic tester_count;
  logic tester_count_r;
  logic tester_rise;

  wjr_rst_sync #(
    .STAGES(SYNC_STAGES)
  ) u_tester_rst_sync (
    .i_clk  (i_tester_clk),
    .i_rst_n(i_rst_n),
    .o_rst_n(tester_rst_n)
  );

  always_ff @(posedge i_tester_clk) begin
    if (!tester_rst_n) begin
      tester_toggle_r <= 1'b0;
    end else begin
      tester_toggle_r <= ~tester_toggle_r;
    end
  end

  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(1'b0)
  ) u_tester_sync (
    .i_clk  (i_core_clk),
    .i_rst_n(i_rst_n),
    .i_d    (tester_toggle_r),
    .o_q    (tester_count)
  );

  always_ff @(posedge i_core_clk) begin
    if (!i_rst_n) begin
      tester_count_r <= 1'b0;
    end else begin
      tester_count_r <= tester_count;
    end
  end

  assign tester_rise   = tester_count ^ tester_count_r;
  assign o_tester_rise = tester_rise;

  // ==========================================================================
  // Shift gate hold
  // ==========================================================================
  // A shift gate latch on the tester clock holds a low enable once it has
  // seen a rising edge after the enable fell. An edge seen with the guard
  // count reached happened at least one core cycle after the last open
  // cycle, allowing for the synchronizer.
  logic [GUARD_CNT_WIDTH-1:0] since_open_r;
  logic                       shift_closed_r;
  logic                       closing_edge;

  assign closing_edge = tester_rise & (since_open_r == GUARD_CNT_WIDTH'(OPEN_GUARD_CYCLES));

  always_ff @(posedge i_core_clk) begin
    if (!i_rst_n || i_shift_open) begin
      since_open_r   <= '0;
      shift_closed_r <= 1'b0;
    end else begin
      if (since_open_r != GUARD_CNT_WIDTH'(OPEN_GUARD_CYCLES)) begin
        since_open_r <= since_open_r + 1'b1;
      end
      if (closing_edge) begin
        shift_closed_r <= 1'b1;
      end
    end
  end

  assign o_tester_hold = ~shift_closed_r & ~closing_edge;

  // ==========================================================================
  // Lost clock
  // ==========================================================================
  // Lost stays set for the rest of the selection
  always_ff @(posedge i_core_clk) begin
    if (!i_rst_n || !i_tester_sel) begin
      quiet_r           <= '0;
      tester_lost_r     <= 1'b0;
      o_tester_clk_lost <= 1'b0;
    end else begin
      o_tester_clk_lost <= 1'b0;
      if (tester_rise) begin
        quiet_r <= '0;
      end else if (quiet_r != TESTER_CNT_WIDTH'(TESTER_CLOCK_LIMIT)) begin
        quiet_r <= quiet_r + 1'b1;
      end else if (!tester_lost_r) begin
        tester_lost_r     <= 1'b1;
        o_tester_clk_lost <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic check_off;

  wjr_assert_off u_assert_off (
    .i_clk  (i_core_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  // The tester branch is left as soon as the tester clock is lost
  a_lost_divider :
  assert property (@(posedge i_core_clk) disable iff (check_off) tester_lost_r |=> !mux_sel_r);
`endif

endmodule
