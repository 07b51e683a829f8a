// ============================================================================
// wjr_test_lbist_defect.svh : Stuck-at defect located by snapshots and log
// ============================================================================

task automatic test_lbist_defect();
  wjr_tb_random            generator = new(seed_of(32'h4B02_0001));
  program_t                capture_program;
  wjr_lbist_capture        good_capture;
  wjr_lbist_capture        bad_capture;
  wjr_ref_lbist            good;
  wjr_ref_lbist            bad;
  wjr_ref_snapshot         good_stored      [$];
  wjr_ref_snapshot         bad_stored       [$];
  logic             [63:0] signature        [];
  logic             [31:0] status;
  logic             [31:0] data;
  bit                      pass_seen;
  int unsigned             part;
  int unsigned             interval;
  int unsigned             patterns;
  int unsigned             quiet;
  int unsigned             chain;
  int unsigned             defect_cell;
  logic                    level;
  int unsigned             defect_patterns  [$];
  int unsigned             other_patterns   [$];
  int                      first_response;
  int                      model_snapshot;
  int                      design_snapshot = -1;
  string                   measured;

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  watchdog_limit = 200000;
  set_func_clocks(generator.range(2083, 3000));
  set_shift_ratio(2);
  u_sm.grant_delay   = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 6);

  capture_program    = lbist_draw_program(generator, generator.range(2, 4));
  good_capture       = new(capture_program);
  interval           = generator.range(4, 6);
  patterns           = 8 * interval + generator.range(1, interval - 1);
  good = lbist_draw_model(generator, '1, 24, 40, patterns, generator.range(5, 9), interval,
                          generator.range(0, 3), good_capture);
  lbist_draw_masks(generator, good, 6, other_patterns);
  good.run(good_capture);

  // The defect shows after the first snapshot window
  part  = generator.range(0, NUM_PARTITIONS - 1);
  quiet = generator.range(interval + 1, 3 * interval);
  while (!lbist_find_defect(good, good_capture, part, quiet, generator, chain, defect_cell, level)) begin
    quiet--;
  end

  // Checkpoints of the defective partition every few patterns and of two
  // others, expected values from the good run
  for (int k = 1; k < patterns; k += generator.range(3, 7)) defect_patterns.push_back(k);
  while (defect_patterns.size() > 10) void'(defect_patterns.pop_back());
  lbist_add_checkpoints(good, part, defect_patterns, generator);
  for (int n = 0; n < 3; n++) other_patterns.push_back(generator.range(0, patterns - 1));
  other_patterns.sort();
  lbist_add_checkpoints(good, (part + 1) % NUM_PARTITIONS, other_patterns, generator);
  lbist_add_checkpoints(good, (part + 5) % NUM_PARTITIONS, other_patterns, generator);

  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = good.signature[p];
  lbist_set_golden(good, signature);
  good_capture.clear();
  good.run(good_capture);

  bad_capture = lbist_defect_capture(good_capture, part, chain, defect_cell, level);
  bad         = good.clone();
  bad.run(bad_capture);
  first_response = bad.first_differing_response(good, part);
  model_snapshot = bad.first_differing_snapshot(good, part);
  check(first_response >= 0 && model_snapshot >= 0, $sformatf(
        "model: the defect at partition %0d chain %0d defect_cell %0d never shows", part, chain, defect_cell));

  // ==========================================================================
  // Good run
  // ==========================================================================
  clear_records();
  apply_reset(20);
  lbist_program(good, capture_program, 0, 32'h0000_0011);
  lbist_go(1'b0, "good run", pass_seen, status);
  lbist_check_run(good, "good run", pass_seen, status);
  lbist_check_states(good, good_capture, capture_program, "good run");
  lbist_check_snapshots(good, "good run", good_stored);
  lbist_write_dumps(good, "defect_good");

  // ==========================================================================
  // Run with the stuck-at defect_cell
  // ==========================================================================
  part_state[part].add_stuck_at(chain, defect_cell, level);
  clear_records();
  lbist_go(1'b0, "defect run", pass_seen, status);
  lbist_check_run(bad, "defect run", pass_seen, status);
  lbist_check_states(bad, bad_capture, capture_program, "defect run");
  lbist_check_snapshots(bad, "defect run", bad_stored);
  lbist_write_dumps(bad, "defect_bad");

  // First snapshot whose MISR differs from the good run's, as read back
  foreach (bad_stored[n]) begin
    if (n < good_stored.size() && bad_stored[n].misr[part] != good_stored[n].misr[part]) begin
      design_snapshot = n;
      break;
    end
  end
  check(design_snapshot == model_snapshot, $sformatf(
        "first differing snapshot %0d, model predicts %0d", design_snapshot, model_snapshot));
  if (model_snapshot >= 0) begin
    int unsigned k = bad.snapshots[model_snapshot].pattern;
    check(first_response >= int'(k - interval) && first_response < int'(k), $sformatf(
          "model: first differing response %0d outside the window of snapshot %0d",
          first_response, k));
    measured = $sformatf(
        ", defect in partition %0d first shows in response %0d, snapshot window %0d..%0d", part,
        first_response, k - interval, k - 1);
  end

  // First record is the first mismatching checkpoint
  check(bad.fails.size() > 1 && bad.fails[0].kind == 1 && bad.fails[0].partition == part,
        "model: the first fail record is not a checkpoint of the defective partition");
  read_reg(REG_FAIL_COUNT, data);
  if (data != 0 && bad.fails.size() != 0) begin
    logic [31:0] word0, word1;
    write_reg(LB_REG_FAIL_SELECT, 0);
    read_reg(LB_REG_FAIL_DATA, word0);
    read_reg(LB_REG_FAIL_DATA + 12'h4, word1);
    check(word0[2:0] == part && word0[5:4] == 1 && word0[23:16] == bad.fails[0].step
          && word1 == bad.fails[0].pattern, $sformatf(
          "fail record 0: partition %0d kind %0d pattern %0d step %0d, model %0d/1/%0d/%0d",
          word0[2:0], word0[5:4], word1, word0[23:16], part, bad.fails[0].pattern,
          bad.fails[0].step));
  end
  finish_test(measured);
endtask
