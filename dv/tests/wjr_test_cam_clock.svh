// ============================================================================
// wjr_test_cam_clock.svh : Clock hand-over race on the camera build
// ============================================================================

localparam int unsigned CAM_CLOCK_ACTIVE = 3;
localparam int unsigned CAM_CLOCK_PATTERNS = 4;
localparam int unsigned CAM_CLOCK_FAST = 2083;
localparam int unsigned CAM_CLOCK_SLOW = 20000;
localparam int unsigned CAM_CLOCK_WINDOW_MIN = 16;
localparam int unsigned CAM_CLOCK_ERROR_START_REFUSED = 12;
localparam int unsigned CAM_CLOCK_ERROR_CONFIG = 13;
localparam int unsigned CAM_CLOCK_RUN_LIMIT = 40000;

// ============================================================================
// Take tracker
// ============================================================================
// A functional edge that reaches no partition clock of an active partition
// in the same step shows that the take has closed the functional gate.
longint                      cam_clock_part_rise[NUM_PARTITIONS] [NUM_DOMAINS];
bit                          cam_clock_armed = 1'b0;
logic   [NUM_PARTITIONS-1:0] cam_clock_parts = '0;
longint                      cam_clock_take_seen = -1;
longint                      cam_clock_mode_rise = -1;

for (genvar clock_p = 0; clock_p < NUM_PARTITIONS; clock_p++) begin : g_cam_clock_part
  for (genvar clock_d = 0; clock_d < NUM_DOMAINS; clock_d++) begin : g_domain
    initial cam_clock_part_rise[clock_p][clock_d] = -1;
    always @(posedge part_clk[clock_p][clock_d]) cam_clock_part_rise[clock_p][clock_d] = $time;
  end
end

for (genvar clock_d = 0; clock_d < NUM_DOMAINS; clock_d++) begin : g_cam_clock_take
  always @(posedge func_clk[clock_d]) begin
    longint rise;
    rise = $time;
    #1;
    if (cam_clock_armed && cam_clock_take_seen < 0) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (cam_clock_parts[p] && cam_clock_part_rise[p][clock_d] != rise)
          cam_clock_take_seen = rise;
      end
    end
  end
end

always @(test_mode) begin
  if (cam_clock_armed && |test_mode && cam_clock_mode_rise < 0) cam_clock_mode_rise = $time;
end

function automatic void cam_clock_arm();
  cam_clock_parts     = cam_clock_enable;
  cam_clock_take_seen = -1;
  cam_clock_mode_rise = -1;
  cam_clock_armed     = 1'b1;
endfunction

// The abort seen at event_time landed in the hand-over when the take had
// closed a functional gate and test mode had not risen by latest_edge
function automatic bit cam_clock_landed(longint event_time, longint latest_edge);
  cam_clock_armed = 1'b0;
  return cam_clock_take_seen >= 0 && cam_clock_take_seen < event_time
         && (cam_clock_mode_rise < 0 || cam_clock_mode_rise > latest_edge);
endfunction

// ============================================================================
// LBIST configuration and prediction
// ============================================================================
wjr_tb_predictor                      cam_clock_predictor[CAM_CLOCK_ACTIVE];
int unsigned                          cam_clock_part     [CAM_CLOCK_ACTIVE];
int unsigned                          cam_clock_len      [CAM_CLOCK_ACTIVE];
logic            [              63:0] cam_clock_misr     [CAM_CLOCK_ACTIVE];
logic            [NUM_PARTITIONS-1:0] cam_clock_enable = '0;
program_t                             cam_clock_program;
logic            [              63:0] cam_clock_seed;
int unsigned                          cam_clock_group    [CAM_CLOCK_ACTIVE];
logic            [              31:0] cam_clock_pin_map;

// A program that replaces the drawn one, after the draw
program_t                             cam_clock_forced;
bit                                   cam_clock_force = 1'b0;

