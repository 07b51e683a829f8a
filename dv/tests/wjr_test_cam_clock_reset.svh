// ============================================================================
// wjr_test_cam_clock_reset.svh : Core reset in the clock hand-over, camera build
// ============================================================================

string cam_reset_failed[$];

// Writes only the registers that differ from zero, because every
// configuration register resets to zero and the start must follow the reset
// as closely as the register port allows
task automatic cam_reset_program(bit tester);
  write_reg(REG_CTRL, tester ? 32'd3 : 32'd1);
  write_reg(REG_PART_ENABLE, 32'(cam_clock_enable));
  write_reg(REG_WINDOW_CFG, (32'(CAM_CLOCK_WINDOW_MIN) << 8) | 32'h11);
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(cam_clock_program));
  write_reg(REG_PATTERN_COUNT, CAM_CLOCK_PATTERNS);
  for (int a = 0; a < CAM_CLOCK_ACTIVE; a++) begin
    write_reg(REG_CHAIN_LEN + 12'(4 * cam_clock_part[a]), cam_clock_len[a]);
    write_reg(REG_STATIC_MASK + 12'(4 * cam_clock_part[a]), 32'(1) << cam_clock_group[a]);
    write_reg64(REG_GOLDEN + 12'(8 * cam_clock_part[a]), cam_clock_misr[a]);
  end
  write_reg64(REG_SEED, cam_clock_seed);
  if (tester) write_reg(REG_PIN_MAP, cam_clock_pin_map);
endtask

// One sweep point. An LBIST run started from APB, or a tester session
// started through the TAP from its reset state, is aborted by CMD.ABORT zero or one core cycle
// after a functional gate was seen closed, i_core_rst_n is pulsed low
// offset core cycles after the abort edge, and an LBIST run is programmed
// and started from APB as soon as the register port answers (after a tester
// session, once the TAP access of its start has ended), which must be
// accepted at the first write. With stop, an
// LBIST run is started and the clock of domain instead stops low offset core
// cycles after the grant, the abort follows within a cycle and the reset one
// to four cycles later, and the clock runs again while the next take waits.
task automatic cam_reset_point(bit tap_start, bit stop, int unsigned domain, int unsigned offset,
                               string what, inout int unsigned landed);
  int unsigned core_period = u_clk.core_high + u_clk.core_low;
  int unsigned failures_before = failures;
  int unsigned monitor_before = monitor_errors();
  int unsigned restart_delay = generator.range(20, 160);
  longint      start = core_cycle;
  longint      event_time;
  longint      reset_at;

  // Aborted session
  write_reg(REG_ERROR, 32'hFFFF_FFFF);
  clear_records();
  if (tap_start) begin
    u_tap.pulse_trst(4000);
    tap_forget();
    write_reg(REG_CTRL, 32'd3);
    write_reg(REG_PIN_MAP, cam_clock_pin_map);
    tap_go_idle();
    network_open();
    cam_clock_arm();
    fork
      tap_write(REG_CMD, CMD_START);
    join_none
  end else begin
    cam_clock_arm();
    write_reg(REG_CMD, CMD_START);
  end
  if (stop) begin
    longint raised;
    while (!sm_gnt && core_cycle - start < 4000) @(posedge core_clk);
    raised = $time;
    while ($time < raised + longint'(offset) * core_period) @(posedge core_clk);
    u_clk.stop_func(domain, 1'b0);
    repeat (generator.range(0, 1)) @(posedge core_clk);
  end else begin
    while (cam_clock_take_seen < 0 && core_cycle - start < 4000) @(posedge core_clk);
    if (cam_clock_take_seen < 0) begin
      check(1'b0, {what, ": the take never closed a functional gate"});
      cam_clock_armed = 1'b0;
      wait (ops_done == ops_posted);
      return;
    end
    repeat (generator.range(0, 1)) @(posedge core_clk);
  end
  write_reg(REG_CMD, CMD_ABORT);

  // The write completed at the rising edge before the return
  event_time = $time - u_clk.core_high;
  if (cam_clock_landed(event_time, event_time)) landed++;

  // Core reset offset core cycles after the abort edge, or one to four after
  // it when the clock stopped. The safety-manager model shares the reset, so
  // the pulse lasts four to six cycles until the request reads low, and the
  // model never grants a request of the aborted run.
  reset_at = event_time + longint'(stop ? generator.range(1, 4) : offset) * core_period;
  while ($time < reset_at) @(posedge core_clk);
  @(negedge core_clk);
  core_rst_n = 1'b0;
  repeat (generator.range(4, 6)) @(negedge core_clk);
  core_rst_n = 1'b1;

  // The CMD.START of a tester session can still be in flight on the TAP at
  // the reset, and the specification has it performed again after the
  // reset, where functional mode refuses it. The following run therefore
  // waits until the access segment reads idle and clears that error first.
  // The host does not check that access, because its bound of 8 TCK cycles
  // does not hold across a core reset.
  if (tap_start) begin
    logic [STATUS_BITS-1:0] status;
    wait (ops_done == ops_posted);
    pending_valid = 1'b0;
    tap_wait_status(ST_ACCESS_BUSY, 1'b0, 8, status);
    write_reg(REG_ERROR, 32'hFFFF_FFFF);
  end

  // Following run at once
  clear_records();
  cam_reset_program(1'b0);
  if (stop) begin
    fork
      begin
        repeat (restart_delay) @(posedge core_clk);
        u_clk.start_func(domain);
      end
    join_none
  end
  cam_clock_follow(what, 1'b1);

  // The core reset left the TAP and its SIB settings as they were, so the
  // host keeps its record of them until the next TRST
  if (tap_start) wait (ops_done == ops_posted);
  if (failures != failures_before || monitor_errors() != monitor_before) begin
    cam_reset_failed.push_back($sformatf("%s (%0d checks, %0d monitor errors)", what,
                                         failures - failures_before,
                                         monitor_errors() - monitor_before));
  end
  note($sformatf("%s: take seen at %0d, abort edge at %0d", what, cam_clock_take_seen,
                 event_time));
endtask

task automatic cam_reset_sweep(bit tap_start, bit stop, int unsigned first, int unsigned last,
                               int unsigned step, string tag, inout int unsigned landed,
                               inout int unsigned points);
  int unsigned domain = generator.range(0, NUM_DOMAINS - 1);
  for (int unsigned offset = first; offset <= last; offset += step) begin
    string what = $sformatf("%s, %s %0d core cycles after the %s", tag,
                            stop ? $sformatf("domain %0d stopped", domain) : "reset", offset,
                            stop ? "grant" : "abort");
    cam_reset_point(tap_start, stop, domain, offset, what, landed);
    points++;
  end
  check_func_clocks_running_cam({tag, ", after the sweep"});
endtask

// Every partition clock of every active partition gives its functional
// pulses
task automatic check_func_clocks_running_cam(string what);
  int unsigned prior[NUM_PARTITIONS][NUM_DOMAINS];
  int unsigned core_period = u_clk.core_high + u_clk.core_low;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) prior[p][d] = u_mon.total_pulses[p][d];
  end
  repeat (200) @(posedge core_clk);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      int unsigned expected = 200 * core_period / (u_clk.func_high[d] + u_clk.func_low[d]);
      int unsigned seen = u_mon.total_pulses[p][d] - prior[p][d];
      check(seen + 2 >= expected && seen <= expected + 2, $sformatf(
            "%s: partition %0d domain %0d gave %0d pulses in 200 core cycles, expected %0d", what,
            p, d, seen, expected));
    end
  end
endtask

// ============================================================================
// Test
// ============================================================================
// LBIST runs from APB and tester sessions started through the TAP, aborted
// by CMD.ABORT in the clock hand-over, then a core reset swept across three
// functional periods after the abort edge in core-cycle steps, then an LBIST
// run at once that must pass against the model. All functional clocks at
// 480 MHz, then at 50 MHz, and a 50 MHz domain that stops in the reset
// window and runs again while the next take waits. At 50 MHz each seed takes
// every STEP-th offset (+RESET_STEP, 2 unless given, twice that for tester
// sessions), starting at seed % STEP, so that STEP seeds cover them all.
task automatic test_cam_clock_reset();
  localparam int unsigned FAST_LAST = 5;
  localparam int unsigned SLOW_LAST = 29;
  logic [31:0] data;
  int unsigned landed = 0;
  int unsigned points = 0;
  int unsigned step;
  int unsigned phase;
  string       failed_text = "";

  if (!$value$plusargs("RESET_STEP=%d", step) || step == 0) step = 2;
  phase = seed % step;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 2000000;
  set_func_clocks(CAM_CLOCK_FAST);
  set_shift_ratio(2);
  u_sm.grant_delay   = 1;
  u_sm.release_delay = 2;
  clear_records();
  apply_reset(20);
  read_reg(REG_ID, data);
  cam_clock_setup(1'b1);

  // All at 480 MHz, then at 50 MHz. The sweeps share one call site, because
  // the simulator copies a task into its caller at every call site.
  for (int n = 0; n < 5; n++) begin
    bit    tap_start = n == 1 || n == 3;
    bit    slow = n >= 2;
    string tag = $sformatf("%s at %s", tap_start ? "tester session" : "LBIST",
                           slow ? "50 MHz" : "480 MHz");
    if (n == 2) change_func_clocks(CAM_CLOCK_SLOW);
    cam_reset_sweep(tap_start, n == 4, slow ? phase : 0, slow ? SLOW_LAST : FAST_LAST,
                    (n == 3) ? 2 * step : (slow ? step : 1), tag, landed, points);
  end

  check(landed != 0, $sformatf("none of %0d aborts landed in a hand-over", points));
  foreach (cam_reset_failed[n]) $display("INFO %s: failed point: %s", test_name, cam_reset_failed[n]);
  if (cam_reset_failed.size() != 0)
    failed_text = $sformatf(", %0d points failed", cam_reset_failed.size());
  finish_test($sformatf(", %0d points, %0d aborts in a hand-over%s", points, landed, failed_text));
endtask
