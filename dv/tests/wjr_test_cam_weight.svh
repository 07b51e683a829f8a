// ============================================================================
// wjr_test_cam_weight.svh : Weighted LBIST run on the camera build
// ============================================================================

// Bits of the observed loads of one partition, counted per weight code
typedef struct {
  int unsigned ones[8];
  int unsigned bits[8];
} cam_weight_count_t;

// Probability of a one under each code, from the weight table of the
// specification
function automatic real cam_weight_expected(int unsigned code);
  case (code)
    1:       return 0.25;
    2:       return 0.75;
    3:       return 0.125;
    4:       return 0.875;
    default: return 0.5;
  endcase
endfunction

task automatic test_cam_weight();
  localparam int unsigned ACTIVE = 3;
  localparam int unsigned PATTERNS = 12;
  localparam int unsigned FUNC_PERIOD = 2083;
  localparam int unsigned DENSITY_MIN_BITS = 1500;
  localparam real DENSITY_TOLERANCE = 0.06;

  wjr_tb_predictor                                   predictor        [ACTIVE];
  wjr_tb_part_state                                  config_state     [ACTIVE];
  int unsigned                                       part             [ACTIVE];
  int unsigned                                       chain_len        [ACTIVE];
  int unsigned                                       static_group     [ACTIVE];
  logic                         [              63:0] expected_misr    [ACTIVE];
  logic                         [              63:0] golden           [ACTIVE];
  logic                         [              31:0] pattern_mask     [ACTIVE] [PATTERNS];
  cam_weight_count_t                                 density          [ACTIVE];
  wjr_ref_pkg::ref_mask_entry_t                      mask_entries     [    16];
  logic                         [              63:0] seeds            [    16];
  weight_reg_words_t                                 words;
  logic                         [              15:0] enable;
  bit                                                weighted         [PATTERNS];
  program_t                                          capture_program;
  int unsigned                                       session_len = 0;
  int unsigned                                       reload;
  int unsigned                                       lp_weight;
  int unsigned                                       shift_div;
  int unsigned                                       unknown_bits = 0;
  int unsigned                                       bad_golden = ACTIVE;
  int unsigned                                       switches = 0;
  int unsigned                                       snapshot_interval;
  int unsigned                                       restart_slot;
  int unsigned                                       restart_pattern;
  bit                                                expect_pass;
  logic                         [NUM_PARTITIONS-1:0] enable_mask = '0;
  logic                         [              31:0] data;
  logic                         [              31:0] status;
  logic                         [              63:0] misr;
  string                                             first;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 200000;

  // ==========================================================================
  // Configuration drawn from the seed
  // ==========================================================================
  for (int a = 0; a < ACTIVE; a++) begin
    do part[a] = generator.range(0, NUM_PARTITIONS - 1); while (enable_mask[part[a]]);
    enable_mask[part[a]] = 1'b1;
    chain_len[a]         = generator.range(32, 64);
    static_group[a]      = generator.range(0, NUM_CHAINS / 16 - 1);
    if (chain_len[a] > session_len) session_len = chain_len[a];
  end
  reload          = generator.range(2, 3);
  lp_weight       = generator.range(0, 3);
  shift_div       = generator.range(0, 1);
  capture_program = random_program();
  for (int e = 0; e < 16; e++) seeds[e] = {generator.next(), generator.next()};

  // Entries 0 to 3 read a, not a, a, a, so the run switches both ways at
  // its reloads. With S = 5 - R one of the snapshot patterns 2, 3, 4 and 6
  // is then always weighted, and the restart starts from the first such one.
  enable    = 16'(generator.next());
  enable[1] = ~enable[0];
  enable[2] = enable[0];
  enable[3] = enable[0];
  for (int k = 0; k < PATTERNS; k++) begin
    weighted[k] = enable[(k/reload)%16];
    if (k > 0 && weighted[k] != weighted[k-1]) switches++;
  end
  snapshot_interval = 5 - reload;
  restart_pattern   = 0;
  for (int k = snapshot_interval; k < PATTERNS; k += snapshot_interval) begin
    if (weighted[k] && restart_pattern == 0) restart_pattern = k;
  end
  restart_slot = restart_pattern / snapshot_interval - 1;

  // Every code in groups 0 to 4 of each active partition, the other groups
  // drawn, random bits outside the fields
  foreach (words[p, w]) words[p][w] = '0;
  for (int a = 0; a < ACTIVE; a++) begin
    int unsigned codes[] = new[WEIGHT_GROUPS];
    int unsigned shift = generator.range(0, WEIGHT_LAST_CODE);
    foreach (codes[g]) begin
      codes[g] = (g <= WEIGHT_LAST_CODE) ? (g + shift) % (WEIGHT_LAST_CODE + 1) :
          generator.range(0, WEIGHT_LAST_CODE);
    end
    for (int w = 0; w < WEIGHT_WORDS; w++) begin
      logic [31:0] word = generator.next();
      for (int i = 0; i < WEIGHT_FIELDS; i++) begin
        int unsigned group = WEIGHT_FIELDS * w + i;
        word[3*i+:3] = (group < WEIGHT_GROUPS) ? 3'(codes[group]) : 3'(generator.range(0, 4));
      end
      words[part[a]][w] = word;
    end
  end

  expect_pass = seed % 2 == 1;
  if (!expect_pass) bad_golden = generator.range(0, ACTIVE - 1);

  set_func_clocks(FUNC_PERIOD);
  set_shift_ratio(2 << shift_div);
  u_sm.grant_delay   = generator.range(4, 40);
  u_sm.release_delay = generator.range(2, 10);

  foreach (mask_entries[e]) mask_entries[e] = '0;
  mask_entries[0] = '{1'b1, 3'(part[0]), generator.range(1, PATTERNS - 1),
                      32'(1) << generator.range(0, 31)};

  // ==========================================================================
  // Partitions and prediction
  // ==========================================================================
  for (int p = 0; p < NUM_PARTITIONS; p++) part_state[p].scramble(generator);
  for (int a = 0; a < ACTIVE; a++) begin
    int unsigned group = static_group[a];
    config_state[a] = part_state[part[a]];
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (c % 9 == 4) config_state[a].set_length(c, chain_len[a] - 1 - c % 13);
      else config_state[a].set_length(c, chain_len[a]);
    end
    for (int c = group * 16; c < group * 16 + 16; c += 3) begin
      config_state[a].add_x_source(c, (c * 7) % config_state[a].length[c]);
    end
    for (int k = 0; k < PATTERNS; k++) begin
      pattern_mask[a][k] = wjr_ref_pkg::lbist_pattern_mask(mask_entries, k, part[a]);
    end

    predictor[a] = new(part[a], NUM_CHAINS);
    predictor[a].configure_lbist(seeds, reload, lp_weight, chain_len[a], config_state[a],
                                 32'(1) << group);
    predictor[a].slice = new(
        part[a],
        NUM_CHAINS,
        8,
        0,
        chain_len[a],
        predictor[a].length,
        lp_weight,
        32'(1) << group,
        session_len
    );
    predictor[a].slice.set_weights(weight_reg_codes_of(words, part[a]), enable);
    predictor[a].slice.lbist_start(seeds, reload);
    expected_misr[a] = cam_lbist_predict(predictor[a], config_state[a], capture_program,
                                         pattern_mask[a], PATTERNS, unknown_bits);
    golden[a] = expected_misr[a];
    if (a == bad_golden) begin
      int unsigned flip = generator.range(0, 63);
      golden[a][flip] = ~golden[a][flip];
    end
  end
  check(unknown_bits == 0, $sformatf(
        "model: %0d unknown bits reach an unmasked compactor input", unknown_bits));

  // ==========================================================================
  // Reset, weights through the TAP
  // ==========================================================================
  clear_records();
  apply_reset(20);
  tap_forget();
  tap_go_idle();

  for (int a = 0; a < ACTIVE; a++) begin
    for (int w = 0; w < WEIGHT_WORDS; w++) tap_write(weight_reg_address(part[a], w), words[part[a]][w]);
  end
  tap_write(WEIGHT_ENABLE_ADDR, {16'(generator.next()), enable});

  // A reserved code from the TAP is refused and changes nothing
  begin
    int unsigned w = generator.range(0, WEIGHT_WORDS - 1);
    logic [31:0] word = words[part[1]][w];
    word[3*generator.range(0, (w == 3) ? 1 : WEIGHT_FIELDS - 1)+:3] = 3'(generator.range(5, 7));
    tap_write(weight_reg_address(part[1], w), word, 1'b1);
  end

  // Read back through the TAP and over APB
  for (int a = 0; a < ACTIVE; a++) begin
    for (int w = 0; w < WEIGHT_WORDS; w++) begin
      logic [31:0] expected = words[part[a]][w] & weight_reg_stored_bits(part[a], w);
      logic [31:0] apb_data;
      tap_read(weight_reg_address(part[a], w), data);
      read_reg(weight_reg_address(part[a], w), apb_data);
      check(data == expected && apb_data == expected, $sformatf(
            "WEIGHT[%0d] word %0d reads 0x%08h through the TAP and 0x%08h over APB, expected 0x%08h",
            part[a], w, data, apb_data, expected));
    end
  end
  tap_read(WEIGHT_ENABLE_ADDR, data);
  check(data == 32'(enable), $sformatf(
        "WEIGHT_ENABLE reads 0x%08h through the TAP, expected 0x%08h", data, enable));

  // ==========================================================================
  // Run configuration over APB
  // ==========================================================================
  write_reg(REG_CTRL, 32'd1);
  write_reg(REG_PART_ENABLE, 32'(enable_mask));
  write_reg(REG_SHIFT_CFG, (32'(lp_weight) << 8) | 32'(shift_div));
  write_reg(REG_WINDOW_CFG, (32'(generator.range(0, 2)) << 4) | 32'(generator.range(0, 2)));
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(capture_program));
  write_reg(REG_PATTERN_COUNT, PATTERNS);
  write_reg(REG_RELOAD_INTERVAL, reload);
  write_reg(REG_SNAPSHOT_INTERVAL, snapshot_interval);
  write_reg(REG_GRANT_TIMEOUT, 32'd0);
  write_reg(REG_RUN_WATCHDOG, 32'd0);
  for (int a = 0; a < ACTIVE; a++) begin
    write_reg(REG_CHAIN_LEN + 12'(4 * part[a]), chain_len[a]);
    write_reg(REG_STATIC_MASK + 12'(4 * part[a]), 32'(1) << static_group[a]);
    write_reg64(REG_GOLDEN + 12'(8 * part[a]), golden[a]);
  end
  for (int e = 0; e < 16; e++) write_reg64(REG_SEED + 12'(8 * e), seeds[e]);
  write_reg(REG_MASK_TABLE, mask_entries[0].pattern);
  write_reg(REG_MASK_TABLE + 12'h4, 32'h8000_0000 | 32'(mask_entries[0].partition));
  write_reg(REG_MASK_TABLE + 12'h8, mask_entries[0].mask);

  // ==========================================================================
  // Run
  // ==========================================================================
  write_reg(REG_CMD, CMD_START);
  note("weighted LBIST started");
  wait (u_sm.dones == 1);
  check(u_sm.last_pass == expect_pass, $sformatf(
        "o_sm_pass %0b with o_sm_done, expected %0b", u_sm.last_pass, expect_pass));
  wait (!sm_req);
  repeat (20) @(posedge core_clk);
  wait_idle(64, status);

  // ==========================================================================
  // Signatures and golden compare
  // ==========================================================================
  check(status[2] && status[6:4] == (expect_pass ? RESULT_PASS : RESULT_FAIL) && status[11:8] == 0,
        $sformatf("STATUS 0x%08h", status));
  begin
    logic [31:0] expected_result = '0;
    for (int a = 0; a < ACTIVE; a++) expected_result[part[a]+((a==bad_golden)?8 : 0)] = 1'b1;
    read_reg(REG_RESULT, data);
    check(data[15:0] == expected_result[15:0], $sformatf(
          "RESULT 0x%08h, expected 0x%08h", data, expected_result));
  end
  for (int a = 0; a < ACTIVE; a++) begin
    read_reg64(REG_MISR + 12'(8 * part[a]), misr);
    check(misr == expected_misr[a], $sformatf(
          "partition %0d: MISR 0x%016h, model 0x%016h", part[a], misr, expected_misr[a]));
  end

  // ==========================================================================
  // Loads and captures against the model
  // ==========================================================================
  for (int a = 0; a < ACTIVE; a++) begin
    int unsigned p = part[a];
    check(loaded[p].size() == PATTERNS + 1 && captured[p].size() == PATTERNS, $sformatf(
          "partition %0d: %0d loads and %0d captures seen", p, loaded[p].size(), captured[p].size()
          ));
    for (int k = 0; k < PATTERNS && k < loaded[p].size(); k++) begin
      int unsigned errors = predictor[a].expected_load(k).compare(loaded[p][k], first);
      check(errors == 0, $sformatf("partition %0d load %0d (%s): %0d cells differ, first %s", p,
                                   k, weighted[k] ? "weighted" : "plain", errors, first));
    end
    for (int k = 0; k < PATTERNS && k < captured[p].size(); k++) begin
      int unsigned errors = predictor[a].expected_capture(k).compare(captured[p][k], first);
      check(errors == 0, $sformatf(
            "partition %0d capture %0d: %0d cells differ, first %s", p, k, errors, first));
    end
  end

  // ==========================================================================
  // Density of ones in the observed loads
  // ==========================================================================
  // The expectation comes from the weight table, not from the model, so a
  // code that the model and the design read alike but wrongly still shows.
  for (int a = 0; a < ACTIVE; a++) begin
    int unsigned p = part[a];
    foreach (density[a].ones[code]) begin
      density[a].ones[code] = 0;
      density[a].bits[code] = 0;
    end
    for (int k = 0; k < PATTERNS && k < loaded[p].size(); k++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        int unsigned code = weighted[k] ? words[p][c/16/WEIGHT_FIELDS][3*((c/16)%WEIGHT_FIELDS)+:3] : 0;
        for (int x = 0; x < loaded[p][k].length[c]; x++) begin
          density[a].ones[code] += loaded[p][k].value[c][x];
          density[a].bits[code]++;
        end
      end
    end
    for (int code = 0; code <= WEIGHT_LAST_CODE; code++) begin
      real ratio;
      if (density[a].bits[code] < DENSITY_MIN_BITS) continue;
      ratio = real'(density[a].ones[code]) / real'(density[a].bits[code]);
      check(ratio > cam_weight_expected(code) - DENSITY_TOLERANCE
            && ratio < cam_weight_expected(code) + DENSITY_TOLERANCE, $sformatf(
            "partition %0d code %0d: %0d ones in %0d loaded cells (%.3f), expected %.3f", p, code,
            density[a].ones[code], density[a].bits[code], ratio, cam_weight_expected(code)));
    end
  end

  // ==========================================================================
  // Restart inside a weighted phase
  // ==========================================================================
  // The restart takes the seed pointer from the snapshot, so its loads are
  // weighted as in the first run and its signature is the first run's.
  read_reg(REG_SNAP_STATUS, data);
  check(data[5:0] == (PATTERNS - 1) / snapshot_interval, $sformatf(
        "SNAP_STATUS 0x%08h, expected %0d snapshots", data, (PATTERNS - 1) / snapshot_interval));
  check(restart_pattern != 0 && weighted[restart_pattern], $sformatf(
        "no weighted snapshot pattern for R %0d and S %0d", reload, snapshot_interval));
  clear_records();
  write_reg(REG_SNAP_SELECT, restart_slot);
  write_reg(REG_CMD, CMD_RESTART);
  note($sformatf("restart from pattern %0d", restart_pattern));
  wait (u_sm.dones == 2);
  check(u_sm.last_pass == expect_pass, $sformatf(
        "restart: o_sm_pass %0b with o_sm_done, expected %0b", u_sm.last_pass, expect_pass));
  wait (!sm_req);
  repeat (20) @(posedge core_clk);
  wait_idle(64, status);
  check(status[2] && status[6:4] == (expect_pass ? RESULT_PASS : RESULT_FAIL) && status[11:8] == 0,
        $sformatf("restart: STATUS 0x%08h", status));
  for (int a = 0; a < ACTIVE; a++) begin
    int unsigned p = part[a];
    read_reg64(REG_MISR + 12'(8 * p), misr);
    check(misr == expected_misr[a], $sformatf(
          "restart: partition %0d: MISR 0x%016h, model 0x%016h", p, misr, expected_misr[a]));
    check(loaded[p].size() == PATTERNS - restart_pattern + 1, $sformatf(
          "restart: partition %0d: %0d loads seen, expected %0d", p, loaded[p].size(),
          PATTERNS - restart_pattern + 1));
    for (int k = restart_pattern; k < PATTERNS && k - restart_pattern < loaded[p].size(); k++) begin
      int unsigned errors = predictor[a].expected_load(k).compare(loaded[p][k-restart_pattern],
                                                                   first);
      check(errors == 0, $sformatf("restart: partition %0d load %0d (%s): %0d cells differ, first %s",
                                   p, k, weighted[k] ? "weighted" : "plain", errors, first));
    end
  end

  begin
    string outcome = "one golden wrong";
    if (expect_pass) outcome = "pass expected";
    finish_test($sformatf(
                ", partitions %0d %0d %0d, L %0d, R %0d, w %0d, enable 0x%04h, %0d phase switches, restart at %0d, %s",
                part[0],
                part[1],
                part[2],
                session_len,
                reload,
                lp_weight,
                enable,
                switches,
                restart_pattern,
                outcome
                ));
  end
endtask
