// ============================================================================
// wjr_test_clock_reset.svh : Core reset in the clock hand-over
// ============================================================================

localparam int unsigned RESET_PATTERNS = 3;
localparam int unsigned RESET_WARMUP = 8;
localparam int unsigned RESET_SESSION_LIMIT = 40000;

// One sweep of core-reset offsets: the session kind, how it is aborted, the
// functional clocks and whether the slow domain stops in the reset window
typedef struct {
  bit          lbist;
  bit          by_revoke;
  int unsigned slow_period;
  bit          all_slow;
  bit          stop;
  int unsigned first;
  int unsigned last;
  int unsigned step;
} reset_sweep_t;

// Offsets at which a sweep point failed, over the whole run
string reset_failed[$];

// ============================================================================
// Session set-up
// ============================================================================
// Stream set of RESET_PATTERNS patterns with chains of 24 to 40 cells, so
// that one sweep point costs about a thousand core cycles
function automatic wjr_tb_stream_set reset_stream_set(wjr_tb_random generator, logic [7:0] active);
  wjr_tb_stream_set set = new(NUM_PARTITIONS, RESET_PATTERNS, 8, RESET_WARMUP, active);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned group;
    if (!active[p]) continue;
    set.chain_len[p] = generator.range(24, 40);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if ((c * 13 + p) % 5 == 0)
        set.config_state[p].set_length(c, generator.range(set.chain_len[p] / 2,
                                                          set.chain_len[p] - 1));
      else set.config_state[p].set_length(c, set.chain_len[p]);
    end
    group = generator.range(0, 31);
    set.static_mask[p] = 32'(1) << group;
    for (int c = group * 16; c < group * 16 + 16; c += 3) begin
      set.config_state[p].add_x_source(c, generator.range(0, set.config_state[p].length[c] - 1));
    end
  end
  set.capture_program = lbist_draw_program(generator, 4);
  set.draw(generator, 8, 32'h0);
  set.predict();
  return set;
endfunction

// LBIST model of RESET_PATTERNS patterns without reloads, so that only seed
// entry 0 is used and the others stay at their reset value of zero
function automatic wjr_ref_lbist reset_lbist_model(wjr_tb_random generator, logic [7:0] active,
                                                   output program_t capture_program,
                                                   output wjr_lbist_capture capture_fn);
  wjr_ref_lbist        model;
  logic         [63:0] signature[];
  x_plan          = null;
  capture_program = lbist_draw_program(generator, 4);
  capture_fn      = new(capture_program);
  model = lbist_draw_model(generator, active, 24, 40, RESET_PATTERNS, 0, 0, 0, capture_fn);
  for (int e = 1; e < 16; e++) model.seeds[e] = '0;
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.keep = 1'b0;
  model.run(capture_fn);
  return model;
endfunction

// Writes only the registers that differ from zero, because every
// configuration register resets to zero and the start must follow the reset
// as closely as the register port allows. SHIFT_CFG is always written, as
// both kinds of session use it.
task automatic reset_program(bit lbist, wjr_tb_stream_set set, wjr_ref_lbist model,
                             program_t capture_program);
  logic [7:0] active = lbist ? 8'(model.active) : set.active;
  write_reg(REG_CTRL, lbist ? 32'd1 : 32'd2);
  write_reg(REG_PART_ENABLE, 32'(active));
  if (lbist) write_reg(REG_SHIFT_CFG, 32'(model.lp_weight) << 8);
  else
    write_reg(REG_SHIFT_CFG, (32'(set.warmup) << 16) | (32'(channel_mode(set.channels)) << 4));
  write_reg(REG_WINDOW_CFG, 32'h11);
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(lbist ? capture_program : set.capture_program));
  if (lbist) write_reg(REG_PATTERN_COUNT, model.patterns);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!active[p]) continue;
    if (lbist) begin
      write_reg(REG_CHAIN_LEN + 12'(4 * p), model.chain_len[p]);
      write_reg(REG_STATIC_MASK + 12'(4 * p), model.static_mask[p]);
      u_apb.write64(REG_GOLDEN + 12'(8 * p), model.golden[p]);
    end else begin
      write_reg(REG_CHAIN_LEN + 12'(4 * p), set.chain_len[p]);
      write_reg(REG_STATIC_MASK + 12'(4 * p), set.static_mask[p]);
    end
  end
  if (lbist) u_apb.write64(REG_SEED, model.seeds[0]);
endtask

// ============================================================================
// One sweep point
// ============================================================================
// A session is started and aborted in its hand-over, zero or one core cycle
// after the slow domain's functional gate was seen closed. i_core_rst_n is
// pulsed low offset core cycles after the abort edge, and the next session
// is programmed and started as soon as the register port answers, which
// must be accepted at the first write. With
// sweep.stop the slow domain's clock instead stops low offset core cycles
// after the take is raised (the START write of a stream session, the grant
// of an LBIST run), so that its OCC holds the take anywhere between its
// input and its answer. The abort follows within a cycle, the reset one to
// four cycles later, and the clock runs again while the next take waits.
task automatic reset_point(wjr_tb_random generator, reset_sweep_t sweep, int unsigned slow,
                           int unsigned offset, wjr_tb_stream_set set, wjr_ref_lbist model,
                           program_t capture_program, wjr_lbist_capture capture_fn, string what,
                           inout int unsigned landed);
  int unsigned core_period = u_clk.core_high + u_clk.core_low;
  int unsigned failures_before = failures;
  int unsigned monitor_before = monitor_errors();
  int unsigned tries;
  int unsigned restart_delay = generator.range(20, 160);
  longint      start = core_cycle;
  longint      event_time;
  longint      reset_at;
  int unsigned dones_before;
  logic [31:0] status;
  logic [31:0] data;

  // Aborted session
  read_reg(REG_ERROR, data);
  write_reg(REG_ERROR, data);
  if (!sweep.lbist) stream_prepare(set, generator);
  clear_records();
  u_sink.packets.delete();
  u_sink.current.delete();
  clock_take_arm(set.active | 8'(model.active), sweep.all_slow ? '1 : NUM_DOMAINS'(1) << slow);
  write_reg(REG_CMD, CMD_START);
  if (sweep.lbist) begin
    while (!sm_gnt && core_cycle - start < 2000) @(posedge core_clk);
  end
  if (sweep.stop) begin
    longint raised = $time;
    while ($time < raised + longint'(offset) * core_period) @(posedge core_clk);
    u_clk.stop_func(slow, 1'b0);
    repeat (generator.range(0, 1)) @(posedge core_clk);
  end else begin
    while (clock_take_seen < 0 && core_cycle - start < 2000) @(posedge core_clk);
    if (clock_take_seen < 0) begin
      check(1'b0, {what, ": the take never closed a functional gate"});
      clock_take_armed = 1'b0;
      return;
    end
    repeat (generator.range(0, 1)) @(posedge core_clk);
  end
  if (sweep.by_revoke) begin
    int unsigned revoked_before = u_sm.revocations;
    u_sm.revoke_after = 1;
    wait (u_sm.revocations != revoked_before);
    u_sm.revoke_after = 0;

    // The grant falls at this edge and is first sampled low at the next
    event_time = $time + core_period;
  end else begin
    write_reg(REG_CMD, CMD_ABORT);
    event_time = abort_time;
  end
  if (clock_take_landed(event_time)) landed++;

  // Core reset offset core cycles after the abort edge, or one to four after
  // it when the clock stopped at the offset. The safety-manager model shares
  // the reset, so the pulse lasts four to six cycles until the request reads
  // low, and the model never grants a request of the aborted run.
  reset_at = event_time + longint'(sweep.stop ? generator.range(1, 4) : offset) * core_period;
  while ($time < reset_at) @(posedge core_clk);
  @(negedge core_clk);
  core_rst_n = 1'b0;
  u_src.flush();
  repeat (generator.range(4, 6)) @(negedge core_clk);
  core_rst_n = 1'b1;
  u_sink.packets.delete();
  u_sink.current.delete();

  // Following session at once
  if (!sweep.lbist) stream_prepare(set, generator);
  clear_records();
  reset_program(sweep.lbist, set, model, capture_program);
  u_sm.grant_delay = 1;
  dones_before     = u_sm.dones;
  clock_start_retry(what, tries);
  check(tries == 1, $sformatf("%s: start refused %0d times after the core reset", what,
                             tries - 1));
  if (sweep.stop) begin
    repeat (restart_delay) @(posedge core_clk);
    u_clk.start_func(slow);
  end
  start = core_cycle;
  if (sweep.lbist) begin
    bit pass_seen;
    while (u_sm.dones == dones_before && core_cycle - start < RESET_SESSION_LIMIT)
      @(posedge core_clk);
    check(u_sm.dones != dones_before, {what, ": no o_sm_done from the following run"});
    pass_seen = u_sm.last_pass;
    while (sm_req && core_cycle - start < RESET_SESSION_LIMIT) @(posedge core_clk);
    stream_wait_end(RESET_SESSION_LIMIT, status);
    lbist_check_run(model, what, pass_seen, status);
    lbist_check_states(model, capture_fn, capture_program, what);
  end else begin
    stream_send_all(set);
    stream_wait_end(RESET_SESSION_LIMIT, status);
    check(status[2] && status[6:4] == RESULT_COMPLETE && status[11:8] == 0, $sformatf(
          "%s: following session STATUS 0x%08h, expected COMPLETE", what, status));
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (set.is_active(p)) stream_check_partition(set, p);
    end
    stream_check_lockstep(set);
  end
  read_reg(REG_ERROR, data);
  check((data & ~(32'(1) << CLOCK_ERROR_START_REFUSED)) == 0, $sformatf(
        "%s: ERROR 0x%08h after the following session", what, data));
  write_reg(REG_ERROR, data);
  if (failures != failures_before || monitor_errors() != monitor_before) begin
    reset_failed.push_back($sformatf("%s (%0d checks, %0d monitor errors)", what,
                                     failures - failures_before,
                                     monitor_errors() - monitor_before));
  end
  note($sformatf("%s: take seen at %0d, abort edge at %0d, start tries %0d", what,
                 clock_take_seen, event_time, tries));
endtask

// Every offset of one sweep, with the slow domain drawn per sweep
task automatic reset_sweep(wjr_tb_random generator, logic [7:0] active, reset_sweep_t sweep,
                           string tag, inout int unsigned landed, inout int unsigned points);
  wjr_tb_stream_set set;
  wjr_ref_lbist     model;
  wjr_lbist_capture capture_fn;
  program_t         capture_program;
  int unsigned      periods[NUM_DOMAINS];
  int unsigned      slow = generator.range(0, NUM_DOMAINS - 1);

  foreach (periods[d]) periods[d] = (sweep.all_slow || d == slow) ? sweep.slow_period :
      CLOCK_FAST_PERIOD;
  clock_set_periods(periods);
  if (sweep.lbist) begin
    model = reset_lbist_model(generator, active, capture_program, capture_fn);
    set   = new(NUM_PARTITIONS, RESET_PATTERNS, 8, RESET_WARMUP, '0);
    u_sm.grant_delay   = 1;
    u_sm.release_delay = 2;
  end else begin
    set = reset_stream_set(generator, active);
    check(set.unknown_bits == 0, $sformatf("%s: model sees %0d unknown bits", tag,
                                           set.unknown_bits));
    model = new(NUM_CHAINS);
    model.active = '0;
  end
  reset_program(sweep.lbist, set, model, capture_program);

  for (int unsigned offset = sweep.first; offset <= sweep.last; offset += sweep.step) begin
    string what = $sformatf("%s, domain %0d, %s %0d core cycles after the %s", tag, slow,
                            sweep.stop ? "stopped" : "reset", offset,
                            sweep.stop ? "take" : "abort");
    reset_point(generator, sweep, slow, offset, set, model, capture_program, capture_fn, what,
                landed);
    points++;
  end
  check_func_clocks_running({tag, ", after the sweep"});
endtask

// ============================================================================
// Test
// ============================================================================
// Sessions aborted in the clock hand-over by CMD.ABORT or a revocation, then
// a core reset swept across three functional periods after the abort edge in
// core-cycle steps, then a new session at once that must pass bit for bit.
// All clocks at 480 MHz, one domain at 50 MHz, every domain at 50 MHz, and
// a 50 MHz or 480 MHz domain that stops in the reset window and runs again
// while the next take waits. The 50 MHz sweeps take every STEP-th offset
// (+RESET_STEP, 2 unless given), starting at offset seed % STEP, so that
// STEP seeds cover them all.
task automatic test_clock_reset();
  localparam int unsigned FAST_LAST = 5;
  localparam int unsigned SLOW_LAST = 29;
  wjr_tb_random generator = new(seed_of(32'hC10C_0004));
  logic [ 7:0] active = '0;
  logic [31:0] data;
  int unsigned landed = 0;
  int unsigned points = 0;
  int unsigned step;
  int unsigned phase;
  string       failed_text = "";
  reset_sweep_t sweeps     [$];
  string        tags       [$];

  if (!$value$plusargs("RESET_STEP=%d", step) || step == 0) step = 2;
  phase = test_seed % step;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 2000000;
  u_src.seed(seed_of(32'hC10C_0401));
  u_sink.seed(seed_of(32'hC10C_0402));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 80;
  stream_clocks(2, CLOCK_FAST_PERIOD);
  apply_reset(20);
  read_reg(REG_ID, data);
  while ($countones(active) < 2) active[generator.range(0, NUM_PARTITIONS - 1)] = 1'b1;

  // All at 480 MHz, one domain at 50 MHz, all at 50 MHz, then a domain that
  // stops in the reset window. The sweeps share one call site, because the
  // simulator copies a task into its caller at every call site.
  sweeps.push_back('{1, 0, CLOCK_FAST_PERIOD, 1, 0, 0, FAST_LAST, 1});
  tags.push_back("LBIST abort at 480 MHz");
  sweeps.push_back('{1, 1, CLOCK_FAST_PERIOD, 1, 0, 0, FAST_LAST, 1});
  tags.push_back("LBIST revocation at 480 MHz");
  sweeps.push_back('{0, 0, CLOCK_FAST_PERIOD, 1, 0, 0, FAST_LAST, 1});
  tags.push_back("stream abort at 480 MHz");
  sweeps.push_back('{1, 0, CLOCK_SLOW_PERIOD, 0, 0, phase, SLOW_LAST, step});
  tags.push_back("LBIST abort, one domain at 50 MHz");
  sweeps.push_back('{1, 1, CLOCK_SLOW_PERIOD, 0, 0, phase, SLOW_LAST, step});
  tags.push_back("LBIST revocation, one domain at 50 MHz");
  sweeps.push_back('{0, 0, CLOCK_SLOW_PERIOD, 0, 0, phase, SLOW_LAST, step});
  tags.push_back("stream abort, one domain at 50 MHz");
  sweeps.push_back('{1, 0, CLOCK_SLOW_PERIOD, 1, 0, phase, SLOW_LAST, step});
  tags.push_back("LBIST abort at 50 MHz");
  sweeps.push_back('{0, 0, CLOCK_SLOW_PERIOD, 1, 0, phase, SLOW_LAST, step});
  tags.push_back("stream abort at 50 MHz");
  sweeps.push_back('{1, 0, CLOCK_SLOW_PERIOD, 0, 1, phase, SLOW_LAST, step});
  tags.push_back("LBIST abort, 50 MHz domain stopped");
  sweeps.push_back('{0, 0, CLOCK_SLOW_PERIOD, 0, 1, phase, SLOW_LAST, step});
  tags.push_back("stream abort, 50 MHz domain stopped");
  sweeps.push_back('{1, 1, CLOCK_FAST_PERIOD, 0, 1, 0, FAST_LAST, 1});
  tags.push_back("LBIST revocation, 480 MHz domain stopped");
  foreach (sweeps[n]) reset_sweep(generator, active, sweeps[n], tags[n], landed, points);

  check(landed != 0, $sformatf("none of %0d aborts landed in a hand-over", points));
  foreach (reset_failed[n]) $display("INFO %s: failed point: %s", test_name, reset_failed[n]);
  if (reset_failed.size() != 0) failed_text = $sformatf(", %0d points failed", reset_failed.size());
  finish_test($sformatf(", partitions 0x%02h, %0d points, %0d aborts in a hand-over%s", active,
                        points, landed, failed_text));
endtask
