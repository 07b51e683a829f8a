// ============================================================================
// wjr_test_stream_xmask.svh : Unknown values under static and pattern masks
// ============================================================================

// Every active partition holds four kinds of X: an all-X group under the
// static mask, an all-X group covered only by the mask of every pattern, a
// group whose X sources appear only in the patterns whose mask covers it,
// and a group with an X only in the last pattern's response, masked by the
// last packet. +UNMASK_X clears one pattern mask bit of one packet after
// the prediction, which the X monitor must report.
task automatic test_stream_xmask();
  localparam int unsigned PATTERNS = 6;
  wjr_tb_random     generator = new(seed_of(32'h0A5C_0001));
  wjr_tb_stream_set set;
  logic      [31:0] status;
  logic      [31:0] data;
  int unsigned      groups      [NUM_PARTITIONS] [4];
  int unsigned      some_patterns = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 150000;
  stream_clocks(2);
  u_src.seed(seed_of(32'h0A5C_0101));
  u_sink.seed(seed_of(32'h0A5C_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 75;

  set                  = stream_random_set(generator, 8'hFF, PATTERNS, 8, 8);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    logic [31:0] used = set.static_mask[p];
    int unsigned all_x_static;
    for (int i = 0; i < 4; i++) begin
      do groups[p][i] = generator.range(0, 31); while (used[groups[p][i]]);
      used[groups[p][i]] = 1'b1;
    end
    all_x_static = groups[p][0];
    set.static_mask[p] |= 32'(1) << all_x_static;

    // All-X groups: every cell of every chain is an X source
    for (int g = 0; g < 2; g++) begin
      for (int c = groups[p][g] * 16; c < groups[p][g] * 16 + 16; c++) begin
        for (int i = 0; i < set.config_state[p].length[c]; i++) set.config_state[p].add_x_source(c, i);
      end
    end

    for (int k = 0; k < PATTERNS; k++) begin
      bit covered = generator.percent(50) || k == PATTERNS - 1;
      set.mask[p][k] &= ~((32'(1) << groups[p][2]) | (32'(1) << groups[p][3]));
      set.mask[p][k] |= 32'(1) << groups[p][1];
      if (covered) begin
        set.mask[p][k] |= 32'(1) << groups[p][2];
        some_patterns++;
        for (int n = 0; n < 3; n++) begin
          int unsigned chain = groups[p][2] * 16 + generator.range(0, 15);
          set.add_x(p, k, chain, generator.range(0, set.config_state[p].length[chain] - 1));
        end
      end
      if (k == PATTERNS - 1) begin
        int unsigned chain = groups[p][3] * 16 + generator.range(0, 15);
        set.mask[p][k] |= 32'(1) << groups[p][3];
        set.add_x(p, k, chain, generator.range(0, set.config_state[p].length[chain] - 1));
      end
    end
  end
  set.predict();
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  stream_prepare(set, generator);

  apply_reset(20);
  read_reg(REG_ID, data);
  stream_program(set, 0);
  stream_start();
  for (int k = 0; k < PATTERNS; k++) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      logic [63:0] words[$];
      set.packet(p, k, words);
      if ($test$plusargs("UNMASK_X") && p == 2 && k == 1) words[1][groups[p][1]] = 1'b0;
      u_src.send(words);
    end
  end
  stream_send_end(set, PATTERNS);
  stream_wait_end(120000, status);
  stream_check_complete(set, status);
  check(u_xmon.unknown_masked != 0, "the X monitor saw no masked unknown bit");
  finish_test($sformatf(", %0d patterns with a covered X group, %0d masked unknown bits observed",
                        some_patterns, u_xmon.unknown_masked));
endtask
