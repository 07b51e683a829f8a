// ============================================================================
// wjr_test_lbist_restart.svh : Restart from snapshots against the full run
// ============================================================================

// Index in the snapshot store of the snapshot taken at pattern k, -1 when
// the store does not hold it
task automatic lbist_find_snapshot(int unsigned k, int unsigned depth, output int index);
  logic [31:0] data;
  index = -1;
  for (int n = 0; n < depth; n++) begin
    write_reg(LB_REG_SNAP_SELECT, n);
    read_reg(LB_REG_SNAP_DATA, data);
    if (data == k) begin
      index = n;
      break;
    end
  end
endtask

task automatic test_lbist_restart();
  wjr_tb_random            generator = new(seed_of(32'h4B03_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            full;
  wjr_ref_snapshot         stored           [$];
  logic             [63:0] signature        [];
  logic             [31:0] status;
  bit                      pass_seen;
  logic             [ 7:0] active;
  int unsigned             interval;
  int unsigned             reload;
  int unsigned             patterns;
  int unsigned             restart_index    [3];
  string                   restart_name     [3] = '{"at a reload", "mid-run", "before a mask entry"};
  int unsigned             forced           [$];
  int unsigned             points           [$];

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  // Snapshots every S patterns and reloads every 2S or 3S, so that every
  // reload pattern holds a snapshot. The three restart points are a
  // snapshot away from any reload, one at a reload and one whose pattern
  // has a mask entry, with mask entries on both sides of each.
  watchdog_limit = 300000;
  set_func_clocks(generator.range(2083, 3000));
  set_shift_ratio(2);
  u_sm.grant_delay   = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 6);

  capture_program    = lbist_draw_program(generator, generator.range(2, 4));
  capture_fn         = new(capture_program);
  interval           = generator.range(3, 5);
  reload             = interval * generator.range(2, 3);
  patterns           = 4 * reload + generator.range(1, interval - 1);
  active             = 8'(generator.next()) | 8'h11;
  full = lbist_draw_model(generator, active, 20, 36, patterns, reload, interval,
                          generator.range(0, 4), capture_fn);

  // Snapshot n is the one of pattern (n+1)*S. The restarts run in
  // pattern order, because a restart refills the snapshot store from its
  // own start pattern on.
  points.push_back(reload);
  points.push_back(reload + interval);
  points.push_back(2 * reload + interval);
  for (int r = 0; r < 3; r++) restart_index[r] = points[r] / interval - 1;
  forced.push_back(points[0]);
  forced.push_back(points[1] - 1);
  forced.push_back(points[1] + 1);
  forced.push_back(points[2] - 1);
  forced.push_back(points[2]);
  forced.push_back(points[2] + 1);
  lbist_draw_masks(generator, full, 12, forced);
  full.run(capture_fn);

  // Checkpoints across the restart points, one in three with a wrong
  // expected value so that its record shows the MISR there
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned at[$];
    if (!active[p]) continue;
    for (int k = generator.range(0, 3); k < patterns; k += generator.range(3, 9)) at.push_back(k);
    lbist_add_checkpoints(full, p, at, generator, p == 0 || generator.percent(50));
  end
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = full.signature[p];
  lbist_set_golden(full, signature);
  capture_fn.clear();
  full.run(capture_fn);

  // ==========================================================================
  // Uninterrupted run
  // ==========================================================================
  clear_records();
  apply_reset(20);
  lbist_program(full, capture_program, 0, 32'h0000_0011);
  lbist_go(1'b0, "full run", pass_seen, status);
  lbist_check_run(full, "full run", pass_seen, status);
  lbist_check_states(full, capture_fn, capture_program, "full run");
  lbist_check_snapshots(full, "full run", stored);
  lbist_write_dumps(full, "restart_full");

  // ==========================================================================
  // Restarts
  // ==========================================================================
  for (int r = 0; r < 3; r++) begin
    wjr_ref_lbist again = full.clone();
    wjr_ref_snapshot snapshot = full.snapshots[restart_index[r]];
    int index;
    string run = $sformatf("restart %s from pattern %0d", restart_name[r], snapshot.pattern);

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
    lbist_write_dumps(again, $sformatf("restart_%0d", r));
  end
  finish_test($sformatf(", restarts from patterns %0d, %0d and %0d, S=%0d R=%0d", points[0],
                        points[1], points[2], interval, reload));
endtask
