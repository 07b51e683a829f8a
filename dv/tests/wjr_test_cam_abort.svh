// ============================================================================
// wjr_test_cam_abort.svh : TAP reset, stopped tester clock, core reset, miss
// ============================================================================

localparam int unsigned CAUSE_CAPTURE_MISS = 4;
localparam int unsigned CAUSE_TAP_RESET = 7;
localparam int unsigned CAUSE_TESTER_CLOCK = 8;
localparam int unsigned ERROR_TAP_RESET = 6;
localparam int unsigned ERROR_CAPTURE_MISS = 7;
localparam int unsigned ERROR_CONFIG = 13;
localparam int unsigned ERROR_TESTER_CLOCK = 14;

// The abort bound is counted from the core edge that sees the event, which
// is up to three core cycles after a TAP reset, and a functional pulse can
// only show on the pin at the next rising edge of its clock. The test
// allows two functional periods for that, because an edge that falls on a
// tester-clock edge is not counted as functional.
localparam int unsigned ABORT_BOUND = 64;
localparam int unsigned TAP_RESET_SYNC = 3;
localparam int unsigned TESTER_CLOCK_REPORT = 17;

// ============================================================================
// Return of the functional clocks
// ============================================================================
// A functional pulse on o_part_clk[p][d] rises with i_func_clk[d] and not
// with the tester clock. The first one after the monitor is armed is kept.
longint last_func_rise[NUM_DOMAINS];
longint last_tester_rise = -1;
bit     return_armed = 1'b0;
longint return_first [NUM_PARTITIONS] [NUM_DOMAINS];

for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_func_rise
  initial last_func_rise[d] = -1;
  always @(posedge func_clk[d]) last_func_rise[d] = $time;
end

always @(posedge tester_clk) last_tester_rise = $time;

for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_return
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always @(posedge part_clk[p][d]) begin
      longint rise;
      rise = $time;
      #1;
      if (return_armed && return_first[p][d] < 0 && last_func_rise[d] == rise
          && last_tester_rise != rise)
        return_first[p][d] = rise;
    end
  end
end

function automatic void arm_return();
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) return_first[p][d] = -1;
  end
  return_armed = 1'b1;
endfunction

// Worst time from the event to the first functional pulse on every clock of
// the partitions, in core cycles, checked against the bound
function automatic real check_return(logic [NUM_PARTITIONS-1:0] parts, longint event_time,
                                     int unsigned bound_cycles, int unsigned func_period,
                                     string label);
  longint core_period = u_clk.core_high + u_clk.core_low;
  longint limit = bound_cycles * core_period + 2 * func_period;
  longint worst = 0;
  return_armed = 1'b0;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!parts[p]) continue;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      longint delay = return_first[p][d] - event_time;
      check(return_first[p][d] >= 0 && delay <= limit, $sformatf(
            "%s: functional clock of partition %0d domain %0d back %0d ps after the event, limit %0d ps",
            label, p, d, (return_first[p][d] < 0) ? -1 : delay, limit));
      if (return_first[p][d] >= 0 && delay > worst) worst = delay;
    end
  end
  return real'(worst) / core_period;
endfunction

