// ============================================================================
// wjr_lbist_ctrl.sv : Session control and safety-manager handshake
// ============================================================================

module wjr_lbist_ctrl
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
#(
  parameter bit CAMERA = 1'b0
) (
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,
  // Register file, of whose configuration only the session fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                                     i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                     i_cmd_start,
  input  logic                                     i_cmd_abort,
  input  logic                                     i_cmd_restart,
  output logic                                     o_busy,
  output status_t                                  o_status,
  output logic        [  NUM_PARTITIONS-1:0]       o_result_pass,
  output logic        [  NUM_PARTITIONS-1:0]       o_result_fail,
  output logic        [  NUM_PARTITIONS-1:0][63:0] o_misr,
  output logic        [      NUM_ERRORS-1:0]       o_error_set,
  output logic                                     o_event_done,
  // Safety manager
  output logic                                     o_sm_req,
  input  logic                                     i_sm_gnt,
  output logic                                     o_sm_done,
  output logic                                     o_sm_pass,
  // Clock controller
  output logic                                     o_clk_take,
  input  logic                                     i_clk_taken,
  output logic                                     o_abort,
  input  logic                                     i_clk_released,
  input  logic                                     i_func_reset,
  input  logic                                     i_take_late,
  input  logic                                     i_return_late,
  input  logic                                     i_capture_late,
  output logic                                     o_tester_sel,
  // Sequencer
  output logic                                     o_run,
  input  logic                                     i_run_done,
  output logic                                     o_restart,
  output logic                                     o_clear,
  input  logic                                     i_clear_ack,
  // Snapshot store
  input  logic        [SNAP_COUNT_WIDTH-1:0]       i_snap_count,
  input  logic                                     i_restart_ready,
  // Stream port
  output logic                                     o_session_open,
  input  logic                                     i_end_of_set,
  input  logic                                     i_proto_error,
  input  logic                                     i_stray,
  input  logic                                     i_egress_idle,
  input  logic                                     i_ingress_idle,
  output logic                                     o_stream_abort,
  output logic                                     o_egress_clear,
  // Tester session
  input  logic                                     i_capture_miss,
  input  logic                                     i_tap_reset,
  input  logic                                     i_tester_clk_lost,
  // Fail path
  input  logic                                     i_fail_settled,
  input  logic        [  NUM_PARTITIONS-1:0]       i_golden_pass,
  input  logic        [  NUM_PARTITIONS-1:0]       i_golden_fail,
  input  logic                                     i_fail_log_idle,
  input  logic                                     i_fail_clear_ack,
  output logic                                     o_log_clear,
  // Compare results, static while the fail path reads settled
  input  cmp_status_t [  NUM_PARTITIONS-1:0]       i_cmp_status,
  output cmp_status_t [  NUM_PARTITIONS-1:0]       o_cmp_status,
  // Signatures, static once the clear step is acknowledged
  input  logic        [  NUM_PARTITIONS-1:0][63:0] i_misr
);

  localparam int unsigned RELEASE_MIN = 3;
  localparam int unsigned RELEASE_CNT_WIDTH = $clog2(RELEASE_MIN + 1);
  localparam int unsigned PIN_CHECK_CYCLES = 3;
  localparam int unsigned CHECK_CNT_WIDTH = $clog2(PIN_CHECK_CYCLES + 1);

  typedef enum logic [3:0] {
    S_IDLE      = 4'd0,
    S_GRANT_LOW = 4'd1,
    S_GRANT     = 4'd2,
    S_TAKE      = 4'd3,
    S_RUN       = 4'd4,
    S_RELEASE   = 4'd5,
    S_SETTLE    = 4'd6,
    S_CLEAR     = 4'd7,
    S_CLEAR_END = 4'd8,
    S_EXIT      = 4'd9,
    S_CHECK     = 4'd10
  } state_e;

  // ==========================================================================
  // Start checks
  // ==========================================================================
  logic config_bad;
  logic restart_bad;
  logic pins_bad;

  wjr_start_check #(
    .CAMERA(CAMERA)
  ) u_start_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (i_cfg),
    .i_snap_count (i_snap_count),
    .o_config_bad (config_bad),
    .o_restart_bad(restart_bad),
    .o_pins_bad   (pins_bad)
  );

  // ==========================================================================
  // Session state
  // ==========================================================================
  state_e                                    state_r;
  state_e                                    state_nxt;
  mode_e                                     mode_r;
  mode_e                                     mode_nxt;
  logic                                      restart_r;
  logic                                      restart_nxt;
  logic                                      ended_r;
  logic                                      ended_nxt;
  result_e                                   end_result_r;
  result_e                                   end_result_nxt;
  cause_e                                    end_cause_r;
  cause_e                                    end_cause_nxt;
  logic                                      granted_r;
  logic                                      granted_nxt;
  logic                                      eos_seen_r;
  logic                                      eos_seen_nxt;
  logic                                      compare_r;
  logic                                      compare_nxt;
  logic        [RELEASE_CNT_WIDTH-1:0]       release_count_r;
  logic        [RELEASE_CNT_WIDTH-1:0]       release_count_nxt;
  logic        [  CHECK_CNT_WIDTH-1:0]       check_count_r;
  logic        [  CHECK_CNT_WIDTH-1:0]       check_count_nxt;
  logic                                      accept;
  logic                                      tester_sel_r;

  // Handshake and unit controls
  logic                                      req_r;
  logic                                      req_nxt;
  logic                                      requested_r;
  logic                                      done_r;
  logic                                      done_nxt;
  logic                                      pass_r;
  logic                                      pass_nxt;
  logic                                      clk_take_r;
  logic                                      clk_take_nxt;
  logic                                      run_r;
  logic                                      run_nxt;
  logic                                      clear_r;
  logic                                      clear_nxt;
  logic                                      session_open_r;
  logic                                      session_open_nxt;
  logic                                      abort_r;
  logic                                      abort_nxt;
  logic                                      stream_abort_r;
  logic                                      stream_abort_nxt;
  logic                                      log_clear_nxt;
  logic        [       NUM_ERRORS-1:0]       error_set_nxt;
  logic                                      event_done_nxt;

  // Status and results
  logic                                      clocks_r;
  logic                                      clocks_nxt;
  logic                                      status_done_r;
  logic                                      status_done_nxt;
  result_e                                   status_result_r;
  result_e                                   status_result_nxt;
  cause_e                                    status_cause_r;
  cause_e                                    status_cause_nxt;
  logic        [   NUM_PARTITIONS-1:0]       result_pass_r;
  logic        [   NUM_PARTITIONS-1:0]       result_pass_nxt;
  logic        [   NUM_PARTITIONS-1:0]       result_fail_r;
  logic        [   NUM_PARTITIONS-1:0]       result_fail_nxt;
  logic        [   NUM_PARTITIONS-1:0]       golden_pass_r;
  logic        [   NUM_PARTITIONS-1:0]       golden_fail_r;
  logic                                      all_pass_r;
  logic                                      golden_sample;
  logic                                      misr_sample;
  logic        [   NUM_PARTITIONS-1:0][63:0] misr_r;
  logic                                      cmp_sample;
  logic                                      session_end;
  logic        [   NUM_PARTITIONS-1:0]       cmp_fail;
  cmp_status_t [   NUM_PARTITIONS-1:0]       cmp_status_r;

  // Timers
  logic                                      gto_load;
  logic                                      gto_step;
  logic                                      gto_expire;
  logic                                      wd_start;
  logic                                      wd_keep;
  logic                                      wd_expire;

  // ==========================================================================
  // Abort causes
  // ==========================================================================
  logic                                      lbist;
  logic                                      stream;
  logic                                      tester;
  logic                                      live;
  logic                                      clocks_phase;
  logic                                      abort_hit;
  cause_e                                    abort_cause;
  logic        [       NUM_ERRORS-1:0]       cause_errors;
  logic                                      start_cmd;

  assign lbist        = (mode_r == MODE_LBIST);
  assign stream       = (mode_r == MODE_STREAM);
  assign tester       = (mode_r == MODE_TESTER);

  // A session can be aborted until its outcome is fixed, but not while it
  // only waits for the grant to fall after the outcome is reported
  assign live         = ~ended_r & (state_r != S_IDLE) & (state_r != S_EXIT);
  assign clocks_phase = (state_r == S_TAKE) | (state_r == S_RUN) | (state_r == S_RELEASE);

  wjr_abort_cause u_abort_cause (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_live           (live),
    .i_lbist          (lbist),
    .i_stream         (stream),
    .i_tester         (tester),
    .i_clocks_phase   (clocks_phase),
    .i_granted        (granted_r),
    .i_session_open   (session_open_r),
    .i_cmd_abort      (i_cmd_abort),
    .i_sm_gnt         (i_sm_gnt),
    .i_proto_error    (i_proto_error),
    .i_capture_miss   (i_capture_miss),
    .i_wd_expire      (wd_expire),
    .i_func_reset     (i_func_reset),
    .i_tap_reset      (i_tap_reset),
    .i_tester_clk_lost(i_tester_clk_lost),
    .i_take_late      (i_take_late),
    .i_capture_late   (i_capture_late),
    .o_abort_hit      (abort_hit),
    .o_abort_cause    (abort_cause),
    .o_cause_errors   (cause_errors)
  );

  // START and ABORT written together abort
  assign start_cmd = (i_cmd_start | i_cmd_restart) & ~i_cmd_abort;

  // ==========================================================================
  // Next state
  // ==========================================================================
  always_comb begin
    state_nxt                     = state_r;
    mode_nxt                      = mode_r;
    restart_nxt                   = restart_r;
    ended_nxt                     = ended_r;
    end_result_nxt                = end_result_r;
    end_cause_nxt                 = end_cause_r;
    granted_nxt                   = granted_r;
    eos_seen_nxt                  = eos_seen_r;
    compare_nxt                   = compare_r;
    release_count_nxt             = release_count_r;
    check_count_nxt               = check_count_r;
    accept                        = 1'b0;
    req_nxt                       = req_r;
    done_nxt                      = done_r;
    pass_nxt                      = pass_r;
    clk_take_nxt                  = clk_take_r;
    run_nxt                       = run_r;
    clear_nxt                     = clear_r;
    session_open_nxt              = session_open_r;
    clocks_nxt                    = clocks_r;
    status_done_nxt               = status_done_r;
    status_result_nxt             = status_result_r;
    status_cause_nxt              = status_cause_r;
    result_pass_nxt               = result_pass_r;
    result_fail_nxt               = result_fail_r;
    abort_nxt                     = 1'b0;
    stream_abort_nxt              = 1'b0;
    log_clear_nxt                 = 1'b0;
    event_done_nxt                = 1'b0;
    error_set_nxt                 = '0;
    golden_sample                 = 1'b0;
    session_end                   = 1'b0;
    misr_sample                   = 1'b0;
    gto_load                      = 1'b0;
    gto_step                      = 1'b0;
    wd_start                      = 1'b0;

    // Errors that need no session
    error_set_nxt[ERR_PROTOCOL]   = i_proto_error;
    error_set_nxt[ERR_STRAY_DATA] = i_stray;

    if (start_cmd && (state_r != S_IDLE)) begin
      error_set_nxt[ERR_START_REFUSED] = 1'b1;
    end

    if (stream && session_open_r && i_end_of_set) begin
      eos_seen_nxt = 1'b1;
    end

    // Outcome of an abort
    if (abort_hit) begin
      ended_nxt      = 1'b1;
      end_result_nxt = RESULT_INCOMPLETE;
      end_cause_nxt  = abort_cause;
      error_set_nxt  = error_set_nxt | cause_errors;
    end

    unique case (state_r)
      S_IDLE: begin
        if (start_cmd) begin
          if (i_cfg.mode == MODE_FUNCTIONAL) begin
            error_set_nxt[ERR_START_REFUSED] = 1'b1;
          end else if (config_bad || (i_cmd_restart && restart_bad)) begin
            error_set_nxt[ERR_CONFIG] = 1'b1;
          end else if (i_cfg.mode == MODE_TESTER) begin
            // Drop the outcome of the last session here, not at the accept,
            // because a stale ended_r would mask every abort in the check
            mode_nxt        = i_cfg.mode;
            restart_nxt     = 1'b0;
            ended_nxt       = 1'b0;
            end_result_nxt  = RESULT_NONE;
            end_cause_nxt   = CAUSE_NONE;
            check_count_nxt = '0;
            state_nxt       = S_CHECK;
          end else begin
            accept = 1'b1;
          end
        end
      end

      // Tester pin map: the start is refused here or accepted, before any
      // clock is taken. An abort cause in these cycles ends the session as
      // an abort in the grant wait does.
      S_CHECK: begin
        check_count_nxt = check_count_r + 1'b1;
        if (abort_hit) begin
          accept = 1'b1;
        end else if (check_count_r == CHECK_CNT_WIDTH'(PIN_CHECK_CYCLES - 1)) begin
          if (pins_bad) begin
            error_set_nxt[ERR_CONFIG] = 1'b1;
            state_nxt                 = S_IDLE;
          end else begin
            accept = 1'b1;
          end
        end
      end

      // The request rises only while the grant reads low
      S_GRANT_LOW: begin
        if (abort_hit) begin
          state_nxt = S_CLEAR;
        end else if (!i_sm_gnt) begin
          req_nxt   = 1'b1;
          gto_load  = 1'b1;
          state_nxt = S_GRANT;
        end
      end

      S_GRANT: begin
        if (abort_hit) begin
          state_nxt = S_CLEAR;
        end else if (i_sm_gnt) begin
          granted_nxt  = 1'b1;
          clk_take_nxt = 1'b1;
          clocks_nxt   = 1'b1;
          wd_start     = 1'b1;
          state_nxt    = S_TAKE;
        end else if (gto_expire) begin
          ended_nxt                        = 1'b1;
          end_result_nxt                   = RESULT_GNT_TIMEOUT;
          error_set_nxt[ERR_GRANT_TIMEOUT] = 1'b1;
          state_nxt                        = S_CLEAR;
        end else begin
          gto_step = 1'b1;
        end
      end

      S_TAKE, S_RUN: begin
        if (abort_hit) begin
          abort_nxt         = 1'b1;
          stream_abort_nxt  = stream;
          clk_take_nxt      = 1'b0;
          session_open_nxt  = 1'b0;
          release_count_nxt = '0;
          state_nxt         = S_RELEASE;
        end else if (state_r == S_TAKE) begin
          if (i_clk_taken && (!restart_r || i_restart_ready)) begin
            run_nxt   = 1'b1;
            state_nxt = S_RUN;
          end
        end else if (i_run_done && (!stream || eos_seen_r)) begin
          clk_take_nxt      = 1'b0;
          release_count_nxt = '0;
          state_nxt         = S_RELEASE;
        end
      end

      // The release status is trusted only after the controller has had
      // RELEASE_MIN cycles to react to the dropped take or the abort
      S_RELEASE: begin
        if (release_count_r != RELEASE_CNT_WIDTH'(RELEASE_MIN)) begin
          release_count_nxt = release_count_r + 1'b1;
        end

        // A functional clock that stopped during the return is reported in
        // the cycle before the release, and the session ends incomplete
        if (i_return_late) begin
          error_set_nxt[ERR_FUNC_CLOCK] = 1'b1;
          ended_nxt                     = 1'b1;
          end_result_nxt                = RESULT_INCOMPLETE;
          if (!ended_r && !abort_hit) begin
            end_cause_nxt = CAUSE_FUNC_CLOCK;
          end
        end

        // An abort once the release is complete needs no clock abort
        if ((release_count_r == RELEASE_CNT_WIDTH'(RELEASE_MIN))
            && i_clk_released && !i_clk_taken) begin
          clocks_nxt       = 1'b0;
          stream_abort_nxt = stream & abort_hit;
          state_nxt        = ended_nxt ? S_CLEAR : S_SETTLE;
        end else if (abort_hit) begin
          abort_nxt         = 1'b1;
          stream_abort_nxt  = stream;
          session_open_nxt  = 1'b0;
          release_count_nxt = '0;
        end
      end

      S_SETTLE: begin
        if (abort_hit) begin
          stream_abort_nxt = stream;
          session_open_nxt = 1'b0;
          state_nxt        = S_CLEAR;
        end else if (i_fail_settled && i_fail_log_idle && (!stream || compare_r || i_egress_idle)) begin
          golden_sample = 1'b1;
          state_nxt     = S_CLEAR;
        end
      end

      S_CLEAR: begin
        if (i_clear_ack && i_fail_clear_ack && (CAMERA || (i_egress_idle && i_ingress_idle))) begin
          misr_sample = 1'b1;
          state_nxt   = S_CLEAR_END;
        end
      end

      S_CLEAR_END: begin
        if (!i_clear_ack && !i_fail_clear_ack) begin
          if (lbist) begin
            state_nxt = S_EXIT;
            done_nxt  = ~ended_nxt;
            pass_nxt  = ~ended_nxt & all_pass_r;
          end else begin
            state_nxt = S_IDLE;
          end
        end
      end

      // Four-phase exit: request, done and pass fall together
      S_EXIT: begin
        if (!i_sm_gnt) begin
          req_nxt   = 1'b0;
          done_nxt  = 1'b0;
          pass_nxt  = 1'b0;
          state_nxt = S_IDLE;
        end
      end

      default: begin
        state_nxt = S_IDLE;
      end
    endcase

    // Accepted start, also the end of a tester check
    if (accept) begin
      mode_nxt        = i_cfg.mode;
      restart_nxt     = i_cmd_restart & (state_r == S_IDLE);
      ended_nxt       = 1'b0;
      end_result_nxt  = RESULT_NONE;
      end_cause_nxt   = CAUSE_NONE;
      granted_nxt     = 1'b0;
      eos_seen_nxt    = 1'b0;
      compare_nxt     = ~CAMERA & i_cfg.compare & (i_cfg.mode == MODE_STREAM);
      status_done_nxt = 1'b0;
      // A restart keeps the fail log of the runs before it
      log_clear_nxt   = ~restart_nxt;
      if (abort_hit) begin
        ended_nxt      = 1'b1;
        end_result_nxt = RESULT_INCOMPLETE;
        end_cause_nxt  = abort_cause;
        state_nxt      = S_CLEAR;
      end else if (i_cfg.mode == MODE_LBIST) begin
        state_nxt = S_GRANT_LOW;
      end else begin
        state_nxt        = S_TAKE;
        clk_take_nxt     = 1'b1;
        clocks_nxt       = 1'b1;
        session_open_nxt = (i_cfg.mode == MODE_STREAM);
        wd_start         = 1'b1;
      end
    end

    // Unit controls that follow the state
    if ((state_nxt == S_CLEAR) || (state_nxt == S_CLEAR_END) || (state_nxt == S_EXIT)) begin
      run_nxt          = 1'b0;
      session_open_nxt = 1'b0;
    end
    clear_nxt = (state_nxt == S_CLEAR);

    // Handshake of a run that ended without a result, once the clocks are
    // back. A grant still high is answered with done and pass low and left
    // through the four-phase exit, otherwise the request falls. A grant that
    // rises after the request fell is answered the same way until it falls.
    if (lbist && ended_nxt && ((state_nxt == S_CLEAR) || (state_nxt == S_CLEAR_END)
                               || (state_nxt == S_EXIT))) begin
      pass_nxt = 1'b0;
      if (req_r) begin
        req_nxt  = i_sm_gnt;
        done_nxt = i_sm_gnt;
      end else begin
        done_nxt = i_sm_gnt & requested_r;
      end
    end

    // Status update when the session has fully ended
    if ((state_r != S_IDLE) && (state_r != S_CHECK) && (state_nxt == S_IDLE)) begin
      session_end     = 1'b1;
      status_done_nxt = 1'b1;
      event_done_nxt  = 1'b1;
      result_pass_nxt = '0;
      result_fail_nxt = '0;
      if (ended_nxt) begin
        status_result_nxt = end_result_nxt;
        status_cause_nxt  = end_cause_nxt;
      end else if (lbist) begin
        status_result_nxt = all_pass_r ? RESULT_PASS : RESULT_FAIL;
        status_cause_nxt  = CAUSE_NONE;
        result_pass_nxt   = golden_pass_r;
        result_fail_nxt   = golden_fail_r;
      end else if (compare_r) begin
        status_result_nxt = (|cmp_fail) ? RESULT_FAIL : RESULT_PASS;
        status_cause_nxt  = CAUSE_NONE;
        result_pass_nxt   = i_cfg.part_en & ~cmp_fail;
        result_fail_nxt   = cmp_fail;
      end else begin
        status_result_nxt = result_e'(RESULT_CODE_COMPLETE);
        status_cause_nxt  = CAUSE_NONE;
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= S_IDLE;
      mode_r          <= MODE_FUNCTIONAL;
      restart_r       <= 1'b0;
      ended_r         <= 1'b0;
      end_result_r    <= RESULT_NONE;
      end_cause_r     <= CAUSE_NONE;
      granted_r       <= 1'b0;
      eos_seen_r      <= 1'b0;
      compare_r       <= 1'b0;
      release_count_r <= '0;
      check_count_r   <= '0;
      tester_sel_r    <= 1'b0;
      req_r           <= 1'b0;
      requested_r     <= 1'b0;
      done_r          <= 1'b0;
      pass_r          <= 1'b0;
      clk_take_r      <= 1'b0;
      run_r           <= 1'b0;
      clear_r         <= 1'b0;
      session_open_r  <= 1'b0;
      abort_r         <= 1'b0;
      stream_abort_r  <= 1'b0;
      clocks_r        <= 1'b0;
      status_done_r   <= 1'b0;
      status_result_r <= RESULT_NONE;
      status_cause_r  <= CAUSE_NONE;
      result_pass_r   <= '0;
      result_fail_r   <= '0;
      golden_pass_r   <= '0;
      golden_fail_r   <= '0;
      all_pass_r      <= 1'b0;
      misr_r          <= '0;
      cmp_status_r    <= '0;
    end else begin
      state_r <= state_nxt;
      mode_r <= mode_nxt;
      restart_r <= restart_nxt;
      ended_r <= ended_nxt;
      end_result_r <= end_result_nxt;
      end_cause_r <= end_cause_nxt;
      granted_r <= granted_nxt;
      eos_seen_r <= eos_seen_nxt;
      compare_r <= compare_nxt;
      release_count_r <= release_count_nxt;
      check_count_r <= check_count_nxt;
      tester_sel_r    <= (mode_nxt == MODE_TESTER)
                       & ((state_nxt == S_TAKE) | (state_nxt == S_RUN) | (state_nxt == S_RELEASE));
      req_r <= req_nxt;
      requested_r <= ~accept & (requested_r | req_nxt);
      done_r <= done_nxt;
      pass_r <= pass_nxt;
      clk_take_r <= clk_take_nxt;
      run_r <= run_nxt;
      clear_r <= clear_nxt;
      session_open_r <= session_open_nxt;
      abort_r <= abort_nxt;
      stream_abort_r <= stream_abort_nxt;
      clocks_r <= clocks_nxt;
      status_done_r <= status_done_nxt;
      status_result_r <= status_result_nxt;
      status_cause_r <= status_cause_nxt;
      result_pass_r <= result_pass_nxt;
      result_fail_r <= result_fail_nxt;

      // Quasi-static shift-domain values, stable once settled or cleared
      if (accept) begin
        golden_pass_r <= '0;
        golden_fail_r <= '0;
        all_pass_r    <= 1'b0;
      end else if (golden_sample && lbist) begin
        golden_pass_r <= i_golden_pass & i_cfg.part_en;
        golden_fail_r <= i_golden_fail & i_cfg.part_en;
        all_pass_r    <= (&(i_golden_pass | ~i_cfg.part_en)) & ~|(i_golden_fail & i_cfg.part_en);
      end

      if (misr_sample) begin
        misr_r <= i_misr;
      end

      // Compare results: written when the result is formed, before the
      // clear step empties the collector. An abort that comes after that,
      // in the clear step, leaves them zero like any other abort.
      if (accept || (session_end && ended_nxt)) begin
        cmp_status_r <= '0;
      end else if (cmp_sample) begin
        for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
          cmp_status_r[p] <= i_cfg.part_en[p] ? i_cmp_status[p] : '0;
        end
      end
    end
  end

  assign cmp_sample = golden_sample & compare_r;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      cmp_fail[p] = cmp_status_r[p].found;
    end
  end

  // ==========================================================================
  // Grant timeout and run watchdog
  // ==========================================================================
  assign wd_keep = (state_nxt == S_TAKE) | (state_nxt == S_RUN)
                 | (state_nxt == S_RELEASE) | (state_nxt == S_SETTLE);

  wjr_session_timers u_timers (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_grant_timeout(i_cfg.grant_timeout),
    .i_run_watchdog (i_cfg.run_watchdog),
    .i_sm_gnt       (i_sm_gnt),
    .i_gto_load     (gto_load),
    .i_gto_step     (gto_step),
    .o_gto_expire   (gto_expire),
    .i_wd_start     (wd_start),
    .i_wd_keep      (wd_keep),
    .o_wd_expire    (wd_expire)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Errors, the done event and the log clear reach their registers in the
  // cycle of the state change, so a read never sees them apart.
  assign o_busy          = (state_r != S_IDLE);
  assign o_status.clocks = clocks_r;
  assign o_status.done   = status_done_r;
  assign o_status.result = status_result_r;
  assign o_status.cause  = status_cause_r;
  assign o_result_pass   = result_pass_r;
  assign o_result_fail   = result_fail_r;
  assign o_misr          = misr_r;
  assign o_cmp_status    = cmp_status_r;
  assign o_error_set     = error_set_nxt;
  assign o_event_done    = event_done_nxt;
  assign o_sm_req        = req_r;
  assign o_sm_done       = done_r;
  assign o_sm_pass       = pass_r;
  assign o_clk_take      = clk_take_r;
  assign o_abort         = abort_r;
  assign o_tester_sel    = tester_sel_r;
  assign o_run           = run_r;
  assign o_restart       = restart_r & o_busy;
  assign o_clear         = clear_r;
  assign o_session_open  = session_open_r;
  assign o_stream_abort  = stream_abort_r;
  assign o_egress_clear  = clear_r;
  assign o_log_clear     = log_clear_nxt;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic check_off;

  wjr_assert_off #(
    .LOOK_BACK(1'b1)
  ) u_assert_off (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  // Request rises only with the grant low
  a_req_rise :
  assert property (@(posedge i_clk) disable iff (check_off) $rose(o_sm_req) |-> !$past(i_sm_gnt));

  // Done without request only as the late-grant answer, never passing
  a_done_without_req :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_sm_done && !o_sm_req |-> !o_sm_pass && ended_r);

  a_pass_with_done :
  assert property (@(posedge i_clk) disable iff (check_off) o_sm_pass |-> o_sm_done);

  // Request, done and pass fall together once the grant is seen low
  a_exit_together :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_sm_req && o_sm_done && !i_sm_gnt |=> !o_sm_req && !o_sm_done && !o_sm_pass);

  // No clock take in LBIST without a grant
  a_take_granted :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_clk_take && (mode_r == MODE_LBIST) |-> granted_r);

  // Busy while any step runs
  a_busy_steps :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_clk_take || o_run || o_clear || o_sm_req || o_sm_done || o_session_open |-> o_busy);

  // Clear only with the clocks handed back
  a_clear_released :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_clear |-> !o_clk_take && !clocks_r && !o_session_open && !o_run);

  // Abort and clear-side pulses last one cycle
  a_abort_pulse :
  assert property (@(posedge i_clk) disable iff (check_off) o_abort |=> !o_abort);

  // An aborted session never reports pass
  a_abort_never_pass :
  assert property (@(posedge i_clk) disable iff (check_off) ended_r |-> !o_sm_pass);

  // A compare session reads its results only once the fail path has settled
  a_compare_settled :
  assert property (@(posedge i_clk) disable iff (check_off)
    cmp_sample |-> i_fail_settled && i_fail_log_idle && compare_r && (state_r == S_SETTLE));

  // Compare results change only when formed, at an accepted start, or at the
  // end of a session that was aborted
  a_compare_written :
  assert property (@(posedge i_clk) disable iff (check_off) !$stable(
      cmp_status_r
  ) |-> $past(
      cmp_sample || accept || (session_end && ended_nxt)
  ));

  // Only a compare session has compare results
  a_compare_only :
  assert property (@(posedge i_clk) disable iff (check_off) !compare_r |-> cmp_status_r == '0);

  // A compare session never ends as COMPLETE
  a_compare_result :
  assert property (@(posedge i_clk) disable iff (check_off) $rose(
      status_done_r
  ) && compare_r |-> status_result_r != RESULT_COMPLETE);

  // An aborted compare session has no compare results
  a_compare_abort :
  assert property (@(posedge i_clk) disable iff (check_off) $rose(
      status_done_r
  ) && (status_result_r == RESULT_INCOMPLETE) |-> cmp_status_r == '0 && o_result_pass == '0 &&
      o_result_fail == '0);

  // Every abort cause of the pin check is seen
  a_check_live :
  assert property (@(posedge i_clk) disable iff (check_off) (state_r == S_CHECK) |-> live);

  // The outcome is fixed once reported
  a_status_on_idle :
  assert property (@(posedge i_clk) disable iff (check_off) $rose(status_done_r) |-> !o_busy);
`endif

endmodule
