// ============================================================================
// wjr_test_cam_lbist.svh : LBIST run on the camera build
// ============================================================================

task automatic test_cam_lbist();
  localparam int unsigned ACTIVE = 3;
  localparam int unsigned PATTERNS = 10;
  localparam int unsigned FUNC_PERIOD = 2083;
  localparam int unsigned TABLE_ENTRIES = 3;

  wjr_tb_predictor                                   predictor           [ACTIVE];
  wjr_tb_part_state                                  config_state        [ACTIVE];
  int unsigned                                       part                [ACTIVE];
  int unsigned                                       chain_len           [ACTIVE];
  int unsigned                                       static_group        [ACTIVE];
  logic                         [              63:0] expected_misr       [ACTIVE];
  logic                         [              63:0] golden              [ACTIVE];
  logic                         [              31:0] pattern_mask        [ACTIVE] [PATTERNS];
  wjr_ref_pkg::ref_mask_entry_t                      mask_entries        [    16];
  logic                         [              63:0] seeds               [    16];
  program_t                                          capture_program;
  int unsigned                                       session_len = 0;
  int unsigned                                       reload;
  int unsigned                                       lp_weight;
  int unsigned                                       shift_div;
  int unsigned                                       unknown_bits = 0;
  int unsigned                                       bad_golden = ACTIVE;
  bit                                                expect_pass;
  logic                         [NUM_PARTITIONS-1:0] enable_mask = '0;
  logic                         [              31:0] data;
  logic                         [              31:0] status;
  logic                         [              63:0] misr;
  string                                             first;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 80000;

  // ==========================================================================
  // Configuration drawn from the seed
  // ==========================================================================
  for (int a = 0; a < ACTIVE; a++) begin
    do part[a] = generator.range(0, NUM_PARTITIONS - 1); while (enable_mask[part[a]]);
    enable_mask[part[a]] = 1'b1;
    chain_len[a]         = generator.range(24, 64);
    static_group[a]      = generator.range(0, NUM_CHAINS / 16 - 1);
    if (chain_len[a] > session_len) session_len = chain_len[a];
  end
  reload          = generator.range(0, 4);
  lp_weight       = generator.range(0, 3);
  shift_div       = generator.range(0, 1);
  capture_program = random_program();
  for (int e = 0; e < 16; e++) seeds[e] = {generator.next(), generator.next()};

  // Odd seeds pass, even seeds carry one wrong golden signature
  expect_pass = seed % 2 == 1;
  if (!expect_pass) bad_golden = generator.range(0, ACTIVE - 1);

  set_func_clocks(FUNC_PERIOD);
  set_shift_ratio(2 << shift_div);
  u_sm.grant_delay   = generator.range(4, 40);
  u_sm.release_delay = generator.range(2, 10);

  // Mask table in pattern order, one entry per pattern and partition
  foreach (mask_entries[e]) mask_entries[e] = '0;
  begin
    int unsigned table_pattern = 0;
    for (int e = 0; e < TABLE_ENTRIES; e++) begin
      table_pattern += generator.range(1, 3);
      mask_entries[e].valid     = 1'b1;
      mask_entries[e].pattern   = table_pattern;
      mask_entries[e].partition = 3'(part[e%ACTIVE]);
      mask_entries[e].mask      = 32'(1) << generator.range(0, 31);
    end
  end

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

    // The slice is built for the session length, so that the pad cycles of
    // a shorter partition are modelled.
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
  // Reset and configuration over APB
  // ==========================================================================
  clear_records();
  apply_reset(20);
  read_reg(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID reads 0x%08h", data));
  read_reg(REG_BUILD, data);
  check(data[31] == 1'b1 && data[7:0] == NUM_PARTITIONS, $sformatf("BUILD reads 0x%08h", data));

  write_reg(REG_CTRL, 32'd1);
  write_reg(REG_PART_ENABLE, 32'(enable_mask));
  write_reg(REG_SHIFT_CFG, (32'(lp_weight) << 8) | 32'(shift_div));
  write_reg(REG_WINDOW_CFG, (32'(generator.range(0, 2)) << 4) | 32'(generator.range(0, 2)));
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(capture_program));
  write_reg(REG_PATTERN_COUNT, PATTERNS);
  write_reg(REG_RELOAD_INTERVAL, reload);
  write_reg(REG_SNAPSHOT_INTERVAL, 32'd0);
  write_reg(REG_GRANT_TIMEOUT, 32'd0);
  write_reg(REG_RUN_WATCHDOG, 32'd0);
  for (int a = 0; a < ACTIVE; a++) begin
    write_reg(REG_CHAIN_LEN + 12'(4 * part[a]), chain_len[a]);
    write_reg(REG_STATIC_MASK + 12'(4 * part[a]), 32'(1) << static_group[a]);
    write_reg64(REG_GOLDEN + 12'(8 * part[a]), golden[a]);
  end
  for (int e = 0; e < 16; e++) write_reg64(REG_SEED + 12'(8 * e), seeds[e]);
  for (int e = 0; e < TABLE_ENTRIES; e++) begin
    write_reg(REG_MASK_TABLE + 12'(16 * e), mask_entries[e].pattern);
    write_reg(REG_MASK_TABLE + 12'(16 * e + 4), 32'h8000_0000 | 32'(mask_entries[e].partition));
    write_reg(REG_MASK_TABLE + 12'(16 * e + 8), mask_entries[e].mask);
  end

  // ==========================================================================
  // Run, with a TAP reset while it shifts
  // ==========================================================================
  // A session started from APB must not notice the TAP reset.
  write_reg(REG_CMD, CMD_START);
  note("LBIST started");
  fork
    begin
      wait (|test_mode);
      repeat (generator.range(50, 400)) @(posedge core_clk);
      note("TAP reset during the run");
      u_tap.pulse_trst(30000);
      tap_reset_by_tms();
      tap_go_idle();
    end
  join_none
  wait (u_sm.dones == 1);
  note("o_sm_done seen");
  check(u_sm.last_pass == expect_pass, $sformatf(
        "o_sm_pass %0b with o_sm_done, expected %0b", u_sm.last_pass, expect_pass));
  wait (!sm_req);
  repeat (20) @(posedge core_clk);
  wait_idle(64, status);

  // ==========================================================================
  // Checks
  // ==========================================================================
  check(status[2] && status[6:4] == (expect_pass ? RESULT_PASS : RESULT_FAIL) && status[11:8] == 0,
        $sformatf("STATUS 0x%08h", status));
  read_reg(REG_ERROR, data);
  check(data == 0, $sformatf("ERROR 0x%08h, expected none (TAP reset must not touch the run)", data
        ));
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
  read_reg(REG_FAIL_COUNT, data);
  check(data == (expect_pass ? 0 : 1), $sformatf("FAIL_COUNT %0d", data));
  if (!expect_pass) begin
    read_reg(12'h500, data);
    check(data[2:0] == part[bad_golden] && data[5:4] == 2, $sformatf(
          "fail record word 0 0x%08h, expected partition %0d kind golden", data, part[bad_golden]));
    read_reg64(12'h508, misr);
    check(misr == expected_misr[bad_golden], $sformatf(
          "fail record signature 0x%016h, model 0x%016h", misr, expected_misr[bad_golden]));
  end

  // Loads, captures and pulses of every window of every active partition
  for (int a = 0; a < ACTIVE; a++) begin
    int unsigned p = part[a];
    check(loaded[p].size() == PATTERNS + 1 && captured[p].size() == PATTERNS, $sformatf(
          "partition %0d: %0d loads and %0d captures seen", p, loaded[p].size(), captured[p].size()
          ));
    for (int k = 0; k < PATTERNS && k < loaded[p].size(); k++) begin
      int unsigned errors = predictor[a].expected_load(k).compare(loaded[p][k], first);
      check(errors == 0, $sformatf(
            "partition %0d load %0d: %0d cells differ, first %s", p, k, errors, first));
    end
    for (int k = 0; k < PATTERNS && k < captured[p].size(); k++) begin
      int unsigned errors = predictor[a].expected_capture(k).compare(captured[p][k], first);
      check(errors == 0, $sformatf(
            "partition %0d capture %0d: %0d cells differ, first %s", p, k, errors, first));
    end
    check(u_mon.window_counts[p].size() == PATTERNS, $sformatf(
          "partition %0d: %0d capture windows", p, u_mon.window_counts[p].size()));
    for (int k = 0; k < u_mon.window_counts[p].size(); k++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        check(
            u_mon.window_counts[p][k][d] == program_pulses(capture_program, d), $sformatf(
            "partition %0d window %0d domain %0d: %0d pulses", p, k, d, u_mon.window_counts[p][k][d]
            ));
      end
    end
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (enable_mask[p]) continue;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check(u_mon.idle_pulses[p][d] == 0 && u_mon.shift_pulses[p][d] == 0, $sformatf(
            "inactive partition %0d domain %0d clocked %0d times",
            p,
            d,
            u_mon.idle_pulses[p][d] + u_mon.shift_pulses[p][d]
            ));
    end
  end

  begin
    string outcome = "one golden wrong";
    if (expect_pass) outcome = "pass expected";
    finish_test($sformatf(
                ", partitions %0d %0d %0d, L %0d, R %0d, w %0d, %s",
                part[0],
                part[1],
                part[2],
                session_len,
                reload,
                lp_weight,
                outcome
                ));
  end
endtask

// ============================================================================
// Prediction of one partition's run
// ============================================================================
// Loads come from the model's PRPG, captures from the testbench capture
// function, and the signature from the model's observation side.
function automatic logic [63:0] cam_lbist_predict(
    wjr_tb_predictor predictor, wjr_tb_part_state config_state, program_t capture_program,
    logic [31:0] pattern_mask[], int unsigned patterns, inout int unsigned unknown_bits);
  chain_bits_t            load_bits   [$];
  chain_bits_t            next_scan_in[$];
  wjr_tb_part_state       capture;
  logic             [7:0] folded      [$];
  logic             [7:0] o8          [$];
  predictor.start_run(1'b0);
  predictor.misr_clear();
  capture = new(NUM_CHAINS);
  for (int k = 0; k < patterns; k++) begin
    wjr_tb_part_state load = new(NUM_CHAINS);
    load.copy_from(config_state);
    predictor.load_lbist(load, load_bits);
    predictor.record_load(k, load);
    if (k != 0) unknown_bits += predictor.observe(capture, load_bits, pattern_mask[k-1], folded, o8);
    capture = new(NUM_CHAINS);
    capture.copy_from(load);
    capture.capture(capture_program);
    predictor.record_capture(k, capture);
  end
  predictor.final_pass_lbist(next_scan_in);
  unknown_bits += predictor.observe(capture, next_scan_in, pattern_mask[patterns-1], folded, o8);
  return predictor.signature();
endfunction
