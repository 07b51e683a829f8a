// ============================================================================
// wjr_test_lbist_reset_load.svh : Core reset in load 0 of an LBIST run
// ============================================================================

localparam int unsigned RESET_LOAD_RUNS = 6;
localparam int unsigned RESET_LOAD_CYCLES = 20;

// The internal reset follows i_core_rst_n through two synchronizer stages
// and a register, so the session flop clears at edge 3 of the reset and
// scan enable, which falls one edge after the session flop as on an abort,
// is sampled low from edge 5.
localparam int unsigned RESET_LOAD_SCAN_EDGE = 5;

// An LBIST model of the active partitions with short chains, optional fill
// weight and weighted phases, and its golden signatures
function automatic wjr_ref_lbist reset_load_model(wjr_tb_random generator, logic [7:0] active,
                                                  int unsigned lp_weight, bit weights,
                                                  output program_t capture_program,
                                                  output wjr_lbist_capture capture_fn);
  wjr_ref_lbist        model;
  logic         [63:0] signature[];
  int unsigned         no_forced[$];
  capture_program = lbist_draw_program(generator, 4);
  capture_fn      = new(capture_program);
  model = lbist_draw_model(generator, active, 24, 40, 6, 2, 0, lp_weight, capture_fn);
  lbist_draw_masks(generator, model, 3, no_forced);
  if (weights) begin
    weight_draw_codes(generator, model);
    model.weight_enable = 16'(generator.next());
  end
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.clear();
  model.run(capture_fn);
  return model;
endfunction

function automatic logic [7:0] reset_load_active(wjr_tb_random generator);
  logic [7:0] active = '0;
  int unsigned count = generator.range(2, NUM_PARTITIONS);
  while ($countones(active) < count) active[generator.range(0, NUM_PARTITIONS - 1)] = 1'b1;
  return active;
endfunction

// Registers that the test can read back as their reset value of zero
task automatic reset_load_check_registers(string what);
  logic [31:0] data;
  logic [11:0] zero_regs[$] = '{
      REG_CTRL,
      REG_PART_ENABLE,
      REG_SHIFT_CFG,
      REG_WINDOW_CFG,
      REG_CAPTURE_CFG,
      REG_RELOAD_INTERVAL,
      REG_FAIL_COUNT,
      REG_CHAIN_LEN,
      REG_STATIC_MASK,
      REG_SEED,
      REG_SEED + 12'h4,
      REG_GOLDEN,
      REG_MASK_TABLE + 12'h4,
      LB_REG_WEIGHT_ENABLE,
      LB_REG_WEIGHT
  };
  read_reg(REG_STATUS, data);
  check(data[0] == 1'b0 && data[2] == 1'b0 && data[6:4] == RESULT_NONE && data[11:8] == 0,
        $sformatf("%s: STATUS 0x%08h, expected idle with result NONE", what, data));
  foreach (zero_regs[n]) begin
    read_reg(zero_regs[n], data);
    check(data == 0, $sformatf("%s: register 0x%03h reads 0x%08h, expected its reset value 0",
                               what, zero_regs[n], data));
  end
endtask

