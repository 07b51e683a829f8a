// ============================================================================
// wjr_test_lbist_abort.svh : Grant revoked mid-shift, mid-capture, at the end
// ============================================================================

// Handshake samples on the core clock, as the design sees them
longint lbist_cycle_gnt_low = -1;
longint lbist_cycle_done = -1;
longint lbist_cycle_mode_low = -1;
longint lbist_time_gnt_low = -1;
bit     lbist_pass_seen = 1'b0;
bit     lbist_gnt_was_high = 1'b0;
bit     lbist_mode_was_high = 1'b0;

always @(posedge core_clk) begin
  if (sm_gnt) lbist_gnt_was_high = 1'b1;
  if (!sm_gnt && lbist_gnt_was_high && lbist_cycle_gnt_low < 0) begin
    lbist_cycle_gnt_low = core_cycle;
    lbist_time_gnt_low  = $time;
  end
  if (sm_done && lbist_cycle_done < 0) lbist_cycle_done = core_cycle;
  if (sm_pass) lbist_pass_seen = 1'b1;
  if (|test_mode) lbist_mode_was_high = 1'b1;
  if (!(|test_mode) && lbist_mode_was_high && lbist_cycle_mode_low < 0)
    lbist_cycle_mode_low = core_cycle;
end

function automatic void lbist_handshake_clear();
  lbist_cycle_gnt_low  = -1;
  lbist_cycle_done     = -1;
  lbist_cycle_mode_low = -1;
  lbist_time_gnt_low   = -1;
  lbist_pass_seen      = 1'b0;
  lbist_gnt_was_high   = 1'b0;
  lbist_mode_was_high  = 1'b0;
endfunction

// Rising edges of every functional clock and every partition clock
bit     lbist_edge_log = 1'b0;
longint lbist_func_rise[NUM_DOMAINS] [$];
longint lbist_part_rise[NUM_PARTITIONS] [NUM_DOMAINS] [$];

for (genvar edge_domain = 0; edge_domain < NUM_DOMAINS; edge_domain++) begin : g_lbist_edges
  always @(posedge func_clk[edge_domain]) begin
    if (lbist_edge_log) lbist_func_rise[edge_domain].push_back($time);
  end
  for (genvar edge_part = 0; edge_part < NUM_PARTITIONS; edge_part++) begin : g_lbist_part
    always @(posedge part_clk[edge_part][edge_domain]) begin
      if (lbist_edge_log) lbist_part_rise[edge_part][edge_domain].push_back($time);
    end
  end
end

function automatic void lbist_edges_clear();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    lbist_func_rise[d].delete();
    for (int p = 0; p < NUM_PARTITIONS; p++) lbist_part_rise[p][d].delete();
  end
endfunction

// From 64 core cycles after the revoking edge on, every partition clock
// must give exactly the rising edges of its functional clock
task automatic lbist_check_clocks_back(longint revoke_time, string run);
  longint core_period = u_clk.core_high + u_clk.core_low;
  longint window_start = revoke_time + 64 * core_period;
  longint window_end = window_start + 160 * core_period;
  while ($time < window_end + core_period) @(posedge core_clk);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    longint expected[$];
    foreach (lbist_func_rise[d][n]) begin
      if (lbist_func_rise[d][n] >= window_start && lbist_func_rise[d][n] < window_end)
        expected.push_back(lbist_func_rise[d][n]);
    end
    check(expected.size() >= 3, $sformatf(
          "%s: domain %0d: only %0d functional edges in the check window", run, d,
          expected.size()));
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      longint seen[$];
      foreach (lbist_part_rise[p][d][n]) begin
        if (lbist_part_rise[p][d][n] >= window_start && lbist_part_rise[p][d][n] < window_end)
          seen.push_back(lbist_part_rise[p][d][n]);
      end
      check(seen == expected, $sformatf(
            "%s: partition %0d domain %0d: %0d edges from 64 core cycles after the revoking edge, functional clock %0d",
            run, p, d, seen.size(), expected.size()));
    end
  end
endtask

