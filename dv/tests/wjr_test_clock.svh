// ============================================================================
// wjr_test_clock.svh : Hand-over race, stopped capture clock, double-pulse abort
// ============================================================================

localparam int unsigned CLOCK_CAUSE_SW_ABORT = 1;
localparam int unsigned CLOCK_CAUSE_GRANT_REVOKED = 2;
localparam int unsigned CLOCK_CAUSE_CAPTURE_CLOCK = 10;
localparam int unsigned CLOCK_ERROR_GRANT_REVOKED = 1;
localparam int unsigned CLOCK_ERROR_SW_ABORT = 4;
localparam int unsigned CLOCK_ERROR_START_REFUSED = 12;
localparam int unsigned CLOCK_ERROR_CONFIG = 13;
localparam int unsigned CLOCK_ERROR_FUNC_CLOCK = 15;
localparam int unsigned CLOCK_ABORT_BOUND = 64;
localparam int unsigned CLOCK_CAPTURE_LIMIT = 512;
localparam int unsigned CLOCK_FAST_PERIOD = 2083;
localparam int unsigned CLOCK_SLOW_PERIOD = 20000;

// The capture-clock limit starts when the core domain sees the start of the
// first slot. The tests allow four core cycles for that crossing after the
// shift cycle in which the start is issued, which is two shift cycles plus
// the fall settle of one cycle (WINDOW_CFG of the tests) after the window
// opens.
localparam int unsigned CLOCK_START_CROSSING = 4;
localparam int unsigned CLOCK_START_SHIFT_CYCLES = 3;

// ============================================================================
// Edge trackers
// ============================================================================
// Last rise and rise count of every partition clock, the last window opening
// of every partition, and for a take under watch the first functional edge
// that an active partition did not get and the first rise of test mode
longint                      clock_part_rise  [NUM_PARTITIONS] [NUM_DOMAINS];
int unsigned                 clock_part_count [NUM_PARTITIONS] [NUM_DOMAINS];
longint                      clock_window_open[NUM_PARTITIONS];
bit                          clock_take_armed = 1'b0;
logic   [NUM_PARTITIONS-1:0] clock_take_parts = '0;
logic   [   NUM_DOMAINS-1:0] clock_take_domains = '1;
longint                      clock_take_seen = -1;
longint                      clock_mode_rise = -1;
longint                      clock_mode_fall = -1;

// Windows of one watched partition and the first capture pulse of one
// watched domain in the latest of them
int unsigned                 clock_watch_part = 0;
int unsigned                 clock_watch_domain = 0;
int unsigned                 clock_watch_windows = 0;
longint                      clock_watch_open = -1;
longint                      clock_watch_first = -1;

// High time of every pulse of the watched partition and domain since the
// latest window opening
longint                      clock_watch_widths[$];

for (genvar clock_p = 0; clock_p < NUM_PARTITIONS; clock_p++) begin : g_clock_part
  initial clock_window_open[clock_p] = -1;

  always @(negedge scan_en[clock_p]) begin
    if (test_mode[clock_p]) begin
      clock_window_open[clock_p] = $time;
      if (clock_p == clock_watch_part) begin
        clock_watch_windows++;
        clock_watch_open  = $time;
        clock_watch_first = -1;
        clock_watch_widths.delete();
      end
    end
  end

  for (genvar clock_d = 0; clock_d < NUM_DOMAINS; clock_d++) begin : g_domain
    initial begin
      clock_part_rise[clock_p][clock_d]  = -1;
      clock_part_count[clock_p][clock_d] = 0;
    end

    always @(negedge part_clk[clock_p][clock_d]) begin
      if (clock_p == clock_watch_part && clock_d == clock_watch_domain && clock_watch_open >= 0
          && clock_part_rise[clock_p][clock_d] >= clock_watch_open) begin
        clock_watch_widths.push_back($time - clock_part_rise[clock_p][clock_d]);
      end
    end

    always @(posedge part_clk[clock_p][clock_d]) begin
      clock_part_rise[clock_p][clock_d] = $time;
      clock_part_count[clock_p][clock_d]++;
      if (clock_p == clock_watch_part && clock_d == clock_watch_domain && test_mode[clock_p]
          && !scan_en[clock_p] && clock_watch_first < 0) begin
        clock_watch_first = $time;
      end
    end
  end
end

// A functional edge that reaches no partition clock of an active partition
// in the same step shows that the take has closed the functional gate
for (genvar clock_d = 0; clock_d < NUM_DOMAINS; clock_d++) begin : g_clock_take
  always @(posedge func_clk[clock_d]) begin
    longint rise;
    rise = $time;
    #1;
    if (clock_take_armed && clock_take_domains[clock_d] && clock_take_seen < 0) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (clock_take_parts[p] && clock_part_rise[p][clock_d] != rise) clock_take_seen = rise;
      end
    end
  end
