// ============================================================================
// wjr_test_lbist_restart_reads.svh : Restart under back-to-back SNAP_DATA reads
// ============================================================================

// Longest time from an accepted restart to the end of its snapshot read
// while SNAP_DATA is read in every cycle, in core cycles, and the read time
// without window reads. Jitter allows for the phase of the shift-clock
// divider, which can move the first advance by a core cycle.
localparam int unsigned READS_RESTART_BOUND = 9;
localparam int unsigned READS_RESTART_FREE = 6;
localparam int unsigned READS_JITTER = 4;

// Word w of the SNAP_DATA window for one snapshot
function automatic logic [31:0] reads_window_word(wjr_ref_snapshot snapshot,
                                                  logic [NUM_PARTITIONS-1:0] active,
                                                  int unsigned word);
  logic [31:0] value = '0;
  if (word == 0) return snapshot.pattern;
  if (word == 1) begin
    value[3:0]  = 4'(snapshot.seed_ptr);
    value[12:8] = 5'(snapshot.mask_ptr);
    for (int p = 0; p < NUM_PARTITIONS; p++) value[16+p] = active[p] && snapshot.check_done[p];
    return value;
  end
  if (word == 2) return snapshot.to_reload;
  if (word == 3) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (active[p] && !snapshot.check_done[p]) value[4*p+:4] = 4'(snapshot.check_ptr[p]);
    end
    return value;
  end
  if (word >= 4 && word < 4 + 6 * NUM_PARTITIONS) begin
    int unsigned p = (word - 4) / 6;
    if (!active[p]) return '0;
    case ((word - 4) % 6)
      0:       return snapshot.ring[p][31:0];
      1:       return snapshot.ring[p][63:32];
      2:       return 32'(snapshot.toggle[p]);
      3:       return snapshot.misr[p][31:0];
      4:       return snapshot.misr[p][63:32];
      default: return '0;
    endcase
  end
  return '0;
endfunction

// ============================================================================
// Back-to-back transfers
// ============================================================================
// The test drives the ports of the APB master itself, with PSEL held high
// from the completion of one transfer into the setup phase of the next, so
// the window is read with no idle cycle. A window read has one wait state,
// also while it meets a restart read. Called on a falling edge.
task automatic reads_transfer(bit write, logic [11:0] address, logic [31:0] write_data,
                              output logic [31:0] read_data);
  int unsigned completed_before;
  int unsigned waits = 0;
  u_apb.o_psel    = 1'b1;
  u_apb.o_penable = 1'b0;
  u_apb.o_pwrite  = write;
  u_apb.o_paddr   = address;
  u_apb.o_pwdata  = write ? write_data : 32'h0;
  u_apb.o_pstrb   = write ? 4'hF : 4'h0;
  @(negedge core_clk);
  completed_before = u_apb.completions;
  u_apb.o_penable = 1'b1;
  do begin
    @(negedge core_clk);
    waits++;
  end while (u_apb.completions == completed_before && waits <= u_apb.wait_limit);
  check(u_apb.completions != completed_before, $sformatf("no PREADY within %0d cycles at 0x%03h",
                                               u_apb.wait_limit, address));
  check(waits == ((address >= LB_REG_SNAP_DATA) ? 2 : 1), $sformatf(
        "access phase of %0d cycles at 0x%03h", waits, address));
  check(!u_apb.sampled_error, $sformatf("PSLVERR at 0x%03h", address));
  read_data = u_apb.sampled_data;
endtask

