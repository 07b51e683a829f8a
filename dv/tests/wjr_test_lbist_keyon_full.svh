// ============================================================================
// wjr_test_lbist_keyon_full.svh : Key-on LBIST at 256-cell chains
// ============================================================================

task automatic test_lbist_keyon_full();
  wjr_tb_random            generator = new(seed_of(32'h4B08_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  wjr_ref_snapshot         stored           [$];
  logic             [63:0] signature        [];
  logic             [31:0] status;
  bit                      pass_seen;
  int unsigned             patterns;
  int unsigned             interval;
  int unsigned             reload;
  int unsigned             forced           [$];
  int unsigned             at               [$];
  int unsigned             shared = 0;
  int unsigned             worst = 0;
  int unsigned             best = 0;
  int unsigned             measured_count = 0;
  int unsigned             shift_period;
  string                   measured;

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  // Every partition at CHAIN_LEN 256, functional clocks at 480 MHz with
  // spread phases, and snapshots every S patterns with a reload every S or
  // 2S patterns, so that a reload and a snapshot fall on the same pattern.
  watchdog_limit = 200000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  u_sm.grant_delay   = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 6);

  capture_program    = lbist_draw_program(generator, 4);
  capture_fn         = new(capture_program);
  interval           = generator.range(2, 4);
  reload             = interval * generator.range(1, 2);
  patterns           = 2 * reload + generator.range(1, interval);
  if (patterns < 8) patterns = 8;
  model = lbist_draw_model(generator, '1, 256, 256, patterns, reload, interval,
                           generator.range(0, 4), capture_fn);
  forced.push_back(reload);
  forced.push_back(reload - 1);
  lbist_draw_masks(generator, model, 6, forced);
  model.run(capture_fn);
  for (int k = 0; k < patterns; k++) begin
    if (k % interval == 0 && k % reload == 0 && k != 0) shared++;
  end
  check(shared != 0, $sformatf("no pattern below %0d holds both a snapshot (S=%0d) and a reload (R=%0d)",
                               patterns, interval, reload));

  // Checkpoints of two partitions across the whole chain, expected values
  // from the model's run
  for (int k = 1; k < patterns; k += 3) at.push_back(k);
  lbist_add_checkpoints(model, generator.range(0, 3), at, generator);
  lbist_add_checkpoints(model, generator.range(4, 7), at, generator);

  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.clear();
  model.run(capture_fn);
  check(model.session_len() == 256, $sformatf("model: L=%0d", model.session_len()));

  // ==========================================================================
  // Run
  // ==========================================================================
  clear_records();
  apply_reset(20);
  lbist_program(model, capture_program, 0, 32'h0000_0011);
  lbist_go(1'b0, "key-on run at 256 cells", pass_seen, status);
  lbist_check_run(model, "key-on run at 256 cells", pass_seen, status);
  lbist_check_states(model, capture_fn, capture_program, "key-on run at 256 cells");
  lbist_check_snapshots(model, "key-on run at 256 cells", stored);
  lbist_write_dumps(model, "keyon_full");

  // ==========================================================================
  // Pattern overhead
  // ==========================================================================
  // Shift cycles from the first advance of one load to the first advance of
  // the next, over every pair of loads of the run
  shift_period = (u_clk.core_high + u_clk.core_low) * 2;
  for (int k = 0; k + 1 < u_mon.first_shift_edge[0].size() && k + 1 < patterns; k++) begin
    longint      delta = u_mon.first_shift_edge[0][k+1] - u_mon.first_shift_edge[0][k];
    int unsigned cycles = int'((delta + shift_period / 2) / shift_period);
    if (cycles > worst) worst = cycles;
    if (best == 0 || cycles < best) best = cycles;
    measured_count++;
  end
  check(measured_count == patterns - 1, $sformatf(
        "%0d pattern periods measured, expected %0d", measured_count, patterns - 1));
  check(best >= 256, $sformatf("%0d shift cycles from one load to the next, below L=256", best));
  measured = $sformatf(
      ", L=256, %0d patterns, S=%0d R=%0d: %0d to %0d shift cycles per pattern, overhead %0d shift cycles (%0d core), efficiency %0.1f%% with pulses %0d%0d%0d%0d in domains %0d%0d%0d%0d at 480 MHz",
      patterns, interval, reload, best, worst, worst - 256, 2 * (worst - 256),
      100.0 * 256.0 / real'(worst > 0 ? worst : 1), capture_program[0].pulses,
      capture_program[1].pulses, capture_program[2].pulses, capture_program[3].pulses,
      capture_program[0].domain, capture_program[1].domain, capture_program[2].domain,
      capture_program[3].domain);
  finish_test(measured);
endtask