end

always @(test_mode) begin
  if (clock_take_armed && |test_mode && clock_mode_rise < 0) clock_mode_rise = $time;
  if (!(|test_mode)) clock_mode_fall = $time;
end

function automatic void clock_take_arm(logic [NUM_PARTITIONS-1:0] parts,
                                       logic [NUM_DOMAINS-1:0] domains = '1);
  clock_take_parts   = parts;
  clock_take_domains = domains;
  clock_take_seen    = -1;
  clock_mode_rise    = -1;
  clock_take_armed   = 1'b1;
endfunction

// An abort seen at event_time lands in the hand-over when the take had
// closed a functional gate and test mode had not yet risen
function automatic bit clock_take_landed(longint event_time);
  clock_take_armed = 1'b0;
  return clock_take_seen >= 0 && clock_take_seen < event_time
         && (clock_mode_rise < 0 || clock_mode_rise > event_time);
endfunction

function automatic int unsigned clock_first_active(logic [NUM_PARTITIONS-1:0] parts);
  for (int p = 0; p < NUM_PARTITIONS; p++) if (parts[p]) return p;
  return 0;
endfunction

// Three partitions drawn per seed
function automatic logic [7:0] clock_draw_active(wjr_tb_random generator);
  logic [7:0] active = '0;
  while ($countones(active) < 3) active[generator.range(0, NUM_PARTITIONS - 1)] = 1'b1;
  return active;
endfunction

// ============================================================================
// Common steps
// ============================================================================
// New functional periods while no session runs. The clock monitor is off
// while old and new phases meet.
task automatic clock_set_periods(int unsigned period[NUM_DOMAINS]);
  int unsigned longest = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (u_clk.func_high[d] + u_clk.func_low[d] > longest)
      longest = u_clk.func_high[d] + u_clk.func_low[d];
    if (period[d] > longest) longest = period[d];
  end
  u_mon.enable = 1'b0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    u_clk.set_func(d, period[d], 211 + 263 * d);
    u_mon.func_high[d] = (period[d] + 1) / 2;
    u_mon.func_low[d]  = period[d] / 2;
  end
  #(3 * longest);
  u_mon.enable = 1'b1;
endtask

task automatic clock_set_all(int unsigned period);
  int unsigned periods[NUM_DOMAINS];
  foreach (periods[d]) periods[d] = period;
  clock_set_periods(periods);
endtask

// Writes CMD.START until it is not refused, clearing START_REFUSED after
// every refusal
task automatic clock_start_retry(string what, output int unsigned tries);
  logic [31:0] data;
  bit          refused = 1'b1;
  tries = 0;
  while (refused && tries < 500) begin
    write_reg(REG_CMD, CMD_START);
    read_reg(REG_ERROR, data);
    refused = data[CLOCK_ERROR_START_REFUSED];
    check(!data[CLOCK_ERROR_CONFIG], $sformatf("%s: start refused with ERROR.CONFIG", what));
    if (refused) write_reg(REG_ERROR, 32'(1) << CLOCK_ERROR_START_REFUSED);
    tries++;
  end
  check(!refused, $sformatf("%s: start still refused after %0d tries", what, tries));
endtask

// Like check_clock_return, for the domains other than skip (NUM_DOMAINS for
// none), with the bound in core cycles from event_time
task automatic clock_check_return(logic [7:0] active, int unsigned skip, longint event_time,
                                  int unsigned bound, string what, output real latest);
  int unsigned core_period = u_clk.core_high + u_clk.core_low;
  latest = 0.0;
  while ($time < event_time + (bound + 160) * core_period) @(posedge core_clk);
  edge_log = 1'b0;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!active[p]) continue;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      longint period = u_clk.func_high[d] + u_clk.func_low[d];
      int     i = edge_times[p][d].size() - 1;
      real    back;
      if (d == skip) continue;
      if (edge_times[p][d].size() < 4) begin
        check(1'b0, $sformatf("%s: partition %0d domain %0d clock not running after the abort",
                              what, p, d));
        continue;
      end
      while (i > 0 && edge_times[p][d][i] - edge_times[p][d][i-1] <= period + 2 &&
             edge_times[p][d][i] - edge_times[p][d][i-1] + 2 >= period) begin
        i--;
      end
      back = real'(edge_times[p][d][i] - event_time) / core_period;
      check(back <= real'(bound), $sformatf(
            "%s: partition %0d domain %0d functional clock back %.1f core cycles after the abort edge, bound %0d",
            what, p, d, back, bound));
      if (back > latest) latest = back;
    end
  end
endtask

