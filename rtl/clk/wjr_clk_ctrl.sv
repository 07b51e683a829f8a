// ============================================================================
// wjr_clk_ctrl.sv : Shift clock, OCCs, partition clocks and abort path
// ============================================================================

module wjr_clk_ctrl
  import wjr_lbist_pkg::*;
#(
  parameter bit TESTER_CLOCK = 1'b0
) (
  // Clocks and resets
  input  logic                                                i_core_clk,
  input  logic                                                i_core_rst_n,
  input  logic          [   NUM_DOMAINS-1:0]                  i_func_clk,
  input  logic          [   NUM_DOMAINS-1:0]                  i_func_rst_n,
  input  logic                                                i_tester_clk,
  input  logic                                                i_tester_sel,
  output logic                                                o_core_rst_n,
  output logic                                                o_clk_shift,
  output logic                                                o_shift_rst_n,
  // Core domain
  input  shift_div_e                                          i_shift_div,
  input  logic          [NUM_PARTITIONS-1:0]                  i_part_en,
  input  logic                                                i_clk_take,
  output logic                                                o_clk_taken,
  input  logic                                                i_abort,
  output logic                                                o_clk_released,
  output logic                                                o_func_reset,
  output logic          [  DOMAIN_WIDTH-1:0]                  o_func_reset_domain,
  output logic                                                o_take_late,
  output logic                                                o_return_late,
  output logic          [   NUM_DOMAINS-1:0]                  o_func_late_domains,
  output logic                                                o_tester_clk_lost,
  // Shift domain
  input  logic                                                i_advance,
  input  logic                                                i_scan_en,
  input  logic                                                i_capture_start,
  input  capture_prog_t                                       i_capture_prog,
  output logic                                                o_capture_done,
  // Partitions
  output logic          [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] o_part_clk,
  output logic          [NUM_PARTITIONS-1:0]                  o_scan_en,
  output logic          [NUM_PARTITIONS-1:0]                  o_test_mode
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned SETTLE_EDGES = 2;
  localparam int unsigned SETTLE_CNT_WIDTH = 2;
  localparam int unsigned FUNC_CLOCK_LIMIT = 512;
  localparam int unsigned LIMIT_CNT_WIDTH = $clog2(FUNC_CLOCK_LIMIT);
  localparam int unsigned TESTER_CLOCK_LIMIT = 12;
  localparam int unsigned TESTER_CNT_WIDTH = $clog2(TESTER_CLOCK_LIMIT + 1);
  localparam int unsigned OPEN_GUARD_CYCLES = 4;
  localparam int unsigned GUARD_CNT_WIDTH = $clog2(OPEN_GUARD_CYCLES + 1);

  typedef enum logic [2:0] {
    ST_RELEASE,
    ST_FUNC,
    ST_TAKE,
    ST_SETTLE,
    ST_SESSION,
    ST_ABORT,
    ST_DONE
  } state_e;

  // ==========================================================================
  // Resets
  // ==========================================================================
  logic                   core_pin_rst_n;
  logic                   shift_rst_n;
  logic                   clk_shift;
  logic                   div_clk;
  logic                   div_phase;
  logic [NUM_DOMAINS-1:0] func_rst_n;
  logic [NUM_DOMAINS-1:0] func_rst_core_n;

  wjr_reset_ctrl u_reset_ctrl (
    .i_core_clk       (i_core_clk),
    .i_core_rst_n     (i_core_rst_n),
    .i_shift_clk      (clk_shift),
    .i_shift_high     (div_phase),
    .i_func_clk       (i_func_clk),
    .i_func_rst_n     (i_func_rst_n),
    .o_core_pin_rst_n (core_pin_rst_n),
    .o_core_rst_n     (o_core_rst_n),
    .o_shift_rst_n    (shift_rst_n),
    .o_func_rst_n     (func_rst_n),
    .o_func_rst_core_n(func_rst_core_n)
  );

  assign o_shift_rst_n = shift_rst_n;

  // ==========================================================================
  // Shift clock
  // ==========================================================================
  logic stop_r;
  logic source_ok;
  logic in_session;
  logic mux_sel;
  logic tester_lost_r;
  logic tester_on;
  logic tester_rise;
  logic tester_hold;
  logic shift_open;

  wjr_shift_div u_shift_div (
    .i_clk       (i_core_clk),
    .i_rst_n     (core_pin_rst_n),
    .i_force_div2(~o_core_rst_n),
    .i_ratio     (i_shift_div),
    .i_stop      (stop_r),
    .o_clk       (div_clk),
    .o_phase     (div_phase)
  );

  // Camera build: the raw pin reset returns the mux to the divider without a
  // tester edge
  if (TESTER_CLOCK) begin : g_tester_mux
    logic                        mux_sel_r;
    logic                        div_active;
    logic                        tester_active;
    logic                        div_on;
    logic [TESTER_CNT_WIDTH-1:0] quiet_r;

    // Tester clock only from the take to the release or abort, so that the
    // clear step always runs on the divider. The selection changes only
    // after the previous switch has completed, except on a lost clock, whose
    // forced release needs no edge.
    logic                        switch_done;

    assign switch_done = mux_sel_r ? (tester_on & ~div_on) : (div_on & ~tester_on);

    always_ff @(posedge i_core_clk) begin
      if (!core_pin_rst_n || tester_lost_r) begin
        mux_sel_r <= 1'b0;
      end else if (switch_done) begin
        mux_sel_r <= i_tester_sel & in_session;
      end
    end

    // An abort leaves the tester branch through the glitch-free switch. Only
    // a lost tester clock forces it off, which needs no tester edge.
    wjr_clk_mux2 u_shift_mux (
      .i_clk0       (div_clk),
      .i_clk1       (i_tester_clk),
      .i_sel        (mux_sel_r),
      .i_arst_n     (i_core_rst_n),
      .i_force_off  (i_tester_sel & tester_lost_r),
      .o_clk        (clk_shift),
      .o_sel0_active(div_active),
      .o_sel1_active(tester_active)
    );

    wjr_sync_bit #(
      .WIDTH      (2),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(2'b00)
    ) u_active_sync (
      .i_clk  (i_core_clk),
      .i_rst_n(core_pin_rst_n),
      .i_d    ({tester_active, div_active}),
      .o_q    ({tester_on, div_on})
    );

    assign mux_sel   = mux_sel_r;
    assign source_ok = mux_sel_r ? tester_on : div_on & ~tester_on;

    // ------------------------------------------------------------------------
    // Tester clock detector
    // ------------------------------------------------------------------------
    // The core sees the tester clock only through a register that toggles on
    // each of its rising edges. A tester period spans more than two core
    // cycles, so every edge shows as one change of the synchronized toggle.
    logic tester_rst_n;
    logic tester_toggle_r;
    logic tester_count;
    logic tester_count_r;

    wjr_rst_sync #(
      .STAGES(SYNC_STAGES)
    ) u_tester_rst_sync (
      .i_clk  (i_tester_clk),
      .i_rst_n(core_pin_rst_n),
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
      .i_rst_n(core_pin_rst_n),
      .i_d    (tester_toggle_r),
      .o_q    (tester_count)
    );

    always_ff @(posedge i_core_clk) begin
      if (!core_pin_rst_n) begin
        tester_count_r <= 1'b0;
      end else begin
        tester_count_r <= tester_count;
      end
    end

    assign tester_rise = tester_count ^ tester_count_r;

    // A shift gate latch on the tester clock holds a low enable once it has
    // seen a rising edge after the enable fell. An edge seen with the guard
    // count reached happened at least one core cycle after the last open
    // cycle, allowing for the synchronizer.
    logic [GUARD_CNT_WIDTH-1:0] since_open_r;
    logic                       shift_closed_r;
    logic                       closing_edge;

    assign closing_edge = tester_rise & (since_open_r == GUARD_CNT_WIDTH'(OPEN_GUARD_CYCLES));

    always_ff @(posedge i_core_clk) begin
      if (!core_pin_rst_n || shift_open) begin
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

    assign tester_hold = ~shift_closed_r & ~closing_edge;

    // Lost stays set for the rest of the selection
    always_ff @(posedge i_core_clk) begin
      if (!core_pin_rst_n || !i_tester_sel) begin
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
  end else begin : g_divider_only
    // The tester ports exist in both builds and have no load here
    /* verilator lint_off UNUSEDSIGNAL */
    logic tester_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign tester_unused     = i_tester_clk ^ i_tester_sel;
    assign clk_shift         = div_clk;
    assign mux_sel           = 1'b0;
    assign source_ok         = 1'b1;
    assign tester_on         = 1'b0;
    assign tester_rise       = 1'b0;
    assign tester_lost_r     = 1'b0;
    assign tester_hold       = 1'b0;
    assign o_tester_clk_lost = 1'b0;
  end

  assign o_clk_shift = clk_shift;

  // ==========================================================================
  // Hand-over and abort sequencing
  // ==========================================================================
  state_e                        state_r;
  state_e                        state_nxt;
  logic                          take_r;
  logic                          take_nxt;
  logic                          session_r;
  logic                          session_nxt;
  logic                          stop_nxt;
  logic   [SETTLE_CNT_WIDTH-1:0] settle_r;
  logic   [SETTLE_CNT_WIDTH-1:0] settle_nxt;
  logic                          div_prev_r;
  logic                          div_rise;
  logic                          settle_tick;
  logic   [     NUM_DOMAINS-1:0] shift_ready;
  logic   [     NUM_DOMAINS-1:0] ready_core;
  logic   [     NUM_DOMAINS-1:0] late_r;
  logic                          all_ready;
  logic                          all_func;
  logic   [ LIMIT_CNT_WIDTH-1:0] limit_cnt_r;
  logic                          limit_hit;
  logic                          take_wait;
  logic                          return_wait;
  logic                          phase_change;
  logic                          take_late_r;
  logic                          return_late;
  logic   [     NUM_DOMAINS-1:0] late_domains_r;

  // Left without reset: the core must always see the live branch state of
  // every OCC, also while a reset is still propagating through it.
  wjr_sync_bit #(
    .WIDTH      (NUM_DOMAINS),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE('0)
  ) u_ready_sync (
    .i_clk  (i_core_clk),
    .i_rst_n(1'b1),
    .i_d    (shift_ready),
    .o_q    (ready_core)
  );

  // A domain that missed a return is left out until it is seen functional
  assign all_ready = &(ready_core & ~late_r);
  assign all_func = ~|(ready_core & ~late_r);
  assign in_session = (state_r == ST_TAKE) || (state_r == ST_SETTLE) || (state_r == ST_SESSION);
  assign div_rise = div_phase & ~div_prev_r;
  assign settle_tick = source_ok & (tester_on ? tester_rise : div_rise);

  // Stopped functional clock limits
  assign take_wait = (state_r == ST_TAKE) || (state_r == ST_SETTLE);
  assign return_wait = ((state_r == ST_RELEASE) || (state_r == ST_ABORT)) && !all_func;
  assign limit_hit = (limit_cnt_r == LIMIT_CNT_WIDTH'(FUNC_CLOCK_LIMIT - 1));
  assign return_late = return_wait & limit_hit;

  // The hand-over counts as one phase from the take to the session
  assign phase_change = (state_nxt != state_r) && !((state_r == ST_TAKE) && (state_nxt == ST_SETTLE));

  always_comb begin
    state_nxt   = state_r;
    take_nxt    = take_r;
    session_nxt = session_r;
    stop_nxt    = stop_r;
    settle_nxt  = settle_r;

    if (in_session && i_abort) begin
      // Fast path
      state_nxt   = ST_ABORT;
      take_nxt    = 1'b0;
      session_nxt = 1'b0;
      stop_nxt    = 1'b1;
    end else if (in_session && !i_clk_take) begin
      state_nxt   = ST_RELEASE;
      take_nxt    = 1'b0;
      session_nxt = 1'b0;
    end else begin
      case (state_r)
        ST_RELEASE: begin
          if (all_func || return_late) begin
            state_nxt = ST_FUNC;
          end
        end
        ST_FUNC: begin
          if (i_clk_take && !i_abort) begin
            state_nxt = ST_TAKE;
            take_nxt  = 1'b1;
          end
        end
        ST_TAKE: begin
          if (all_ready) begin
            state_nxt  = ST_SETTLE;
            settle_nxt = '0;
          end
        end
        ST_SETTLE: begin
          // One whole shift period with both branches off
          if (settle_tick) begin
            settle_nxt = settle_r + 1'b1;
            if (settle_r == SETTLE_CNT_WIDTH'(SETTLE_EDGES - 1)) begin
              state_nxt   = ST_SESSION;
              session_nxt = 1'b1;
            end
          end
        end
        ST_ABORT: begin
          if (all_func || return_late) begin
            state_nxt = ST_DONE;
            stop_nxt  = 1'b0;
          end
        end
        ST_DONE: begin
          // An aborted take must be withdrawn before the next one
          if (!i_clk_take) begin
            state_nxt = ST_FUNC;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_core_clk) begin
    if (!core_pin_rst_n) begin
      state_r   <= ST_RELEASE;
      take_r    <= 1'b0;
      session_r <= 1'b0;
      stop_r    <= 1'b0;
      settle_r  <= '0;
    end else begin
      state_r   <= state_nxt;
      take_r    <= take_nxt;
      session_r <= session_nxt;
      stop_r    <= stop_nxt;
      settle_r  <= settle_nxt;
    end
  end

  // Edge detector of the divided clock
  always_ff @(posedge i_core_clk) begin
    div_prev_r <= div_phase;
  end

  // Limit counter, restarted by every change of phase. The hand-over is
  // reported once and then waits for the abort.
  always_ff @(posedge i_core_clk) begin
    if (!core_pin_rst_n) begin
      limit_cnt_r    <= '0;
      take_late_r    <= 1'b0;
      late_r         <= '0;
      late_domains_r <= '0;
    end else begin
      if (phase_change) begin
        limit_cnt_r <= '0;
      end else if ((take_wait || return_wait) && !limit_hit) begin
        limit_cnt_r <= limit_cnt_r + 1'b1;
      end

      take_late_r <= take_wait && !phase_change
                  && (limit_cnt_r == LIMIT_CNT_WIDTH'(FUNC_CLOCK_LIMIT - 2));

      if (state_r == ST_FUNC && state_nxt == ST_TAKE) begin
        late_domains_r <= '0;
      end else if (take_wait && limit_hit) begin
        late_domains_r <= ~(ready_core & ~late_r);
      end else if (return_late) begin
        late_domains_r <= ready_core & ~late_r;
      end

      // A late domain rejoins once its OCC is seen on the functional branch
      late_r <= ready_core & (late_r | {NUM_DOMAINS{return_late}});
    end
  end

  assign o_clk_taken         = session_r;
  assign o_clk_released      = ((state_r == ST_FUNC) || (state_r == ST_DONE)) && source_ok;
  assign o_take_late         = take_late_r;
  assign o_return_late       = return_late;
  assign o_func_late_domains = late_domains_r;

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
  logic                   shift_hold;
  logic [NUM_DOMAINS-1:0] shift_en;
  logic [NUM_DOMAINS-1:0] shift_busy_r;

  assign shift_open = i_advance & session_r;
  assign shift_en   = {NUM_DOMAINS{shift_open}} & ready_core & ~late_r;
  assign shift_hold = tester_on ? tester_hold : div_phase;

  always_ff @(posedge i_core_clk) begin
    shift_busy_r <= shift_en | (shift_busy_r & {NUM_DOMAINS{shift_hold}});
  end

  // ==========================================================================
  // Capture chain routing
  // ==========================================================================
  // The slot order is a static register, so the routing below is a
  // quasi-static select ahead of each domain's start synchronizer.
  logic [NUM_CAPTURE_SLOTS-1:0][   DOMAIN_WIDTH-1:0] slot_prev_domain;
  logic [      NUM_DOMAINS-1:0]                      domain_used;
  logic [      NUM_DOMAINS-1:0]                      domain_first;
  logic [      NUM_DOMAINS-1:0][   DOMAIN_WIDTH-1:0] domain_prev;
  logic [      NUM_DOMAINS-1:0][PULSE_CNT_WIDTH-1:0] domain_pulses_m1;
  logic [      NUM_DOMAINS-1:0]                      domain_start;
  logic [      NUM_DOMAINS-1:0]                      domain_done;
  logic                                              last_valid;
  logic [     DOMAIN_WIDTH-1:0]                      last_domain;
  logic                                              last_done;

  always_comb begin
    slot_prev_domain[0] = '0;
    for (int s = 1; s < NUM_CAPTURE_SLOTS; s++) begin
      slot_prev_domain[s] = i_capture_prog[s-1].domain;
    end
  end

  // Lowest enabled slot of each domain
  always_comb begin
    domain_used      = '0;
    domain_first     = '0;
    domain_prev      = '0;
    domain_pulses_m1 = '0;
    for (int s = NUM_CAPTURE_SLOTS - 1; s >= 0; s--) begin
      if (i_capture_prog[s].enable) begin
        domain_used[i_capture_prog[s].domain]      = 1'b1;
        domain_first[i_capture_prog[s].domain]     = (s == 0);
        domain_prev[i_capture_prog[s].domain]      = slot_prev_domain[s];
        domain_pulses_m1[i_capture_prog[s].domain] = i_capture_prog[s].pulses_m1;
      end
    end
  end

  // Highest enabled slot
  always_comb begin
    last_valid  = 1'b0;
    last_domain = '0;
    for (int s = 0; s < NUM_CAPTURE_SLOTS; s++) begin
      if (i_capture_prog[s].enable) begin
        last_valid  = 1'b1;
        last_domain = i_capture_prog[s].domain;
      end
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_start
    assign domain_start[d] = domain_used[d]
                           & (domain_first[d] ? i_capture_start : domain_done[domain_prev[d]]);
  end

  assign last_done = last_valid & domain_done[last_domain];

  // ==========================================================================
  // OCCs
  // ==========================================================================
  logic [NUM_DOMAINS-1:0][NUM_PARTITIONS-1:0] occ_part_clk;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_occ
    wjr_occ u_occ (
      .i_core_rst_n (core_pin_rst_n),
      .i_func_clk   (i_func_clk[d]),
      .i_func_rst_n (func_rst_n[d]),
      .i_shift_clk  (clk_shift),
      .i_shift_en   (shift_en[d]),
      .i_take       (take_r & ~late_r[d]),
      .i_shift_busy (shift_busy_r[d]),
      .i_start      (domain_start[d]),
      .i_pulses_m1  (domain_pulses_m1[d]),
      .i_part_en    (i_part_en),
      .o_done       (domain_done[d]),
      .o_shift_ready(shift_ready[d]),
      .o_part_clk   (occ_part_clk[d])
    );

    for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
      assign o_part_clk[p][d] = occ_part_clk[d][p];
    end
  end

  // ==========================================================================
  // Shift domain
  // ==========================================================================
  logic scan_en_r;
  logic start_seen_r;
  logic capture_pending_r;
  logic done_sync;
  logic done_seen_r;
  logic done_pulse;

  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(1'b0)
  ) u_done_sync (
    .i_clk  (clk_shift),
    .i_rst_n(shift_rst_n),
    .i_d    (last_done),
    .o_q    (done_sync)
  );

  assign done_pulse = done_sync ^ done_seen_r;

  // A done that arrives with no capture outstanding is dropped. It can only
  // come from a program change between sessions.
  always_ff @(posedge clk_shift) begin
    if (!shift_rst_n) begin
      scan_en_r         <= 1'b0;
      start_seen_r      <= i_capture_start;
      done_seen_r       <= 1'b0;
      capture_pending_r <= 1'b0;
    end else begin
      scan_en_r    <= i_scan_en;
      start_seen_r <= i_capture_start;
      done_seen_r  <= done_sync;
      if (!session_r || done_pulse) begin
        capture_pending_r <= 1'b0;
      end else if (i_capture_start != start_seen_r) begin
        capture_pending_r <= 1'b1;
      end
    end
  end

  assign o_capture_done = done_pulse & capture_pending_r;

  // ==========================================================================
  // Partition outputs
  // ==========================================================================
  logic [NUM_PARTITIONS-1:0] test_mode_r;

  always_ff @(posedge i_core_clk) begin
    if (!core_pin_rst_n) begin
      test_mode_r <= '0;
    end else begin
      test_mode_r <= {NUM_PARTITIONS{session_nxt}} & i_part_en;
    end
  end

  assign o_test_mode = test_mode_r;
  assign o_scan_en   = {NUM_PARTITIONS{scan_en_r & session_r}} & i_part_en;

  // ==========================================================================
  // Functional reset report
  // ==========================================================================
  logic                    func_reset_r;
  logic                    func_reset_seen_r;
  logic [DOMAIN_WIDTH-1:0] func_reset_domain_r;
  logic [ NUM_DOMAINS-1:0] func_reset_req;
  logic [DOMAIN_WIDTH-1:0] func_reset_first;

  assign func_reset_req = ~func_rst_core_n;

  always_comb begin
    func_reset_first = '0;
    for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
      if (func_reset_req[d]) begin
        func_reset_first = DOMAIN_WIDTH'(d);
      end
    end
  end

  // One report per session, from the lowest domain in reset
  always_ff @(posedge i_core_clk) begin
    if (!core_pin_rst_n) begin
      func_reset_r        <= 1'b0;
      func_reset_seen_r   <= 1'b0;
      func_reset_domain_r <= '0;
    end else begin
      func_reset_r <= 1'b0;
      if (state_r == ST_FUNC) begin
        func_reset_seen_r <= 1'b0;
      end else if (in_session && |func_reset_req && !func_reset_seen_r) begin
        func_reset_r        <= 1'b1;
        func_reset_seen_r   <= 1'b1;
        func_reset_domain_r <= func_reset_first;
      end
    end
  end

  assign o_func_reset        = func_reset_r;
  assign o_func_reset_domain = func_reset_domain_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic in_abort;
  logic was_abort_r;
  logic check_off;
  bit   reset_seen;

  assign in_abort  = (state_r == ST_ABORT);
  assign check_off = !core_pin_rst_n || !reset_seen;

  always_ff @(posedge i_core_clk) begin
    was_abort_r <= in_abort;
  end

  // Checked once the core has been reset, not on power-up values
  initial reset_seen = 1'b0;

  always @(posedge i_core_clk) begin
    if (!core_pin_rst_n) reset_seen <= 1'b1;
  end

  // Session flop clears at the edge that sees the abort
  a_abort_session :
  assert property (@(posedge i_core_clk) disable iff (check_off)
    i_abort && in_session |=> !session_r && stop_r);

  // Divider low one edge later and held until every OCC is back
  a_abort_divider :
  assert property (@(posedge i_core_clk) disable iff (check_off)
    i_abort && in_session |-> ##2 !div_clk);

  a_abort_stopped :
  assert property (@(posedge i_core_clk) disable iff (check_off)
    in_abort && was_abort_r |-> !div_clk);

  // Every OCC is back on its functional branch, as the core sees it, or
  // reported late within FUNC_CLOCK_LIMIT core cycles of an abort. The bound
  // of 64 cycles for running clocks is measured by the testbench.
  a_abort_bound :
  assert property (@(posedge i_core_clk) disable iff (check_off)
    in_abort && !was_abort_r |-> ##[1:FUNC_CLOCK_LIMIT] !in_abort);

  // A late domain never has its shift gate enabled
  a_late_shift_closed :
  assert property (@(posedge i_core_clk) disable iff (check_off) (shift_busy_r & late_r) == '0);

  // The tester branch is left as soon as the tester clock is lost
  a_lost_divider :
  assert property (@(posedge i_core_clk) disable iff (check_off) tester_lost_r |=> !mux_sel);

  // The session never runs with a functional branch open
  a_session_ready :
  assert property (@(posedge i_core_clk) disable iff (check_off) session_r |-> all_ready);
`endif

endmodule
