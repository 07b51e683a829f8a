// ============================================================================
// wjr_test_compare_defect.svh : Stuck-at defects found by the compare
// ============================================================================

// One stuck-at cell in one partition, drawn until the model gives it at
// least two mismatches that are 16 or more observation steps apart, so
// that every compare record reaches the log. Fails only that partition.
function automatic bit compare_sparse_defect(wjr_tb_compare_set set, int unsigned part,
                                             wjr_tb_random generator, output string what);
  for (int attempt = 0; attempt < 300; attempt++) begin
    int unsigned chain = generator.range(0, NUM_CHAINS - 1);
    int unsigned length = set.config_state[part].length[chain];
    int unsigned position = (attempt < 200) ? generator.range(0, length - 1) : 0;
    int unsigned pattern = generator.range(0, set.patterns - 1);
    logic        level;
    int unsigned count;
    int unsigned spacing;
    if (!compare_clean_group(set, part, chain / 16)) continue;
    level = !set.good_capture[part][pattern].value[chain][position];
    compare_clear_defects(set, part);
    set.config_state[part].add_stuck_at(chain, position, level);
    set.predict_device(part);
    count = set.partition_mismatches(part, spacing);
    if (count >= 2 && count <= 48 && spacing >= 16 && count == set.compare.mismatches()) begin
      what = $sformatf("chain %0d cell %0d stuck at %0b", chain, position, level);
      return 1'b1;
    end
  end
  compare_clear_defects(set, part);
  set.predict_device(part);
  return 1'b0;
endfunction

// Every cell of the chains of four groups stuck, each at its own level,
// which mismatches in nearly every observation step
function automatic void compare_dense_defect(wjr_tb_compare_set set, int unsigned part,
                                             wjr_tb_random generator);
  int unsigned groups = 0;
  while (groups < 4) begin
    int unsigned group = generator.range(0, 31);
    if (!compare_clean_group(set, part, group)) continue;
    if (set.config_state[part].stuck_mask[group*16] != '0) continue;
    for (int c = group * 16; c < group * 16 + 16; c++) begin
      for (int i = 0; i < set.config_state[part].length[c]; i++) begin
        set.config_state[part].add_stuck_at(c, i, 1'(generator.next()));
      end
    end
    groups++;
  end
  set.predict_device(part);
endfunction

task automatic test_compare_defect();
  localparam int unsigned PATTERNS = 6;
  int unsigned       channels = 8;
  wjr_tb_random      generator = new(seed_of(32'hC3DE_0001));
  wjr_tb_compare_set set;
  logic       [31:0] status;
  int unsigned       part;
  int unsigned       dense_part;
  string             what;
  string             measured;

  if (!$value$plusargs("CHANNELS=%d", channels)) channels = 8;
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 250000;
  stream_clocks(2);
  u_src.seed(seed_of(32'hC3DE_0101));
  u_sink.seed(seed_of(32'hC3DE_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 70;
  apply_reset(20);

  // ==========================================================================
  // One stuck cell, every record in the log
  // ==========================================================================
  set = compare_random_set(generator, 8'hFF, PATTERNS, channels, 8);
  set.predict_compare();
  part = generator.range(0, NUM_PARTITIONS - 1);
  check(compare_sparse_defect(set, part, generator, what), $sformatf(
        "model: no stuck cell of partition %0d with spaced mismatches", part));
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  check(set.compare.found == (8'h1 << part), $sformatf(
        "model: partitions 0x%02h fail, expected only %0d", set.compare.found, part));
  stream_prepare(set, generator);
  compare_run(set, generator, 0, 1'b0, 120000, status);
  compare_check_end(set, status, 1'b1);
  measured = $sformatf(", partition %0d %s: %0d mismatches, first pattern %0d step %0d", part, what,
                       set.compare.count[part], set.compare.first_pattern[part],
                       set.compare.first_step[part]);

  // ==========================================================================
  // Mismatches in nearly every step, log overflow
  // ==========================================================================
  set = compare_random_set(generator, 8'hFF, PATTERNS, channels, 8);
  set.predict_compare();
  // A partition of the longest chains, so that the defect also mismatches in
  // the observation step after the last advance of the final pass
  do dense_part = generator.range(0, NUM_PARTITIONS - 1);
  while (set.chain_len[dense_part] != 256);
  compare_dense_defect(set, dense_part, generator);
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  check(set.compare.found == (8'h1 << dense_part), $sformatf(
        "model: partitions 0x%02h fail, expected only %0d", set.compare.found, dense_part));
  check(set.compare.mismatches() > 4 * CMP_LOG_DEPTH, $sformatf(
        "model: only %0d mismatches", set.compare.mismatches()));
  stream_prepare(set, generator);
  compare_run(set, generator, 0, 1'b0, 120000, status);
  compare_check_end(set, status, 1'b0);
  measured = $sformatf("%s; partition %0d: %0d mismatches in %0d observation steps", measured,
                       dense_part, set.compare.count[dense_part],
                       set.patterns * set.chain_len[dense_part]);
  finish_test(measured);
endtask
