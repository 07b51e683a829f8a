// ============================================================================
// wjr_test_lbist_weight_restart.svh : Restarts inside and between weighted phases
// ============================================================================

task automatic test_lbist_weighted_restart();
  wjr_tb_random generator = new(seed_of(32'h5E16_0002));
  program_t capture_program;
  wjr_lbist_capture capture_fn;
  wjr_ref_lbist full;
  wjr_ref_snapshot stored[$];
  logic [63:0] signature[];
  logic [63:0] design_misr[NUM_PARTITIONS];
  logic [31:0] status;
  bit pass_seen;
  logic [7:0] active;
  int unsigned interval;
  int unsigned reload;
  int unsigned patterns;
  int unsigned points[2];
  string point_name[2] = '{"inside a weighted phase", "at a phase switch"};
  int unsigned forced[$];

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  // Reloads every 2S with alternating enable bits, so every reload switches
  // the fill. The restarts are S patterns into a weighted phase and on the
  // reload that ends it.
  watchdog_limit = 300000;
  set_func_clocks(generator.range(2083, 3000));
  set_shift_ratio(2);
  u_sm.grant_delay = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 6);

  capture_program = lbist_draw_program(generator, generator.range(2, 4));
  capture_fn = new(capture_program);
  interval = generator.range(3, 5);
  reload = 2 * interval;
  patterns = 5 * reload + generator.range(1, interval - 1);
  active = 8'(generator.next()) | 8'h81;
  full = lbist_draw_model(generator, active, 40, 56, patterns, reload, interval,
                          generator.range(0, 3), capture_fn);
  full.weight_enable = (test_seed % 2 == 0) ? 16'h5555 : 16'hAAAA;
  weight_draw_codes(generator, full);

  // Entry 1 or 2 holds the first weighted phase after pattern 0
  begin
    int unsigned phase = full.weight_enable[1] ? 1 : 2;
    points[0] = phase * reload + interval;
    points[1] = (phase + 1) * reload;
  end
  forced.push_back(points[0]);
  forced.push_back(points[1]);
  lbist_draw_masks(generator, full, 8, forced);
  full.run(capture_fn);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned at[$];
    if (!active[p]) continue;
    for (int k = generator.range(0, 3); k < patterns; k += generator.range(4, 9)) at.push_back(k);
    lbist_add_checkpoints(full, p, at, generator, generator.percent(30));
  end
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = full.signature[p];
  lbist_set_golden(full, signature);
  capture_fn.clear();
  full.run(capture_fn);
  check(full.pattern_weighted(points[0]) && full.pattern_weighted(points[1] - 1
        ) && !full.pattern_weighted(points[1]), $sformatf(
        "restart points %0d and %0d do not sit in and after a weighted phase", points[0], points[1]
        ));

  // ==========================================================================
  // Uninterrupted run
  // ==========================================================================
  clear_records();
  apply_reset(20);
  lbist_program(full, capture_program, 0, 32'h0000_0011);
  weight_program(full, "full run");
  lbist_go(1'b0, "full run", pass_seen, status);
  lbist_check_run(full, "full run", pass_seen, status);
  lbist_check_states(full, capture_fn, capture_program, "full run");
  lbist_check_snapshots(full, "full run", stored);
  lbist_write_dumps(full, "weight_full");
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (active[p]) u_apb.read64(REG_MISR + 12'(8 * p), design_misr[p]);
  end

  // ==========================================================================
  // Restarts
  // ==========================================================================
  for (int r = 0; r < 2; r++) begin
    wjr_ref_lbist again = full.clone();
    wjr_ref_snapshot snapshot = full.snapshots[points[r]/interval-1];
    int index;
    string run = $sformatf("restart %s from pattern %0d", point_name[r], snapshot.pattern);

    check(snapshot.pattern == points[r], $sformatf(
          "%s: model snapshot holds pattern %0d", run, snapshot.pattern));
    capture_fn.clear();
    again.restart(snapshot, capture_fn);
    check(again.signature == full.signature, {"model: ", run, " changes the signatures"});

    lbist_find_snapshot(snapshot.pattern, 32, index);
    check(index >= 0, $sformatf("%s: no stored snapshot of pattern %0d", run, snapshot.pattern));
    if (index < 0) continue;
    write_reg(LB_REG_SNAP_SELECT, index);
    u_xmon.restart_at(snapshot.pattern);
    clear_records();
    lbist_go(1'b1, run, pass_seen, status);
    lbist_check_run(again, run, pass_seen, status, 1'b1);
    lbist_check_states(again, capture_fn, capture_program, run);
    lbist_check_snapshots(again, run, stored);
    lbist_write_dumps(again, $sformatf("weight_restart_%0d", r));
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      logic [63:0] misr;
      if (!active[p]) continue;
      u_apb.read64(REG_MISR + 12'(8 * p), misr);
      check(
          misr == design_misr[p], $sformatf(
          "%s: partition %0d MISR 0x%016h, uninterrupted run 0x%016h", run, p, misr, design_misr[p]
          ));
    end
  end
  finish_test($sformatf(
              ", restarts from patterns %0d and %0d, S=%0d R=%0d, enable 0x%04h",
              points[0],
              points[1],
              interval,
              reload,
              full.weight_enable
              ));
endtask