// ============================================================================
// Common steps
// ============================================================================
// Waits over APB for the end of the aborted session and checks the status,
// the cause, its ERROR bit and that the partitions left test mode
task automatic check_aborted(int unsigned cause, int unsigned error_bit, string label);
  logic [31:0] status;
  logic [31:0] data;
  wait_idle(32, status);
  check(status[2] && status[6:4] == RESULT_INCOMPL && status[11:8] == cause, $sformatf(
        "%s: STATUS 0x%08h, expected done, INCOMPL, cause %0d", label, status, cause));
  read_reg(REG_ERROR, data);
  check(data[error_bit], $sformatf("%s: ERROR 0x%08h without bit %0d", label, data, error_bit));
  check(test_mode == 0 && scan_en == 0, $sformatf(
        "%s: o_test_mode 0x%02h, o_scan_en 0x%02h after the clear step", label, test_mode,
        scan_en));
  check(tester_so == 0, $sformatf("%s: scan-out pins 0x%04h after the clear step", label,
                                  tester_so));
  write_reg(REG_ERROR, 32'hFFFF_FFFF);
endtask

// A tester cycle inside the session, after the marker and before the last
// response
function automatic longint session_cycle_inside();
  return session_marker + generator.range(12, int'(last_response_cycle() - session_marker) - 4);
endfunction

// Partitions of the cube set for the first session and the later one
function automatic void two_sessions(output logic [NUM_PARTITIONS-1:0] first,
                                     output logic [NUM_PARTITIONS-1:0] second);
  int unsigned order[$];
  int unsigned per_session = NUM_PINS / cube_channels;
  for (int p = 0; p < NUM_PARTITIONS; p++) order.insert(generator.range(0, order.size()), p);
  first  = '0;
  second = '0;
  for (int i = 0; i < per_session; i++) first[order[i]] = 1'b1;
  for (int i = 0; i < per_session; i++) second[order[(per_session+i)%NUM_PARTITIONS]] = 1'b1;
endfunction

// ============================================================================
// TAP reset in mid-session
// ============================================================================
// TRST on odd seeds, five TMS cycles on even ones, at a random cycle of the
// session. The session aborts with TAP_RESET, the functional clocks are back
// within the abort bound, and a later session passes.
task automatic test_cam_tap_reset();
  logic    [NUM_PARTITIONS-1:0] first;
  logic    [NUM_PARTITIONS-1:0] second;
  logic       [STATUS_BITS-1:0] status;
  longint                       reset_cycle;
  real                          worst;
  bit                           by_trst = seed % 2 == 1;
  string                        reset_kind;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  setup_tester(8);
  two_sessions(first, second);

  prepare_session(first);
  begin_tester_session();
  reset_cycle = session_cycle_inside();
  u_tester.wait_cycle(reset_cycle);
  arm_return();
  if (by_trst) u_tap.pulse_trst(generator.range(2000, 40000));
  else tap_reset_by_tms();
  if (by_trst) reset_kind = "TRST";
  else reset_kind = "TMS";
  note($sformatf("TAP reset by %s in tester cycle %0d", reset_kind, reset_cycle));
  repeat (ABORT_BOUND + 40) @(posedge core_clk);
  worst = check_return(first, u_tap.reset_entry_time, ABORT_BOUND + TAP_RESET_SYNC, 2083,
                       "TAP reset");
  check_aborted(CAUSE_TAP_RESET, ERROR_TAP_RESET, "TAP reset");

  // The TAP starts again from Test-Logic-Reset with both SIBs closed
  tap_forget();
  tap_go_idle();
  tap_status(status);
  check(!status[ST_STARTED] && !status[ST_START_READY] && !status[ST_BUSY], $sformatf(
        "status segment 0x%02h after the aborted session", status));

  // A later session passes
  prepare_session(second);
  run_tester_session();
  check_tester_session("session after the TAP reset");
  finish_test($sformatf(", TAP reset by %s, functional clocks back after %.1f core cycles",
                        reset_kind, worst));
endtask

// ============================================================================
// Stopped tester clock
// ============================================================================
// The tester clock stops in mid-session, parked high on odd seeds and low
// on even ones. The session aborts with TESTER_CLOCK, the clear step
// completes without the tester clock, and a later session passes once the
// clock runs again.
task automatic test_cam_tester_clock();
  logic    [NUM_PARTITIONS-1:0] first;
  logic    [NUM_PARTITIONS-1:0] second;
  logic       [STATUS_BITS-1:0] status;
  longint                       stop_time;
  longint                       idle_cycle;
  longint                       stop_cycle;
  real                          worst;
  bit                           park_high = seed % 2 == 1;
  string                        level;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  setup_tester(8);
  two_sessions(first, second);

  prepare_session(first);
  begin_tester_session();
  u_tester.wait_cycle(session_cycle_inside());
  if (park_high) @(posedge tester_clk);
  else @(negedge tester_clk);
  #1;
  u_clk.tester_run = 1'b0;
  stop_time  = last_tester_rise;
  stop_cycle = core_cycle;
  arm_return();
  if (park_high) level = "high";
  else level = "low";
  note($sformatf("tester clock stopped %s", level));

  // The loss is reported within 17 core cycles of the last rising edge, and
  // the functional clocks return within the abort bound after that.
  begin
    logic [31:0] data;
    do begin
      repeat (32) @(posedge core_clk);
      read_reg(REG_STATUS, data);
    end while (data[0] && core_cycle - stop_cycle < 100000);
    idle_cycle = core_cycle;
  end
  worst = check_return(first, stop_time, TESTER_CLOCK_REPORT + ABORT_BOUND, 2083,
                       "stopped tester clock");
  check_aborted(CAUSE_TESTER_CLOCK, ERROR_TESTER_CLOCK, "stopped tester clock");
  tap_status(status);
  check(!status[ST_STARTED] && !status[ST_BUSY], $sformatf(
        "status segment 0x%02h after the aborted session", status));

  // The clock runs again and a later session passes
  u_clk.tester_run = 1'b1;
  repeat (200) @(posedge core_clk);
  prepare_session(second);
  run_tester_session();
  check_tester_session("session after the stopped tester clock");
  finish_test($sformatf(
              ", clock parked %s, idle %0d core cycles after the stop, functional clocks back after %.1f",
              level, idle_cycle - stop_cycle, worst));
endtask

// ============================================================================
// Core reset while the tester clock is stopped
// ============================================================================
// The tester clock stops in mid-session and the core is reset before the
// clock-loss detector can act. Scan enable falls, the functional clocks
// return, the status segment shows the core in reset, an APB access right
// after the reset completes, and after a new configuration a session passes.
task automatic test_cam_core_reset();
  localparam int unsigned RESET_CYCLES = 1000;
  localparam int unsigned RESET_RELEASE = 16;
  logic    [NUM_PARTITIONS-1:0] first;
  logic    [NUM_PARTITIONS-1:0] second;
  logic       [STATUS_BITS-1:0] status;
  logic                  [31:0] data;
  longint                       reset_time;
  longint                       release_cycle;
  longint                       ready_cycle;
  real                          worst;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  setup_tester(8);
  two_sessions(first, second);

  prepare_session(first);
  begin_tester_session();
  u_tester.wait_cycle(session_cycle_inside());
  u_clk.tester_run = 1'b0;
  repeat (generator.range(2, 20)) @(posedge core_clk);

  // Core reset, which the partition clocks and scan enable must follow
  // through the core-domain session flop
  @(negedge core_clk);
  core_rst_n = 1'b0;
  @(posedge core_clk);
  reset_time = $time;
  arm_return();
  repeat (4) @(posedge core_clk);
  check(scan_en == 0, $sformatf("o_scan_en 0x%02h four core cycles into the core reset", scan_en));
  fork
    repeat (RESET_CYCLES) @(posedge core_clk);
    begin
      repeat (100) @(posedge core_clk);
      tap_status(status);
      check(!status[ST_CORE_READY], $sformatf(
            "status segment 0x%02h during the core reset", status));
    end
  join
  worst = check_return(first, reset_time, ABORT_BOUND, 2083, "core reset");
  check(test_mode == 0 && scan_en == 0 && tester_so == 0, $sformatf(
        "during the core reset: o_test_mode 0x%02h, o_scan_en 0x%02h, scan-out pins 0x%04h",
        test_mode, scan_en, tester_so));
  check(!sm_req && !apb_pready, "o_sm_req or o_apb_pready high during the core reset");

  // An APB access waiting when the reset ends completes in the first cycle
  // after the internal reset
  @(negedge core_clk);
  core_rst_n    = 1'b1;
  release_cycle = core_cycle;
  read_reg(REG_STATUS, data);
  ready_cycle = core_cycle;
  check(data == 0, $sformatf("STATUS 0x%08h right after the core reset", data));
  check(ready_cycle - release_cycle <= RESET_RELEASE + 4, $sformatf(
        "first APB access completed %0d core cycles after the reset was released",
        ready_cycle - release_cycle));
  read_reg(REG_PIN_MAP, data);
  check(data == 0, $sformatf("PIN_MAP 0x%08h after the core reset", data));
  tap_wait_status(ST_CORE_READY, 1'b1, 10, status);
  check(!status[ST_BUSY] && !status[ST_STARTED] && !status[ST_START_READY], $sformatf(
        "status segment 0x%02h after the core reset", status));

  // The tester clock runs again, the configuration is written anew and a
  // later session passes
  u_clk.tester_run = 1'b1;
  repeat (200) @(posedge core_clk);
  tap_write(REG_WINDOW_CFG, 32'(session_window_min) << 8);
  write_common_config();
  prepare_session(second);
  run_tester_session();
  check_tester_session("session after the core reset");
  finish_test($sformatf(", first APB access %0d core cycles after release, clocks back after %.1f",
                        ready_cycle - release_cycle, worst));
endtask

// ============================================================================
// Capture that misses its tester window
// ============================================================================
// Four slots of four pulses at 50 MHz cannot finish in a window of W + 1
// cycles, so the session ends with CAPTURE_MISS in window 0. A later session
// with a long window and fast clocks passes.
task automatic test_cam_capture_miss();
  localparam int unsigned SLOW_PERIOD = 20000;
  program_t                     slow_program;
  logic    [NUM_PARTITIONS-1:0] first;
  logic    [NUM_PARTITIONS-1:0] second;
  logic       [STATUS_BITS-1:0] status;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  setup_tester(8);
  two_sessions(first, second);

  for (int s = 0; s < 4; s++) slow_program[s] = '{1'b1, (s + seed) % 4, 4};
  change_func_clocks(SLOW_PERIOD);
  tap_write(REG_CAPTURE_CFG, capture_cfg_word(slow_program));
  tap_write(REG_WINDOW_CFG, 32'(cube_warmup + 1) << 8);
  prepare_session(first);
  begin_tester_session();

  // Scan enable falls for window 0 and never rises again: no advance
  // follows the window, and the session ends
  begin
    int unsigned part = 0;
    while (!first[part]) part++;
    wait (loaded[part].size() != 0);
    wait (test_mode == 0);
    repeat (200) @(posedge core_clk);
    check_aborted(CAUSE_CAPTURE_MISS, ERROR_CAPTURE_MISS, "capture miss");
    check(loaded[part].size() == 1 && captured[part].size() == 0, $sformatf(
          "partition %0d: %0d loads and %0d completed windows in a session that missed window 0",
          part, loaded[part].size(), captured[part].size()));
  end
  tap_status(status);
  check(!status[ST_STARTED] && !status[ST_BUSY], $sformatf(
        "status segment 0x%02h after the aborted session", status));

  // Long window and fast clocks again
  change_func_clocks(2083);
  tap_write(REG_CAPTURE_CFG, capture_cfg_word(session_program));
  tap_write(REG_WINDOW_CFG, 32'(session_window_min) << 8);
  prepare_session(second);
  run_tester_session();
  check_tester_session("session after the capture miss");
  finish_test("");
endtask
