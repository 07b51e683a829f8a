// ============================================================================
// wjr_tests_lbist.svh : LBIST tests and their shared steps
// ============================================================================

import wjr_ref_pkg::wjr_ref_lbist;
import wjr_ref_pkg::wjr_ref_snapshot;
import wjr_ref_pkg::wjr_ref_capture;
import wjr_ref_pkg::ref_fail_record_t;
import wjr_ref_pkg::ref_checkpoint_t;
import wjr_ref_pkg::ref_mask_entry_t;

localparam logic [11:0] LB_REG_SNAP_SELECT = 12'h060;
localparam logic [11:0] LB_REG_SNAP_STATUS = 12'h064;
localparam logic [11:0] LB_REG_FAIL_SELECT = 12'h068;
localparam logic [11:0] LB_REG_SNAP_DATA = 12'h400;
localparam logic [11:0] LB_REG_FAIL_DATA = 12'h500;

localparam int unsigned LB_CAUSE_GRANT_REVOKED = 2;
localparam int unsigned LB_CAUSE_RUN_TIMEOUT = 5;
localparam int unsigned LB_CAUSE_FUNC_RESET = 6;

// ============================================================================
// Capture of the partition models
// ============================================================================
// The reference model asks for the capture of every load. It comes from the
// capture function of the testbench package applied to the configured
// partition, and the expected load and capture are kept for the scoreboard.
class wjr_lbist_capture extends wjr_ref_capture;
  wjr_tb_part_state config_state    [NUM_PARTITIONS];
  program_t         capture_program;
  bit               keep;
  wjr_tb_part_state expected_load   [NUM_PARTITIONS] [$];
  wjr_tb_part_state expected_capture[NUM_PARTITIONS] [$];

  function new(program_t capture_program);
    this.capture_program = capture_program;
    keep                 = 1'b1;
  endfunction

  function void clear();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      expected_load[p].delete();
      expected_capture[p].delete();
    end
  endfunction

  virtual function void capture(input int p, input int unsigned k,
                                input wjr_ref_pkg::chain_cells_t load,
                                output wjr_ref_pkg::chain_cells_t value,
                                output wjr_ref_pkg::chain_cells_t unknown);
    wjr_tb_part_state state = new(NUM_CHAINS);
    state.copy_from(config_state[p]);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      state.value[c]   = load[c] & length_mask(state.length[c]);
      state.unknown[c] = '0;
    end
    if (keep) begin
      wjr_tb_part_state copy = new(NUM_CHAINS);
      copy.copy_from(state);
      expected_load[p].push_back(copy);
    end
    state.capture(capture_program);
    foreach (value[c]) begin
      value[c]   = (c < NUM_CHAINS) ? state.value[c] : '0;
      unknown[c] = (c < NUM_CHAINS) ? state.unknown[c] : '0;
    end
    if (keep) expected_capture[p].push_back(state);
  endfunction
endclass

// ============================================================================
// Configuration draws
// ============================================================================
// Chain lengths of one partition: L_p, with every fifth chain shorter
function automatic void lbist_lengths(int unsigned p, int unsigned chain_len,
                                      wjr_tb_random generator);
  for (int c = 0; c < NUM_CHAINS; c++) begin
    if (c % 5 == 2) part_state[p].set_length(c, generator.range(chain_len / 2, chain_len - 1));
    else part_state[p].set_length(c, chain_len);
  end
  part_state[p].clear_defects();
endfunction

// Domain order that is not the domain numbering, one to four pulses each,
// with at least one single and one quadruple pulse
function automatic program_t lbist_draw_program(wjr_tb_random generator, int unsigned slots);
  program_t    capture_program;
  int unsigned order           [4] = '{0, 1, 2, 3};
  bit          identity = 1'b1;
  while (identity) begin
    for (int i = 3; i > 0; i--) begin
      int unsigned j = generator.range(0, i);
      int unsigned swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    identity = 1'b0;
    if (slots > 1) begin
      identity = 1'b1;
      for (int i = 0; i < slots; i++) if (order[i] != i) identity = 1'b0;
    end
  end
  for (int s = 0; s < 4; s++) begin
    capture_program[s] = '{s < slots, order[s], generator.range(1, 4)};
  end
  if (slots >= 2) begin
    capture_program[generator.range(0, slots - 1)].pulses = 1;
    capture_program[generator.range(0, slots - 1)].pulses = 4;
  end
  return capture_program;
