// ============================================================================
// wjr_clk_handover.sv : Clock hand-over, return and abort sequencing
// ============================================================================

module wjr_clk_handover
  import wjr_lbist_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  // Session control
  input  logic                    i_clk_take,
  input  logic                    i_abort,
  output logic                    o_clk_taken,
  output logic                    o_clk_released,
  output logic                    o_take_late,
  output logic                    o_return_late,
  output logic [ NUM_DOMAINS-1:0] o_func_late_domains,
  output logic                    o_func_reset,
  output logic [DOMAIN_WIDTH-1:0] o_func_reset_domain,
  // Shift clock source
  input  logic                    i_source_ok,
  input  logic                    i_div_phase,
  input  logic                    i_tester_on,
  input  logic                    i_tester_rise,
  output logic                    o_stop,
  // OCCs
  input  logic [ NUM_DOMAINS-1:0] i_shift_ready,
  input  logic [ NUM_DOMAINS-1:0] i_func_rst_core_n,
  output logic [ NUM_DOMAINS-1:0] o_take,
  output logic [ NUM_DOMAINS-1:0] o_ready,
  output logic [ NUM_DOMAINS-1:0] o_late,
  // Session state
  output logic                    o_in_session,
  output logic                    o_session,
  output logic                    o_session_nxt
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned SETTLE_EDGES = 2;
  localparam int unsigned SETTLE_CNT_WIDTH = 2;
  localparam int unsigned FUNC_CLOCK_LIMIT = 512;
  localparam int unsigned LIMIT_CNT_WIDTH = $clog2(FUNC_CLOCK_LIMIT);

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
  // Ready synchronizer
  // ==========================================================================
  logic [NUM_DOMAINS-1:0] ready_core;

  // Left without reset: the core must always see the live branch state of
  // every OCC, also while a reset is still propagating through it.
  wjr_sync_bit #(
    .WIDTH      (NUM_DOMAINS),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE('0)
  ) u_ready_sync (
    .i_clk  (i_clk),
    .i_rst_n(1'b1),
    .i_d    (i_shift_ready),
    .o_q    (ready_core)
  );

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  state_e                        state_r;
  state_e                        state_nxt;
  logic                          take_r;
  logic                          take_nxt;
  logic                          session_r;
  logic                          session_nxt;
  logic                          stop_r;
  logic                          stop_nxt;
  logic   [SETTLE_CNT_WIDTH-1:0] settle_r;
  logic   [SETTLE_CNT_WIDTH-1:0] settle_nxt;
  logic                          div_prev_r;
  logic                          div_rise;
  logic                          settle_tick;
  logic   [     NUM_DOMAINS-1:0] late_r;
  logic   [     NUM_DOMAINS-1:0] owed_r;
  logic                          all_ready;
  logic                          all_func;
  logic                          returned;
  logic                          in_session;
  logic   [ LIMIT_CNT_WIDTH-1:0] limit_cnt_r;
  logic                          limit_hit;
  logic                          take_wait;
  logic                          return_wait;
  logic                          return_expire;
  logic                          return_late;
  logic                          phase_change;
  logic                          take_late_r;
  logic   [     NUM_DOMAINS-1:0] late_domains_r;

  // A domain that missed a return is left out until it is seen functional
  assign all_ready = &(ready_core & ~late_r);
  assign all_func = ~|(ready_core & ~late_r);
  assign in_session = (state_r == ST_TAKE) || (state_r == ST_SETTLE) || (state_r == ST_SESSION);
  assign div_rise = i_div_phase & ~div_prev_r;
  assign settle_tick = i_source_ok & (i_tester_on ? i_tester_rise : div_rise);

  // A withdrawn take is complete once every OCC that was sent it has shown
  // ready and dropped it again. Before that a slow OCC may still hold the old
  // take in its synchronizer and would answer a new take with a stale ready.
  assign returned = all_func & ~|owed_r;

  // Stopped functional clock limits. An OCC that never showed ready within
  // the limit missed a take that was shorter than its clock period, so only
  // a domain still off its functional branch is reported late.
  assign take_wait = (state_r == ST_TAKE) || (state_r == ST_SETTLE);
  assign return_wait = ((state_r == ST_RELEASE) || (state_r == ST_ABORT)) && !returned;
  assign limit_hit = (limit_cnt_r == LIMIT_CNT_WIDTH'(FUNC_CLOCK_LIMIT - 1));
  assign return_expire = return_wait & limit_hit;
  assign return_late = return_expire & ~all_func;

  // The hand-over counts as one phase from the take to the session
  assign phase_change  = (state_nxt != state_r) && !((state_r == ST_TAKE) && (state_nxt == ST_SETTLE));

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
          if (returned || return_expire) begin
            state_nxt = ST_FUNC;
          end
        end
        ST_FUNC: begin
          if (i_clk_take && !i_abort && returned) begin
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
          if (returned || return_expire) begin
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
  always_ff @(posedge i_clk) begin
    div_prev_r <= i_div_phase;
  end

  // ==========================================================================
  // Take handshake and limits
  // ==========================================================================
  // Limit counter, restarted by every change of phase. The hand-over is
  // reported once and then waits for the abort.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_cnt_r    <= '0;
      take_late_r    <= 1'b0;
      late_r         <= '0;
      owed_r         <= '0;
      late_domains_r <= '0;
    end else begin
      if (phase_change) begin
        limit_cnt_r <= '0;
      end else if ((take_wait || return_wait) && !limit_hit) begin
        limit_cnt_r <= limit_cnt_r + 1'b1;
      end

      take_late_r <= take_wait && !phase_change
                  && (limit_cnt_r == LIMIT_CNT_WIDTH'(FUNC_CLOCK_LIMIT - 2));

      // Owed from the take until the OCC is seen ready
      if (state_r == ST_FUNC && state_nxt == ST_TAKE) begin
        owed_r <= ~late_r;
      end else if (return_expire) begin
        owed_r <= '0;
      end else begin
        owed_r <= owed_r & ~ready_core;
      end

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
  assign o_clk_released      = ((state_r == ST_FUNC) || (state_r == ST_DONE)) && i_source_ok;
  assign o_take_late         = take_late_r;
  assign o_return_late       = return_late;
  assign o_func_late_domains = late_domains_r;
  assign o_stop              = stop_r;
  assign o_take              = {NUM_DOMAINS{take_r}} & ~late_r;
  assign o_ready             = ready_core;
  assign o_late              = late_r;
  assign o_in_session        = in_session;
  assign o_session           = session_r;
  assign o_session_nxt       = session_nxt;

  // ==========================================================================
  // Functional reset report
  // ==========================================================================
  logic                    func_reset_r;
  logic                    func_reset_seen_r;
  logic [DOMAIN_WIDTH-1:0] func_reset_domain_r;
  logic [ NUM_DOMAINS-1:0] func_reset_req;
  logic [DOMAIN_WIDTH-1:0] func_reset_first;

  assign func_reset_req = ~i_func_rst_core_n;

  always_comb begin
    func_reset_first = '0;
    for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
      if (func_reset_req[d]) begin
        func_reset_first = DOMAIN_WIDTH'(d);
      end
    end
  end

  // One report per session, from the lowest domain in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
  assign check_off = !i_rst_n || !reset_seen;

  always_ff @(posedge i_clk) begin
    was_abort_r <= in_abort;
  end

  // Checked once the core has been reset, not on power-up values
  initial reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
  end

  // Session flop clears at the edge that sees the abort
  a_abort_session :
  assert property (@(posedge i_clk) disable iff (check_off)
    i_abort && in_session |=> !session_r && stop_r);

  // Every OCC is back on its functional branch, as the core sees it, or
  // reported late within FUNC_CLOCK_LIMIT core cycles of an abort. The bound
  // of 64 cycles for running clocks is measured by the testbench.
  a_abort_bound :
  assert property (@(posedge i_clk) disable iff (check_off)
    in_abort && !was_abort_r |-> ##[1:FUNC_CLOCK_LIMIT] !in_abort);

  // A new take only after every earlier one has been answered and dropped
  a_take_four_phase :
  assert property (@(posedge i_clk) disable iff (check_off) $rose(
      take_r
  ) |-> $past(
      owed_r
  ) == '0 && $past(
      ready_core & ~late_r
  ) == '0);

  // Released only with every take answered or timed out
  a_released_owed :
  assert property (@(posedge i_clk) disable iff (check_off)
    (state_r == ST_FUNC) || (state_r == ST_DONE) |-> owed_r == '0);

  // The session never runs with a functional branch open
  a_session_ready :
  assert property (@(posedge i_clk) disable iff (check_off) session_r |-> all_ready);
`endif

endmodule
