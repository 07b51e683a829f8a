// ============================================================================
// wjr_test_stream_single.svh : One partition streaming at 240 MHz shift
// ============================================================================

task automatic test_stream_single();
  localparam int unsigned PART = 3;
  localparam int unsigned PATTERNS = 6;
  localparam int unsigned WARMUP = 8;
  localparam int unsigned CHAN_MODE = 2;
  localparam int unsigned CHANNELS = 8;
  localparam int unsigned CHAIN_LEN = 256;
  localparam int unsigned STATIC_GROUP = 5;
  localparam int unsigned LAST_X_GROUP = 20;
  localparam int unsigned SHIFT_RATIO = 2;
  localparam int unsigned FUNC_PERIOD = 2083;

  wjr_tb_random            generator = new(seed_of(32'h5731_0001));
  wjr_tb_predictor         predictor = new(PART, NUM_CHAINS);
  wjr_tb_part_state        expected_load                     [PATTERNS];
  wjr_tb_part_state        expected_capture                  [PATTERNS];
  chain_bits_t             load_scan_in                      [PATTERNS]                 [$];
  chain_bits_t             final_scan_in                     [       $];
  logic             [ 7:0] stimulus                          [PATTERNS]                 [$];
  logic             [31:0] pattern_mask                      [PATTERNS];
  logic             [63:0] expected_packet                   [PATTERNS]                 [$];
  logic             [63:0] expected_misr;
  program_t                capture_program;
  logic             [31:0] data;
  logic             [31:0] status;
  logic             [63:0] misr;
  int unsigned             unknown_bits = 0;
  int unsigned             domain_order                      [       4] = '{2, 0, 3, 1};
  string                   first;
  string                   measured = "";
  wjr_tb_part_state        config_state;

  // ==========================================================================
  // Clocks and partition setup
  // ==========================================================================
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 60000;
  set_func_clocks(FUNC_PERIOD);
  set_shift_ratio(SHIFT_RATIO);
  u_src.seed(seed_of(32'h0D0A_0001));
  u_sink.seed(seed_of(32'h0D0A_0002));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 70;

  // Chains of the partition: most at full length, every seventh shorter
  config_state         = part_state[PART];
  for (int c = 0; c < NUM_CHAINS; c++) begin
    if (c % 7 == 3) config_state.set_length(c, CHAIN_LEN - 1 - (c % 61));
    else config_state.set_length(c, CHAIN_LEN);
  end
  for (int c = STATIC_GROUP * 16; c < STATIC_GROUP * 16 + 16; c += 3) begin
    config_state.add_x_source(c, (c * 37) % config_state.length[c]);
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) part_state[p].scramble(generator);

  // ==========================================================================
  // Pattern set and prediction
  // ==========================================================================
  for (int s = 0; s < 4; s++) begin
    capture_program[s] = '{1'b1, domain_order[s], 2};
  end
  predictor.configure_stream(CHANNELS, WARMUP, CHAIN_LEN, config_state, 32'(1) << STATIC_GROUP);

  for (int k = 0; k < PATTERNS; k++) begin
    stimulus[k].delete();
    for (int t = 0; t < WARMUP + CHAIN_LEN; t++) stimulus[k].push_back(8'(generator.next()));
    pattern_mask[k] = 32'(1) << generator.range(0, 31);
    pattern_mask[k] &= ~(32'(1) << LAST_X_GROUP);
    if (k == PATTERNS - 1) pattern_mask[k] |= 32'(1) << LAST_X_GROUP;
  end

  for (int k = 0; k < PATTERNS; k++) begin
    expected_load[k] = new(NUM_CHAINS);
    expected_load[k].copy_from(config_state);
    predictor.load_stream(stimulus[k], expected_load[k], load_scan_in[k]);
    expected_capture[k] = new(NUM_CHAINS);
    expected_capture[k].copy_from(expected_load[k]);
    if (k == PATTERNS - 1) begin
      for (int c = LAST_X_GROUP * 16; c < LAST_X_GROUP * 16 + 16; c += 5) begin
        expected_capture[k].add_x_source(c, c % expected_capture[k].length[c]);
      end
    end
    expected_capture[k].capture(capture_program);
  end
  final_scan_in.delete();
  for (int j = 0; j < CHAIN_LEN; j++) final_scan_in.push_back('0);

  predictor.misr_clear();
  for (int k = 0; k < PATTERNS; k++) begin
    logic        [7:0] folded      [$];
    logic        [7:0] o8          [$];
    chain_bits_t       next_scan_in[$];
    if (k == PATTERNS - 1) next_scan_in = final_scan_in;
    else next_scan_in = load_scan_in[k+1];
    unknown_bits += predictor.observe(
        expected_capture[k], next_scan_in, pattern_mask[k], folded, o8
    );
    predictor.response_packet(k, folded, expected_packet[k]);
  end
  expected_misr = predictor.signature();
  check(unknown_bits == 0, $sformatf(
        "model: %0d unknown bits reach an unmasked compactor input", unknown_bits));

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================
  clear_records();
  apply_reset(20);
  read_reg(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID reads 0x%08h", data));
  read_reg(REG_STATUS, status);
  check(status[6:4] == RESULT_NONE && !status[0], $sformatf("STATUS after reset 0x%08h", status));

  note("reset done");
  write_reg(REG_CTRL, 32'd2);
  write_reg(REG_PART_ENABLE, 32'(1) << PART);
  write_reg(REG_SHIFT_CFG, (32'(WARMUP) << 16) | (32'(CHAN_MODE) << 4) | 32'd0);
  write_reg(REG_WINDOW_CFG, (32'd0 << 8) | (32'd1 << 4) | 32'd1);
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(capture_program));
  write_reg(REG_CHAIN_LEN + 12'(4 * PART), CHAIN_LEN);
  write_reg(REG_STATIC_MASK + 12'(4 * PART), 32'(1) << STATIC_GROUP);
  write_reg(REG_RUN_WATCHDOG, 32'd0);

  // ==========================================================================
  // Session
  // ==========================================================================
  write_reg(REG_CMD, CMD_START);
  note("start");
  // The DMA is given the whole set once the start is written, so the first
  // beats meet empty ingress FIFOs.
  for (int k = 0; k < PATTERNS; k++) begin
    logic [63:0] words[$];
    predictor.pattern_packet(k, stimulus[k], pattern_mask[k], k == PATTERNS - 1, words);
    // Scoreboard check: one stimulus bit flipped on the way in must fail
    if (k == 2 && $test$plusargs("FLIP_STIMULUS")) words[12][5] = ~words[12][5];
    u_src.send(words);
  end
  begin
    logic [63:0] words[$];
    predictor.end_packet(PATTERNS, words);
    u_src.send(words);
  end


  // The last pattern's X source appears only for its own capture. STATUS is
  // polled meanwhile, so a session that ends early is reported at once.
  forever begin
    repeat (64) @(posedge core_clk);
    if (captured[PART].size() >= PATTERNS - 1) break;
    read_reg(REG_STATUS, status);
    note($sformatf(
         "STATUS 0x%08h, %0d beats in, %0d packets out, %0d advances, scan_en %b",
         status,
         u_src.beats_sent,
         u_sink.packets.size(),
         u_mon.shift_pulses[PART][0],
         scan_en
         ));
    if (!status[0]) begin
      read_reg(REG_ERROR, data);
      check(1'b0, $sformatf(
            "session ended after %0d windows: STATUS 0x%08h, ERROR 0x%08h",
            captured[PART].size(),
            status,
            data
            ));
      break;
    end
  end
  for (int c = LAST_X_GROUP * 16; c < LAST_X_GROUP * 16 + 16; c += 5) begin
    part_state[PART].add_x_source(c, c % config_state.length[c]);
  end

  repeat (200) @(posedge core_clk);
  wait_idle(64, status);
  note("idle");

  // ==========================================================================
  // Checks
  // ==========================================================================
  check(status[2] && status[6:4] == RESULT_COMPLETE && status[11:8] == 0, $sformatf(
        "STATUS 0x%08h, expected done with result COMPLETE", status));
  read_reg(REG_ERROR, data);
  check(data == 0, $sformatf("ERROR 0x%08h", data));
  read_reg(REG_INGRESS_DROPPED, data);
  check(data == 0, $sformatf("INGRESS_DROPPED %0d", data));
  check(u_src.idle(), "DMA source still holds beats");

  // Loads and captures
  check(loaded[PART].size() == PATTERNS + 1 && captured[PART].size() == PATTERNS, $sformatf(
        "%0d loads and %0d captures seen, expected %0d",
        loaded[PART].size(),
        captured[PART].size(),
        PATTERNS
        ));
  for (int k = 0; k < PATTERNS && k < loaded[PART].size(); k++) begin
    int unsigned errors = expected_load[k].compare(loaded[PART][k], first);
    check(errors == 0, $sformatf("load %0d: %0d cells differ, first %s", k, errors, first));
  end
  for (int k = 0; k < PATTERNS && k < captured[PART].size(); k++) begin
    int unsigned errors = expected_capture[k].compare(captured[PART][k], first);
    check(errors == 0, $sformatf("capture %0d: %0d cells differ, first %s", k, errors, first));
  end

  // Pulses per window, none on inactive partitions
  check(u_mon.window_counts[PART].size() == PATTERNS, $sformatf(
        "%0d capture windows seen", u_mon.window_counts[PART].size()));
  for (int k = 0; k < u_mon.window_counts[PART].size(); k++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check(u_mon.window_counts[PART][k][d] == program_pulses(capture_program, d), $sformatf(
            "window %0d domain %0d: %0d pulses", k, d, u_mon.window_counts[PART][k][d]));
    end
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (p != PART) begin
        check(u_mon.idle_pulses[p][d] == 0 && u_mon.shift_pulses[p][d] == 0, $sformatf(
              "inactive partition %0d domain %0d clocked %0d times, first at %0t",
              p,
              d,
              u_mon.idle_pulses[p][d] + u_mon.shift_pulses[p][d],
              u_mon.idle_time[p][d]
              ));
      end
    end
  end

  // Responses, in order and exactly once
  check(u_sink.packets.size() == PATTERNS, $sformatf(
        "%0d response packets, expected %0d", u_sink.packets.size(), PATTERNS));
  for (int k = 0; k < PATTERNS && k < u_sink.packets.size(); k++) begin
    int unsigned differ = 0;
    int          first_word = -1;
    if (u_sink.packets[k].size() != expected_packet[k].size()) begin
      check(1'b0, $sformatf(
            "response %0d: %0d words, expected %0d",
            k,
            u_sink.packets[k].size(),
            expected_packet[k].size()
            ));
      continue;
    end
    foreach (expected_packet[k][i]) begin
      if (u_sink.packets[k][i] !== expected_packet[k][i]) begin
        differ++;
        if (first_word < 0) first_word = i;
      end
    end
    check(differ == 0, $sformatf(
          "response %0d: %0d words differ, first word %0d: 0x%016h, expected 0x%016h",
          k,
          differ,
          first_word,
          (first_word < 0) ? 64'h0 : u_sink.packets[k][first_word],
          (first_word < 0) ? 64'h0 : expected_packet[k][first_word]
          ));
  end

  // Signature
  read_reg(REG_MISR + 12'(8 * PART), misr[31:0]);
  read_reg(REG_MISR + 12'(8 * PART) + 12'h4, misr[63:32]);
  check(misr == expected_misr, $sformatf("MISR 0x%016h, expected 0x%016h", misr, expected_misr));

  // ==========================================================================
  // Shift efficiency
  // ==========================================================================
  // Measured from the first advance of one load to the first advance of the
  // next, in shift cycles of core/2.
  begin
    int unsigned shift_period = (u_clk.core_high + u_clk.core_low) * SHIFT_RATIO;
    int unsigned worst = 0;
    int unsigned total = 0;
    int unsigned spans = 0;
    for (int k = 0; k + 1 < u_mon.first_shift_edge[PART].size() && k + 1 < PATTERNS; k++) begin
      longint      delta = u_mon.first_shift_edge[PART][k+1] - u_mon.first_shift_edge[PART][k];
      int unsigned cycles = int'((delta + shift_period / 2) / shift_period);
      total += cycles;
      spans++;
      if (cycles > worst) worst = cycles;
    end
    read_reg(REG_CAPTURE_STATS, data);
    if (spans != 0) begin
      real efficiency = 100.0 * CHAIN_LEN / worst;
      measured = $sformatf(
          ", %0d shift cycles per %0d-cell pattern at worst (mean %.1f), efficiency %.1f%% (target 94%%), CAPTURE_STATS %0d",
          worst,
          CHAIN_LEN,
          real'(total) / spans,
          efficiency,
          data
      );
    end
    check(spans == PATTERNS - 1, $sformatf("%0d load starts measured", spans + 1));
    check(spans != 0 && 100 * CHAIN_LEN >= 94 * worst, $sformatf(
          "shift efficiency below 94%%: %0d shift cycles for a %0d-cell pattern", worst, CHAIN_LEN));
  end

  finish_test(measured);
endtask
