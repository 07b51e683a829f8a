// ============================================================================
// wjr_test_lbist_single.svh : One partition LBIST run, good and defective
// ============================================================================

task automatic test_lbist_single();
  localparam int unsigned NUM_GROUPS = NUM_CHAINS / 16;
  localparam int unsigned PATTERNS = 12;
  localparam int unsigned RELOAD = 5;
  localparam int unsigned LP_WEIGHT = 2;
  localparam int unsigned CHAIN_LEN = 200;

  // A reduced build (two partitions, 128 chains) moves the partition and
  // the masked groups into range, away from the defect chain
  localparam int unsigned PART = (NUM_PARTITIONS > 5) ? 5 : NUM_PARTITIONS - 1;
  localparam int unsigned STATIC_GROUP = (NUM_GROUPS > 17) ? 9 : 5;
  localparam int unsigned TABLE_GROUP = (NUM_GROUPS > 17) ? 17 : 6;
  localparam int unsigned TABLE_PATTERN = 3;
  localparam int unsigned SHIFT_RATIO = 2;
  localparam int unsigned FUNC_PERIOD = 2083;

  wjr_tb_random            generator = new(seed_of(32'h1B15_0001));
  wjr_tb_predictor         predictor = new(PART, NUM_CHAINS);
  wjr_tb_part_state        config_state;
  logic             [63:0] seeds                             [      16];
  program_t                capture_program;
  logic             [31:0] pattern_mask                      [PATTERNS];
  logic             [63:0] golden;
  logic             [63:0] faulty;
  logic             [31:0] data;
  logic             [63:0] misr;
  string                   dump_base;
  string                   measured = "";
  int unsigned             defect_chain;
  int unsigned             defect_cell;
  logic                    defect_level;

  if (!$value$plusargs("DUMP=%s", dump_base)) dump_base = "build/runs/lbist";
  dump_base = $sformatf("%s_seed%0d_single", dump_base, test_seed);

  // ==========================================================================
  // Clocks and partition setup
  // ==========================================================================
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 60000;
  set_func_clocks(FUNC_PERIOD);
  set_shift_ratio(SHIFT_RATIO);
  u_sm.grant_delay   = 30;
  u_sm.release_delay = 6;

  config_state       = part_state[PART];
  for (int c = 0; c < NUM_CHAINS; c++) begin
    if (c % 5 == 1) config_state.set_length(c, CHAIN_LEN - 1 - (c % 43));
    else config_state.set_length(c, CHAIN_LEN);
  end
  for (int c = STATIC_GROUP * 16; c < STATIC_GROUP * 16 + 16; c += 2) begin
    config_state.add_x_source(c, (c * 11) % config_state.length[c]);
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) part_state[p].scramble(generator);

  capture_program[0] = '{1'b1, 1, 1};
  capture_program[1] = '{1'b1, 3, 3};
  capture_program[2] = '{1'b1, 0, 2};
  capture_program[3] = '{1'b0, 0, 1};
  for (int e = 0; e < 16; e++) seeds[e] = {generator.next(), generator.next()};
  for (int k = 0; k < PATTERNS; k++) begin
    pattern_mask[k] = (k == TABLE_PATTERN) ? 32'(1) << TABLE_GROUP : 32'h0;
  end

  // ==========================================================================
  // Prediction of the good and the defective run
  // ==========================================================================
  predictor.configure_lbist(seeds, RELOAD, LP_WEIGHT, CHAIN_LEN, config_state,
                            32'(1) << STATIC_GROUP);
  golden = lbist_predict(predictor, config_state, capture_program, pattern_mask, PATTERNS, 1'b0);

  // The defect sits in an unmasked chain and opposes the good capture of
  // pattern 0, so it shows in the signature unless aliased.
  defect_chain = 16 * 2 + 7;
  defect_cell = 20;
  begin
    wjr_tb_part_state good_state = predictor.good_capture(0);
    wjr_tb_part_state defect_state = new(NUM_CHAINS);
    defect_level = ~good_state.value[defect_chain][defect_cell];
    defect_state.copy_from(config_state);
    defect_state.add_stuck_at(defect_chain, defect_cell, defect_level);
    faulty = lbist_predict(predictor, defect_state, capture_program, pattern_mask, PATTERNS, 1'b1);
  end
  check(faulty != golden, "the predicted defect signature aliases to the golden one");

  // ==========================================================================
  // Good run
  // ==========================================================================
  clear_records();
  apply_reset(20);
  read_reg(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID reads 0x%08h", data));

  write_reg(REG_CTRL, 32'd1);
  write_reg(REG_PART_ENABLE, 32'(1) << PART);
  write_reg(REG_SHIFT_CFG, (32'(LP_WEIGHT) << 8) | 32'd0);
  write_reg(REG_WINDOW_CFG, (32'd0 << 8) | (32'd1 << 4) | 32'd1);
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(capture_program));
  write_reg(REG_PATTERN_COUNT, PATTERNS);
  write_reg(REG_RELOAD_INTERVAL, RELOAD);
  write_reg(REG_SNAPSHOT_INTERVAL, 32'd0);
  write_reg(REG_GRANT_TIMEOUT, 32'd0);
  write_reg(REG_RUN_WATCHDOG, 32'd0);
  write_reg(REG_CHAIN_LEN + 12'(4 * PART), CHAIN_LEN);
  write_reg(REG_STATIC_MASK + 12'(4 * PART), 32'(1) << STATIC_GROUP);
  for (int e = 0; e < 16; e++) u_apb.write64(REG_SEED + 12'(8 * e), seeds[e]);
  u_apb.write64(REG_GOLDEN + 12'(8 * PART), golden);
  write_reg(REG_MASK_TABLE + 12'h0, TABLE_PATTERN);
  write_reg(REG_MASK_TABLE + 12'h4, 32'h8000_0000 | PART);
  write_reg(REG_MASK_TABLE + 12'h8, 32'(1) << TABLE_GROUP);
  write_reg(REG_MASK_TABLE + 12'h14, 32'h0);

  predictor.select_run(0);
  lbist_run(predictor, PART, PATTERNS, capture_program, 1'b1, golden, {dump_base, $sformatf("_good_p%0d.txt", PART)},
            measured);

  // ==========================================================================
  // Defective run
  // ==========================================================================
  part_state[PART].add_stuck_at(defect_chain, defect_cell, defect_level);
  predictor.select_run(1);
  clear_records();
  lbist_run(predictor, PART, PATTERNS, capture_program, 1'b0, faulty, {dump_base, $sformatf("_defect_p%0d.txt", PART)},
            measured);

  read_reg(REG_FAIL_COUNT, data);
  check(data == 1, $sformatf("FAIL_COUNT %0d after the defective run, expected 1", data));
  read_reg(12'h500, data);
  check(data[2:0] == PART && data[5:4] == 2, $sformatf(
        "fail record word 0 0x%08h, expected partition %0d kind golden", data, PART));
  read_reg(12'h508, misr[31:0]);
  read_reg(12'h50C, misr[63:32]);
  check(misr == faulty, $sformatf("fail record signature 0x%016h, expected 0x%016h", misr, faulty));

  finish_test(measured);
endtask

// ============================================================================
// Prediction of one run
// ============================================================================
// Loads come from the model's PRPG, captures from the testbench capture
// function, and responses and signature from the model's observation side.
// The compactor outputs of every step go to a dump for misr_div.py.
function automatic logic [63:0] lbist_predict(
    wjr_tb_predictor predictor, wjr_tb_part_state config_state, program_t capture_program,
    logic [31:0] pattern_mask[], int unsigned patterns, bit defect_run);
  chain_bits_t      load_bits        [$];
  chain_bits_t      next_scan_in     [$];
  wjr_tb_part_state capture;
  int unsigned      unknown_bits = 0;
  predictor.start_run(defect_run);
  predictor.misr_clear();
  capture = new(NUM_CHAINS);
  for (int k = 0; k < patterns; k++) begin
    wjr_tb_part_state load = new(NUM_CHAINS);
    load.copy_from(config_state);
    predictor.load_lbist(load, load_bits);
    predictor.record_load(k, load);
    if (k != 0) begin
      logic [7:0] folded[$];
      logic [7:0] o8    [$];
      unknown_bits += predictor.observe(capture, load_bits, pattern_mask[k-1], folded, o8);
    end
    capture = new(NUM_CHAINS);
    capture.copy_from(load);
    capture.capture(capture_program);
    predictor.record_capture(k, capture);
  end
  predictor.final_pass_lbist(next_scan_in);
  begin
    logic [7:0] folded[$];
    logic [7:0] o8    [$];
    unknown_bits += predictor.observe(capture, next_scan_in, pattern_mask[patterns-1], folded, o8);
  end
  if (unknown_bits != 0) begin
    $display("ERROR %s: model: %0d unknown bits reach an unmasked compactor input", test_name,
             unknown_bits);
    failures++;
  end
  return predictor.signature();
endfunction

// ============================================================================
// One run under the safety-manager handshake
// ============================================================================
task automatic lbist_run(wjr_tb_predictor predictor, int unsigned part, int unsigned patterns,
                         program_t capture_program, bit expect_pass, logic [63:0] expected_misr,
                         string dump_name, inout string measured);
  logic        [31:0] status;
  logic        [31:0] data;
  logic        [63:0] misr;
  string              first;
  int unsigned        dones_before = u_sm.dones;
  string              run = expect_pass ? "good run" : "defect run";

  write_reg(REG_CMD, CMD_START);
  note({run, " started"});
  wait (u_sm.dones == dones_before + 1);
  note({run, " done"});
  check(u_sm.last_pass == expect_pass, $sformatf(
        "%s: o_sm_pass %0b with o_sm_done", run, u_sm.last_pass));
  wait (!sm_req);
  repeat (20) @(posedge core_clk);
  wait_idle(64, status);

  check(status[2] && status[6:4] == (expect_pass ? RESULT_PASS : RESULT_FAIL), $sformatf(
        "%s: STATUS 0x%08h", run, status));
  read_reg(REG_RESULT, data);
  check(data[15:0] == (expect_pass ? 16'(1 << part) : 16'(1 << (part + 8))), $sformatf(
        "%s: RESULT 0x%08h", run, data));
  read_reg(REG_ERROR, data);
  check(data == 0, $sformatf("%s: ERROR 0x%08h", run, data));
  if (expect_pass) begin
    read_reg(REG_FAIL_COUNT, data);
    check(data == 0, $sformatf("%s: FAIL_COUNT %0d", run, data));
  end
  u_apb.read64(REG_MISR + 12'(8 * part), misr);
  check(misr == expected_misr, $sformatf(
        "%s: MISR 0x%016h, expected 0x%016h", run, misr, expected_misr));
  predictor.write_dump(dump_name, expect_pass ? 0 : 1, misr);

  // Loads, captures and pulses of every window
  check(loaded[part].size() == patterns + 1 && captured[part].size() == patterns, $sformatf(
        "%s: %0d loads and %0d captures seen", run, loaded[part].size(), captured[part].size()));
  for (int k = 0; k < patterns && k < loaded[part].size(); k++) begin
    int unsigned errors = predictor.expected_load(k).compare(loaded[part][k], first);
    check(errors == 0, $sformatf("%s: load %0d: %0d cells differ, first %s", run, k, errors, first
          ));
  end
  for (int k = 0; k < patterns && k < captured[part].size(); k++) begin
    int unsigned errors = predictor.expected_capture(k).compare(captured[part][k], first);
    check(errors == 0, $sformatf(
          "%s: capture %0d: %0d cells differ, first %s", run, k, errors, first));
  end
  for (int k = 0; k < u_mon.window_counts[part].size(); k++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check(u_mon.window_counts[part][k][d] == program_pulses(capture_program, d), $sformatf(
            "%s: window %0d domain %0d: %0d pulses", run, k, d, u_mon.window_counts[part][k][d]));
    end
  end

  // Shift cycles per pattern in LBIST mode
  if (expect_pass) begin
    int unsigned shift_period = (u_clk.core_high + u_clk.core_low) * 2;
    int unsigned worst = 0;
    for (int k = 0; k + 1 < u_mon.first_shift_edge[part].size() && k + 1 < patterns; k++) begin
      longint      delta = u_mon.first_shift_edge[part][k+1] - u_mon.first_shift_edge[part][k];
      int unsigned cycles = int'((delta + shift_period / 2) / shift_period);
      if (cycles > worst) worst = cycles;
    end
    measured = $sformatf(", LBIST %0d shift cycles per %0d-cell pattern at worst", worst,
                         predictor.chain_len);
  end
endtask
