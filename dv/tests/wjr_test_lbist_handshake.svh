// ============================================================================
// wjr_test_lbist_handshake.svh : Grant timeout, run watchdog, functional resets
// ============================================================================

// First core cycle in which the request is sampled high
longint lbist_cycle_req = -1;
longint lbist_cycle_mode_high = -1;

always @(posedge core_clk) begin
  if (sm_req && lbist_cycle_req < 0) lbist_cycle_req = core_cycle;
  if ((|test_mode) && lbist_cycle_mode_high < 0) lbist_cycle_mode_high = core_cycle;
end

// A run that must end incomplete with the given cause, with scan enable and
// test mode low and the clocks back once the status reads idle. The exit
// is four-phase, so the request can fall only after done with pass low.
task automatic lbist_expect_incomplete(string run, int unsigned cause, int unsigned error_bit);
  logic [31:0] status;
  logic [31:0] data;
  // A request that falls without done leaves the safety-manager model
  // waiting, so the model then drops the grant to let the block finish
  wait (sm_done || !sm_req);
  if (!sm_done && sm_gnt) begin
    repeat (2) @(posedge core_clk);
    u_sm.revoke_after = 1;
    wait (!sm_gnt);
    u_sm.revoke_after = 0;
  end
  wait (!sm_req && !sm_gnt);
  wait_idle(16, status);
  check(status[2] && status[6:4] == RESULT_INCOMPL && status[11:8] == cause, $sformatf(
        "%s: STATUS 0x%08h, expected incomplete with cause %0d", run, status, cause));
  check(!lbist_pass_seen && lbist_cycle_done >= 0, $sformatf(
        "%s: o_sm_pass %s, o_sm_done %s", run, lbist_pass_seen ? "rose" : "stayed low",
        (lbist_cycle_done >= 0) ? "rose" : "stayed low"));
  read_reg(REG_ERROR, data);
  check(data[error_bit], $sformatf("%s: ERROR 0x%08h without bit %0d", run, data, error_bit));
  write_reg(REG_ERROR, data);
  check(scan_en == '0 && test_mode == '0, $sformatf(
        "%s: scan enable %b and test mode %b after the run", run, scan_en, test_mode));
  lbist_edges_clear();
  lbist_edge_log = 1'b1;
  lbist_check_clocks_back($time - 64 * (u_clk.core_high + u_clk.core_low), run);
  lbist_edge_log = 1'b0;
endtask

task automatic lbist_clear_cycles();
  lbist_handshake_clear();
  lbist_cycle_req       = -1;
  lbist_cycle_mode_high = -1;
endtask

