// ============================================================================
// wjr_test_cam_abort_phases.svh : TAP reset and tester-clock loss in every phase
// ============================================================================

typedef enum int {
  CAM_AT_HANDOVER,
  CAM_AT_SHIFT,
  CAM_AT_SETTLE,
  CAM_AT_PULSE_1,
  CAM_AT_PULSE_2,
  CAM_AT_PULSE_3,
  CAM_AT_PULSE_4,
  CAM_AT_CLEAR
} cam_point_e;

localparam int unsigned CAM_NUM_POINTS = 8;
localparam int unsigned CAM_SLOW_PERIOD = 20000;

// Capture pulses of one domain of one partition
int unsigned cam_phase_pulses = 0;
int unsigned cam_phase_part = 0;
int unsigned cam_phase_domain = 0;

for (genvar phase_d = 0; phase_d < NUM_DOMAINS; phase_d++) begin : g_cam_phase_pulse
  for (genvar phase_p = 0; phase_p < NUM_PARTITIONS; phase_p++) begin : g_part
    always @(posedge part_clk[phase_p][phase_d]) begin
      if (phase_p == cam_phase_part && phase_d == cam_phase_domain && test_mode[phase_p]
          && !scan_en[phase_p])
        cam_phase_pulses++;
    end
  end
end

// Waits for the point of the session in partition part. The hand-over of a
// tester session lasts until the marker, so that point is taken before the
// marker is placed. A loss of the tester clock is reported 12 core cycles
// after its last edge, which is more than one pulse of the slow domain, so
// for pulse k from the second on that stop waits for pulse k - 1.
task automatic cam_phase_wait(cam_point_e point, int unsigned part, bit early);
  case (point)
    CAM_AT_HANDOVER: ;
    CAM_AT_SHIFT: begin
      wait (captured[part].size() >= 1 && scan_en[part] && test_mode[part]);
      repeat (generator.range(1, 12)) @(posedge part_clk[part][0]);
    end
    CAM_AT_SETTLE: begin
      wait (loaded[part].size() >= 2);
      @(posedge core_clk);
    end
    CAM_AT_CLEAR: begin
      // A class handle in a wait expression is evaluated before the test
      // starts, so the count is copied first
      int unsigned loads = session_set.patterns + 1;
      wait (loaded[part].size() == loads);
      wait (!test_mode[part]);
      @(posedge core_clk);
    end
    default: begin
      int unsigned pulses = int'(point) - int'(CAM_AT_PULSE_1) + 1;
      int unsigned first_count;
      if (early && pulses > 1) pulses--;
      wait (loaded[part].size() >= 2);
      first_count = cam_phase_pulses;
      wait (cam_phase_pulses == first_count + pulses);
    end
  endcase
endtask

// Tester sessions of two partitions, each ended at one point by TRST or by
// the tester clock stopping. The capture program starts with four pulses of
// a 50 MHz domain, so that each pulse lasts ten core cycles.
// Every session must read incomplete with its cause, except at the clear
// step, where the session may also complete. The scan-out pins read zero
// and test mode is low after every session.
task automatic test_cam_abort_phases();
  logic     [NUM_PARTITIONS-1:0] first;
  logic     [NUM_PARTITIONS-1:0] second;
  logic     [   STATUS_BITS-1:0] status;
  logic     [              31:0] data;
  program_t                      sweep_program;
  int unsigned                   slow;
  int unsigned                   completed = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 600000;
  setup_tester(8);
  two_sessions(first, second);

  // Four pulses of one slow domain, then one pulse of another, in the
  // longest window
  slow = generator.range(0, NUM_DOMAINS - 1);
  for (int s = 0; s < 4; s++) sweep_program[s] = '{s == 0, slow, 4};
  sweep_program[1] = '{1'b1, (slow + 1) % NUM_DOMAINS, 1};
  tap_write(REG_CAPTURE_CFG, capture_cfg_word(sweep_program));
  session_window_min = 63;
  tap_write(REG_WINDOW_CFG, 32'(session_window_min) << 8);
  u_mon.enable = 1'b0;
  u_clk.set_func(slow, CAM_SLOW_PERIOD, 700);
  u_mon.func_high[slow] = CAM_SLOW_PERIOD / 2;
  u_mon.func_low[slow]  = CAM_SLOW_PERIOD / 2;
  #(3 * CAM_SLOW_PERIOD);
  u_mon.enable     = 1'b1;
  cam_phase_domain = slow;

  for (int by_clock = 0; by_clock < 2; by_clock++) begin
    for (int n = 0; n < CAM_NUM_POINTS; n++) begin
      cam_point_e                      point = cam_point_e'(n);
      logic        [NUM_PARTITIONS-1:0] active = (n % 2 == 0) ? first : second;
      int unsigned                     cause = (by_clock != 0) ? CAUSE_TESTER_CLOCK : CAUSE_TAP_RESET;
      int unsigned                     error_bit = (by_clock != 0) ? ERROR_TESTER_CLOCK : ERROR_TAP_RESET;
      string                           label;

      label = $sformatf("%s at %s", (by_clock != 0) ? "tester clock stop" : "TRST", point.name());
      cam_phase_part = 0;
      while (!active[cam_phase_part]) cam_phase_part++;

      prepare_session(active);
      if (point == CAM_AT_HANDOVER) begin
        clear_records();
        u_tester.clear();
        tap_write(REG_CMD, CMD_START);
        tap_wait_status(ST_START_READY, 1'b1, 200, status);
      end else begin
        begin_tester_session();
        cam_phase_wait(point, cam_phase_part, by_clock != 0);
      end

      // The abort
      // A shift pulse that is high when the tester clock stops lasts until
      // the tester branch is forced off, as for a stopped functional clock
      if (by_clock != 0) begin
        u_clk.tester_run = 1'b0;
        if (point == CAM_AT_SHIFT) begin
          for (int d = 0; d < NUM_DOMAINS; d++) u_mon.stretch_rise[d] = $time;
        end
        repeat (40) @(posedge core_clk);
      end else begin
        u_tap.pulse_trst(generator.range(2000, 40000));
        tap_forget();
      end

      wait_idle(32, status);
      if (point == CAM_AT_CLEAR && status[6:4] == RESULT_COMPLETE) begin
        completed++;
        read_reg(REG_ERROR, data);
        write_reg(REG_ERROR, data);
      end else begin
        check_aborted(cause, error_bit, label);
      end
      check(test_mode == '0 && scan_en == '0 && tester_so == '0, $sformatf(
            "%s: test mode 0x%02h, scan enable 0x%02h, scan-out pins 0x%04h after the session",
            label, test_mode, scan_en, tester_so));
      u_tester.hold_marker_low();
      if (by_clock != 0) begin
        u_clk.tester_run = 1'b1;
        repeat (200) @(posedge core_clk);
        for (int d = 0; d < NUM_DOMAINS; d++) u_mon.stretch_rise[d] = -1;
      end
      tap_status(status);
      check(!status[ST_STARTED] && !status[ST_START_READY] && !status[ST_BUSY], $sformatf(
            "%s: status segment 0x%02h after the session", label, status));
    end
  end

  finish_test($sformatf(
              ", TRST and tester-clock stop at %0d points, four pulses of domain %0d at 50 MHz, %0d aborts at the clear step let the session complete",
              CAM_NUM_POINTS, slow, completed));
endtask