endfunction

// A model of the active partitions with drawn lengths, seeds, reloads,
// X sources under static masks and the capture of the partition models
function automatic wjr_ref_lbist lbist_draw_model(
    wjr_tb_random generator, logic [NUM_PARTITIONS-1:0] active, int unsigned min_len,
    int unsigned max_len, int unsigned patterns, int unsigned reload_interval,
    int unsigned snapshot_interval, int unsigned lp_weight, wjr_lbist_capture capture_fn);
  wjr_ref_lbist model = new(NUM_CHAINS);
  model.active            = active;
  model.patterns          = patterns;
  model.reload_interval   = reload_interval;
  model.snapshot_interval = snapshot_interval;
  model.lp_weight         = lp_weight;
  foreach (model.seeds[e]) model.seeds[e] = {generator.next(), generator.next()};
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int          lens         [];
    int unsigned chain_len = generator.range(min_len, max_len);
    int unsigned x_group = generator.range(0, NUM_CHAINS / 16 - 1);
    lbist_lengths(p, chain_len, generator);
    for (int c = x_group * 16; c < x_group * 16 + 16; c += 3) begin
      part_state[p].add_x_source(c, generator.range(0, part_state[p].length[c] - 1));
    end
    part_state[p].scramble(generator);
    lens = new[NUM_CHAINS];
    foreach (lens[c]) lens[c] = part_state[p].length[c];
    model.set_lengths(p, lens);
    model.static_mask[p] = 32'(1) << x_group;
    if (generator.percent(30)) model.static_mask[p] |= 32'(1) << generator.range(0, 31);
    capture_fn.config_state[p] = new(NUM_CHAINS);
    capture_fn.config_state[p].copy_from(part_state[p]);
  end
  model.keep_states = 1'b1;
  return model;
endfunction

// Mask-table entries in pattern order, at most one per pattern and
// partition, with an entry at every pattern of forced
function automatic void lbist_draw_masks(wjr_tb_random generator, wjr_ref_lbist model,
                                         int unsigned count, int unsigned forced[$]);
  int unsigned parts[$];
  int unsigned keys [$];
  int unsigned tries = 0;
  for (int p = 0; p < NUM_PARTITIONS; p++) if (model.active[p]) parts.push_back(p);
  while (keys.size() < count && tries < 1000) begin
    int unsigned k = (keys.size() < forced.size()) ? forced[keys.size()] :
        generator.range(0, model.patterns - 1);
    int unsigned key = k * 8 + parts[generator.range(0, parts.size() - 1)];
    tries++;
    if (key inside {keys}) continue;
    keys.push_back(key);
  end
  keys.sort();
  foreach (model.mask_table[e]) model.mask_table[e] = '0;
  foreach (keys[e]) begin
    model.mask_table[e] = '{1'b1, 3'(keys[e] % 8), keys[e] / 8, 32'(1) << generator.range(0, 31)};
  end
endfunction

// ============================================================================
// Defects and checkpoints
// ============================================================================
// A stuck-at cell of partition p in an unmasked, pulsed chain whose good capture
// holds the stuck level for the first `quiet` patterns and not for the
// next, so the defect shows late. Returns 0 when no cell qualifies.
function automatic bit lbist_find_defect(wjr_ref_lbist model, wjr_lbist_capture capture_fn,
                                         int unsigned p, int unsigned quiet,
                                         wjr_tb_random generator, output int unsigned chain,
                                         output int unsigned defect_cell, output logic level);
  int unsigned start = generator.range(0, NUM_CHAINS - 1);
  for (int n = 0; n < NUM_CHAINS; n++) begin
    int unsigned c = (start + n) % NUM_CHAINS;
    cells_t      same_one;
    cells_t      same_zero;
    cells_t      hit;
    cells_t      to_one;
    // A stuck-at cell acts only when its domain is pulsed
    if (model.static_mask[p][c/16]) continue;
    if (program_pulses(capture_fn.capture_program, chain_domain(c)) == 0) continue;
    same_one  = length_mask(part_state[p].length[c]);
    same_zero = same_one;
    for (int k = 0; k < quiet; k++) begin
      wjr_tb_part_state state = capture_fn.expected_capture[p][k];
      same_one &= state.value[c] & ~state.unknown[c];
      same_zero &= ~state.value[c] & ~state.unknown[c];
    end
    begin
      wjr_tb_part_state state = capture_fn.expected_capture[p][quiet];
      to_one = same_one & ~state.value[c] & ~state.unknown[c];
      hit    = to_one | (same_zero & state.value[c] & ~state.unknown[c]);
    end
    for (int x = 0; x < MAX_CHAIN_LEN; x++) begin
      if (hit[x]) begin
        chain = c;
        defect_cell  = x;
        level = to_one[x];
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

