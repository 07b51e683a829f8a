// ============================================================================
// wjr_seq_ctrl.sv : Sequencer state machine and step decision
// ============================================================================

module wjr_seq_ctrl
  import wjr_lbist_pkg::*;
  import wjr_seq_pkg::*;
#(
  parameter int unsigned COMPARE_WAIT = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // Internal core reset, read by the assertions only
  input logic i_core_rst_n,

  // Synchronized core control
  input  logic i_run,
  input  logic i_clear,
  output logic o_run_done,
  output logic o_clear_ack,
  output logic o_capture_miss,

  // Static configuration
  input mode_e                                           i_mode,
  input logic                                            i_compare,
  input logic  [NUM_PARTITIONS-1:0]                      i_part_en,
  input logic  [NUM_PARTITIONS-1:0][CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input logic  [  WARMUP_WIDTH-1:0]                      i_warmup,
  input logic  [  SETTLE_WIDTH-1:0]                      i_settle_fall,
  input logic  [  SETTLE_WIDTH-1:0]                      i_settle_rise,
  input logic  [  WINDOW_WIDTH-1:0]                      i_window_min,
  input logic  [ PATTERN_WIDTH-1:0]                      i_pattern_count,
  input logic  [ PATTERN_WIDTH-1:0]                      i_reload_interval,
  input logic  [ PATTERN_WIDTH-1:0]                      i_snapshot_interval,
  input logic                                            i_restart,
  input logic  [ PATTERN_WIDTH-1:0]                      i_restart_pattern,
  input logic  [SEED_PTR_WIDTH-1:0]                      i_restart_seed_ptr,
  input logic  [ PATTERN_WIDTH-1:0]                      i_restart_reload_left,

  // Partition decode
  input  logic      [ NUM_PARTITIONS-1:0] i_part_ready,
  input  logic      [ NUM_PARTITIONS-1:0] i_full_len,
  output seq_step_t                       o_step,
  output logic                            o_issue,
  output logic                            o_drain,
  output logic                            o_mask_pop,
  output logic                            o_compress,
  output logic                            o_compare,
  output logic      [CHAIN_LEN_WIDTH-1:0] o_load_len,

  // Tester start
  input  logic i_tester_go,
  output logic o_start_wait,

  // Stream side
  input  logic [NUM_PARTITIONS-1:0] i_next_ok,
  input  logic [NUM_PARTITIONS-1:0] i_last,
  output logic                      o_stream_clear,
  input  logic                      i_stream_clear_done,

  // Mask stepping
  output logic o_table_mode,
  output logic o_session_start,
  output logic o_window_start,
  output logic o_clearing,
  input  logic i_step_busy,

  // Slice control
  output logic                      o_ring_clear,
  output logic                      o_seed_load,
  output logic                      o_state_load,
  output logic [SEED_PTR_WIDTH-1:0] o_seed_ptr,
  output logic                      o_inject,
  output logic                      o_advance,
  input  logic                      i_delivered,
  output logic                      o_obs_delivered,
  output logic                      o_misr_clear,
  output logic                      o_mask_all,
  output logic                      o_compare_strobe,

  // Snapshot and checkpoint events
  output logic o_snap_start,
  output logic o_snap_misr,

  // Clock controller
  output logic o_scan_en,
  output logic o_capture_start,
  input  logic i_capture_done,

  // Status
  output logic [   PATTERN_WIDTH-1:0] o_pattern_index,
  output logic [   PATTERN_WIDTH-1:0] o_unload_index,
  output logic [  OBS_STEP_WIDTH-1:0] o_obs_step,
  output logic                        o_load_start,
  output logic [   PATTERN_WIDTH-1:0] o_reload_left,
  output logic [WINDOW_LEN_WIDTH-1:0] o_window_len,
  output logic [WINDOW_LEN_WIDTH-1:0] o_window_max,
  output logic [      STAT_WIDTH-1:0] o_advance_count,
  output logic [      STAT_WIDTH-1:0] o_session_cycles
);

  localparam int unsigned END_WIDTH = $clog2(COMPARE_WAIT + 1);
  localparam int unsigned CLEAR_WAIT = 2;
  localparam int unsigned CLEAR_WIDTH = $clog2(CLEAR_WAIT + 1);

  // ==========================================================================
  // Static configuration, registered
  // ==========================================================================
  logic                       lbist_r;
  logic                       stream_r;
  logic                       tester_r;
  logic                       compress_r;
  logic                       compare_session_r;
  logic [CHAIN_LEN_WIDTH-1:0] len_r;
  logic [CHAIN_LEN_WIDTH-1:0] last_adv_r;
  logic [  PATTERN_WIDTH-1:0] last_index_r;

  wjr_seq_cfg u_cfg (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_mode         (i_mode),
    .i_compare      (i_compare),
    .i_part_en      (i_part_en),
    .i_chain_len    (i_chain_len),
    .i_pattern_count(i_pattern_count),
    .o_lbist        (lbist_r),
    .o_stream       (stream_r),
    .o_tester       (tester_r),
    .o_compress     (compress_r),
    .o_compare      (compare_session_r),
    .o_len          (len_r),
    .o_last_adv     (last_adv_r),
    .o_last_index   (last_index_r)
  );

  assign o_compress   = compress_r;
  assign o_compare    = compare_session_r;
  assign o_load_len   = len_r;
  assign o_table_mode = !stream_r;

  // ==========================================================================
  // State
  // ==========================================================================
  seq_state_e                        state_r;
  seq_state_e                        state_nxt;
  logic                              run_prev_r;
  logic                              start_wait_r;
  logic                              start_wait_nxt;
  logic       [ CHAIN_LEN_WIDTH-1:0] cnt_r;
  logic       [ CHAIN_LEN_WIDTH-1:0] cnt_nxt;
  logic                              prep_r;
  logic                              prep_nxt;
  logic                              final_r;
  logic                              final_nxt;
  logic                              observed_r;
  logic                              observed_nxt;
  logic                              last_load_r;
  logic                              last_load_nxt;
  logic       [       END_WIDTH-1:0] end_cnt_r;
  logic       [       END_WIDTH-1:0] end_cnt_nxt;
  logic       [     CLEAR_WIDTH-1:0] clear_cnt_r;
  logic       [     CLEAR_WIDTH-1:0] clear_cnt_nxt;

  // Registered outputs
  logic                              advance_r;
  logic                              advance_nxt;
  logic                              scan_en_r;
  logic                              scan_en_nxt;
  logic                              ring_clear_r;
  logic                              ring_clear_nxt;
  logic                              seed_load_r;
  logic                              seed_load_nxt;
  logic                              state_load_r;
  logic                              state_load_nxt;
  logic                              misr_clear_r;
  logic                              misr_clear_nxt;
  logic                              inject_r;
  logic                              inject_nxt;
  logic                              mask_all_r;
  logic                              mask_all_nxt;
  logic                              compare_r;
  logic                              compare_nxt;
  logic                              mask_pop_r;
  logic                              mask_pop_nxt;
  logic                              load_start_r;
  logic                              load_start_nxt;
  logic                              window_first_r;
  logic                              window_first_nxt;
  logic                              session_start_r;
  logic                              session_start_nxt;
  logic                              snap_start_r;
  logic                              snap_start_nxt;
  logic                              snap_tail_r;
  logic                              snap_tail_nxt;
  logic                              snap_misr_r;
  logic                              stream_clear_r;
  logic                              run_done_r;
  logic                              run_done_nxt;
  logic                              clear_ack_r;
  logic                              clear_ack_nxt;
  logic                              capture_miss_r;
  logic                              capture_miss_nxt;
  logic       [  OBS_STEP_WIDTH-1:0] obs_step_r;
  logic       [  OBS_STEP_WIDTH-1:0] obs_step_nxt;
  logic                              drain_r;
  logic                              advance_last_r;
  logic                              delivered_hold_r;

  // Steps for the window, counters and statistics
  logic                              start_step;
  logic                              load_open;
  logic                              first_advance;
  logic                              window_open;
  logic                              pattern_end;
  logic                              clear_entry;
  logic                              reload_due;
  logic                              snap_due_r;
  logic                              is_last;

  // ==========================================================================
  // Decision terms
  // ==========================================================================
  logic                              run_rise;
  logic                              run_go;
  logic                              restart_run;
  logic                              all_ready;
  logic                              next_ok_all;
  logic                              last_any;
  logic                              last_now;
  logic                              window_last;
  logic                              rise_ok;
  logic                              warm_need;
  logic                              warm_go;
  logic                              step_ok;
  logic                              close_time;
  logic                              close_ok;
  logic                              need_next;
  logic                              is_last_adv;
  logic                              running;
  logic       [WINDOW_LEN_WIDTH-1:0] win_length;
  logic                              scan_rise;
  logic                              capture_toggle;
  logic                              warm_step;
  logic                              observe_end;
  seq_step_t                         step;
  logic                              issue;
  logic                              drain;
  logic                              obs_delivered;

  assign run_rise = i_run && !run_prev_r;

  // A withdrawn run leaves the observation step of the last issued advance
  // pending in a load. It is taken alone, and the clear waits two cycles so
  // that the packer still writes its word.
  assign drain = (i_clear || !i_run) && (state_r == SEQ_LOAD) && (cnt_r != '0);
  assign clear_entry = i_clear && (state_r != SEQ_CLEAR) && !drain && !drain_r;

  // A tester session waits before s0 until the pin router has seen the
  // tester's start marker
  assign run_go = tester_r ? (start_wait_r && i_tester_go) : run_rise;
  assign restart_run = lbist_r && i_restart;
  assign all_ready = &i_part_ready;
  assign next_ok_all = &(i_next_ok | ~i_part_en);
  assign last_any = |(i_last & i_full_len);
  assign last_now = stream_r ? last_load_r : is_last;
  assign window_last = !prep_r && last_now;
  assign is_last_adv = (cnt_r == last_adv_r);
  assign running     = (state_r == SEQ_PREP) || (state_r == SEQ_LOAD)
                    || (state_r == SEQ_WINDOW) || (state_r == SEQ_END);

  assign step_ok = prep_r || stream_r || !i_step_busy;
  assign close_ok = close_time && rise_ok && step_ok;

  // ==========================================================================
  // Next state
  // ==========================================================================
  always_comb begin
    state_nxt         = state_r;
    cnt_nxt           = cnt_r;
    prep_nxt          = prep_r;
    final_nxt         = final_r;
    observed_nxt      = observed_r;
    last_load_nxt     = last_load_r;
    end_cnt_nxt       = end_cnt_r;
    clear_cnt_nxt     = clear_cnt_r;
    scan_en_nxt       = scan_en_r;
    mask_all_nxt      = mask_all_r;
    obs_step_nxt      = obs_step_r;
    run_done_nxt      = run_done_r;
    clear_ack_nxt     = 1'b0;
    capture_miss_nxt  = capture_miss_r;
    start_wait_nxt    = 1'b0;
    advance_nxt       = 1'b0;
    ring_clear_nxt    = 1'b0;
    seed_load_nxt     = 1'b0;
    state_load_nxt    = 1'b0;
    misr_clear_nxt    = 1'b0;
    inject_nxt        = 1'b0;
    compare_nxt       = 1'b0;
    mask_pop_nxt      = 1'b0;
    load_start_nxt    = 1'b0;
    window_first_nxt  = 1'b0;
    session_start_nxt = 1'b0;
    snap_tail_nxt     = 1'b0;
    start_step        = 1'b0;
    warm_step         = 1'b0;
    observe_end       = 1'b0;
    load_open         = 1'b0;
    first_advance     = 1'b0;
    window_open       = 1'b0;
    pattern_end       = 1'b0;
    need_next         = 1'b0;
    step              = '0;
    step.kind         = STEP_NONE;
    issue             = 1'b0;

    unique case (state_r)
      // ------------------------------------------------------------------
      // Idle until a rising run request
      // ------------------------------------------------------------------
      SEQ_IDLE: begin
        scan_en_nxt    = 1'b0;
        start_wait_nxt = tester_r && i_run && (run_rise || start_wait_r) && !run_go;
        if (run_go) begin
          state_nxt         = SEQ_PREP;
          prep_nxt          = 1'b1;
          final_nxt         = 1'b0;
          observed_nxt      = 1'b0;
          last_load_nxt     = 1'b0;
          cnt_nxt           = '0;
          scan_en_nxt       = 1'b1;
          mask_all_nxt      = 1'b1;
          run_done_nxt      = 1'b0;
          capture_miss_nxt  = 1'b0;
          session_start_nxt = 1'b1;
          start_step        = 1'b1;
          ring_clear_nxt    = compress_r;
          seed_load_nxt     = lbist_r && !i_restart;
          state_load_nxt    = restart_run;
          misr_clear_nxt    = !restart_run;
        end
      end

      // ------------------------------------------------------------------
      // Session warm-up and capture window
      // ------------------------------------------------------------------
      SEQ_PREP, SEQ_WINDOW: begin
        // Capture done, scan enable rises
        if (scan_rise) begin
          scan_en_nxt = 1'b1;
        end

        // Head mask of the response just observed
        if (window_first_r && observed_r && stream_r) begin
          mask_pop_nxt = 1'b1;
        end

        if (close_ok) begin
          // Close with the first advance of the next load or final pass
          step.kind       = STEP_ADVANCE;
          step.final_pass = window_last;
          step.observed   = observed_r || !prep_r;
          need_next       = stream_r && !window_last && (last_adv_r == '0) && !last_any;
          issue           = all_ready && (!need_next || next_ok_all);

          state_nxt       = SEQ_LOAD;
          cnt_nxt         = '0;
          prep_nxt        = 1'b0;
          final_nxt       = window_last;
          observed_nxt    = observed_r || !prep_r;
          mask_all_nxt    = !(observed_r || !prep_r);
          load_open       = !prep_r;

          if (issue) begin
            advance_nxt    = 1'b1;
            cnt_nxt        = CHAIN_LEN_WIDTH'(1);
            inject_nxt     = compress_r && !window_last;
            load_start_nxt = !window_last;
            if ((last_adv_r == '0) && !window_last) begin
              last_load_nxt = last_any;
            end
            first_advance = 1'b1;
          end
        end else if (tester_r && close_time) begin
          // Tester windows have a fixed length
          state_nxt        = SEQ_HALT;
          capture_miss_nxt = 1'b1;
          scan_en_nxt      = 1'b0;
        end else if (warm_need && warm_go) begin
          step.kind = STEP_WARMUP;
          issue     = all_ready;
          if (issue) begin
            warm_step  = 1'b1;
            inject_nxt = 1'b1;
          end
        end
      end

      // ------------------------------------------------------------------
      // Load, final pass and the observation step after the last advance
      // ------------------------------------------------------------------
      SEQ_LOAD: begin
        step.final_pass = final_r;
        step.observed   = observed_r;
        if (cnt_r != len_r) begin
          step.kind      = STEP_ADVANCE;
          step.index     = cnt_r;
          step.obs_valid = (cnt_r != '0);
          step.obs_index = cnt_r - 1'b1;
          need_next      = stream_r && !final_r && is_last_adv && !last_any;
          issue          = all_ready && (!need_next || next_ok_all);
          if (issue) begin
            advance_nxt    = 1'b1;
            cnt_nxt        = cnt_r + 1'b1;
            inject_nxt     = compress_r && !final_r;
            load_start_nxt = (cnt_r == '0) && !final_r;
            if (step.obs_valid) begin
              obs_step_nxt = OBS_STEP_WIDTH'(step.obs_index);
            end
            if (is_last_adv && !final_r) begin
              last_load_nxt = last_any;
            end
            first_advance = 1'b1;
          end
        end else begin
          // The last observation step waits for response room, never the window
          step.kind      = STEP_OBSERVE;
          step.obs_valid = 1'b1;
          step.obs_index = last_adv_r;
          issue          = all_ready;
          if (issue) begin
            obs_step_nxt  = OBS_STEP_WIDTH'(last_adv_r);
            scan_en_nxt   = 1'b0;
            cnt_nxt       = '0;
            end_cnt_nxt   = '0;
            observe_end   = 1'b1;
            snap_tail_nxt = snap_due_r;
            if (final_r) begin
              state_nxt = SEQ_END;
            end else begin
              state_nxt        = SEQ_WINDOW;
              window_first_nxt = 1'b1;
              ring_clear_nxt   = compress_r;
              window_open      = 1'b1;
              pattern_end      = 1'b1;
              seed_load_nxt    = lbist_r && reload_due;
            end
          end
        end
      end

      // ------------------------------------------------------------------
      // After the final observation step
      // ------------------------------------------------------------------
      SEQ_END: begin
        if (end_cnt_r == '0) begin
          mask_pop_nxt = stream_r;
          compare_nxt  = lbist_r;
        end
        if (end_cnt_r == END_WIDTH'(COMPARE_WAIT)) begin
          state_nxt    = SEQ_DONE;
          run_done_nxt = 1'b1;
        end else begin
          end_cnt_nxt = end_cnt_r + 1'b1;
        end
      end

      SEQ_DONE: begin
        run_done_nxt = 1'b1;
      end

      SEQ_HALT: begin
        scan_en_nxt = 1'b0;
      end

      // ------------------------------------------------------------------
      // Clear step
      // ------------------------------------------------------------------
      SEQ_CLEAR: begin
        if (clear_cnt_r != CLEAR_WIDTH'(CLEAR_WAIT)) begin
          clear_cnt_nxt = clear_cnt_r + 1'b1;
        end
        clear_ack_nxt = (clear_cnt_r == CLEAR_WIDTH'(CLEAR_WAIT)) && i_stream_clear_done;
        if (!i_clear) begin
          state_nxt     = SEQ_IDLE;
          clear_ack_nxt = 1'b0;
        end
      end

      default: begin
        state_nxt = SEQ_IDLE;
      end
    endcase

    // ----------------------------------------------------------------------
    // Clear from any state, halt on a withdrawn run
    // ----------------------------------------------------------------------
    if (clear_entry) begin
      state_nxt        = SEQ_CLEAR;
      clear_cnt_nxt    = '0;
      cnt_nxt          = '0;
      prep_nxt         = 1'b0;
      final_nxt        = 1'b0;
      observed_nxt     = 1'b0;
      last_load_nxt    = 1'b0;
      end_cnt_nxt      = '0;
      scan_en_nxt      = 1'b0;
      mask_all_nxt     = 1'b0;
      obs_step_nxt     = '0;
      run_done_nxt     = 1'b0;
      capture_miss_nxt = 1'b0;
    end else if (drain) begin
      state_nxt   = SEQ_HALT;
      cnt_nxt     = '0;
      scan_en_nxt = 1'b0;
    end else if (!i_run && running) begin
      state_nxt   = SEQ_HALT;
      scan_en_nxt = 1'b0;
    end

    if (state_nxt == SEQ_CLEAR || state_nxt == SEQ_HALT) begin
      issue             = 1'b0;
      advance_nxt       = 1'b0;
      inject_nxt        = 1'b0;
      ring_clear_nxt    = 1'b0;
      seed_load_nxt     = 1'b0;
      state_load_nxt    = 1'b0;
      misr_clear_nxt    = 1'b0;
      compare_nxt       = 1'b0;
      mask_pop_nxt      = 1'b0;
      load_start_nxt    = 1'b0;
      window_first_nxt  = 1'b0;
      session_start_nxt = 1'b0;
      snap_tail_nxt     = 1'b0;
    end

    // Lone observation step, each partition as its response room allows
    if (drain) begin
      step            = '0;
      step.kind       = STEP_OBSERVE;
      step.obs_valid  = 1'b1;
      step.obs_index  = cnt_r - 1'b1;
      step.final_pass = final_r;
      step.observed   = observed_r;
      issue           = 1'b1;
      obs_step_nxt    = OBS_STEP_WIDTH'(cnt_r - 1'b1);
      load_open       = 1'b0;
      first_advance   = 1'b0;
      observe_end     = 1'b0;
      window_open     = 1'b0;
      pattern_end     = 1'b0;
    end

    snap_start_nxt = load_start_nxt && snap_due_r;
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= SEQ_IDLE;
      run_prev_r      <= 1'b0;
      start_wait_r    <= 1'b0;
      cnt_r           <= '0;
      prep_r          <= 1'b0;
      final_r         <= 1'b0;
      observed_r      <= 1'b0;
      last_load_r     <= 1'b0;
      end_cnt_r       <= '0;
      clear_cnt_r     <= '0;
      advance_r       <= 1'b0;
      scan_en_r       <= 1'b0;
      ring_clear_r    <= 1'b0;
      seed_load_r     <= 1'b0;
      state_load_r    <= 1'b0;
      misr_clear_r    <= 1'b0;
      inject_r        <= 1'b0;
      mask_all_r      <= 1'b0;
      compare_r       <= 1'b0;
      mask_pop_r      <= 1'b0;
      load_start_r    <= 1'b0;
      window_first_r  <= 1'b0;
      session_start_r <= 1'b0;
      snap_start_r    <= 1'b0;
      snap_tail_r     <= 1'b0;
      snap_misr_r     <= 1'b0;
      stream_clear_r  <= 1'b0;
      run_done_r      <= 1'b0;
      clear_ack_r     <= 1'b0;
      capture_miss_r  <= 1'b0;
      obs_step_r      <= '0;
      drain_r         <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      run_prev_r      <= i_run;
      start_wait_r    <= start_wait_nxt && !i_clear;
      cnt_r           <= cnt_nxt;
      prep_r          <= prep_nxt;
      final_r         <= final_nxt;
      observed_r      <= observed_nxt;
      last_load_r     <= last_load_nxt;
      end_cnt_r       <= end_cnt_nxt;
      clear_cnt_r     <= clear_cnt_nxt;
      advance_r       <= advance_nxt;
      scan_en_r       <= scan_en_nxt;
      ring_clear_r    <= ring_clear_nxt;
      seed_load_r     <= seed_load_nxt;
      state_load_r    <= state_load_nxt;
      misr_clear_r    <= misr_clear_nxt;
      inject_r        <= inject_nxt;
      mask_all_r      <= mask_all_nxt;
      compare_r       <= compare_nxt;
      mask_pop_r      <= mask_pop_nxt;
      load_start_r    <= load_start_nxt;
      window_first_r  <= window_first_nxt;
      session_start_r <= session_start_nxt;
      snap_start_r    <= snap_start_nxt;
      snap_tail_r     <= snap_tail_nxt;
      snap_misr_r     <= snap_tail_r;
      stream_clear_r  <= (state_nxt == SEQ_CLEAR);
      run_done_r      <= run_done_nxt;
      clear_ack_r     <= clear_ack_nxt;
      capture_miss_r  <= capture_miss_nxt;
      obs_step_r      <= obs_step_nxt;
      drain_r         <= drain;
    end
  end

  // ==========================================================================
  // Delivered advance
  // ==========================================================================
  // An observation step counts only if the partitions received its advance.
  // The clock controller reports the shift gates of the last rising edge,
  // which is the edge of the advance issued in the cycle before, and the
  // report is held for an observation step that comes after a stall. In the
  // first core cycle of a shift cycle the report can still show the edge
  // before, which is harmless because every user samples it at the next
  // rising edge.
  assign obs_delivered = advance_last_r ? i_delivered : delivered_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advance_last_r   <= 1'b0;
      delivered_hold_r <= 1'b0;
    end else begin
      advance_last_r   <= advance_r;
      delivered_hold_r <= obs_delivered;
    end
  end

  // ==========================================================================
  // Window timing, pattern counters and statistics
  // ==========================================================================
  wjr_seq_window u_window (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_tester        (tester_r),
    .i_compress      (compress_r),
    .i_warmup        (i_warmup),
    .i_settle_fall   (i_settle_fall),
    .i_settle_rise   (i_settle_rise),
    .i_window_min    (i_window_min),
    .i_prep_open     (start_step),
    .i_window_open   (observe_end),
    .i_active        ((state_r == SEQ_PREP) || (state_r == SEQ_WINDOW)),
    .i_prep          (prep_r),
    .i_window_last   (window_last),
    .i_warm_step     (warm_step),
    .i_clear         (clear_entry),
    .i_capture_done  (i_capture_done),
    .o_capture_start (o_capture_start),
    .o_capture_toggle(capture_toggle),
    .o_scan_rise     (scan_rise),
    .o_rise_ok       (rise_ok),
    .o_warm_need     (warm_need),
    .o_warm_go       (warm_go),
    .o_close_time    (close_time),
    .o_window_length (win_length)
  );

  wjr_seq_count u_count (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_last_index         (last_index_r),
    .i_reload_interval    (i_reload_interval),
    .i_snapshot_interval  (i_snapshot_interval),
    .i_restart            (restart_run),
    .i_restart_pattern    (i_restart_pattern),
    .i_restart_seed_ptr   (i_restart_seed_ptr),
    .i_restart_reload_left(i_restart_reload_left),
    .i_start              (start_step),
    .i_load_open          (load_open),
    .i_load_final         (window_last),
    .i_pattern_end        (pattern_end),
    .i_last_pattern       (last_now),
    .i_clear              (clear_entry),
    .o_reload_due         (reload_due),
    .o_is_last            (is_last),
    .o_snap_due           (snap_due_r),
    .o_pattern_index      (o_pattern_index),
    .o_unload_index       (o_unload_index),
    .o_reload_left        (o_reload_left),
    .o_seed_ptr           (o_seed_ptr)
  );

  wjr_seq_stats u_stats (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_start         (start_step),
    .i_clear         (clear_entry),
    .i_running       (running),
    .i_advance       (advance_r),
    .i_window_open   (window_open),
    .i_first_advance (first_advance),
    .i_window_length (win_length),
    .o_window_len    (o_window_len),
    .o_window_max    (o_window_max),
    .o_advance_count (o_advance_count),
    .o_session_cycles(o_session_cycles)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_step           = step;
  assign o_issue          = issue;
  assign o_drain          = drain;
  assign o_obs_delivered  = obs_delivered;
  assign o_mask_pop       = mask_pop_r;
  assign o_stream_clear   = stream_clear_r;
  assign o_session_start  = session_start_r;
  assign o_window_start   = window_first_r;
  assign o_clearing       = (state_r == SEQ_CLEAR);
  assign o_run_done       = run_done_r;
  assign o_clear_ack      = clear_ack_r;
  assign o_capture_miss   = capture_miss_r;
  assign o_ring_clear     = ring_clear_r;
  assign o_seed_load      = seed_load_r;
  assign o_state_load     = state_load_r;
  assign o_inject         = inject_r;
  assign o_advance        = advance_r;
  assign o_misr_clear     = misr_clear_r;
  assign o_mask_all       = mask_all_r;
  assign o_compare_strobe = compare_r && obs_delivered;
  assign o_start_wait     = start_wait_r;
  assign o_snap_start     = snap_start_r;
  assign o_snap_misr      = snap_misr_r && obs_delivered;
  assign o_scan_en        = scan_en_r;
  assign o_obs_step       = obs_step_r;
  assign o_load_start     = load_start_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic check_off;

  logic config_off;

  wjr_assert_off #(
    .LOOK_BACK(1'b1)
  ) u_assert_off (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  // A core reset clears the configuration at once, and this domain runs on
  // with it until its own reset arrives. The internal core reset is held
  // until the shift reset has been seen, so it covers that interval, and the
  // checks that read the configuration pause while it is low.
  assign config_off = check_off || !i_core_rst_n;

  // Advances and warm-up steps counted since the window or session began
  logic [CHAIN_LEN_WIDTH:0] sva_advances;
  logic [   WARMUP_WIDTH:0] sva_warmups;
  logic                     sva_capture_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == SEQ_CLEAR) || (state_r == SEQ_IDLE)) begin
      sva_advances     <= '0;
      sva_warmups      <= '0;
      sva_capture_open <= 1'b0;
    end else begin
      if (window_first_r || (state_r == SEQ_END)) begin
        sva_advances <= '0;
      end else if (advance_r) begin
        sva_advances <= sva_advances + 1'b1;
      end
      if (window_first_r || session_start_r) begin
        sva_warmups <= '0;
      end else if (inject_r && !advance_r) begin
        sva_warmups <= sva_warmups + 1'b1;
      end
      if (capture_toggle) begin
        sva_capture_open <= 1'b1;
      end else if ((state_r == SEQ_WINDOW) && scan_rise) begin
        sva_capture_open <= 1'b0;
      end
    end
  end

  a_load_length :
  assert property (@(posedge i_clk) disable iff (config_off)
    (window_first_r || ((state_r == SEQ_END) && (end_cnt_r == '0)))
    |-> sva_advances == {1'b0, len_r});

  a_window_warmup :
  assert property (@(posedge i_clk) disable iff (config_off)
    (((state_r == SEQ_WINDOW) || (state_r == SEQ_PREP)) && close_ok && compress_r && !window_last)
    |-> (sva_warmups + (WARMUP_WIDTH + 1)'(inject_r && !advance_r)) == {1'b0, i_warmup});

  a_advance_needs_ready :
  assert property (@(posedge i_clk) disable iff (check_off) advance_r |-> $past(all_ready));

  a_last_advance_needs_next :
  assert property (@(posedge i_clk) disable iff (check_off)
    (issue && (step.kind == STEP_ADVANCE) && need_next) |-> next_ok_all);

  a_no_advance_in_window :
  assert property (@(posedge i_clk) disable iff (check_off) (state_r == SEQ_WINDOW) |-> !advance_r);

  a_scan_en_low_in_capture :
  assert property (@(posedge i_clk) disable iff (check_off) sva_capture_open |-> !scan_en_r);

  a_advance_with_scan_en :
  assert property (@(posedge i_clk) disable iff (check_off) advance_r |-> scan_en_r);

  a_start_with_scan_en_low :
  assert property (@(posedge i_clk) disable iff (check_off) capture_toggle |-> !scan_en_r);

  a_start_wait_before_session :
  assert property (@(posedge i_clk) disable iff (config_off)
    start_wait_r |-> tester_r && (state_r == SEQ_IDLE) && !scan_en_r);

  a_ack_only_in_clear :
  assert property (@(posedge i_clk) disable iff (check_off) clear_ack_r |-> (state_r == SEQ_CLEAR));
`endif

endmodule