// Window reads, CMD.RESTART, then window reads for cycles_after core
// cycles, all back to back, cycling through the words of word_list. Returns
// the time of the falling edge after the command completed, and every read
// with its word and whether its setup phase came after the command.
task automatic reads_burst(int unsigned reads_before, longint cycles_after,
                           int unsigned word_list[$], output longint command_time,
                           ref int unsigned words[$], ref logic [31:0] values[$],
                           ref bit after[$]);
  logic   [31:0] data;
  int unsigned   next = 0;
  longint        last_cycle;
  @(negedge core_clk);
  repeat (reads_before) begin
    reads_transfer(1'b0, LB_REG_SNAP_DATA + 12'(4 * word_list[next]), 32'h0, data);
    words.push_back(word_list[next]);
    values.push_back(data);
    after.push_back(1'b0);
    next = (next + 1) % word_list.size();
  end
  reads_transfer(1'b1, REG_CMD, CMD_RESTART, data);
  command_time = $time;
  last_cycle   = core_cycle + cycles_after;
  while (core_cycle < last_cycle) begin
    reads_transfer(1'b0, LB_REG_SNAP_DATA + 12'(4 * word_list[next]), 32'h0, data);
    words.push_back(word_list[next]);
    values.push_back(data);
    after.push_back(1'b1);
    next = (next + 1) % word_list.size();
  end
  u_apb.o_psel    = 1'b0;
  u_apb.o_penable = 1'b0;
endtask

// One restart under the burst above, to the end of its clear step. The
// delay is from the command to the first advance of the lowest active
// partition, in picoseconds.
task automatic reads_restart(int unsigned reads_before, longint cycles_after,
                             int unsigned word_list[$], string run, int unsigned first_part,
                             output longint delay, output bit pass_seen,
                             output logic [31:0] status, ref int unsigned words[$],
                             ref logic [31:0] values[$], ref bit after[$]);
  int unsigned dones_before = u_sm.dones;
  longint      command_time;
  words.delete();
  values.delete();
  after.delete();
  fork
    reads_burst(reads_before, cycles_after, word_list, command_time, words, values, after);
    wait (u_sm.dones == dones_before + 1);
  join
  pass_seen = u_sm.last_pass;
  note({run, " done"});
  wait (!sm_req);
  wait_idle(32, status);
  delay = -1;
  if (u_mon.first_shift_edge[first_part].size() != 0)
    delay = u_mon.first_shift_edge[first_part][0] - command_time;
  check(delay >= 0, $sformatf("%s: no advance of partition %0d seen", run, first_part));
endtask

task automatic test_lbist_restart_reads();
  wjr_tb_random            generator = new(seed_of(32'h4B07_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            full;
  wjr_ref_lbist            quiet;
  wjr_ref_lbist            busy;
  wjr_ref_snapshot         snapshot;
  wjr_ref_snapshot         stored           [$];
  logic             [63:0] signature        [];
  logic             [31:0] status;
  logic             [31:0] values           [$];
  int unsigned             words            [$];
  int unsigned             word_list        [$];
  bit                      after            [$];
  bit                      pass_seen;
  logic             [ 7:0] active;
  int unsigned             interval;
  int unsigned             patterns;
  int unsigned             first_part = 0;
  int unsigned             forced           [$];
  int unsigned             core_period;
  int                      index;
  longint                  quiet_delay;
  longint                  busy_delay;
  longint                  extra;
  int unsigned             phase = 0;
  int unsigned             zeros = 0;
  int unsigned             reads_after = 0;

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  // Functional clocks at the core frequency and a grant one cycle after the
  // request make the clock hand-over short, so that the snapshot read
  // decides when the first pattern starts.
  watchdog_limit = 300000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  core_period        = u_clk.core_high + u_clk.core_low;
  u_sm.grant_delay   = 1;
  u_sm.release_delay = generator.range(1, 4);

  capture_program    = lbist_draw_program(generator, generator.range(2, 4));
  capture_fn         = new(capture_program);
  interval           = generator.range(3, 4);
  patterns           = 5 * interval + generator.range(1, interval - 1);
  active             = 8'(generator.next()) | 8'h03;
  full = lbist_draw_model(generator, active, 20, 36, patterns, 2 * interval, interval,
                          generator.range(0, 3), capture_fn);
  forced.push_back(2 * interval);
  forced.push_back(2 * interval + 1);
  lbist_draw_masks(generator, full, 8, forced);
  full.run(capture_fn);

  // Checkpoints through the run, those of partition 0 and half the others
  // with a wrong expected value
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned at[$];
    if (!active[p]) continue;
    for (int k = generator.range(0, 3); k < patterns; k += generator.range(3, 7)) at.push_back(k);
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
  lbist_write_dumps(full, "reads_full");

  // ==========================================================================
  // Restart without window reads
  // ==========================================================================
  // From the second snapshot, for the time to the first advance when the
  // snapshot read takes its free six cycles
  snapshot = full.snapshots[1];
  quiet    = full.clone();
  capture_fn.clear();
  quiet.restart(snapshot, capture_fn);
  check(quiet.signature == full.signature, "model: the restart changes the signatures");
  lbist_find_snapshot(snapshot.pattern, 32, index);
  check(index >= 0, $sformatf("no stored snapshot of pattern %0d", snapshot.pattern));
  if (index < 0) finish_test("");
  write_reg(LB_REG_SNAP_SELECT, index);
  u_xmon.restart_at(snapshot.pattern);
  clear_records();
  for (int w = 0; w < 64; w++) begin
    if (reads_window_word(snapshot, active, w) != '0) word_list.push_back(w);
  end
  reads_restart(0, 0, word_list, "quiet restart", first_part, quiet_delay, pass_seen, status,
                words, values, after);
  lbist_check_run(quiet, "quiet restart", pass_seen, status, 1'b1);
  lbist_check_states(quiet, capture_fn, capture_program, "quiet restart");
  lbist_check_snapshots(quiet, "quiet restart", stored);

  // ==========================================================================
  // Restart under back-to-back reads
  // ==========================================================================
  // The quiet restart refilled the store from the same pattern, so slot 0
  // holds the snapshot again. Reads run from before the command to well
  // past the bound, over the words that are not zero in the snapshot, so
  // that the empty store shows in every read.
  busy = full.clone();
  capture_fn.clear();
  busy.restart(snapshot, capture_fn);
  lbist_find_snapshot(snapshot.pattern, 32, index);
  check(index == 0, $sformatf("snapshot of pattern %0d in slot %0d after the quiet restart",
                              snapshot.pattern, index));
  if (index < 0) finish_test("");
  write_reg(LB_REG_SNAP_SELECT, index);
  u_xmon.restart_at(snapshot.pattern);
  clear_records();
  reads_restart(24, 1500, word_list, "busy restart", first_part, busy_delay, pass_seen, status,
                words, values, after);
  lbist_check_run(busy, "busy restart", pass_seen, status, 1'b1);
  lbist_check_states(busy, capture_fn, capture_program, "busy restart");
  lbist_check_snapshots(busy, "busy restart", stored);
  lbist_write_dumps(busy, "reads_busy");

  // Start of the first pattern against the bound
  extra = busy_delay - quiet_delay;
  check(busy_delay >= 0 && quiet_delay >= 0 && extra <= longint'(READS_RESTART_BOUND
        - READS_RESTART_FREE + READS_JITTER) * longint'(core_period), $sformatf(
        "busy restart: first advance %0d core cycles after the command, %0d without window reads, bound %0d + %0d",
        busy_delay / core_period, quiet_delay / core_period, READS_RESTART_BOUND
        - READS_RESTART_FREE, READS_JITTER));

  // Every read shows the snapshot, then zeros once the restart has emptied
  // the store, then the snapshot again once the restart has taken it anew
  foreach (words[n]) begin
    logic [31:0] expected = reads_window_word(snapshot, active, words[n]);
    if (after[n]) reads_after++;
    if (!after[n] || expected == '0) begin
      check(values[n] == expected, $sformatf(
            "busy restart: read %0d of word %0d: 0x%08h, expected 0x%08h", n, words[n], values[n],
            expected));
      continue;
    end
    if (values[n] == '0) begin
      zeros++;
      if (phase == 0) phase = 1;
      check(phase == 1, $sformatf(
            "busy restart: read %0d of word %0d reads zero after the snapshot was taken again", n,
            words[n]));
    end else begin
      check(values[n] == expected, $sformatf(
            "busy restart: read %0d of word %0d: 0x%08h, expected 0x%08h or zero", n, words[n],
            values[n], expected));
      if (phase == 1) phase = 2;
    end
  end
  check(zeros != 0 && phase == 2, $sformatf(
        "busy restart: %0d window reads after the command, %0d read zero, the store was %s",
        reads_after, zeros, (zeros == 0) ? "never seen empty" : "never seen refilled"));

  finish_test($sformatf(
              ", restart from pattern %0d: first advance %0d core cycles after the command without reads and %0d under %0d back-to-back reads, bound %0d",
              snapshot.pattern, quiet_delay / core_period, busy_delay / core_period, words.size(),
              READS_RESTART_BOUND));
endtask