// Capture of the same partitions with one stuck-at cell
function automatic wjr_lbist_capture lbist_defect_capture(wjr_lbist_capture good, int unsigned p,
                                                          int unsigned chain, int unsigned defect_cell,
                                                          logic level);
  wjr_lbist_capture bad = new(good.capture_program);
  for (int q = 0; q < NUM_PARTITIONS; q++) bad.config_state[q] = good.config_state[q];
  bad.config_state[p] = new(NUM_CHAINS);
  bad.config_state[p].copy_from(good.config_state[p]);
  bad.config_state[p].add_stuck_at(chain, defect_cell, level);
  return bad;
endfunction

// Checkpoints of partition p at the given patterns, each at a random step
// at least 16 observation steps after the one before, expected values from
// the model's good run
function automatic void lbist_add_checkpoints(wjr_ref_lbist model, int unsigned p,
                                              int unsigned patterns[$], wjr_tb_random generator,
                                              bit wrong = 1'b0);
  int unsigned entry = 0;
  longint      last = -100;
  while (entry < 16 && model.checkpoints[entry].valid) entry++;
  foreach (patterns[n]) begin
    int unsigned k = patterns[n];
    int unsigned step = generator.range(0, model.chain_len[p] - 1);
    longint      position = longint'(k) * model.chain_len[p] + step;
    if (entry >= 16 || k >= model.patterns) break;
    if (position < last + 16) begin
      position = last + 16;
      k        = 32'(position / model.chain_len[p]);
      step     = 32'(position % model.chain_len[p]);
      if (k >= model.patterns) break;
    end
    model.checkpoints[entry] = '{1'b1, 3'(p), k, 8'(step),
                                 model.misr_after_step(p, k, step) ^ (wrong ? 64'h1 : 64'h0)};
    last = position;
    entry++;
  end
endfunction