// One run that the safety manager revokes when trigger returns
task automatic lbist_revoked_run(wjr_ref_lbist model, string run, int unsigned mode,
                                 int unsigned part, int unsigned slow_domain, int unsigned offset,
                                 int unsigned end_delay, output bit revoked);
  logic [31:0] status;
  logic [31:0] data;
  int unsigned dones_before = u_sm.dones;
  lbist_handshake_clear();
  lbist_edges_clear();
  lbist_edge_log = 1'b1;
  clear_records();
  write_reg(REG_CMD, CMD_START);
  wait (sm_gnt);

  // Revoke point
  case (mode)
    0: begin
      // Mid-shift: some advances into a load after a few patterns
      wait (captured[part].size() >= 2 + offset % 4 && scan_en[part]);
      repeat (offset % (model.chain_len[part] / 2) + 1) @(posedge part_clk[part][0]);
    end
    1: begin
      // First pulse of the double pulse of the slow domain
      wait (captured[part].size() >= 1 + offset % 3);
      do @(posedge part_clk[part][slow_domain]); while (scan_en[part] || !test_mode[part]);
    end
    default: begin
      // A few core cycles around the end of the run
      wait (lbist_cycle_mode_low >= 0 || lbist_cycle_done >= 0);
      repeat (end_delay) @(posedge core_clk);
    end
  endcase
  if (sm_done) note({run, ": done before the revocation"});
  u_sm.revoke_after = 1;
  wait (!sm_gnt);
  u_sm.revoke_after = 0;
  wait (!sm_req);
  wait_idle(16, status);
  lbist_check_clocks_back(lbist_time_gnt_low, run);
  lbist_edge_log = 1'b0;

  // A grant first sampled low at an edge before the edge at which done
  // rises is a revocation, otherwise the run has ended normally. Done that
  // rises at edge n is first sampled high at edge n + 1.
  revoked = lbist_cycle_done < 0 || lbist_cycle_done > lbist_cycle_gnt_low + 1;
  if (revoked) begin
    check(lbist_cycle_done < 0, $sformatf(
          "%s: o_sm_done rose at edge %0d after the grant was first sampled low at edge %0d", run,
          lbist_cycle_done - 1, lbist_cycle_gnt_low));
    check(!lbist_pass_seen, {run, ": o_sm_pass rose after a revocation"});
    check(status[2] && status[6:4] == RESULT_INCOMPL && status[11:8] == LB_CAUSE_GRANT_REVOKED,
          $sformatf("%s: STATUS 0x%08h, expected incomplete with cause GRANT_REVOKED", run,
                    status));
    read_reg(REG_ERROR, data);
    check(data[1], $sformatf("%s: ERROR 0x%08h without GRANT_REVOKED", run, data));
    write_reg(REG_ERROR, data);
  end else begin
    check(lbist_pass_seen && status[6:4] == RESULT_PASS, $sformatf(
          "%s: done rose at edge %0d, grant first sampled low at edge %0d, STATUS 0x%08h", run,
          lbist_cycle_done - 1, lbist_cycle_gnt_low, status));
  end
  check(scan_en == '0 && test_mode == '0, $sformatf(
        "%s: scan enable %b and test mode %b after the run", run, scan_en, test_mode));
endtask

task automatic test_lbist_abort();
  wjr_tb_random            generator = new(seed_of(32'h4B06_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  logic             [63:0] signature        [];
  logic             [31:0] status;
  bit                      pass_seen;
  bit                      revoked;
  int unsigned             part;
  int unsigned             slow_domain = 0;
  int unsigned             slow_slot;
  int unsigned             end_cycles;
  string                   ends = "";
  logic             [ 7:0] active;

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  // Functional clocks from 50 to 480 MHz, the double pulse on a slow one
  watchdog_limit = 300000;
  capture_program = lbist_draw_program(generator, generator.range(2, 4));
  slow_slot = generator.range(0, 1);
  capture_program[slow_slot].pulses = 2;
  for (int s = 0; s < 4; s++) begin
    if (capture_program[s].enable && s != slow_slot && capture_program[s].pulses == 2)
      capture_program[s].pulses = 3;
  end
  slow_domain = capture_program[slow_slot].domain;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    int unsigned period;
    if (d == slow_domain) period = generator.range(10000, 20000);
    else period = generator.range(2083, 20000);
    u_clk.set_func(d, period, generator.range(1, 3000));
    u_mon.func_high[d] = (period + 1) / 2;
    u_mon.func_low[d]  = period / 2;
  end
  set_shift_ratio(2);
  u_sm.grant_delay   = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 6);

  capture_fn         = new(capture_program);
  active             = 8'(generator.next());
  part               = generator.range(0, 7);
  active[part]       = 1'b1;
  model = lbist_draw_model(generator, active, 24, 48, generator.range(8, 12), 0, 0,
                           generator.range(0, 3), capture_fn);
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.keep = 1'b0;
  model.run(capture_fn);

  clear_records();
  apply_reset(20);
  lbist_program(model, capture_program, 0, 32'h0000_0011);

  // ==========================================================================
  // Reference run: core cycles from test mode falling to done
  // ==========================================================================
  lbist_handshake_clear();
  lbist_go(1'b0, "reference run", pass_seen, status);
  lbist_check_run(model, "reference run", pass_seen, status);
  end_cycles = 32'((lbist_cycle_done > lbist_cycle_mode_low) ?
      lbist_cycle_done - lbist_cycle_mode_low : 0);

  // ==========================================================================
  // Revocations
  // ==========================================================================
  lbist_revoked_run(model, "revoke mid-shift", 0, part, slow_domain, generator.next(), 0,
                    revoked);
  check(revoked, "revoke mid-shift: the run was not revoked");
  lbist_revoked_run(model, "revoke during a double pulse", 1, part, slow_domain,
                    generator.next(), 0, revoked);
  check(revoked, "revoke during a double pulse: the run was not revoked");
  for (int n = 0; n < 12; n++) begin
    int unsigned delay = (end_cycles + n >= 10) ? end_cycles + n - 10 : 0;
    lbist_revoked_run(model, $sformatf("revoke %0d cycles after test mode fell", delay), 2,
                      part, slow_domain, 0, delay, revoked);
    ends = {ends, revoked ? " revoked" : " passed"};
  end

  // ==========================================================================
  // A new run passes
  // ==========================================================================
  clear_records();
  lbist_go(1'b0, "run after the aborts", pass_seen, status);
  lbist_check_run(model, "run after the aborts", pass_seen, status);
  finish_test($sformatf(", double pulse on domain %0d, done %0d cycles after test mode fell, end revocations:%s",
                        slow_domain, end_cycles, ends));
endtask