// ============================================================================
// One run
// ============================================================================
// The run of model is started, and i_core_rst_n is driven low in the core
// cycle after the first active partition has made `advances` advances of
// load 0. It is held RESET_LOAD_CYCLES core cycles, and a write of
// PATTERN_COUNT is put in its access phase before the release, so that it
// completes in the first cycle after the reset ends. The ports are checked
// during and after the reset, and a following run must match its model.
task automatic reset_load_run(wjr_tb_random generator, int unsigned advances, int unsigned run,
                              string what, output int unsigned reached);
  wjr_ref_lbist        model;
  wjr_ref_lbist        follow;
  wjr_lbist_capture    capture_fn;
  wjr_lbist_capture    follow_fn;
  program_t            capture_program;
  program_t            follow_program;
  logic         [ 7:0] active = reset_load_active(generator);
  logic         [31:0] status;
  logic         [31:0] data;
  logic                slave_error;
  int unsigned         part = 0;
  int unsigned         closed_errors = 0;
  int unsigned         scan_errors = 0;
  bit                  pass_seen;
  longint              start;
  longint              release_cycle;
  longint              reset_time;
  real                 latest;

  // Aborted run
  model = reset_load_model(generator, active, (run % 2 == 1) ? generator.range(1, 7) : 0,
                           run % 3 == 0, capture_program, capture_fn);
  while (!active[part]) part++;
  lbist_program(model, capture_program, 0, 32'h0000_0011);
  weight_program(model, what);
  clear_records();
  write_reg(REG_CMD, CMD_START);
  start = core_cycle;
  while (!(loaded[part].size() == 0 && load_advances[part] >= advances) &&
         core_cycle - start < 20000) begin
    @(posedge core_clk);
  end
  check(loaded[part].size() == 0 && load_advances[part] >= advances, $sformatf(
        "%s: advance %0d of load 0 never reached (load %0d, advance %0d)", what, advances,
        loaded[part].size(), load_advances[part]));

  // Reset, with the ports checked at every edge
  edge_log_start();
  @(negedge core_clk);
  reached    = load_advances[part];
  core_rst_n = 1'b0;
  reset_time = $time + u_clk.core_high;
  for (int i = 0; i < RESET_LOAD_CYCLES - 2; i++) begin
    @(posedge core_clk);
    if ((i >= 3 && (apb_pready || s_tready || m_tvalid)) || (i >= 4 && (sm_req || sm_done || sm_pass))) begin
      closed_errors++;
      $display("INFO %s: %s: reset edge %0d: pready %b, tready %b, egress tvalid %b, request %b, done %b, pass %b",
               test_name, what, i, apb_pready, s_tready, m_tvalid, sm_req, sm_done, sm_pass);
    end
    if (i >= RESET_LOAD_SCAN_EDGE && scan_en != '0) scan_errors++;
  end

  // Access in the first cycle after the reset
  fork
    u_apb.transfer(1'b1, REG_PATTERN_COUNT, 32'd6, 4'hF, data, slave_error);
    begin
      repeat (3) @(negedge core_clk);
      core_rst_n    = 1'b1;
      release_cycle = core_cycle;
    end
  join
  if (u_apb.hung) finish_test("");
  check(closed_errors == 0, $sformatf(
        "%s: %0d reset cycles with PREADY, tready, egress tvalid or a safety-manager output high",
        what, closed_errors));
  check(scan_errors == 0, $sformatf("%s: scan enable high in %0d reset cycles from edge %0d",
                                    what, scan_errors, RESET_LOAD_SCAN_EDGE));
  check(!slave_error, $sformatf("%s: write in the first cycle after the reset gave PSLVERR",
                                what));
  check(core_cycle - release_cycle >= 12, $sformatf(
        "%s: write across the reset completed %0d core cycles after the release", what,
        core_cycle - release_cycle));
  read_reg(REG_PATTERN_COUNT, data);
  check(data == 6, $sformatf("%s: PATTERN_COUNT 0x%08h after the write in the first cycle", what,
                             data));
  write_reg(REG_PATTERN_COUNT, 32'h0);

  // Session ended, clocks back, registers reset
  check_clock_return(active, reset_time, what, latest);
  check(scan_en == '0 && test_mode == '0, $sformatf(
        "%s: scan enable 0x%02h, test mode 0x%02h after the reset", what, scan_en, test_mode));
  check(!sm_req && !sm_done && !sm_pass, $sformatf(
        "%s: request %b, done %b, pass %b after the reset", what, sm_req, sm_done, sm_pass));
  reset_load_check_registers(what);
  check_func_clocks_running(what);

  // Following run
  follow = reset_load_model(generator, reset_load_active(generator),
                            generator.percent(50) ? generator.range(1, 7) : 0, run % 2 == 0,
                            follow_program, follow_fn);
  clear_records();
  lbist_program(follow, follow_program, 0, 32'h0000_0011);
  weight_program(follow, what);
  lbist_go(1'b0, {what, ", following run"}, pass_seen, status);
  lbist_check_run(follow, {what, ", following run"}, pass_seen, status);
  lbist_check_states(follow, follow_fn, follow_program, {what, ", following run"});
  lbist_write_dumps(follow, $sformatf("reset_load%0d", run));
  read_reg(REG_ERROR, data);
  write_reg(REG_ERROR, data);
  $display("INFO %s: %s: partitions 0x%02h, fill weight %0d, enable 0x%04h, reset after advance %0d, clocks back after %.1f core cycles",
           test_name, what, active, model.lp_weight, model.weight_enable, reached, latest);
endtask

// ============================================================================
// Test
// ============================================================================
// Core resets after advances 1 to 6 of load 0, odd runs with a fill weight
// and every third run with weighted phases, each followed by a checked run
task automatic test_lbist_reset_load();
  wjr_tb_random generator = new(seed_of(32'h2E10_0001));
  logic  [31:0] data;
  int unsigned  reached;
  string        points = "";

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 400000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  u_sm.grant_delay   = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 8);
  clear_records();
  apply_reset(20);
  read_reg(REG_ID, data);

  for (int run = 0; run < RESET_LOAD_RUNS; run++) begin
    reset_load_run(generator, run + 1, run, $sformatf("reset %0d", run), reached);
    points = {points, $sformatf(" %0d", reached)};
  end
  finish_test($sformatf(", resets after advances%s of load 0", points));
endtask
