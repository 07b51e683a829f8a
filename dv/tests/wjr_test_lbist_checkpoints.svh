// ============================================================================
// wjr_test_lbist_checkpoints.svh : Checkpoints at one step, fail-log overflow
// ============================================================================

task automatic test_lbist_checkpoints();
  wjr_tb_random            generator = new(seed_of(32'h4B04_0001));
  program_t                capture_program;
  wjr_lbist_capture        good_capture;
  wjr_lbist_capture        bad_capture;
  wjr_ref_lbist            good;
  wjr_ref_lbist            bad;
  wjr_ref_lbist            flood;
  wjr_ref_snapshot         stored           [$];
  logic             [63:0] signature        [];
  logic             [31:0] status;
  bit                      pass_seen;
  int unsigned             first;
  int unsigned             second;
  int unsigned             interval;
  int unsigned             patterns;
  int unsigned             chain;
  int unsigned             defect_cell;
  logic                    level;
  int unsigned             step;
  int unsigned             entry = 0;
  int                      shows;
  int unsigned             shared           [3];
  int unsigned             none             [$];

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  watchdog_limit = 300000;
  set_func_clocks(generator.range(2083, 3000));
  set_shift_ratio(2);
  u_sm.grant_delay   = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 6);

  capture_program    = lbist_draw_program(generator, generator.range(2, 4));
  good_capture       = new(capture_program);
  interval           = generator.range(3, 4);
  patterns           = 6 * interval + 1;
  good = lbist_draw_model(generator, '1, 18, 28, patterns, generator.range(0, 7), interval,
                          generator.range(0, 3), good_capture);
  lbist_draw_masks(generator, good, 4, none);
  good.run(good_capture);

  // The second partition of the pair carries a defect that shows early
  first  = generator.range(0, NUM_PARTITIONS - 1);
  second = (first + generator.range(1, NUM_PARTITIONS - 1)) % NUM_PARTITIONS;
  void'(lbist_find_defect(good, good_capture, second, generator.range(0, 2), generator, chain,
                          defect_cell, level));
  bad_capture = lbist_defect_capture(good_capture, second, chain, defect_cell, level);
  bad         = good.clone();
  bad.run(bad_capture);
  shows = bad.first_differing_response(good, second);
  check(shows >= 0 && shows < int'(patterns) - 6, $sformatf(
        "model: the defect of partition %0d shows at response %0d", second, shows));
  if (shows < 0 || shows >= int'(patterns) - 6) shows = 0;

  // Three steps checked in both partitions, entries side by side, then
  // checkpoints of two other partitions
  step = generator.range(0, ((good.chain_len[first] < good.chain_len[second]) ?
                             good.chain_len[first] : good.chain_len[second]) - 1);
  for (int n = 0; n < 3; n++) begin
    shared[n] = shows + 1 + 2 * n;
    for (int m = 0; m < 2; m++) begin
      int unsigned p = (m == 0) ? first : second;
      good.checkpoints[entry] = '{1'b1, 3'(p), shared[n], 8'(step),
                                  good.misr_after_step(p, shared[n], step)};
      entry++;
    end
  end
  begin
    int unsigned at[$] = '{1, 4, 7, 10, 13};
    lbist_add_checkpoints(good, (second + 1) % NUM_PARTITIONS, at, generator);
  end
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = good.signature[p];
  lbist_set_golden(good, signature);
  bad = good.clone();
  bad_capture.clear();
  bad.run(bad_capture);
  for (int n = 0; n < 3; n++) begin
    int records_first = 0;
    int records_second = 0;
    foreach (bad.fails[f]) begin
      if (bad.fails[f].kind == 1 && bad.fails[f].pattern == shared[n]
          && bad.fails[f].step == step) begin
        if (bad.fails[f].partition == first) records_first++;
        if (bad.fails[f].partition == second) records_second++;
      end
    end
    check(records_first == 0 && records_second == 1, $sformatf(
          "model: at pattern %0d step %0d %0d records of partition %0d and %0d of %0d", shared[n],
          step, records_first, first, records_second, second));
  end

  // ==========================================================================
  // Two partitions at one step, defect in the second
  // ==========================================================================
  part_state[second].add_stuck_at(chain, defect_cell, level);
  clear_records();
  apply_reset(20);
  lbist_program(bad, capture_program, 0, 32'h0000_0011);
  lbist_go(1'b0, "shared steps", pass_seen, status);
  lbist_check_run(bad, "shared steps", pass_seen, status);
  lbist_check_states(bad, bad_capture, capture_program, "shared steps");
  lbist_write_dumps(bad, "checkpoints_shared");

  // ==========================================================================
  // More failing records than the log holds
  // ==========================================================================
  // Every checkpoint lies after the first snapshot and expects a wrong
  // value, and every golden is wrong, so a start and two restarts from the
  // first snapshot write 24 records each.
  flood = bad.clone();
  foreach (flood.checkpoints[e]) flood.checkpoints[e] = '0;
  for (int e = 0; e < 16; e++) begin
    int unsigned p = (first + e) % NUM_PARTITIONS;
    int unsigned k = interval + e / NUM_PARTITIONS * 2;
    int unsigned i = generator.range(0, bad.chain_len[p] - 1);
    flood.checkpoints[e] = '{1'b1, 3'(p), k, 8'(i), bad.misr_after_step(p, k, i) ^ 64'h8000};
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) flood.golden[p] = bad.signature[p] ^ 64'(1 << p);
  bad_capture.clear();
  flood.run(bad_capture);
  check(flood.fails.size() == 24, $sformatf("model: %0d records in one run", flood.fails.size()));
  lbist_program_tables(flood);
  for (int p = 0; p < NUM_PARTITIONS; p++) u_apb.write64(REG_GOLDEN + 12'(8 * p), flood.golden[p]);
  clear_records();
  lbist_go(1'b0, "flood start", pass_seen, status);
  lbist_check_run(flood, "flood start", pass_seen, status);
  lbist_check_snapshots(flood, "flood start", stored);
  for (int r = 0; r < 2; r++) begin
    wjr_ref_lbist again = flood.clone();
    string run = $sformatf("flood restart %0d", r + 1);
    int index;
    bad_capture.clear();
    again.restart(flood.snapshots[0], bad_capture);
    lbist_find_snapshot(flood.snapshots[0].pattern, 32, index);
    check(index >= 0, $sformatf("%s: no stored snapshot of pattern %0d", run, interval));
    if (index < 0) break;
    write_reg(LB_REG_SNAP_SELECT, index);
    u_xmon.restart_at(flood.snapshots[0].pattern);
    clear_records();
    lbist_go(1'b1, run, pass_seen, status);
    lbist_check_run(again, run, pass_seen, status, 1'b1);
  end
  finish_test($sformatf(", partitions %0d and %0d at step %0d of patterns %0d, %0d, %0d; %0d records",
                        first, second, step, shared[0], shared[1], shared[2], lbist_log.size()));
endtask
