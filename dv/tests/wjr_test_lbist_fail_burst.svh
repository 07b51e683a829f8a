// ============================================================================
// wjr_test_lbist_fail_burst.svh : Fail records of eight partitions at once
// ============================================================================

// Status, RESULT and MISR of one run against the model, without the fail log
task automatic burst_check_result(wjr_ref_lbist model, string run, bit pass_seen,
                                  logic [31:0] status);
  logic [31:0] data;
  logic [63:0] misr;
  logic [15:0] result = {8'(model.active & ~model.passed), 8'(model.passed)};
  bit          pass = model.passed == model.active;
  check(status[2] && status[6:4] == (pass ? RESULT_PASS : RESULT_FAIL), $sformatf(
        "%s: STATUS 0x%08h, expected done with result %0d", run, status,
        pass ? RESULT_PASS : RESULT_FAIL));
  check(pass_seen == pass, $sformatf("%s: o_sm_pass %0b with o_sm_done, expected %0b", run,
                                     pass_seen, pass));
  read_reg(REG_RESULT, data);
  check(data[15:0] == result, $sformatf("%s: RESULT 0x%08h, expected 0x%04h", run, data, result));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!model.active[p]) continue;
    u_apb.read64(REG_MISR + 12'(8 * p), misr);
    check(misr == model.signature[p], $sformatf(
          "%s: partition %0d MISR 0x%016h, model 0x%016h", run, p, misr, model.signature[p]));
  end
endtask

task automatic burst_read_record(int unsigned n, output ref_fail_record_t record);
  logic [31:0] word0;
  logic [31:0] word1;
  write_reg(LB_REG_FAIL_SELECT, n);
  read_reg(LB_REG_FAIL_DATA, word0);
  read_reg(LB_REG_FAIL_DATA + 12'h4, word1);
  u_apb.read64(LB_REG_FAIL_DATA + 12'h8, record.signature);
  record.partition = word0[2:0];
  record.kind      = word0[5:4];
  record.step      = word0[23:16];
  record.pattern   = word1;
endtask

// ERROR.FAIL_OVERFLOW against the records lost since it was last cleared
task automatic burst_check_overflow(string run, bit expected);
  logic [31:0] data;
  read_reg(REG_ERROR, data);
  check(data[10] == expected, $sformatf("%s: ERROR 0x%08h, FAIL_OVERFLOW expected %0b", run,
                                        data, expected));
endtask

// A log that may have lost records anywhere: every stored one predicted by
// the model and in the order of the model's list. With skipped set, the
// table breaks the spacing rule of the Checkpoints section, so an entry may
// also be skipped without a compare and the sum is only bounded by the model.
task automatic burst_check_log_counted(wjr_ref_lbist model, string run, bit skipped,
                                      output int unsigned lost, ref ref_fail_record_t stored[$]);
  logic [31:0] count;
  logic [31:0] data;
  int unsigned next = 0;
  stored.delete();
  read_reg(REG_FAIL_COUNT, count);
  read_reg(REG_FAIL_LOST, data);
  lost = data;
  check(count <= wjr_ref_pkg::FAIL_LOG_DEPTH, $sformatf("%s: FAIL_COUNT %0d", run, count));
  if (skipped) begin
    check(count + data <= model.fails.size(), $sformatf(
          "%s: FAIL_COUNT %0d + FAIL_LOST %0d, model predicts at most %0d mismatches", run, count,
          data, model.fails.size()));
  end else begin
    check(count + data == model.fails.size(), $sformatf(
          "%s: FAIL_COUNT %0d + FAIL_LOST %0d, model predicts %0d mismatches", run, count, data,
          model.fails.size()));
  end
  for (int n = 0; n < count && n < wjr_ref_pkg::FAIL_LOG_DEPTH; n++) begin
    ref_fail_record_t record;
    bit               found = 1'b0;
    int unsigned      first = next;
    burst_read_record(n, record);
    stored.push_back(record);
    while (next < model.fails.size() && !found) begin
      found = record == model.fails[next];
      next++;
    end
    if (!found) begin
      string expected = "no record";
      if (first < model.fails.size())
        expected = $sformatf("%s, signature 0x%016h", lbist_record_text(model.fails[first]),
                             model.fails[first].signature);
      check(1'b0, $sformatf(
            "%s: fail record %0d (%s, signature 0x%016h) is not a later record of the model's list, which continues with %s",
            run, n, lbist_record_text(record), record.signature, expected));
      next = first;
    end
  end
endtask

// Records of the close table that are never lost or skipped: the first
// record of every partition, whose entry is the first of the table for that
// partition, and every golden record. A second entry lies closer than the
// spacing rule allows, so it may be compared and stored, compared and lost,
// or skipped without a compare.
function automatic void burst_check_close(wjr_ref_lbist model, ref_fail_record_t stored[$],
                                          int unsigned first_step);
  foreach (model.fails[f]) begin
    ref_fail_record_t record = model.fails[f];
    if (record.kind == 1 && record.step != first_step) continue;
    check(record inside {stored}, $sformatf("close start: %s was not stored",
                                            lbist_record_text(record)));
  end
endfunction

task automatic test_lbist_fail_burst();
  wjr_tb_random            generator = new(seed_of(32'h4B06_0001));
  program_t                capture_program;
  wjr_lbist_capture        good_capture;
  wjr_lbist_capture        bad_capture;
  wjr_ref_lbist            good;
  wjr_ref_lbist            burst;
  wjr_ref_lbist            close;
  wjr_ref_snapshot         stored           [$];
  ref_fail_record_t        records          [$];
  logic             [63:0] signature        [];
  logic             [31:0] status;
  bit                      pass_seen;
  int unsigned             interval;
  int unsigned             patterns;
  int unsigned             shortest = MAX_CHAIN_LEN;
  int unsigned             chain            [NUM_PARTITIONS];
  int unsigned             defect_cell      [NUM_PARTITIONS];
  logic                    level            [NUM_PARTITIONS];
  int unsigned             rotate;
  int unsigned             pattern0;
  int unsigned             step0;
  int unsigned             pattern1;
  int unsigned             step1;
  int unsigned             distance;
  int unsigned             runs = 1;
  int unsigned             lost;
  int unsigned             none             [$];

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  watchdog_limit = 400000;
  set_func_clocks(generator.range(2083, 3000));
  set_shift_ratio(2);
  u_sm.grant_delay   = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 6);

  capture_program    = lbist_draw_program(generator, generator.range(2, 4));
  good_capture       = new(capture_program);
  interval           = generator.range(3, 4);
  patterns           = 4 * interval + generator.range(1, interval - 1);
  good = lbist_draw_model(generator, '1, 24, 40, patterns, generator.range(0, 7), interval,
                          generator.range(0, 3), good_capture);
  lbist_draw_masks(generator, good, 4, none);
  good.run(good_capture);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (good.chain_len[p] < shortest) shortest = good.chain_len[p];
  end

  // A stuck-at cell in every partition, showing from its first responses
  bad_capture = good_capture;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    bit found = lbist_find_defect(good, good_capture, p, generator.range(0, 1), generator,
                                  chain[p], defect_cell[p], level[p]);
    if (!found)
      found = lbist_find_defect(good, good_capture, p, 0, generator, chain[p], defect_cell[p],
                                level[p]);
    check(found, $sformatf("model: no cell of partition %0d for a stuck-at", p));
    if (found) bad_capture = lbist_defect_capture(bad_capture, p, chain[p], defect_cell[p], level[p]);
  end

  // ==========================================================================
  // Burst table at the minimum spacing
  // ==========================================================================
  // Every partition at one pattern and step, and again 16 observation steps
  // of the shortest partition later, both after the first snapshot. The
  // entries of the two bursts are in a rotated partition order, and the
  // expected values come from the good run, so the model decides which
  // compares mismatch.
  burst    = good.clone();
  rotate   = generator.range(0, NUM_PARTITIONS - 1);
  pattern0 = interval + generator.range(0, 1);
  step0    = generator.range(0, shortest - 1);
  if (step0 + 16 < shortest) begin
    pattern1 = pattern0;
    step1    = step0 + 16;
  end else begin
    pattern1 = pattern0 + 1;
    step1    = step0 + 16 - shortest;
  end
  for (int n = 0; n < NUM_PARTITIONS; n++) begin
    int unsigned p = (rotate + n) % NUM_PARTITIONS;
    burst.checkpoints[n] = '{1'b1, 3'(p), pattern0, 8'(step0),
                             good.misr_after_step(p, pattern0, step0)};
    burst.checkpoints[NUM_PARTITIONS+n] = '{1'b1, 3'(p), pattern1, 8'(step1),
                                            good.misr_after_step(p, pattern1, step1)};
  end

  // Goldens of the good run, except three partitions that expect their
  // defective signature, so each run writes five golden records
  bad_capture.clear();
  burst.run(bad_capture);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = (p % 3 == 1) ? burst.signature[p] : good.signature[p];
  lbist_set_golden(burst, signature);
  bad_capture.clear();
  burst.run(bad_capture);
  check(burst.first_pattern == 0 && burst.fails.size() > 8, $sformatf(
        "model: %0d records in the burst run", burst.fails.size()));

  // ==========================================================================
  // A start and restarts until the log overflows
  // ==========================================================================
  // A restart keeps the log, so the records of the later runs follow those
  // of the first, and the 64th record falls inside one of the bursts.
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    part_state[p].add_stuck_at(chain[p], defect_cell[p], level[p]);
  end
  clear_records();
  apply_reset(20);
  lbist_program(burst, capture_program, 0, 32'h0000_0011);
  lbist_go(1'b0, "burst start", pass_seen, status);
  lbist_check_run(burst, "burst start", pass_seen, status);
  lbist_check_states(burst, bad_capture, capture_program, "burst start");
  lbist_check_snapshots(burst, "burst start", stored);
  burst_check_overflow("burst start", lbist_log.size() > wjr_ref_pkg::FAIL_LOG_DEPTH);
  lbist_write_dumps(burst, "burst_start");

  while (lbist_log.size() < wjr_ref_pkg::FAIL_LOG_DEPTH + 8 && runs < 8) begin
    wjr_ref_lbist again = burst.clone();
    string        run = $sformatf("burst restart %0d", runs);
    int           index;
    bad_capture.clear();
    again.restart(burst.snapshots[0], bad_capture);
    check(again.signature == burst.signature, {"model: ", run, " changes the signatures"});
    lbist_find_snapshot(burst.snapshots[0].pattern, 32, index);
    check(index >= 0, $sformatf("%s: no stored snapshot of pattern %0d", run,
                                burst.snapshots[0].pattern));
    if (index < 0) break;
    write_reg(LB_REG_SNAP_SELECT, index);
    u_xmon.restart_at(burst.snapshots[0].pattern);
    clear_records();
    lbist_go(1'b1, run, pass_seen, status);
    lbist_check_run(again, run, pass_seen, status, 1'b1);
    burst_check_overflow(run, lbist_log.size() > wjr_ref_pkg::FAIL_LOG_DEPTH);
    if (runs == 1) lbist_write_dumps(again, "burst_restart");
    runs++;
  end
  check(lbist_log.size() > wjr_ref_pkg::FAIL_LOG_DEPTH, $sformatf(
        "model: %0d records in %0d runs do not fill the log", lbist_log.size(), runs));

  // ==========================================================================
  // Table below the minimum spacing
  // ==========================================================================
  // Two entries of every partition a few observation steps apart, all eight
  // partitions on the same steps and every golden wrong. A second entry may
  // be skipped without a compare, and a second record may be lost, which
  // FAIL_LOST and FAIL_OVERFLOW must then show.
  close    = good.clone();
  distance = generator.range(1, 4);
  pattern0 = generator.range(1, patterns - 1);
  step0    = generator.range(0, shortest - 1 - distance);
  rotate   = generator.range(0, NUM_PARTITIONS - 1);
  for (int n = 0; n < NUM_PARTITIONS; n++) begin
    int unsigned p = (rotate + n) % NUM_PARTITIONS;
    close.checkpoints[2*n] = '{1'b1, 3'(p), pattern0, 8'(step0),
                               good.misr_after_step(p, pattern0, step0)};
    close.checkpoints[2*n+1] = '{1'b1, 3'(p), pattern0, 8'(step0 + distance),
                                 good.misr_after_step(p, pattern0, step0 + distance)};
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) close.golden[p] = good.signature[p];
  bad_capture.clear();
  close.run(bad_capture);

  write_reg(REG_ERROR, 32'h0000_0400);
  lbist_program_tables(close);
  for (int p = 0; p < NUM_PARTITIONS; p++) u_apb.write64(REG_GOLDEN + 12'(8 * p), close.golden[p]);
  clear_records();
  lbist_go(1'b0, "close start", pass_seen, status);
  burst_check_result(close, "close start", pass_seen, status);
  burst_check_log_counted(close, "close start", 1'b1, lost, records);
  burst_check_close(close, records, step0);
  burst_check_overflow("close start", lost != 0);
  lbist_write_dumps(close, "burst_close");

  finish_test($sformatf(
              ", bursts at pattern %0d step %0d and pattern %0d step %0d: %0d records in %0d runs; eight partitions %0d steps apart: %0d records predicted, %0d lost",
              burst.checkpoints[0].pattern, burst.checkpoints[0].step,
              burst.checkpoints[NUM_PARTITIONS].pattern, burst.checkpoints[NUM_PARTITIONS].step,
              lbist_log.size(), runs, distance, close.fails.size(), lost));
endtask