// ============================================================================
// Clock hand-over race
// ============================================================================
// Stream sessions aborted in the hand-over by CMD.ABORT, one to three in a
// row, each followed at once by a new start retried while it is refused.
// The last start runs a session that must pass bit for bit.
task automatic clock_race_stream(wjr_tb_random generator, logic [7:0] active,
                                 int unsigned rounds, int unsigned max_delay, string tag,
                                 inout int unsigned landed, inout int unsigned aborts);
  wjr_tb_stream_set set;
  logic      [31:0] status;
  logic      [31:0] data;
  int unsigned      tries;

  set = stream_random_set(generator, active, 3, 8, 8);
  set.predict();
  check(set.unknown_bits == 0, $sformatf("%s: model sees %0d unknown bits", tag,
                                         set.unknown_bits));
  stream_prepare(set, generator);
  stream_program(set, 0);

  for (int r = 0; r < rounds; r++) begin
    string run = $sformatf("%s round %0d", tag, r);
    read_reg(REG_ERROR, data);
    write_reg(REG_ERROR, data);
    for (int a = 0; a <= r % 3; a++) begin
      int unsigned delay = generator.range(0, max_delay);
      clock_take_arm(active);
      if (a == 0) write_reg(REG_CMD, CMD_START);
      else clock_start_retry(run, tries);
      repeat (delay) @(posedge core_clk);
      stream_abort();
      check(abort_time >= 0, {run, ": abort write not seen"});
      if (clock_take_landed(abort_time)) landed++;
      aborts++;
      note($sformatf("%s: abort %0d after %0d core cycles, take seen at %0d, test mode at %0d",
                     run, a, delay, clock_take_seen, clock_mode_rise));
    end

    // The following session at once
    clock_start_retry(run, tries);
    clear_records();
    u_sink.packets.delete();
    u_sink.current.delete();
    stream_send_all(set);
    stream_wait_end(100000, status);
    check(status[2] && status[6:4] == RESULT_COMPLETE && status[11:8] == 0, $sformatf(
          "%s: following session STATUS 0x%08h, expected COMPLETE", run, status));
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (set.is_active(p)) stream_check_partition(set, p);
    end
    stream_check_lockstep(set);
    read_reg(REG_ERROR, data);
    check(data[CLOCK_ERROR_SW_ABORT] && (data & ~((32'(1) << CLOCK_ERROR_SW_ABORT) |
          (32'(1) << CLOCK_ERROR_START_REFUSED))) == 0, $sformatf(
          "%s: ERROR 0x%08h, expected SW_ABORT and at most START_REFUSED", run, data));
  end
endtask

// LBIST runs ended in the hand-over, one or two in a row, by a revocation of
// the grant or by CMD.ABORT, each followed by a new start and an immediate
// grant. The last start runs to a pass against the model.
task automatic clock_race_lbist(wjr_tb_random generator, logic [7:0] active, int unsigned rounds,
                                int unsigned max_delay, bit by_revoke, string tag,
                                inout int unsigned landed, inout int unsigned aborts);
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  logic             [63:0] signature        [];
  logic             [31:0] status;
  logic             [31:0] data;
  int unsigned             tries;
  int unsigned             dones_before;
  bit                      pass_seen;

  x_plan          = null;
  capture_program = lbist_draw_program(generator, 4);
  capture_fn      = new(capture_program);
  model = lbist_draw_model(generator, active, 24, 40, 4, 0, 0, generator.range(0, 3), capture_fn);
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.keep = 1'b0;
  model.run(capture_fn);
  lbist_program(model, capture_program, 0, 32'h0000_0011);
  u_sm.grant_delay   = 1;
  u_sm.release_delay = 2;

  for (int r = 0; r < rounds; r++) begin
    string run = $sformatf("%s round %0d", tag, r);
    read_reg(REG_ERROR, data);
    write_reg(REG_ERROR, data);
    for (int a = 0; a <= r % 2; a++) begin
      int unsigned revoked_before = u_sm.revocations;
      int unsigned delay = generator.range(1, max_delay);
      longint      event_time;
      if (by_revoke) u_sm.revoke_after = delay;
      clock_take_arm(active);
      if (a == 0) write_reg(REG_CMD, CMD_START);
      else clock_start_retry(run, tries);
      if (by_revoke) begin
        wait (u_sm.revocations != revoked_before);
        u_sm.revoke_after = 0;

        // The grant falls at this edge and is first sampled low at the next
        event_time = $time + u_clk.core_high + u_clk.core_low;
      end else begin
        wait (sm_gnt);
        repeat (delay) @(posedge core_clk);
        stream_abort();
        event_time = abort_time;
      end
      if (clock_take_landed(event_time)) landed++;
      aborts++;
      note($sformatf("%s: abort %0d, take seen at %0d, test mode at %0d, abort edge at %0d", run,
                     a, clock_take_seen, clock_mode_rise, event_time));
    end

    // The following run at once, granted in the next cycle
    clock_start_retry(run, tries);
    dones_before = u_sm.dones;
    clear_records();
    wait (u_sm.dones == dones_before + 1);
    pass_seen = u_sm.last_pass;
    wait (!sm_req);
    wait_idle(32, status);
    lbist_check_run(model, run, pass_seen, status);
    lbist_check_states(model, capture_fn, capture_program, run);
    read_reg(REG_ERROR, data);
    if (by_revoke) begin
      check(data[CLOCK_ERROR_GRANT_REVOKED], $sformatf(
            "%s: ERROR 0x%08h without GRANT_REVOKED", run, data));
    end else begin
      check(data[CLOCK_ERROR_SW_ABORT], $sformatf("%s: ERROR 0x%08h without SW_ABORT", run, data));
    end
    write_reg(REG_ERROR, data);
  end
endtask

task automatic test_clock_race();
  wjr_tb_random generator = new(seed_of(32'hC10C_0001));
  logic [ 7:0] active;
  logic [31:0] data;
  int unsigned abort_landed = 0;
  int unsigned abort_count = 0;
  int unsigned revoke_landed = 0;
  int unsigned revoke_count = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 200000;
  u_src.seed(seed_of(32'hC10C_0101));
  u_sink.seed(seed_of(32'hC10C_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 80;
  stream_clocks(2, CLOCK_FAST_PERIOD);
  apply_reset(20);
  read_reg(REG_ID, data);
  active = clock_draw_active(generator);

  // 480 MHz: a take lasts a few core cycles
  clock_race_stream(generator, active, 4, 8, "stream at 480 MHz", abort_landed, abort_count);
  clock_race_lbist(generator, active, 3, 8, 1'b0, "LBIST abort at 480 MHz", abort_landed,
                   abort_count);
  clock_race_lbist(generator, active, 3, 8, 1'b1, "LBIST revocation at 480 MHz", revoke_landed,
                   revoke_count);

  // 50 MHz: a slow OCC holds the take in its synchronizer for longer
  clock_set_all(CLOCK_SLOW_PERIOD);
  clock_race_stream(generator, active, 4, 40, "stream at 50 MHz", abort_landed, abort_count);
  clock_race_lbist(generator, active, 3, 40, 1'b0, "LBIST abort at 50 MHz", abort_landed,
                   abort_count);
  clock_race_lbist(generator, active, 3, 40, 1'b1, "LBIST revocation at 50 MHz", revoke_landed,
                   revoke_count);

  check(abort_landed != 0, $sformatf("none of %0d software aborts landed in a hand-over",
                                      abort_count));
  check(revoke_landed != 0, $sformatf("none of %0d revocations landed in a hand-over",
                                     revoke_count));
  check_func_clocks_running("after the last session");
  finish_test($sformatf(
              ", partitions 0x%02h, %0d of %0d software aborts and %0d of %0d revocations in a hand-over",
              active, abort_landed, abort_count, revoke_landed, revoke_count));
endtask

// ============================================================================
// Functional clock stopped in a session
// ============================================================================
// Stops the clock of domain d in one of two places: at the next advance
// (mid-shift) or on the first capture pulse of d in window 1 (mid-capture).
task automatic clock_stop_at(bit mid_capture, int unsigned part, int unsigned domain, bit high,
                             int unsigned advances);
  if (mid_capture) begin
    while (loaded[part].size() < 2) @(posedge core_clk);
    @(posedge part_clk[part][domain]);
  end else begin
    while (!(loaded[part].size() == 1 && load_advances[part] >= advances)) @(posedge core_clk);
  end
  u_clk.stop_func(domain, high);
endtask

// After the abort of a session whose capture program cannot finish: test
// mode no sooner low than the limit after the window opened, the other domains
// back within the abort bound of the latest abort edge that the limit
// allows, and no pulse of the stopped domain while it stays stopped.
// Returns the partition clock counts of the stopped domain at the abort.
task automatic clock_check_capture_abort(logic [7:0] active, int unsigned domain, string what,
                                         output int unsigned counts[NUM_PARTITIONS],
                                         output real latest);
  int unsigned core_period = u_clk.core_high + u_clk.core_low;
  int unsigned part = clock_first_active(active);
  longint      start = core_cycle;
  longint      opened;
  longint      latest_abort;
  longint      fall;

  while (|test_mode && core_cycle - start < 4 * CLOCK_CAPTURE_LIMIT + 20000) @(posedge core_clk);
  if (|test_mode) begin
    check(1'b0, {what, ": test mode still high, the session did not end"});
    finish_test("");
    return;
  end
  fall = clock_mode_fall;
  foreach (counts[p]) counts[p] = clock_part_count[p][domain];
  opened       = clock_window_open[part];
  latest_abort = opened + CLOCK_START_SHIFT_CYCLES * 2 * core_period
                 + (CLOCK_CAPTURE_LIMIT + CLOCK_START_CROSSING) * core_period;
  check(opened >= 0 && fall >= opened + CLOCK_CAPTURE_LIMIT * core_period, $sformatf(
        "%s: test mode fell %.1f core cycles after the window opened, before the capture-clock limit",
        what, real'(fall - opened) / core_period));
  clock_check_return(active, domain, latest_abort, CLOCK_ABORT_BOUND, what, latest);
endtask

// Status, error and the silent stopped domain, then the clock runs again
task automatic clock_check_stopped(int unsigned domain, bit high, string what,
                                   int unsigned counts[NUM_PARTITIONS], logic [31:0] status);
  logic [31:0] data;
  check(status[2] && status[6:4] == RESULT_INCOMPL && status[11:8] == CLOCK_CAUSE_CAPTURE_CLOCK,
        $sformatf("%s: STATUS 0x%08h, expected INCOMPL with cause CAPTURE_CLOCK", what, status));
  read_reg(REG_ERROR, data);
  check(data[CLOCK_ERROR_FUNC_CLOCK], $sformatf("%s: ERROR 0x%08h without FUNC_CLOCK", what,
                                                data));
  write_reg(REG_ERROR, data);
  check(scan_en == '0 && test_mode == '0, $sformatf(
        "%s: scan enable 0x%02h, test mode 0x%02h after the session", what, scan_en, test_mode));
  repeat (200) @(posedge core_clk);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    check(clock_part_count[p][domain] == counts[p], $sformatf(
          "%s: partition %0d domain %0d pulsed %0d times while its clock was stopped", what, p,
          domain, clock_part_count[p][domain] - counts[p]));
  end

  // A clock held high ends its long phase when it runs again
  if (high) u_mon.stretch_rise[domain] = u_clk.func_last_rise[domain];
  u_clk.start_func(domain);
  repeat (100) @(posedge core_clk);
  u_mon.stretch_rise[domain] = -1;
  check_func_clocks_running({what, ", clock running again"});
endtask

task automatic clock_stop_stream(wjr_tb_random generator, logic [7:0] active, bit mid_capture,
                                 bit high, string what, output real latest);
  wjr_tb_stream_set set;
  logic      [31:0] status;
  int unsigned      delivered;
  int unsigned      counts     [NUM_PARTITIONS];
  int unsigned      domain = generator.range(0, NUM_DOMAINS - 1);
  int unsigned      part = clock_first_active(active);

  set = stream_random_set(generator, active, 4, 8, 8);
  set.predict();
  check(set.unknown_bits == 0, $sformatf("%s: model sees %0d unknown bits", what,
                                         set.unknown_bits));
  stream_prepare(set, generator);
  stream_program(set, 0);
  stream_start();
  stream_send_all(set);
  clock_stop_at(mid_capture, part, domain, high, generator.range(5, 170));
  edge_log_start();
  clock_check_capture_abort(active, domain, what, counts, latest);
  stream_check_aborted(set, CLOCK_CAUSE_CAPTURE_CLOCK, delivered);
  read_reg(REG_STATUS, status);
  clock_check_stopped(domain, high, what, counts, status);
  stream_follow_up(generator, active, {what, ", following session"});
endtask

task automatic clock_stop_lbist(wjr_tb_random generator, logic [7:0] active, bit mid_capture,
                                bit high, string what, output real latest);
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  logic             [63:0] signature        [];
  logic             [31:0] status;
  int unsigned             counts           [NUM_PARTITIONS];
  int unsigned             domain = generator.range(0, NUM_DOMAINS - 1);
  int unsigned             part = clock_first_active(active);
  int unsigned             dones_before;
  bit                      pass_seen;

  x_plan          = null;
  capture_program = lbist_draw_program(generator, 4);
  capture_fn      = new(capture_program);
  model = lbist_draw_model(generator, active, 24, 40, 5, 0, 0, generator.range(0, 3), capture_fn);
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.keep = 1'b0;
  model.run(capture_fn);
  lbist_program(model, capture_program, 0, 32'h0000_0011);
  u_sm.grant_delay   = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 6);

  // The grant stays high, so the aborted run ends with done and pass low
  clear_records();
  dones_before = u_sm.dones;
  write_reg(REG_CMD, CMD_START);
  clock_stop_at(mid_capture, part, domain, high, generator.range(3, 20));
  edge_log_start();
  clock_check_capture_abort(active, domain, what, counts, latest);
  wait (u_sm.dones == dones_before + 1);
  check(!u_sm.last_pass, {what, ": o_sm_pass high with o_sm_done after the abort"});
  wait (!sm_req);
  wait_idle(32, status);
  clock_check_stopped(domain, high, what, counts, status);

  clear_records();
  lbist_go(1'b0, {what, ", following run"}, pass_seen, status);
  lbist_check_run(model, {what, ", following run"}, pass_seen, status);
  lbist_check_states(model, capture_fn, capture_program, {what, ", following run"});
endtask

// One domain's clock stops in a session, held high on odd seeds and low on
// even ones: mid-shift and mid-capture, in stream and LBIST mode, each with
// RUN_WATCHDOG at 0 and followed by a session that passes
task automatic test_clock_stop();
  wjr_tb_random generator = new(seed_of(32'hC10C_0002));
  logic [ 7:0] active;
  logic [31:0] data;
  bit          high = test_seed % 2 == 1;
  string       level = high ? "high" : "low";
  real         latest;
  real         worst = 0.0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 200000;
  u_src.seed(seed_of(32'hC10C_0201));
  u_sink.seed(seed_of(32'hC10C_0202));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 80;
  stream_clocks(2, CLOCK_FAST_PERIOD);
  apply_reset(20);
  read_reg(REG_ID, data);
  active = clock_draw_active(generator);

  for (int n = 0; n < 4; n++) begin
    bit    mid_capture = n % 2 == 1;
    string what = $sformatf("%s, clock stopped %s %s", (n < 2) ? "stream" : "LBIST", level,
                            mid_capture ? "mid-capture" : "mid-shift");
    if (n < 2) clock_stop_stream(generator, active, mid_capture, high, what, latest);
    else clock_stop_lbist(generator, active, mid_capture, high, what, latest);
    if (latest > worst) worst = latest;
  end
  finish_test($sformatf(
              ", partitions 0x%02h, clocks stopped %s, other domains back %.1f core cycles after the latest abort edge",
              active, level, worst));
endtask

// ============================================================================
// Abort between the two pulses of a double pulse
// ============================================================================
// Rises of partition part, domain d, from the edge log of this area
function automatic void clock_rises_after(longint from, int unsigned part, int unsigned domain,
                                          bit from_lbist, ref longint rises[$]);
  rises.delete();
  if (from_lbist) begin
    foreach (lbist_part_rise[part][domain][n]) begin
      if (lbist_part_rise[part][domain][n] >= from) rises.push_back(lbist_part_rise[part][domain][n]);
    end
  end else begin
    foreach (edge_times[part][domain][n]) begin
      if (edge_times[part][domain][n] >= from) rises.push_back(edge_times[part][domain][n]);
    end
  end
endfunction

// Waits in window k for the moment to abort: offset core cycles after the
// first pulse of the slow domain, or before it when offset is negative, as
// predicted from its delay after the opening of window k-1. The watch must
// be set before the session starts.
function automatic void clock_watch(int unsigned part, int unsigned domain);
  clock_watch_part    = part;
  clock_watch_domain  = domain;
  clock_watch_windows = 0;
  clock_watch_open    = -1;
  clock_watch_first   = -1;
  clock_watch_widths.delete();
endfunction

task automatic clock_double_wait(int unsigned k, int offset, output longint opened,
                                 output bit missed);
  longint core_period = u_clk.core_high + u_clk.core_low;
  longint start = core_cycle;
  longint delay;
  longint target;
  missed = 1'b0;
  while (!(clock_watch_windows == k && clock_watch_first >= 0) && core_cycle - start < 20000)
    @(posedge core_clk);
  delay = clock_watch_first - clock_watch_open;
  note($sformatf("window %0d: first pulse of domain %0d %0d ps after the window opened", k - 1,
                 clock_watch_domain, delay));
  while (clock_watch_windows < k + 1 && core_cycle - start < 20000) @(posedge core_clk);
  opened = clock_watch_open;
  if (offset >= 0) begin
    while (clock_watch_first < 0 && core_cycle - start < 20000) @(posedge core_clk);
    target = clock_watch_first + offset * core_period;
  end else begin
    target = opened + delay + offset * core_period;
  end
  while ($time < target && core_cycle - start < 20000) @(posedge core_clk);
  missed = core_cycle - start >= 20000 || clock_watch_windows != k + 1;
  note($sformatf("window %0d opened at %0d, abort due at %0d, placed at %0d", k, opened, target,
                 $time));
endtask

// Where the abort edge fell against the pulse train in window k, and the
// second pulse: returns 1 when the edge lies between the two pulses
function automatic bit clock_double_classify(longint opened, longint event_time,
                                             int unsigned part, int unsigned domain,
                                             bit from_lbist, string what,
                                             inout int unsigned second_pulses);
  longint rises[$];
  int     short_pulses = 0;
  foreach (clock_watch_widths[n]) begin
    if (clock_watch_widths[n] + 2 < u_clk.func_high[domain]
        || clock_watch_widths[n] > u_clk.func_high[domain] + 2) begin
      short_pulses++;
    end
  end
  check(short_pulses == 0, $sformatf(
        "%s: %0d of the %0d pulses of partition %0d domain %0d since the window opened are not %0d ps high",
        what, short_pulses, clock_watch_widths.size(), part, domain, u_clk.func_high[domain]));
  clock_rises_after(opened, part, domain, from_lbist, rises);
  if (rises.size() == 0) return 1'b0;
  if (rises.size() > 1 && rises[1] - rises[0] <= CLOCK_SLOW_PERIOD + 2
      && rises[1] - rises[0] + 2 >= CLOCK_SLOW_PERIOD) begin
    second_pulses++;
  end
  return event_time > rises[0] && event_time < rises[0] + CLOCK_SLOW_PERIOD;
endfunction

// Abort offset of round r from the first pulse, in core cycles. The rounds
// split the range from three functional periods of the slow domain before
// the first pulse to six core cycles after it into equal bins and draw one
// offset in each, so that some withdrawals reach the pulse generator
// between the two pulses, which takes about two functional cycles.
function automatic int clock_double_offset(wjr_tb_random generator, int unsigned r,
                                           int unsigned rounds);
  int first = -((3 * CLOCK_SLOW_PERIOD + CLOCK_FAST_PERIOD - 1) / CLOCK_FAST_PERIOD);
  int span = 6 - first + 1;
  int low = first + int'(r) * span / int'(rounds);
  int high = first + (int'(r) + 1) * span / int'(rounds) - 1;
  return low + int'(generator.range(0, high - low));
endfunction

// Capture program with the slow domain's double pulse in slot 0 or 1
function automatic program_t clock_double_program(wjr_tb_random generator,
                                                  program_t capture_program,
                                                  output int unsigned domain);
  program_t    result = capture_program;
  int unsigned slot = generator.range(0, 1);
  int unsigned from = 0;
  domain = generator.range(0, NUM_DOMAINS - 1);
  while (result[from].domain != domain) from++;
  result[from].domain = result[slot].domain;
  result[slot].domain = domain;
  result[slot].pulses = 2;
  result[slot].enable = 1'b1;
  return result;
endfunction

task automatic clock_double_stream(wjr_tb_random generator, logic [7:0] active,
                                   int unsigned rounds, inout int unsigned between,
                                   inout int unsigned second_pulses, output real worst);
  wjr_tb_stream_set set;
  int unsigned      domain;
  int unsigned      part = clock_first_active(active);
  int unsigned      periods[NUM_DOMAINS];
  int unsigned      delivered;
  logic      [31:0] data;
  real              latest;

  worst = 0.0;
  set   = stream_random_set(generator, active, 4, 8, 8);
  set.capture_program = clock_double_program(generator, set.capture_program, domain);
  set.predict();
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  foreach (periods[d]) periods[d] = (d == domain) ? CLOCK_SLOW_PERIOD : CLOCK_FAST_PERIOD;
  clock_set_periods(periods);
  stream_prepare(set, generator);
  stream_program(set, 0);

  for (int r = 0; r < rounds; r++) begin
    string  what;
    int     offset = clock_double_offset(generator, r, rounds);
    longint opened;
    bit     missed;
    what = $sformatf("stream abort %0d, %0d core cycles from the first pulse", r, offset);
    clock_watch(part, domain);
    stream_start();
    stream_send_all(set);
    edge_log_start();
    clock_double_wait(1 + r % 2, offset, opened, missed);
    check(!missed, {what, ": the abort could not be placed in its window"});
    stream_abort();
    check(abort_time >= 0, {what, ": abort write not seen"});
    clock_check_return(active, NUM_DOMAINS, abort_time, CLOCK_ABORT_BOUND, what, latest);
    if (latest > worst) worst = latest;
    if (clock_double_classify(opened, abort_time, part, domain, 1'b0, what, second_pulses))
      between++;
    stream_check_aborted(set, CLOCK_CAUSE_SW_ABORT, delivered);
    read_reg(REG_ERROR, data);
    check(data[CLOCK_ERROR_SW_ABORT], $sformatf("%s: ERROR 0x%08h without SW_ABORT", what, data));
    write_reg(REG_ERROR, data);
  end
  check_func_clocks_running("after the stream aborts");
  stream_follow_up(generator, active, "stream after the aborts");
endtask

task automatic clock_double_lbist(wjr_tb_random generator, logic [7:0] active,
                                  int unsigned rounds, inout int unsigned between,
                                  inout int unsigned second_pulses);
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  logic             [63:0] signature        [];
  logic             [31:0] status;
  logic             [31:0] data;
  int unsigned             domain;
  int unsigned             part = clock_first_active(active);
  int unsigned             periods          [NUM_DOMAINS];
  bit                      pass_seen;

  x_plan          = null;
  capture_program = lbist_draw_program(generator, 4);
  capture_program = clock_double_program(generator, capture_program, domain);
  capture_fn = new(capture_program);
  model = lbist_draw_model(generator, active, 24, 40, 6, 0, 0, generator.range(0, 3), capture_fn);
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.keep = 1'b0;
  model.run(capture_fn);
  foreach (periods[d]) periods[d] = (d == domain) ? CLOCK_SLOW_PERIOD : CLOCK_FAST_PERIOD;
  clock_set_periods(periods);
  lbist_program(model, capture_program, 0, 32'h0000_0011);
  u_sm.grant_delay   = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 6);

  for (int r = 0; r < rounds; r++) begin
    string  what;
    int     offset = clock_double_offset(generator, r, rounds);
    longint opened;
    bit     missed;
    what = $sformatf("LBIST revocation %0d, %0d core cycles from the first pulse", r, offset);
    lbist_handshake_clear();
    lbist_edges_clear();
    lbist_edge_log = 1'b1;
    clear_records();
    clock_watch(part, domain);
    write_reg(REG_CMD, CMD_START);
    wait (sm_gnt);
    note($sformatf("%s: granted, domain %0d at 50 MHz, partition %0d", what, domain, part));
    clock_double_wait(1 + r % 2, offset, opened, missed);
    check(!missed, {what, ": the revocation could not be placed in its window"});
    u_sm.revoke_after = 1;
    wait (!sm_gnt);
    u_sm.revoke_after = 0;
    wait (!sm_req);
    wait_idle(16, status);
    lbist_check_clocks_back(lbist_time_gnt_low, what);
    lbist_edge_log = 1'b0;
    if (clock_double_classify(opened, lbist_time_gnt_low, part, domain, 1'b1, what,
                              second_pulses))
    begin
      between++;
    end
    check(lbist_cycle_done < 0 && !lbist_pass_seen, {what, ": o_sm_done or o_sm_pass rose"});
    check(status[2] && status[6:4] == RESULT_INCOMPL && status[11:8] == CLOCK_CAUSE_GRANT_REVOKED,
          $sformatf("%s: STATUS 0x%08h, expected INCOMPL with cause GRANT_REVOKED", what, status));
    read_reg(REG_ERROR, data);
    check(data[CLOCK_ERROR_GRANT_REVOKED], $sformatf("%s: ERROR 0x%08h without GRANT_REVOKED",
                                                     what, data));
    write_reg(REG_ERROR, data);
    check(scan_en == '0 && test_mode == '0, $sformatf(
          "%s: scan enable 0x%02h, test mode 0x%02h after the run", what, scan_en, test_mode));
  end

  clear_records();
  lbist_go(1'b0, "LBIST after the revocations", pass_seen, status);
  lbist_check_run(model, "LBIST after the revocations", pass_seen, status);
  lbist_check_states(model, capture_fn, capture_program, "LBIST after the revocations");
endtask

// A 50 MHz domain with two pulses in a slot, the others at 480 MHz. Aborts
// are placed from three functional periods before the first pulse of the
// double pulse to six core cycles after it, one in each of +DOUBLE_ROUNDS
// bins (six unless given): software aborts in stream mode and revocations in
// LBIST mode. Every pulse of that domain from the window opening on must be
// whole.
task automatic test_clock_double();
  wjr_tb_random generator = new(seed_of(32'hC10C_0003));
  int unsigned rounds;
  logic [ 7:0] active;
  logic [31:0] data;
  int unsigned stream_between = 0;
  int unsigned lbist_between = 0;
  int unsigned second_pulses = 0;
  real         worst;

  if (!$value$plusargs("DOUBLE_ROUNDS=%d", rounds) || rounds == 0) rounds = 6;
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 400000;
  u_src.seed(seed_of(32'hC10C_0301));
  u_sink.seed(seed_of(32'hC10C_0302));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 80;
  stream_clocks(2, CLOCK_FAST_PERIOD);
  apply_reset(20);
  read_reg(REG_ID, data);
  active = clock_draw_active(generator);

  clock_double_stream(generator, active, rounds, stream_between, second_pulses, worst);
  clock_double_lbist(generator, active, rounds, lbist_between, second_pulses);
  check(stream_between != 0, "no software abort fell between the two pulses");
  check(lbist_between != 0, "no revocation fell between the two pulses");
  finish_test($sformatf(
              ", partitions 0x%02h, between the pulses: %0d of %0d aborts, %0d of %0d revocations, second pulse given %0d times, clocks back after %.1f core cycles",
              active, stream_between, rounds, lbist_between, rounds, second_pulses, worst));
endtask