// ============================================================================
// Register programming
// ============================================================================
task automatic lbist_program(wjr_ref_lbist model, program_t capture_program,
                             int unsigned shift_div, logic [31:0] window_cfg);
  write_reg(REG_CTRL, 32'd1);
  write_reg(REG_PART_ENABLE, 32'(model.active));
  write_reg(REG_SHIFT_CFG, (32'(model.lp_weight) << 8) | 32'(shift_div));
  write_reg(REG_WINDOW_CFG, window_cfg);
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(capture_program));
  write_reg(REG_PATTERN_COUNT, model.patterns);
  write_reg(REG_RELOAD_INTERVAL, model.reload_interval);
  write_reg(REG_SNAPSHOT_INTERVAL, model.snapshot_interval);
  write_reg(REG_GRANT_TIMEOUT, 32'd0);
  write_reg(REG_RUN_WATCHDOG, 32'd0);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    write_reg(REG_CHAIN_LEN + 12'(4 * p), model.chain_len[p]);
    write_reg(REG_STATIC_MASK + 12'(4 * p), model.static_mask[p]);
    u_apb.write64(REG_GOLDEN + 12'(8 * p), model.golden[p]);
  end
  for (int e = 0; e < 16; e++) u_apb.write64(REG_SEED + 12'(8 * e), model.seeds[e]);
  lbist_program_tables(model);
endtask

task automatic lbist_program_tables(wjr_ref_lbist model);
  for (int e = 0; e < 16; e++) begin
    ref_mask_entry_t entry = model.mask_table[e];
    ref_checkpoint_t point = model.checkpoints[e];
    write_reg(REG_MASK_TABLE + 12'(16 * e), entry.pattern);
    write_reg(REG_MASK_TABLE + 12'(16 * e + 4), {entry.valid, 28'd0, 3'(entry.partition)});
    write_reg(REG_MASK_TABLE + 12'(16 * e + 8), entry.mask);
    write_reg(REG_CHECKPOINT + 12'(16 * e), point.pattern);
    write_reg(REG_CHECKPOINT + 12'(16 * e + 4), {
              point.valid, 20'd0, 3'(point.partition), point.step});
    u_apb.write64(REG_CHECKPOINT + 12'(16 * e + 8), point.expected);
  end
endtask

// ============================================================================
// Runs
// ============================================================================
// One run under the safety-manager handshake, to the end of its clear step
task automatic lbist_go(bit restart, string run, output bit pass_seen, output logic [31:0] status);
  int unsigned dones_before = u_sm.dones;
  write_reg(REG_CMD, restart ? CMD_RESTART : CMD_START);
  note({run, " started"});
  wait (u_sm.dones == dones_before + 1);
  pass_seen = u_sm.last_pass;
  note({run, " done"});
  wait (!sm_req);
  wait_idle(32, status);
endtask

// Expected value of every golden: the model's signature of the good run
function automatic void lbist_set_golden(wjr_ref_lbist model, logic [63:0] signature[]);
  for (int p = 0; p < NUM_PARTITIONS; p++) model.golden[p] = model.active[p] ? signature[p] : '0;
endfunction

// Status, result, handshake, signatures and the fail log of one run
task automatic lbist_check_run(wjr_ref_lbist model, string run, bit pass_seen,
                               logic [31:0] status, bit restart = 1'b0);
  logic [31:0] data;
  logic [63:0] misr;
  logic [15:0] result = {8'(model.active & ~model.passed), 8'(model.passed)};
  bit          pass = model.passed == model.active;
  lbist_log_add(model, !restart);
  check(status[2] && status[6:4] == (pass ? RESULT_PASS : RESULT_FAIL), $sformatf(
        "%s: STATUS 0x%08h, expected done with result %0d", run, status,
        pass ? RESULT_PASS : RESULT_FAIL));
  check(pass_seen == pass, $sformatf("%s: o_sm_pass %0b with o_sm_done, expected %0b", run,
                                     pass_seen, pass));
  read_reg(REG_RESULT, data);
  check(data[15:0] == result, $sformatf("%s: RESULT 0x%08h, expected 0x%04h", run, data, result));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!model.active[p]) continue;
    u_apb.read64(REG_MISR + 12'(8 * p), misr);
    check(misr == model.signature[p], $sformatf(
          "%s: partition %0d MISR 0x%016h, model 0x%016h", run, p, misr, model.signature[p]));
  end
  lbist_check_fail_log(run);
endtask

// Fail records since the last CMD.START, in the order of the runs. A
// restart keeps the log, so its records follow those of the runs before.
ref_fail_record_t lbist_log    [$];
int unsigned      lbist_log_run[$];
int unsigned      lbist_log_runs = 0;

function automatic void lbist_log_add(wjr_ref_lbist model, bit start);
  if (start) begin
    lbist_log.delete();
    lbist_log_run.delete();
    lbist_log_runs = 0;
  end
  lbist_log_runs++;
  foreach (model.fails[n]) begin
    lbist_log.push_back(model.fails[n]);
    lbist_log_run.push_back(lbist_log_runs);
  end
endfunction

// Fail log against the expected records, in order: checkpoint records by
// step and, within one step, by partition, then the golden records
task automatic lbist_check_fail_log(string run);
  logic        [31:0] data;
  int unsigned        count;
  int unsigned        stored = (lbist_log.size() < 64) ? lbist_log.size() : 64;
  int unsigned        lost = lbist_log.size() - stored;
  read_reg(REG_FAIL_COUNT, data);
  count = (data > 64) ? 64 : data;
  check(data == stored, $sformatf("%s: FAIL_COUNT %0d, expected %0d", run, data, stored));
  read_reg(REG_FAIL_LOST, data);
  check(data == lost, $sformatf("%s: FAIL_LOST %0d, expected %0d", run, data, lost));
  for (int n = 0; n < count && n < stored; n++) begin
    ref_fail_record_t record;
    logic [31:0] word0, word1;
    write_reg(LB_REG_FAIL_SELECT, n);
    read_reg(LB_REG_FAIL_DATA, word0);
    read_reg(LB_REG_FAIL_DATA + 12'h4, word1);
    u_apb.read64(LB_REG_FAIL_DATA + 12'h8, record.signature);
    record.partition = word0[2:0];
    record.kind      = word0[5:4];
    record.step      = word0[23:16];
    record.pattern   = word1;
    check(record == lbist_log[n], $sformatf(
          "%s: fail record %0d: %s, signature 0x%016h; expected %s, 0x%016h (run %0d)", run, n,
          lbist_record_text(record), record.signature, lbist_record_text(lbist_log[n]),
          lbist_log[n].signature, lbist_log_run[n]));
  end
endtask

function automatic string lbist_record_text(ref_fail_record_t record);
  return $sformatf("kind %0d partition %0d pattern %0d step %0d", record.kind, record.partition,
                   record.pattern, record.step);
endfunction

// Loads, captures and pulses of every window against the model
function automatic void lbist_check_states(wjr_ref_lbist model, wjr_lbist_capture capture_fn,
                                           program_t capture_program, string run);
  string first;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned count = capture_fn.expected_load[p].size();
    if (!model.active[p]) continue;
    check(loaded[p].size() >= count && captured[p].size() >= count, $sformatf(
          "%s: partition %0d: %0d loads and %0d captures seen, %0d expected", run, p,
          loaded[p].size(), captured[p].size(), count));
    for (int n = 0; n < count && n < loaded[p].size() && n < captured[p].size(); n++) begin
      int unsigned errors = capture_fn.expected_load[p][n].compare(loaded[p][n], first);
      check(errors == 0, $sformatf("%s: partition %0d load %0d: %0d cells differ, first %s", run,
                                   p, n, errors, first));
      errors = capture_fn.expected_capture[p][n].compare(captured[p][n], first);
      check(errors == 0, $sformatf("%s: partition %0d capture %0d: %0d cells differ, first %s",
                                   run, p, n, errors, first));
    end
    for (int n = 0; n < count && n < u_mon.window_counts[p].size(); n++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        check(u_mon.window_counts[p][n][d] == program_pulses(capture_program, d), $sformatf(
              "%s: partition %0d window %0d domain %0d: %0d pulses, programmed %0d", run, p, n, d,
              u_mon.window_counts[p][n][d], program_pulses(capture_program, d)));
      end
    end
  end
  check(model.x_count == 0, $sformatf(
        "%s: model reports %0d unknown bits at an unmasked compactor input", run, model.x_count));
endfunction

// Compactor outputs and the design's signature of every partition, for the
// polynomial division in misr_div.py
task automatic lbist_write_dumps(wjr_ref_lbist model, string label);
  string base;
  if (!$value$plusargs("DUMP=%s", base)) return;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    logic [63:0] misr;
    int          file;
    string       name;
    if (!model.active[p]) continue;
    u_apb.read64(REG_MISR + 12'(8 * p), misr);
    name = $sformatf("%s_seed%0d_%s_p%0d.txt", base, test_seed, label, p);
    file = $fopen(name, "w");
    check(file != 0, $sformatf("cannot write %s", name));
    if (file == 0) continue;
    $fdisplay(file, "B %s_p%0d %016h", label, p, model.slices[p].misr.start_value);
    foreach (model.slices[p].misr.steps[i]) $fdisplay(file, "S %02h", model.slices[p].misr.steps[i]);
    $fdisplay(file, "E %016h", misr);
    $fclose(file);
  end
endtask

// ============================================================================
// Snapshots
// ============================================================================
task automatic lbist_read_snapshot(int unsigned index, logic [NUM_PARTITIONS-1:0] active,
                                   output wjr_ref_snapshot snapshot);
  logic [31:0] data;
  snapshot = new();
  write_reg(LB_REG_SNAP_SELECT, index);
  read_reg(LB_REG_SNAP_DATA, data);
  snapshot.pattern = data;
  read_reg(LB_REG_SNAP_DATA + 12'h4, data);
  snapshot.seed_ptr = data[3:0];
  snapshot.mask_ptr = data[12:8];
  for (int p = 0; p < NUM_PARTITIONS; p++) snapshot.check_done[p] = data[16+p];
  read_reg(LB_REG_SNAP_DATA + 12'h8, data);
  snapshot.to_reload = data;
  read_reg(LB_REG_SNAP_DATA + 12'hC, data);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    snapshot.check_ptr[p] = snapshot.check_done[p] ? 0 : data[4*p+:4];
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    logic [11:0] base = LB_REG_SNAP_DATA + 12'h10 + 12'(24 * p);
    if (!active[p]) continue;
    u_apb.read64(base, snapshot.ring[p]);
    read_reg(base + 12'h8, data);
    snapshot.toggle[p] = data[15:0];
    u_apb.read64(base + 12'hC, snapshot.misr[p]);
  end
endtask

// Every snapshot the model expects, read by index
task automatic lbist_check_snapshots(wjr_ref_lbist model, string run,
                                     ref wjr_ref_snapshot stored[$]);
  logic [31:0] data;
  read_reg(LB_REG_SNAP_STATUS, data);
  check(data[5:0] == model.snapshots.size() && data[8] == model.snap_overflow, $sformatf(
        "%s: SNAP_STATUS 0x%08h, expected %0d snapshots, overflow %0b", run, data,
        model.snapshots.size(), model.snap_overflow));
  stored.delete();
  foreach (model.snapshots[n]) begin
    wjr_ref_snapshot snapshot;
    string           text;
    lbist_read_snapshot(n, model.active, snapshot);
    stored.push_back(snapshot);
    text = snapshot.differs(model.snapshots[n], model.active, 1'b1);
    check(text == "", $sformatf("%s: snapshot %0d (pattern %0d): %s (design/model)", run, n,
                                model.snapshots[n].pattern, text));
  end
endtask

// ============================================================================
// Tests
// ============================================================================
`include "wjr_test_lbist_single.svh"
`include "wjr_test_lbist_keyon.svh"
`include "wjr_test_lbist_defect.svh"
`include "wjr_test_lbist_restart.svh"
`include "wjr_test_lbist_checkpoints.svh"
`include "wjr_test_lbist_abort.svh"
`include "wjr_test_lbist_handshake.svh"
`include "wjr_test_lbist_stream_log.svh"
`include "wjr_test_lbist_fixture.svh"
`include "wjr_test_lbist_fail_burst.svh"
`include "wjr_test_lbist_restart_reads.svh"
`include "wjr_test_lbist_keyon_full.svh"
`include "wjr_test_clock.svh"
`include "wjr_test_lbist_abort_phases.svh"
`include "wjr_test_lbist_reset_width.svh"
`include "wjr_test_clock_reset.svh"
`include "wjr_test_clock_watchdog.svh"
`include "wjr_test_lbist_weight.svh"
`include "wjr_test_lbist_weight_restart.svh"
`include "wjr_test_stream_weight.svh"
`include "wjr_test_lbist_weight_idle.svh"
`include "wjr_test_lbist_reset_load.svh"

// ============================================================================
// Dispatch
// ============================================================================
`WJR_TEST("lbist_single", test_lbist_single())
`WJR_TEST("lbist_keyon", test_lbist_keyon())
`WJR_TEST("lbist_defect", test_lbist_defect())
`WJR_TEST("lbist_restart", test_lbist_restart())
`WJR_TEST("lbist_checkpoints", test_lbist_checkpoints())
`WJR_TEST("lbist_abort", test_lbist_abort())
`WJR_TEST("lbist_handshake", test_lbist_handshake())
`WJR_TEST("lbist_stream_log", test_lbist_stream_log())
`WJR_TEST("lbist_fixture", test_lbist_fixture())
`WJR_TEST("lbist_fail_burst", test_lbist_fail_burst())
`WJR_TEST("lbist_restart_reads", test_lbist_restart_reads())
`WJR_TEST("lbist_keyon_full", test_lbist_keyon_full())
`WJR_TEST("clock_race", test_clock_race())
`WJR_TEST("clock_stop", test_clock_stop())
`WJR_TEST("clock_double", test_clock_double())
`WJR_TEST("lbist_abort_phases", test_lbist_abort_phases())
`WJR_TEST("lbist_reset_width", test_lbist_reset_width())
`WJR_TEST("clock_reset", test_clock_reset())
`WJR_TEST("clock_watchdog", test_clock_watchdog())
`WJR_TEST("lbist_weighted", test_lbist_weighted())
`WJR_TEST("lbist_weighted_restart", test_lbist_weighted_restart())
`WJR_TEST("stream_weighted", test_stream_weighted())
`WJR_TEST("lbist_weight_idle", test_lbist_weight_idle())
`WJR_TEST("lbist_reset_load", test_lbist_reset_load())
