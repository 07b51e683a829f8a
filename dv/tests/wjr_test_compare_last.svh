// ============================================================================
// wjr_test_compare_last.svh : Mismatch in the last step of the final pass
// ============================================================================

// Three partitions, among them the longest, each with a stuck cell that
// shows only in the last observation step of the final pass: the cell is
// the last one of a chain of length L_p, its group is masked in every
// pattern but the last, and its level is the opposite of the good capture.
// Each must read fail with its one record and first mismatch, and the
// other partitions pass.
task automatic test_compare_last();
  localparam int unsigned PATTERNS = 5;
  int unsigned       channels = 8;
  wjr_tb_random      generator = new(seed_of(32'hC3FA_0001));
  wjr_tb_compare_set set;
  logic       [31:0] status;
  logic       [ 7:0] defective = '0;
  int unsigned       parts[$];
  string             measured = "";

  if (!$value$plusargs("CHANNELS=%d", channels)) channels = 8;
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 150000;
  stream_clocks(2);
  u_src.seed(seed_of(32'hC3FA_0101));
  u_sink.seed(seed_of(32'hC3FA_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 70;

  set = compare_random_set(generator, 8'hFF, PATTERNS, channels, 8);

  // The longest partition, the shortest, and one drawn from the others
  for (int p = 0; p < NUM_PARTITIONS; p++) if (set.chain_len[p] == 256) begin
    parts.push_back(p);
    break;
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) if (set.chain_len[p] == 180) begin
    parts.push_back(p);
    break;
  end
  while (parts.size() < 3) begin
    int unsigned p = generator.range(0, NUM_PARTITIONS - 1);
    if (p != parts[0] && p != parts[1]) parts.push_back(p);
  end

  // Defect groups masked before the last pattern
  set.predict_compare();
  foreach (parts[n]) begin
    int unsigned p = parts[n];
    int unsigned last = set.chain_len[p] - 1;
    bit          found = 1'b0;
    for (int attempt = 0; attempt < 200 && !found; attempt++) begin
      int unsigned chain = generator.range(0, NUM_CHAINS - 1);
      int unsigned group = chain / 16;
      int unsigned count;
      int unsigned spacing;
      if (set.config_state[p].length[chain] != set.chain_len[p]) continue;
      if (!compare_clean_group(set, p, group)) continue;
      for (int k = 0; k < PATTERNS; k++) begin
        if (k == PATTERNS - 1) set.mask[p][k] &= ~(32'(1) << group);
        else set.mask[p][k] |= 32'(1) << group;
      end
      compare_clear_defects(set, p);
      set.repredict(p);
      set.config_state[p].add_stuck_at(
          chain, last, !set.good_capture[p][PATTERNS-1].value[chain][last]);
      set.predict_device(p);
      count = set.partition_mismatches(p, spacing);
      found = count == 1 && set.compare.first_pattern[p] == PATTERNS - 1
          && set.compare.first_step[p] == last;
      if (found) begin
        measured = $sformatf("%s, partition %0d (L_p = %0d) chain %0d", measured, p,
                             set.chain_len[p], chain);
      end else begin
        compare_clear_defects(set, p);
        set.repredict(p);
      end
    end
    check(found, $sformatf("model: no stuck cell of partition %0d shows only in step %0d", p,
                           last));
    defective[p] = found;
  end
  set.predict_compare();
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  check(set.compare.found == defective && set.compare.mismatches() == 3, $sformatf(
        "model: partitions 0x%02h fail with %0d mismatches, expected 0x%02h with 3",
        set.compare.found, set.compare.mismatches(), defective));
  stream_prepare(set, generator);

  apply_reset(20);
  compare_run(set, generator, 0, 1'b0, 120000, status);
  compare_check_end(set, status, 1'b1);
  finish_test($sformatf("%s, L = %0d", measured, set.session_len));
endtask