// Three partitions of 24 to 40 cells, X sources under a static mask, no
// mask table, predicted from the model's PRPG and the capture function.
// With single_seed there is no reload, and every seed entry but the first
// is zero, its reset value.
task automatic cam_clock_setup(bit single_seed = 1'b0);
  logic        [63:0] seeds       [16];
  logic        [31:0] no_mask     [];
  int unsigned        group       [CAM_CLOCK_ACTIVE];
  int unsigned        session_len = 0;
  int unsigned        reload = generator.range(0, 2);
  int unsigned        unknown_bits = 0;
  logic        [31:0] pin_map = '0;

  if (single_seed) reload = 0;

  cam_clock_enable = '0;
  for (int a = 0; a < CAM_CLOCK_ACTIVE; a++) begin
    do cam_clock_part[a] = generator.range(0, NUM_PARTITIONS - 1);
    while (cam_clock_enable[cam_clock_part[a]]);
    cam_clock_enable[cam_clock_part[a]] = 1'b1;
    cam_clock_len[a]                    = generator.range(24, 40);
    group[a]                            = generator.range(0, NUM_CHAINS / 16 - 1);
    if (cam_clock_len[a] > session_len) session_len = cam_clock_len[a];
  end
  cam_clock_program = random_program();
  if (cam_clock_force) cam_clock_program = cam_clock_forced;
  for (int e = 0; e < 16; e++) seeds[e] = {generator.next(), generator.next()};
  if (single_seed) for (int e = 1; e < 16; e++) seeds[e] = '0;
  cam_clock_seed = seeds[0];
  no_mask = new[CAM_CLOCK_PATTERNS];
  foreach (no_mask[k]) no_mask[k] = '0;

  for (int p = 0; p < NUM_PARTITIONS; p++) part_state[p].scramble(generator);
  for (int a = 0; a < CAM_CLOCK_ACTIVE; a++) begin
    wjr_tb_part_state config_state = part_state[cam_clock_part[a]];
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (c % 7 == 3) config_state.set_length(c, cam_clock_len[a] - 1 - c % 11);
      else config_state.set_length(c, cam_clock_len[a]);
    end
    for (int c = group[a] * 16; c < group[a] * 16 + 16; c += 5) begin
      config_state.add_x_source(c, (c * 3) % config_state.length[c]);
    end
    cam_clock_predictor[a] = new(cam_clock_part[a], NUM_CHAINS);
    cam_clock_predictor[a].configure_lbist(seeds, reload, 0, cam_clock_len[a], config_state,
                                           32'(1) << group[a]);
    cam_clock_predictor[a].slice = new(cam_clock_part[a], NUM_CHAINS, 8, 0, cam_clock_len[a],
                                       cam_clock_predictor[a].length, 0, 32'(1) << group[a],
                                       session_len);
    cam_clock_predictor[a].slice.lbist_start(seeds, reload);
    cam_clock_misr[a] = cam_lbist_predict(cam_clock_predictor[a], config_state,
                                          cam_clock_program, no_mask, CAM_CLOCK_PATTERNS,
                                          unknown_bits);
  end
  check(unknown_bits == 0, $sformatf("model: %0d unknown bits reach an unmasked compactor input",
                                     unknown_bits));

  // The same registers serve the tester sessions, with two channels on
  // pins 2a and 2a+1 for active partition a
  write_reg(REG_CTRL, 32'd1);
  write_reg(REG_PART_ENABLE, 32'(cam_clock_enable));
  write_reg(REG_SHIFT_CFG, 32'h0);
  write_reg(REG_WINDOW_CFG, (32'(CAM_CLOCK_WINDOW_MIN) << 8) | 32'h11);
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(cam_clock_program));
  write_reg(REG_PATTERN_COUNT, CAM_CLOCK_PATTERNS);
  write_reg(REG_RELOAD_INTERVAL, reload);
  write_reg(REG_SNAPSHOT_INTERVAL, 32'd0);
  write_reg(REG_GRANT_TIMEOUT, 32'd0);
  write_reg(REG_RUN_WATCHDOG, 32'd0);
  for (int a = 0; a < CAM_CLOCK_ACTIVE; a++) begin
    write_reg(REG_CHAIN_LEN + 12'(4 * cam_clock_part[a]), cam_clock_len[a]);
    write_reg(REG_STATIC_MASK + 12'(4 * cam_clock_part[a]), 32'(1) << group[a]);
    write_reg64(REG_GOLDEN + 12'(8 * cam_clock_part[a]), cam_clock_misr[a]);
    pin_map[4*cam_clock_part[a]+:4] = 4'(2 * a);
    cam_clock_group[a] = group[a];
  end
  for (int e = 0; e < 16; e++) write_reg64(REG_SEED + 12'(8 * e), seeds[e]);
  write_reg(REG_MASK_TABLE + 12'h4, 32'h0);
  write_reg(REG_PIN_MAP, pin_map);
  cam_clock_pin_map = pin_map;
endtask

// A completed run: pass, signatures, loads, captures and window pulses
task automatic cam_clock_check_run(string run, bit pass_seen, logic [31:0] status);
  logic [31:0] data;
  logic [63:0] misr;
  string       first;
  check(status[2] && status[6:4] == RESULT_PASS && status[11:8] == 0, $sformatf(
        "%s: STATUS 0x%08h, expected PASS", run, status));
  check(pass_seen, {run, ": o_sm_pass low with o_sm_done"});
  read_reg(REG_FAIL_COUNT, data);
  check(data == 0, $sformatf("%s: FAIL_COUNT %0d", run, data));
  for (int a = 0; a < CAM_CLOCK_ACTIVE; a++) begin
    int unsigned p = cam_clock_part[a];
    read_reg64(REG_MISR + 12'(8 * p), misr);
    check(misr == cam_clock_misr[a], $sformatf("%s: partition %0d MISR 0x%016h, model 0x%016h",
                                               run, p, misr, cam_clock_misr[a]));
    check(loaded[p].size() == CAM_CLOCK_PATTERNS + 1 && captured[p].size() == CAM_CLOCK_PATTERNS,
          $sformatf("%s: partition %0d: %0d loads and %0d captures seen", run, p,
                    loaded[p].size(), captured[p].size()));
    for (int k = 0; k < CAM_CLOCK_PATTERNS && k < loaded[p].size(); k++) begin
      int unsigned errors = cam_clock_predictor[a].expected_load(k).compare(loaded[p][k], first);
      check(errors == 0, $sformatf("%s: partition %0d load %0d: %0d cells differ, first %s", run,
                                   p, k, errors, first));
    end
    for (int k = 0; k < CAM_CLOCK_PATTERNS && k < captured[p].size(); k++) begin
      int unsigned errors = cam_clock_predictor[a].expected_capture(k).compare(captured[p][k],
                                                                              first);
      check(errors == 0, $sformatf("%s: partition %0d capture %0d: %0d cells differ, first %s",
                                   run, p, k, errors, first));
    end
    check(u_mon.window_counts[p].size() == CAM_CLOCK_PATTERNS, $sformatf(
          "%s: partition %0d: %0d capture windows", run, p, u_mon.window_counts[p].size()));
    for (int k = 0; k < u_mon.window_counts[p].size(); k++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        check(u_mon.window_counts[p][k][d] == program_pulses(cam_clock_program, d), $sformatf(
              "%s: partition %0d window %0d domain %0d: %0d pulses", run, p, k, d,
              u_mon.window_counts[p][k][d]));
      end
    end
  end
endtask

// ============================================================================
// Starts and aborts
// ============================================================================
// CMD.START until it is not refused, clearing START_REFUSED after every
// refusal. Returns the count of writes.
task automatic cam_clock_start_retry(string what, output int unsigned tries);
  logic [31:0] data;
  bit          refused = 1'b1;
  tries = 0;
  while (refused && tries < 500) begin
    write_reg(REG_CMD, CMD_START);
    read_reg(REG_ERROR, data);
    refused = data[CAM_CLOCK_ERROR_START_REFUSED];
    check(!data[CAM_CLOCK_ERROR_CONFIG], $sformatf("%s: start refused with ERROR.CONFIG", what));
    if (refused) write_reg(REG_ERROR, 32'(1) << CAM_CLOCK_ERROR_START_REFUSED);
    tries++;
  end
  check(!refused, $sformatf("%s: start still refused after %0d tries", what, tries));
endtask

// Writes a locked register until it is no longer refused with PSLVERR
task automatic cam_clock_write_locked(logic [11:0] address, logic [31:0] value, string what);
  logic [31:0] unused;
  logic        slave_error = 1'b1;
  int unsigned tries = 0;
  while (slave_error && tries < 500) begin
    u_apb.transfer(1'b1, address, value, 4'hF, unused, slave_error);
    tries++;
  end
  check(!slave_error, $sformatf("%s: write to 0x%03h refused %0d times", what, address, tries));
endtask

// The following LBIST run, started at once and granted in the next cycle.
// A run that does not end within CAM_CLOCK_RUN_LIMIT core cycles fails, and
// with first_start a start that is refused fails.
task automatic cam_clock_follow(string run, bit first_start = 1'b0);
  logic [31:0] status;
  int unsigned dones_before;
  int unsigned tries;
  bit          pass_seen;
  longint      start;
  cam_clock_start_retry(run, tries);
  check(!first_start || tries == 1, $sformatf("%s: start refused %0d times", run, tries - 1));
  dones_before = u_sm.dones;
  clear_records();
  start = core_cycle;
  while (u_sm.dones == dones_before && core_cycle - start < CAM_CLOCK_RUN_LIMIT)
    @(posedge core_clk);
  check(u_sm.dones == dones_before + 1, $sformatf("%s: %0d o_sm_done pulses", run,
                                                  u_sm.dones - dones_before));
  pass_seen = u_sm.last_pass;
  while (sm_req && core_cycle - start < CAM_CLOCK_RUN_LIMIT) @(posedge core_clk);
  do begin
    read_reg(REG_STATUS, status);
    if (status[0]) repeat (32) @(posedge core_clk);
  end while (status[0] && core_cycle - start < CAM_CLOCK_RUN_LIMIT);
  check(!status[0], $sformatf("%s: still busy after %0d core cycles", run, CAM_CLOCK_RUN_LIMIT));
  cam_clock_check_run(run, pass_seen, status);
  write_reg(REG_ERROR, 32'hFFFF_FFFF);
endtask

// Software aborts of LBIST runs in their hand-over, one or two in a row
task automatic cam_clock_sw_abort(int unsigned rounds, int unsigned max_delay, string tag,
                                  inout int unsigned landed, inout int unsigned aborts);
  for (int r = 0; r < rounds; r++) begin
    string run = $sformatf("%s, software abort round %0d", tag, r);
    for (int a = 0; a <= r % 2; a++) begin
      longint      event_time;
      int unsigned tries;
      cam_clock_arm();
      if (a == 0) write_reg(REG_CMD, CMD_START);
      else cam_clock_start_retry(run, tries);
      wait (sm_gnt);
      repeat (generator.range(0, max_delay)) @(posedge core_clk);
      write_reg(REG_CMD, CMD_ABORT);

      // The write completed at the rising edge before the return
      event_time = $time - u_clk.core_high;
      if (cam_clock_landed(event_time, event_time)) landed++;
      aborts++;
      note($sformatf("%s: abort %0d, take seen at %0d, test mode at %0d, abort edge at %0d", run,
                     a, cam_clock_take_seen, cam_clock_mode_rise, event_time));
    end
    cam_clock_follow(run);
  end
endtask

// Revocations in the hand-over, one or two in a row
task automatic cam_clock_revoke(int unsigned rounds, int unsigned max_delay, string tag,
                                inout int unsigned landed, inout int unsigned aborts);
  for (int r = 0; r < rounds; r++) begin
    string run = $sformatf("%s, revocation round %0d", tag, r);
    for (int a = 0; a <= r % 2; a++) begin
      int unsigned revoked_before = u_sm.revocations;
      int unsigned tries;
      longint      event_time;
      u_sm.revoke_after = generator.range(1, max_delay);
      cam_clock_arm();
      if (a == 0) write_reg(REG_CMD, CMD_START);
      else cam_clock_start_retry(run, tries);
      wait (u_sm.revocations != revoked_before);
      u_sm.revoke_after = 0;
      event_time        = $time + u_clk.core_high + u_clk.core_low;
      if (cam_clock_landed(event_time, event_time)) landed++;
      aborts++;
      note($sformatf("%s: revocation %0d, take seen at %0d, test mode at %0d, grant low at %0d",
                     run, a, cam_clock_take_seen, cam_clock_mode_rise, event_time));
    end
    cam_clock_follow(run);
  end
endtask

// Tester sessions started through the TAP and reset by TRST in their
// hand-over, each followed at once by an LBIST run from APB
task automatic cam_clock_tap_reset(int unsigned rounds, int unsigned max_delay, string tag,
                                   inout int unsigned landed, inout int unsigned aborts);
  for (int r = 0; r < rounds; r++) begin
    string  run = $sformatf("%s, TAP reset round %0d", tag, r);
    longint start = core_cycle;
    longint reset_time;
    write_reg(REG_CTRL, 32'd3);
    write_reg(REG_ERROR, 32'hFFFF_FFFF);
    tap_go_idle();
    network_open();
    cam_clock_arm();
    fork
      tap_write(REG_CMD, CMD_START);
    join_none
    while (cam_clock_take_seen < 0 && core_cycle - start < 3000) @(posedge core_clk);
    check(cam_clock_take_seen >= 0, {run, ": no take seen after the start through the TAP"});
    repeat (generator.range(0, max_delay)) @(posedge core_clk);
    reset_time = $time;
    u_tap.pulse_trst(generator.range(2000, 6000));

    // The TAP reset reaches the core domain within three core cycles
    if (cam_clock_landed(reset_time, reset_time + 3 * (u_clk.core_high + u_clk.core_low)))
      landed++;
    aborts++;
    note($sformatf("%s: take seen at %0d, test mode at %0d, TRST at %0d", run,
                   cam_clock_take_seen, cam_clock_mode_rise, reset_time));
    cam_clock_write_locked(REG_CTRL, 32'd1, run);
    cam_clock_follow(run);
    wait (ops_done == ops_posted);
    tap_forget();
  end
endtask

// ============================================================================
// Test
// ============================================================================
// Aborts in the clock hand-over followed at once by a new start, with every
// functional clock at 480 MHz and then at 50 MHz: software aborts and
// revocations of LBIST runs, and TAP resets of tester sessions. Every
// following run passes against the model.
task automatic test_cam_clock_race();
  logic [31:0] data;
  int unsigned sw_landed = 0;
  int unsigned sw_aborts = 0;
  int unsigned revoke_landed = 0;
  int unsigned revoke_aborts = 0;
  int unsigned tap_landed = 0;
  int unsigned tap_aborts = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 200000;
  set_func_clocks(CAM_CLOCK_FAST);
  set_shift_ratio(2);
  u_sm.grant_delay   = 1;
  u_sm.release_delay = 2;
  clear_records();
  apply_reset(20);
  read_reg(REG_ID, data);
  cam_clock_setup();

  cam_clock_sw_abort(3, 8, "480 MHz", sw_landed, sw_aborts);
  cam_clock_revoke(2, 8, "480 MHz", revoke_landed, revoke_aborts);
  cam_clock_tap_reset(3, 6, "480 MHz", tap_landed, tap_aborts);

  change_func_clocks(CAM_CLOCK_SLOW);
  cam_clock_sw_abort(3, 40, "50 MHz", sw_landed, sw_aborts);
  cam_clock_revoke(2, 40, "50 MHz", revoke_landed, revoke_aborts);
  cam_clock_tap_reset(3, 30, "50 MHz", tap_landed, tap_aborts);

  check(sw_landed != 0, $sformatf("none of %0d software aborts landed in a hand-over", sw_aborts));
  check(revoke_landed != 0, $sformatf("none of %0d revocations landed in a hand-over",
                                      revoke_aborts));
  check(tap_landed != 0, $sformatf("none of %0d TAP resets landed in a hand-over", tap_aborts));
  finish_test($sformatf(
              ", in a hand-over: %0d of %0d software aborts, %0d of %0d revocations, %0d of %0d TAP resets",
              sw_landed, sw_aborts, revoke_landed, revoke_aborts, tap_landed, tap_aborts));
endtask
