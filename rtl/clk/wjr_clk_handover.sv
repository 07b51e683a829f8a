// ============================================================================
// wjr_clk_handover.sv : Clock hand-over, return and abort sequencing
// ============================================================================

module wjr_clk_handover
  import wjr_lbist_pkg::*;
#(
  parameter int unsigned TAKE_CODE_WIDTH = 2
) (
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  // Session control
  input  logic                                         i_clk_take,
  input  logic                                         i_abort,
  output logic                                         o_clk_taken,
  output logic                                         o_clk_released,
  output logic                                         o_take_late,
  output logic                                         o_return_late,
  output logic [ NUM_DOMAINS-1:0]                      o_func_late_domains,
  output logic                                         o_func_reset,
  output logic [DOMAIN_WIDTH-1:0]                      o_func_reset_domain,
  // Shift clock source
  input  logic                                         i_source_ok,
  input  logic                                         i_div_phase,
  input  logic                                         i_tester_on,
  input  logic                                         i_tester_rise,
  output logic                                         o_stop,
  // OCCs
  input  logic [ NUM_DOMAINS-1:0]                      i_shift_ready,
  input  logic [ NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] i_take_echo,
  input  logic [ NUM_DOMAINS-1:0]                      i_heartbeat,
  input  logic [ NUM_DOMAINS-1:0]                      i_func_rst_core_n,
  output logic [ NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] o_take_code,
  output logic [ NUM_DOMAINS-1:0]                      o_ready,
  output logic [ NUM_DOMAINS-1:0]                      o_late,
  // Session state
  output logic                                         o_in_session,
  output logic                                         o_session,
  output logic                                         o_session_nxt
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned SETTLE_EDGES = 2;
  localparam int unsigned SETTLE_CNT_WIDTH = 2;
  localparam int unsigned FUNC_CLOCK_LIMIT = 512;
  localparam int unsigned LIMIT_CNT_WIDTH = $clog2(FUNC_CLOCK_LIMIT);
  localparam int unsigned HEARTBEAT_COUNT = 7;
  localparam int unsigned HEARTBEAT_CNT_WIDTH = $clog2(HEARTBEAT_COUNT + 1);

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
  // Answers of the OCCs
  // ==========================================================================
  logic [NUM_DOMAINS-1:0]                      ready_core;
  logic [NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] echo_core;

  // Left without reset: the core must always see the live branch state of
  // every OCC, also while a reset is still propagating through it.
  wjr_sync_bit #(
    .WIDTH      (NUM_DOMAINS * (TAKE_CODE_WIDTH + 1)),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE('0)
  ) u_ready_sync (
    .i_clk  (i_clk),
    .i_rst_n(1'b1),
    .i_d    ({i_take_echo, i_shift_ready}),
    .o_q    ({echo_core, ready_core})
  );

  // ==========================================================================
  // Heartbeat counts
  // ==========================================================================
  // Changes of each OCC's heartbeat since the core reset, held at
  // HEARTBEAT_COUNT. The first change may only be the synchronizer leaving
  // its reset value. Five more made by the OCC after the reset end no
  // earlier than its seventh functional edge, by which every stage from the
  // take code to the echo holds a count sent after the reset. The seventh
  // change is one of margin.
  logic [NUM_DOMAINS-1:0]                          heartbeat_core;
  logic [NUM_DOMAINS-1:0]                          heartbeat_prev_r;
  logic [NUM_DOMAINS-1:0][HEARTBEAT_CNT_WIDTH-1:0] heartbeat_cnt_r;
  logic [NUM_DOMAINS-1:0]                          heartbeat_done;

  wjr_sync_bit #(
    .WIDTH      (NUM_DOMAINS),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE('0)
  ) u_heartbeat_sync (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (i_heartbeat),
    .o_q    (heartbeat_core)
  );

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_heartbeat
    assign heartbeat_done[d] = (heartbeat_cnt_r[d] == HEARTBEAT_CNT_WIDTH'(HEARTBEAT_COUNT));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        heartbeat_prev_r[d] <= 1'b0;
        heartbeat_cnt_r[d]  <= '0;
      end else begin
        heartbeat_prev_r[d] <= heartbeat_core[d];
        if ((heartbeat_core[d] != heartbeat_prev_r[d]) && !heartbeat_done[d]) begin
          heartbeat_cnt_r[d] <= heartbeat_cnt_r[d] + 1'b1;
        end
      end
    end
  end

  function automatic logic [NUM_DOMAINS-1:0] take_parity(
      input logic [NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] code);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      take_parity[d] = ^code[d];
    end
  endfunction

  function automatic logic [NUM_DOMAINS-1:0] take_caught(
      input logic [NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] echo,
      input logic [NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] code);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      take_caught[d] = (echo[d] == code[d]);
    end
  endfunction

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  state_e                                             state_r;
  state_e                                             state_nxt;
  logic                                               take_step;
  logic                                               drop_step;
  logic                                               session_r;
  logic                                               session_nxt;
  logic                                               stop_r;
  logic                                               stop_nxt;
  logic   [SETTLE_CNT_WIDTH-1:0]                      settle_r;
  logic   [SETTLE_CNT_WIDTH-1:0]                      settle_nxt;
  logic                                               div_prev_r;
  logic                                               div_rise;
  logic                                               settle_tick;
  logic   [     NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] code_r;
  logic   [     NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] code_nxt;
  logic   [     NUM_DOMAINS-1:0]                      code_take;
  logic   [     NUM_DOMAINS-1:0]                      late_r;
  logic   [     NUM_DOMAINS-1:0]                      caught;
  logic   [     NUM_DOMAINS-1:0]                      ready_ok;
  logic   [     NUM_DOMAINS-1:0]                      func_ok;
  logic                                               all_ready;
  logic                                               all_func;
  logic                                               in_session;
  logic   [ LIMIT_CNT_WIDTH-1:0]                      limit_cnt_r;
  logic                                               limit_hit;
  logic                                               take_wait;
  logic                                               return_wait;
  logic                                               return_late;
  logic                                               phase_change;
  logic                                               take_late_r;
  logic   [     NUM_DOMAINS-1:0]                      late_domains_r;

  // An answer counts only when the OCC's echo shows the take state that the
  // core holds now. A ready that answers a withdrawn take, or a functional
  // branch that still has a newer take in flight, never passes. After a core
  // reset the echo counts only once the heartbeat count is reached, because
  // a take code sent before the reset can still be on its way to the echo.
  // A domain that missed a return is left out until it is seen functional
  // again.
  assign caught = take_caught(echo_core, code_r) & heartbeat_done;
  assign ready_ok = caught & ready_core;
  assign func_ok = caught & ~ready_core;
  assign all_ready = &(ready_ok & ~late_r);
  assign all_func = &(func_ok | late_r);
  assign in_session = (state_r == ST_TAKE) || (state_r == ST_SETTLE) || (state_r == ST_SESSION);
  assign div_rise = i_div_phase & ~div_prev_r;
  assign settle_tick = i_source_ok & (i_tester_on ? i_tester_rise : div_rise);

  // Stopped functional clock limits
  assign take_wait = (state_r == ST_TAKE) || (state_r == ST_SETTLE);
  assign return_wait = ((state_r == ST_RELEASE) || (state_r == ST_ABORT)) && !all_func;
  assign limit_hit = (limit_cnt_r == LIMIT_CNT_WIDTH'(FUNC_CLOCK_LIMIT - 1));
  assign return_late = return_wait & limit_hit;

  // The hand-over counts as one phase from the take to the session
  assign phase_change = (state_nxt != state_r) && !((state_r == ST_TAKE) && (state_nxt == ST_SETTLE));

  always_comb begin
    state_nxt   = state_r;
    take_step   = 1'b0;
    drop_step   = 1'b0;
    session_nxt = session_r;
    stop_nxt    = stop_r;
    settle_nxt  = settle_r;

    if (in_session && i_abort) begin
      // Fast path
      state_nxt   = ST_ABORT;
      drop_step   = 1'b1;
      session_nxt = 1'b0;
      stop_nxt    = 1'b1;
    end else if (in_session && !i_clk_take) begin
      state_nxt   = ST_RELEASE;
      drop_step   = 1'b1;
      session_nxt = 1'b0;
    end else begin
      case (state_r)
        ST_RELEASE: begin
          if (all_func || return_late) begin
            state_nxt = ST_FUNC;
          end
        end
        ST_FUNC: begin
          if (i_clk_take && !i_abort && all_func) begin
            state_nxt = ST_TAKE;
            take_step = 1'b1;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_RELEASE;
      session_r <= 1'b0;
      stop_r    <= 1'b0;
      settle_r  <= '0;
    end else begin
      state_r   <= state_nxt;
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
  // Take codes
  // ==========================================================================
  // Each OCC gets a two-bit Gray count that steps once for every take and
  // once for every withdrawal, so its parity is the take request and every
  // step changes one bit. A take steps only domains that are not late, and
  // only once every OCC has caught up with the last withdrawal, so an OCC
  // never lags by more than two steps and its echo is never taken for an
  // older one.
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      code_take[d] = take_step && !late_r[d] && !(^code_r[d]);
      code_nxt[d]  = code_r[d];
      if (code_take[d] || (drop_step && (^code_r[d]))) begin
        code_nxt[d] = {code_r[d][0], ~code_r[d][1]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
    end else begin
      code_r <= code_nxt;
    end
  end

  // ==========================================================================
  // Limits
  // ==========================================================================
  // Limit counter, restarted by every change of phase. The hand-over is
  // reported once and then waits for the abort.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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

      if (take_step) begin
        late_domains_r <= '0;
      end else if (take_wait && limit_hit) begin
        late_domains_r <= ~(ready_ok & ~late_r);
      end else if (return_late) begin
        late_domains_r <= ~func_ok & ~late_r;
      end

      // A domain that missed the hand-over or the return is late, and it
      // rejoins once its OCC is seen caught up and functional
      if (take_wait && limit_hit) begin
        late_r <= late_r | ~ready_ok;
      end else begin
        late_r <= ~func_ok & (late_r | {NUM_DOMAINS{return_late}});
      end
    end
  end

  assign o_clk_taken         = session_r;
  assign o_clk_released      = ((state_r == ST_FUNC) || (state_r == ST_DONE)) && i_source_ok;
  assign o_take_late         = take_late_r;
  assign o_return_late       = return_late;
  assign o_func_late_domains = late_domains_r;
  assign o_stop              = stop_r;
  assign o_take_code         = code_r;
  assign o_ready             = ready_ok;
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

  wjr_assert_off u_assert_off (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  assign in_abort = (state_r == ST_ABORT);

  always_ff @(posedge i_clk) begin
    was_abort_r <= in_abort;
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

  // A take steps only OCCs that have caught up and are functional
  a_take_caught_up :
  assert property (@(posedge i_clk) disable iff (check_off) take_step |-> all_func);

  // Released only with every OCC caught up and functional, or late
  a_released_caught_up :
  assert property (@(posedge i_clk) disable iff (check_off)
    (state_r == ST_FUNC) || (state_r == ST_DONE) |-> all_func);

  // A late domain holds a take only in the hand-over that made it late
  a_late_no_take :
  assert property (@(posedge i_clk) disable iff (check_off) (late_r & take_parity(
      code_r
  )) != '0 |-> take_wait);

  // The session never runs with a functional branch open
  a_session_ready :
  assert property (@(posedge i_clk) disable iff (check_off) session_r |-> all_ready);

  // A take never steps a domain whose heartbeat count is short
  a_take_heartbeat :
  assert property (@(posedge i_clk) disable iff (check_off) (code_take & ~heartbeat_done) == '0);
`endif

  // One-expression form of a_take_heartbeat for SymbiYosys. It holds in every
  // state, so it needs no reset qualifier.
`ifdef FORMAL
  always_comb begin
    a_take_heartbeat_formal : assert ((code_take & ~heartbeat_done) == '0);
  end
`endif

endmodule
