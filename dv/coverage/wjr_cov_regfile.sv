// ============================================================================
// wjr_cov_regfile.sv : Session configuration and end covergroups
// ============================================================================

module wjr_cov_regfile
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
(
  input logic    i_clk,
  input logic    i_rst_n,
  input cfg_t    i_cfg,
  input logic    i_cmd_start,
  input status_t i_status
);

  // ==========================================================================
  // Session start
  // ==========================================================================
  covergroup cg_stream_start;
    cp_chan: coverpoint i_cfg.chan_mode {
      bins chan_2 = {CHAN_2}; bins chan_4 = {CHAN_4}; bins chan_8 = {CHAN_8};
    }
    cp_shift: coverpoint i_cfg.shift_div {
      bins shift_240 = {SHIFT_DIV_2}; bins shift_120 = {SHIFT_DIV_4}; bins shift_60 = {SHIFT_DIV_8};
    }
    x_chan_shift : cross cp_chan, cp_shift;
  endgroup

  covergroup cg_tester_start;
    cp_chan: coverpoint i_cfg.chan_mode {
      bins chan_2 = {CHAN_2}; bins chan_4 = {CHAN_4}; bins chan_8 = {CHAN_8};
    }
  endgroup

  covergroup cg_lbist_start;
    cp_shift: coverpoint i_cfg.shift_div {
      bins shift_240 = {SHIFT_DIV_2}; bins shift_120 = {SHIFT_DIV_4}; bins shift_60 = {SHIFT_DIV_8};
    }
    cp_fill: coverpoint i_cfg.lp_weight {bins off = {0}; bins weighted = {[1 : $]};}
  endgroup

  // Pulses of every enabled slot of the capture program
  covergroup cg_slot with function sample (
      int unsigned slot, logic [PULSE_CNT_WIDTH-1:0] pulses_m1
  );
    cp_slot: coverpoint slot {bins slot[] = {[0 : NUM_CAPTURE_SLOTS - 1]};}
    cp_pulses: coverpoint pulses_m1 {
      bins one = {0}; bins two = {1}; bins three = {2}; bins four = {3};
    }
    x_slot_pulses : cross cp_slot, cp_pulses;
  endgroup

  // Mask kinds set up by the configuration of a session
  covergroup cg_mask with function sample (mode_e mode, bit static_mask, bit mask_table);
    cp_mode: coverpoint mode {
      bins lbist = {MODE_LBIST}; bins stream = {MODE_STREAM}; bins tester = {MODE_TESTER};
    }
    cp_static: coverpoint static_mask {bins used = {1};}
    cp_table: coverpoint mask_table iff (mode == MODE_LBIST) {bins used = {1};}
    x_mode_static : cross cp_mode, cp_static;
  endgroup

  cg_stream_start stream_start_cov = new();
  cg_tester_start tester_start_cov = new();
  cg_lbist_start  lbist_start_cov = new();
  cg_slot         slot_cov = new();
  cg_mask         mask_cov = new();

  function automatic bit any_static_mask();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (i_cfg.part_en[p] && (i_cfg.static_mask[p] != '0)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && i_cmd_start) begin
      case (i_cfg.mode)
        MODE_STREAM: stream_start_cov.sample();
        MODE_TESTER: tester_start_cov.sample();
        MODE_LBIST:  lbist_start_cov.sample();
        default:     ;
      endcase
      for (int s = 0; s < NUM_CAPTURE_SLOTS; s++) begin
        if (i_cfg.capture[s].enable) slot_cov.sample(s, i_cfg.capture[s].pulses_m1);
      end
      mask_cov.sample(i_cfg.mode, any_static_mask(), i_cfg.mask_table[0].valid);
    end
  end

  // ==========================================================================
  // Session end
  // ==========================================================================
  covergroup cg_end with function sample (cause_e cause);
    cp_cause: coverpoint cause {
      bins none = {CAUSE_NONE};
      bins sw_abort = {CAUSE_SW_ABORT};
      bins grant_revoked = {CAUSE_GRANT_REVOKED};
      bins protocol = {CAUSE_PROTOCOL};
      bins capture_miss = {CAUSE_CAPTURE_MISS};
      bins run_timeout = {CAUSE_RUN_TIMEOUT};
      bins func_reset = {CAUSE_FUNC_RESET};
      bins tap_reset = {CAUSE_TAP_RESET};
      bins tester_clock = {CAUSE_TESTER_CLOCK};
      bins func_clock = {CAUSE_FUNC_CLOCK};
      bins capture_clock = {CAUSE_CAPTURE_CLOCK};
    }
  endgroup

  cg_end end_cov = new();

  // Abort cause against the phase of the session it landed in. The phase
  // comes from the partition ports (wjr_cov_session) at the abort event
  // where the ports show one, otherwise where the activity stopped.
  covergroup cg_abort with function sample (cause_e cause, wjr_cov_pkg::phase_e phase);
    cp_cause: coverpoint cause {
      bins sw_abort = {CAUSE_SW_ABORT};
      bins grant_revoked = {CAUSE_GRANT_REVOKED};
      bins protocol = {CAUSE_PROTOCOL};
      bins capture_miss = {CAUSE_CAPTURE_MISS};
      bins run_timeout = {CAUSE_RUN_TIMEOUT};
      bins func_reset = {CAUSE_FUNC_RESET};
      bins tap_reset = {CAUSE_TAP_RESET};
      bins tester_clock = {CAUSE_TESTER_CLOCK};
      bins func_clock = {CAUSE_FUNC_CLOCK};
      bins capture_clock = {CAUSE_CAPTURE_CLOCK};
    }
    cp_phase: coverpoint phase {
      bins handover = {wjr_cov_pkg::PHASE_HANDOVER};
      bins shift = {wjr_cov_pkg::PHASE_SHIFT};
      bins settle = {wjr_cov_pkg::PHASE_SETTLE};
      bins pulse_1 = {wjr_cov_pkg::PHASE_PULSE_1};
      bins pulse_2 = {wjr_cov_pkg::PHASE_PULSE_2};
      bins pulse_3 = {wjr_cov_pkg::PHASE_PULSE_3};
      bins pulse_4 = {wjr_cov_pkg::PHASE_PULSE_4};
      bins clear = {wjr_cov_pkg::PHASE_CLEAR};
    }
    x_cause_phase : cross cp_cause, cp_phase;
  endgroup

  cg_abort abort_cov = new();

  logic    done_r;

  // Session figures for the testbench cover module
  function automatic void publish_start();
    int unsigned longest = 0;
    wjr_cov_pkg::session_begin();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (i_cfg.part_en[p] && 32'(i_cfg.chain_len[p]) > longest) longest = 32'(i_cfg.chain_len[p]);
    end
    wjr_cov_pkg::session_len        = longest;
    wjr_cov_pkg::session_patterns   = (i_cfg.mode == MODE_STREAM) ? 0 : i_cfg.pattern_count;
    wjr_cov_pkg::session_window_min = 32'(i_cfg.window_min);
    wjr_cov_pkg::program_slots      = 0;
    for (int s = 0; s < NUM_CAPTURE_SLOTS; s++) begin
      if (!i_cfg.capture[s].enable) continue;
      wjr_cov_pkg::program_domain[wjr_cov_pkg::program_slots] = 32'(i_cfg.capture[s].domain);
      wjr_cov_pkg::program_pulses[wjr_cov_pkg::program_slots] = 32'(i_cfg.capture[s].pulses_m1) + 1;
      wjr_cov_pkg::program_slots++;
    end
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      wjr_cov_pkg::session_active = 1'b0;
    end else begin
      done_r <= i_status.done;
      if (i_cmd_start) publish_start();
      if (i_status.done && !done_r) begin
        end_cov.sample(i_status.cause);
        if (i_status.result == RESULT_INCOMPLETE) begin
          abort_cov.sample(i_status.cause, wjr_cov_pkg::abort_phase(i_status.cause));
        end
        wjr_cov_pkg::session_active = 1'b0;
      end
    end
  end

endmodule

bind wjr_regfile wjr_cov_regfile u_cov_regfile (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_cfg      (o_cfg),
  .i_cmd_start(o_cmd_start),
  .i_status   (i_status)
);
