// ============================================================================
// wjr_retake_formal.sv : Gate exclusion harness of one OCC
// ============================================================================

module wjr_retake_formal
  import wjr_lbist_pkg::*;
#(
  parameter int unsigned TAKE_CODE_WIDTH = 2
) (
  input  logic                                                  i_sample_clk,
  // Clocks and resets
  input  logic                                                  i_core_clk,
  input  logic                                                  i_core_rst_n,
  input  logic                                                  i_div_force,
  input  logic                                                  i_func_clk,
  input  logic                                                  i_func_rst_n,
  // Configuration
  input  shift_div_e                                            i_shift_div,
  input  logic       [ NUM_PARTITIONS-1:0]                      i_part_en,
  input  logic       [PULSE_CNT_WIDTH-1:0]                      i_pulses_m1,
  // Session control, core domain
  input  logic                                                  i_clk_take,
  input  logic                                                  i_abort,
  // Answers of the other three OCCs
  input  logic       [    NUM_DOMAINS-2:0]                      i_other_ready,
  input  logic       [    NUM_DOMAINS-2:0][TAKE_CODE_WIDTH-1:0] i_other_echo,
  input  logic       [    NUM_DOMAINS-2:0]                      i_other_heartbeat,
  input  logic       [    NUM_DOMAINS-1:0]                      i_func_rst_core_n,
  // Sequencer choices, shift domain
  input  logic                                                  i_advance,
  input  logic                                                  i_capture_start,
  input  logic                                                  i_capture_close,
  // Start toggle of the OCC
  input  logic                                                  i_start_toggle,
  // Observation
  output logic                                                  o_clk_taken,
  output logic                                                  o_clk_released,
  output logic                                                  o_in_session,
  output logic                                                  o_capture_open,
  output logic                                                  o_start_sent,
  output logic                                                  o_check_en,
  output logic                                                  o_shift_latched,
  output logic                                                  o_func_latched,
  output logic       [ NUM_PARTITIONS-1:0]                      o_part_clk
);

  // ==========================================================================
  // Shift clock
  // ==========================================================================
  logic clk_shift;
  logic div_phase;
  logic stop;

  wjr_shift_div u_shift_div (
    .i_clk       (i_core_clk),
    .i_rst_n     (i_core_rst_n),
    .i_force_div2(i_div_force),
    .i_ratio     (i_shift_div),
    .i_stop      (stop),
    .o_clk       (clk_shift),
    .o_phase     (div_phase)
  );

  // ==========================================================================
  // Hand-over
  // ==========================================================================
  logic                                            session;
  logic                                            session_nxt;
  logic                                            in_session;
  logic [    NUM_DOMAINS-1:0]                      shift_ready;
  logic [    NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] take_echo;
  logic [    NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] take_code;
  logic [    NUM_DOMAINS-1:0]                      ready_core;
  logic [    NUM_DOMAINS-1:0]                      late;
  logic [    NUM_DOMAINS-1:0]                      heartbeat;
  logic                                            occ_shift_ready;
  logic [TAKE_CODE_WIDTH-1:0]                      occ_take_echo;
  logic                                            occ_heartbeat;

  assign shift_ready = {i_other_ready, occ_shift_ready};
  assign take_echo   = {i_other_echo, occ_take_echo};
  assign heartbeat   = {i_other_heartbeat, occ_heartbeat};

  /* verilator lint_off PINCONNECTEMPTY */
  wjr_clk_handover #(
    .TAKE_CODE_WIDTH(TAKE_CODE_WIDTH)
  ) u_handover (
    .i_clk              (i_core_clk),
    .i_rst_n            (i_core_rst_n),
    .i_clk_take         (i_clk_take),
    .i_abort            (i_abort),
    .o_clk_taken        (o_clk_taken),
    .o_clk_released     (o_clk_released),
    .o_take_late        (),
    .o_return_late      (),
    .o_func_late_domains(),
    .o_func_reset       (),
    .o_func_reset_domain(),
    .i_source_ok        (1'b1),
    .i_div_phase        (div_phase),
    .i_tester_on        (1'b0),
    .i_tester_rise      (1'b0),
    .o_stop             (stop),
    .i_shift_ready      (shift_ready),
    .i_take_echo        (take_echo),
    .i_heartbeat        (heartbeat),
    .i_func_rst_core_n  (i_func_rst_core_n),
    .o_take_code        (take_code),
    .o_ready            (ready_core),
    .o_late             (late),
    .o_in_session       (in_session),
    .o_session          (session),
    .o_session_nxt      (session_nxt)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Shift gate enables
  // ==========================================================================
  logic                      advance_r;
  logic [   NUM_DOMAINS-1:0] shift_en;
  logic [   NUM_DOMAINS-1:0] shift_busy;
  logic [NUM_PARTITIONS-1:0] scan_en;
  logic [NUM_PARTITIONS-1:0] test_mode;
  logic                      shift_open;

  /* verilator lint_off PINCONNECTEMPTY */
  wjr_clk_part_out u_part_out (
    .i_core_clk   (i_core_clk),
    .i_rst_n      (i_core_rst_n),
    .i_clk_shift  (clk_shift),
    .i_shift_rst_n(1'b1),
    .i_session    (session),
    .i_session_nxt(session_nxt),
    .i_ready      (ready_core),
    .i_late       (late),
    .i_shift_hold (div_phase),
    .i_div_phase  (div_phase),
    .i_tester_on  (1'b0),
    .i_part_en    (i_part_en),
    .i_advance    (advance_r),
    .i_scan_en    (1'b0),
    .o_shift_open (shift_open),
    .o_shift_en   (shift_en),
    .o_shift_busy (shift_busy),
    .o_delivered  (),
    .o_scan_en    (scan_en),
    .o_test_mode  (test_mode)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // OCC of domain 0
  // ==========================================================================
  logic occ_start;
  logic occ_done;

  wjr_occ #(
    .TAKE_CODE_WIDTH(TAKE_CODE_WIDTH)
  ) u_occ (
    .i_core_rst_n (i_core_rst_n),
    .i_func_clk   (i_func_clk),
    .i_func_rst_n (i_func_rst_n),
    .i_shift_clk  (clk_shift),
    .i_shift_en   (shift_en[0]),
    .i_take_code  (take_code[0]),
    .i_shift_busy (shift_busy[0]),
    .i_start      (occ_start),
    .i_pulses_m1  (i_pulses_m1),
    .i_part_en    (i_part_en),
    .o_done       (occ_done),
    .o_shift_ready(occ_shift_ready),
    .o_take_echo  (occ_take_echo),
    .o_heartbeat  (occ_heartbeat),
    .o_part_clk   (o_part_clk)
  );

  // ==========================================================================
  // Sequencer model
  // ==========================================================================
  // A capture window opens at a start in a session and stops the advances.
  // It closes on a free choice from the edge that sees the OCC's done, or at
  // any time if the OCC took no start in it, and at once outside a session.
  logic capture_open_r;
  logic start_now;
  logic done_sync_r;
  logic done_core_r;
  logic done_seen_r;
  logic done_got_r;
  logic done_pulse;
  logic start_sent;
  logic close_ok;

  assign start_now  = i_capture_start & ~capture_open_r & session;
  assign done_pulse = done_core_r ^ done_seen_r;
  assign close_ok   = i_capture_close & (~start_sent | done_got_r | done_pulse);

  always_ff @(posedge clk_shift) begin
    done_sync_r <= occ_done;
    done_core_r <= done_sync_r;
    done_seen_r <= done_core_r;
    advance_r   <= i_advance & ~capture_open_r & ~start_now;
    if (start_now) begin
      capture_open_r <= 1'b1;
      done_got_r     <= 1'b0;
    end else if (!session || close_ok) begin
      capture_open_r <= 1'b0;
      done_got_r     <= 1'b0;
    end else if (done_pulse && start_sent) begin
      done_got_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Checker
  // ==========================================================================
  logic func_latched;
  logic shift_latched;
  logic pulses_whole;

  assign func_latched  = u_occ.u_func_gate.enable_latched;
  assign shift_latched = u_occ.u_shift_gate.enable_latched;

  wjr_retake_check u_check (
    .i_sample_clk   (i_sample_clk),
    .i_core_clk     (i_core_clk),
    .i_core_rst_n   (i_core_rst_n),
    .i_func_clk     (i_func_clk),
    .i_clk_shift    (clk_shift),
    .i_in_session   (in_session),
    .i_session      (session),
    .i_capture_open (capture_open_r),
    .i_start_toggle (i_start_toggle),
    .i_func_latched (func_latched),
    .i_shift_latched(shift_latched),
    .i_part_clk     (o_part_clk),
    .o_start        (occ_start),
    .o_start_sent   (start_sent),
    .o_check_en     (o_check_en),
    .o_pulses_whole (pulses_whole)
  );

  // ==========================================================================
  // Strengthening invariants
  // ==========================================================================
  // The take counts of the OCC's stages, from its synchronizer to the core's
  // echo, and the heartbeat changes since the core reset
  localparam int unsigned STAGE_COUNT = 7;
  localparam int unsigned OCC_STAGES = 5;
  localparam int unsigned INVARIANT_COUNT = 37;

  // State encoding of the hand-over
  localparam logic [2:0] ST_SETTLE = 3'd3;
  localparam logic [2:0] ST_SESSION = 3'd4;
  localparam logic [2:0] ST_ABORT = 3'd5;
  localparam logic [2:0] ST_UNUSED = 3'd7;

  function automatic logic [1:0] gray_index(input logic [1:0] code);
    return {code[1], code[1] ^ code[0]};
  endfunction

  logic [                1:0] stage_code        [STAGE_COUNT];
  logic [                1:0] stage_lag         [STAGE_COUNT];
  logic [                1:0] ready_stage;
  logic [                2:0] state;
  logic                       flushed;
  logic                       settle_or_session;
  logic [                3:0] beats_counted;
  logic [                3:0] beats_seen;
  logic [                3:0] beats_made;
  logic [INVARIANT_COUNT-1:0] invariant;

  assign state             = u_handover.state_r;
  assign flushed           = u_handover.heartbeat_done[0];
  assign settle_or_session = (state == ST_SETTLE) || (state == ST_SESSION);
  assign stage_code[0]     = u_occ.u_core_sync.stage_r[0][2:1];
  assign stage_code[1]     = u_occ.code_sync;
  assign stage_code[2]     = u_occ.code_prev_r;
  assign stage_code[3]     = u_occ.code_branch_r;
  assign stage_code[4]     = u_occ.code_ready_r;
  assign stage_code[5]     = u_handover.u_ready_sync.stage_r[0][NUM_DOMAINS+:2];
  assign stage_code[6]     = u_handover.u_ready_sync.stage_r[1][NUM_DOMAINS+:2];
  assign ready_stage[0]    = u_handover.u_ready_sync.stage_r[0][0];
  assign ready_stage[1]    = u_handover.u_ready_sync.stage_r[1][0];

  for (genvar k = 0; k < STAGE_COUNT; k++) begin : g_lag
    assign stage_lag[k] = gray_index(take_code[0]) - gray_index(stage_code[k]);
  end

  // Heartbeat changes counted, then with those in the core's synchronizer,
  // then with the one the synchronizer has not yet sampled
  assign beats_counted = 4'(u_handover.heartbeat_cnt_r[0])
                       + 4'(u_handover.heartbeat_core[0] != u_handover.heartbeat_prev_r[0]);
  assign beats_seen    = beats_counted
                       + 4'(u_handover.u_heartbeat_sync.stage_r[0][0]
                            != u_handover.u_heartbeat_sync.stage_r[1][0]);
  assign beats_made    = beats_seen
                       + 4'(u_occ.heartbeat_r != u_handover.u_heartbeat_sync.stage_r[0][0]);

  always_comb begin
    // Stages once the heartbeat count is reached
    invariant[0] = !flushed || stage_lag[STAGE_COUNT-1] <= 2'd2;
    for (int k = 1; k < STAGE_COUNT; k++) begin
      invariant[k] = !flushed || stage_lag[k-1] <= stage_lag[k];
    end

    // A stage two steps behind holds the count from before the last take,
    // which is possible only once that take has been withdrawn
    invariant[7]  = !flushed || !(stage_lag[STAGE_COUNT-1] == 2'd2 && ^take_code[0]);

    // A take closes the functional branch only after two equal odd samples,
    // but a withdrawal opens it one edge before the echo names it. A low
    // ready can therefore travel with an odd echo, though never with one
    // that equals the core's count.
    invariant[8]  = !flushed || !(u_occ.func_branch_r && ^stage_code[2]
                                  && stage_code[2] == stage_code[3]);
    invariant[9]  = !flushed || !(!u_occ.shift_ready_r && ^stage_code[3]
                                  && stage_code[3] == stage_code[4]);
    invariant[10] = !flushed || !(!ready_stage[0] && ^stage_code[5]
                                  && stage_code[5] == take_code[0]);
    invariant[11] = !flushed || !(!ready_stage[1] && ^stage_code[6]
                                  && stage_code[6] == take_code[0]);

    // Stages before it. Every heartbeat change after the first took a
    // functional edge since the core reset, and each edge moves the zero
    // count one stage further.
    invariant[12] = flushed || take_code[0] == '0;
    for (int k = 0; k < OCC_STAGES; k++) begin
      invariant[13+k] = flushed || beats_made < 4'(k + 2) || stage_code[k] == '0;
    end
    invariant[18] = flushed || beats_seen < 4'(7) || stage_code[5] == '0;
    invariant[19] = flushed || beats_counted < 4'(7) || stage_code[6] == '0;

    // Hand-over state
    invariant[20] = session == (state == ST_SESSION);
    invariant[21] = u_handover.stop_r == (state == ST_ABORT);
    invariant[22] = state != ST_UNUSED;
    invariant[23] = !(!in_session && ^take_code[0]);
    invariant[24] = !(session && !(^take_code[0]));
    invariant[25] = !(session && late[0]);
    invariant[26] = !(settle_or_session && (late[0] || !(^take_code[0])));
    invariant[27] = !(settle_or_session && !u_handover.ready_ok[0]);
    invariant[28] = !(settle_or_session && !flushed);
    invariant[29] = !flushed || !(session && !u_handover.ready_ok[0]);
    invariant[30] = !flushed || !(u_handover.ready_ok[0] && ^take_code[0] && u_occ.func_branch_r);

    // Shift gate. A latch that holds an enable keeps the functional branch
    // closed behind its busy status or two equal odd samples.
    invariant[31] = clk_shift == div_phase;
    invariant[32] = !(shift_latched && !(shift_busy[0] || shift_en[0]));
    invariant[33] = !shift_latched || u_occ.u_core_sync.stage_r[0][0]
                  || (^stage_code[0] && stage_code[0] == stage_code[1]);
    invariant[34] = !shift_latched || u_occ.busy_sync || u_occ.take_held;
    invariant[35] = !shift_latched || (flushed && !u_occ.func_branch_r && u_occ.shift_ready_r);

    // Pulse generator and done synchronizer idle in a session outside a
    // capture window
    invariant[36] = !(session && !capture_open_r) || (!u_occ.u_pulse_gen.train_r
                    && u_occ.u_pulse_gen.u_start_sync.stage_r[0] == u_occ.u_pulse_gen.start_sync
                    && u_occ.u_pulse_gen.start_sync == u_occ.u_pulse_gen.start_seen_r
                    && u_occ.u_pulse_gen.done_r == u_occ.u_pulse_gen.done_fall_r
                    && u_occ.u_pulse_gen.done_fall_r == done_sync_r
                    && done_sync_r == done_core_r);
  end

  // The proof takes the exclusion, whole pulses and the invariants as one
  // property, so that each strengthens the others in the induction
`ifdef FORMAL
  always_comb begin
    if (o_check_en) begin
`ifdef WJR_RETAKE_NO_INVARIANTS
      assert (!(shift_latched && func_latched));
`else
      assert (!(shift_latched && func_latched) && pulses_whole && &invariant);
`endif
    end
  end
`else
`ifndef WJR_RETAKE_NO_INVARIANTS
  for (genvar i = 0; i < INVARIANT_COUNT; i++) begin : g_invariant_sva
    a_retake_invariant :
    assert property (@(posedge i_sample_clk) disable iff (!o_check_en) invariant[i]);
  end
`endif
`endif

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // A shift gate enabled in a session. The deep task covers a capture pulse
  // in a session, and a shift gate enabled in a session that follows a core
  // reset taken while the OCC's interlock still held a take sent after the
  // checks started.
  logic take_sent_r = 1'b0;
  logic stale_reset_r = 1'b0;
  logic stale_take;

  assign stale_take = ^stage_code[0] | ^stage_code[1] | ^stage_code[2] | ^stage_code[3]
                    | ^stage_code[4];

  always_ff @(posedge i_core_clk) begin
    if (o_check_en && ^take_code[0]) begin
      take_sent_r <= 1'b1;
    end
    if (take_sent_r && !i_core_rst_n && stale_take) begin
      stale_reset_r <= 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (o_check_en) begin
`ifdef WJR_RETAKE_COVER_DEEP
      cover (func_latched && !u_occ.func_branch_r && session && start_sent);
      cover (shift_latched && stale_reset_r);
`else
      cover (shift_latched);
`endif
    end
  end
`endif

  assign o_in_session    = in_session;
  assign o_capture_open  = capture_open_r;
  assign o_start_sent    = start_sent;
  assign o_shift_latched = shift_latched;
  assign o_func_latched  = func_latched;

endmodule