task automatic test_lbist_handshake();
  wjr_tb_random            generator = new(seed_of(32'h4B07_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  logic             [63:0] signature        [];
  logic             [31:0] status;
  logic             [31:0] data;
  bit                      pass_seen;
  int unsigned             timeout;
  logic             [ 7:0] active;
  longint                  lasted;
  string                   measured = "";

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  watchdog_limit = 300000;
  capture_program = lbist_draw_program(generator, generator.range(1, 4));
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    int unsigned period = generator.range(2083, 8000);
    u_clk.set_func(d, period, generator.range(1, 3000));
    u_mon.func_high[d] = (period + 1) / 2;
    u_mon.func_low[d]  = period / 2;
  end
  set_shift_ratio(2);
  u_sm.release_delay = generator.range(1, 6);

  capture_fn         = new(capture_program);
  capture_fn.keep    = 1'b0;
  active             = 8'(generator.next()) | 8'(1 << generator.range(0, 7));
  model = lbist_draw_model(generator, active, 24, 48, generator.range(10, 14), 0, 0,
                           generator.range(0, 3), capture_fn);
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  model.run(capture_fn);
  timeout = generator.range(16, 60);

  clear_records();
  apply_reset(20);
  lbist_program(model, capture_program, 0, 32'h0000_0011);
  write_reg(REG_GRANT_TIMEOUT, timeout);

  // ==========================================================================
  // Grant one cycle before the timeout, then an immediate retry
  // ==========================================================================
  // The model grants grant_delay + 1 cycles after it first samples the
  // request, which is one cycle after the request rose, so the design sees
  // the grant timeout - 1 cycles after the request rose.
  u_sm.grant_delay = timeout - 3;
  lbist_clear_cycles();
  lbist_go(1'b0, "grant one cycle before the timeout", pass_seen, status);
  lbist_check_run(model, "grant one cycle before the timeout", pass_seen, status);
  check(lbist_cycle_req >= 0 && lbist_cycle_mode_high > lbist_cycle_req, $sformatf(
        "grant one cycle before the timeout: clocks not taken (request %0d, test mode %0d)",
        lbist_cycle_req, lbist_cycle_mode_high));
  u_sm.grant_delay = 2;
  lbist_clear_cycles();
  lbist_go(1'b0, "retry after the late grant", pass_seen, status);
  lbist_check_run(model, "retry after the late grant", pass_seen, status);

  // ==========================================================================
  // Grant after the timeout
  // ==========================================================================
  // The safety manager answers only after the request has fallen. The
  // design must answer with done and pass low, keep the clocks and read
  // busy until the grant is low again.
  u_sm.refuse = 1'b1;
  lbist_clear_cycles();
  write_reg(REG_CMD, CMD_START);
  wait (lbist_cycle_req >= 0);
  wait (!sm_req);
  check(core_cycle - lbist_cycle_req >= timeout - 1, $sformatf(
        "grant timeout: request fell after %0d cycles, timeout %0d", core_cycle - lbist_cycle_req,
        timeout));
  repeat (generator.range(1, 6)) @(posedge core_clk);
  // The model is idle while it refuses, so the test drives its grant
  u_sm.o_gnt <= 1'b1;
  fork
    begin
      wait (sm_done);
    end
    begin
      repeat (2000) @(posedge core_clk);
    end
  join_any
  disable fork;
  check(sm_done && !sm_pass && !sm_req, $sformatf(
        "grant after the timeout: done %b pass %b request %b", sm_done, sm_pass, sm_req));
  read_reg(REG_STATUS, status);
  check(status[0], $sformatf("grant after the timeout: STATUS 0x%08h not busy with the grant high",
                             status));
  repeat (generator.range(1, 20)) @(posedge core_clk);
  u_sm.o_gnt <= 1'b0;
  wait_idle(16, status);
  check(!sm_done, "grant after the timeout: done still high after the grant fell");
  check(status[6:4] == RESULT_GNT_TO, $sformatf(
        "grant after the timeout: STATUS 0x%08h, expected result GNT_TO", status));
  check(lbist_cycle_mode_high < 0, "grant after the timeout: the clocks were taken");
  read_reg(REG_ERROR, data);
  check(data[2], $sformatf("grant after the timeout: ERROR 0x%08h", data));
  write_reg(REG_ERROR, data);
  u_sm.refuse      = 1'b0;
  u_sm.grant_delay = 4;
  lbist_clear_cycles();
  lbist_go(1'b0, "retry after the grant timeout", pass_seen, status);
  lbist_check_run(model, "retry after the grant timeout", pass_seen, status);
  write_reg(REG_GRANT_TIMEOUT, 0);

  // ==========================================================================
  // Run watchdog
  // ==========================================================================
  write_reg(REG_RUN_WATCHDOG, 1);
  lbist_clear_cycles();
  write_reg(REG_CMD, CMD_START);
  wait (lbist_cycle_mode_low >= 0);
  lasted = lbist_cycle_mode_low - lbist_cycle_mode_high;
  lbist_expect_incomplete("run watchdog", LB_CAUSE_RUN_TIMEOUT, 3);
  check(lasted >= 1000 && lasted <= 1024 + 64, $sformatf(
        "run watchdog: test mode high for %0d core cycles, limit 1024", lasted));
  write_reg(REG_RUN_WATCHDOG, 0);
  measured = $sformatf(", watchdog after %0d cycles of test mode", lasted);

  // ==========================================================================
  // Functional-domain resets in mid-run
  // ==========================================================================
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    string  run = $sformatf("reset of functional domain %0d", d);
    longint access_start;
    lbist_clear_cycles();
    write_reg(REG_CMD, CMD_START);
    wait (test_mode != '0);
    repeat (generator.range(100, 600)) @(posedge core_clk);
    #(generator.range(1, 2000));
    func_rst_n[d] = 1'b0;
    repeat (generator.range(3, 40)) @(posedge core_clk);
    #(generator.range(1, 2000));
    func_rst_n[d] = 1'b1;

    // Access in the first core cycle after the reset ends
    access_start = core_cycle;
    read_reg(REG_ID, data);
    check(data == ID_VALUE && core_cycle - access_start <= 3, $sformatf(
          "%s: ID 0x%08h read in %0d core cycles after the reset ended", run, data,
          core_cycle - access_start));
    lbist_expect_incomplete(run, LB_CAUSE_FUNC_RESET, 5);
  end

  clear_records();
  lbist_clear_cycles();
  lbist_go(1'b0, "run after the resets", pass_seen, status);
  lbist_check_run(model, "run after the resets", pass_seen, status);
  finish_test(measured);
endtask
