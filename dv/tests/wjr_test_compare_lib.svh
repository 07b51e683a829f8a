// ============================================================================
// wjr_test_compare_lib.svh : Steps shared by the compare-session tests
// ============================================================================

// ============================================================================
// Registers and codes
// ============================================================================
localparam logic [11:0] CMP_REG_FAIL_SELECT = 12'h068;
localparam logic [11:0] CMP_REG_FAIL_DATA = 12'h500;
localparam logic [11:0] CMP_REG_CMP_STATUS = 12'h680;
localparam logic [31:0] CMP_CTRL_COMPARE = 32'h6;
localparam int unsigned CMP_LOG_DEPTH = 64;
localparam int unsigned CMP_KIND_COMPARE = 3;
localparam logic [31:0] CMP_ERROR_FAIL_OVERFLOW = 32'h0000_0400;
localparam logic [31:0] CMP_EVENT_DONE = 32'h1;
localparam logic [31:0] CMP_EVENT_FAIL = 32'h2;

// Four words of CMP_STATUS[p] and of one FAIL_DATA record
typedef logic [31:0] cmp_words_t[4];

// ============================================================================
// Session watch
// ============================================================================
// From the start write to the end of the session, every core cycle with
// o_m_axis_tvalid high is counted, and the advances of one active
// partition are timed load by load (the final pass is the last load).
bit          cmp_watch = 1'b0;
int unsigned cmp_watch_part = 0;
longint      cmp_egress_valid = 0;
longint      cmp_load_first       [$];
longint      cmp_load_last        [$];
int unsigned cmp_load_advances    [$];
longint      cmp_advance_first = 0;
longint      cmp_advance_last = 0;
int unsigned cmp_advance_count = 0;

always @(posedge core_clk) begin
  if (cmp_watch && m_tvalid) cmp_egress_valid++;
end

for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_cmp_watch
  always @(posedge part_clk[p][0]) begin
    if (cmp_watch && p == cmp_watch_part && test_mode[p] && scan_en[p]) begin
      if (cmp_advance_count == 0) cmp_advance_first = $time;
      cmp_advance_last = $time;
      cmp_advance_count++;
    end
  end

  always @(negedge scan_en[p]) begin
    if (cmp_watch && p == cmp_watch_part && test_mode[p] && cmp_advance_count != 0) begin
      cmp_load_first.push_back(cmp_advance_first);
      cmp_load_last.push_back(cmp_advance_last);
      cmp_load_advances.push_back(cmp_advance_count);
    end
    if (p == cmp_watch_part) cmp_advance_count = 0;
  end
end

function automatic void compare_watch_start(wjr_tb_stream_set set);
  cmp_watch_part = 0;
  while (cmp_watch_part + 1 < NUM_PARTITIONS && !set.is_active(cmp_watch_part)) cmp_watch_part++;
  cmp_egress_valid  = 0;
  cmp_advance_count = 0;
  cmp_load_first.delete();
  cmp_load_last.delete();
  cmp_load_advances.delete();
  cmp_watch = 1'b1;
endfunction

// Loads (and the final pass) whose advances were not back to back, that is
// loads that stalled on stimulus or expected bits after their first advance
function automatic int unsigned compare_stalled_loads(wjr_tb_stream_set set,
                                                      int unsigned shift_ratio);
  longint      shift_period = longint'(u_clk.core_high + u_clk.core_low) * shift_ratio;
  int unsigned stalled = 0;
  foreach (cmp_load_first[n]) begin
    longint span = cmp_load_last[n] - cmp_load_first[n];
    if (span > longint'(cmp_load_advances[n] - 1) * shift_period + shift_period / 2) stalled++;
  end
  return stalled;
endfunction

// ============================================================================
// Pattern sets
// ============================================================================
// A compare set of the partitions in active, drawn as the stream sets are:
// L_p from 180 to 256 (every partition 256 with full_length), about one
// chain in five shorter, and a statically masked group of X sources. Every
// partition also has a group whose X sources appear only in the patterns
// whose mask covers it, so every X is masked and the expected response is
// known.
function automatic wjr_tb_compare_set compare_random_set(wjr_tb_random generator,
                                                         logic [7:0] active,
                                                         int unsigned patterns,
                                                         int unsigned channels,
                                                         int unsigned warmup,
                                                         bit full_length = 1'b0);
  wjr_tb_compare_set set = new(NUM_PARTITIONS, patterns, channels, warmup, active);
  int unsigned       first = 0;
  int unsigned       shortest;
  int unsigned       order[4] = '{0, 1, 2, 3};

  while (!active[first]) first++;
  shortest = first;
  for (int p = first + 1; p < NUM_PARTITIONS; p++) begin
    if (active[p]) begin
      shortest = p;
      break;
    end
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned static_group;
    if (!active[p]) continue;
    if (full_length || p == first) set.chain_len[p] = 256;
    else if (p == shortest) set.chain_len[p] = 180;
    else set.chain_len[p] = generator.range(180, 256);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if ((c * 13 + p) % 5 == 0) begin
        set.config_state[p].set_length(c, generator.range(set.chain_len[p] / 2,
                                                          set.chain_len[p] - 1));
      end else begin
        set.config_state[p].set_length(c, set.chain_len[p]);
      end
    end
    static_group = generator.range(0, 31);
    set.static_mask[p] = 32'(1) << static_group;
    for (int c = static_group * 16; c < static_group * 16 + 16; c += 3) begin
      set.config_state[p].add_x_source(c, generator.range(0, set.config_state[p].length[c] - 1));
    end
  end

  // Four domains, two pulses each, in an order drawn per seed
  for (int i = 3; i > 0; i--) begin
    int unsigned j = generator.range(0, i);
    int unsigned swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  for (int s = 0; s < 4; s++) set.capture_program[s] = '{1'b1, order[s], 2};
  set.draw(generator, 8, 32'h0);

  // X sources under pattern masks only
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned group;
    if (!active[p]) continue;
    do group = generator.range(0, 31); while (set.static_mask[p][group]);
    for (int k = 0; k < patterns; k++) begin
      if (generator.percent(50)) begin
        set.mask[p][k] |= 32'(1) << group;
        for (int n = 0; n < 3; n++) begin
          int unsigned chain = group * 16 + generator.range(0, 15);
          set.add_x(p, k, chain, generator.range(0, set.config_state[p].length[chain] - 1));
        end
      end else begin
        set.mask[p][k] &= ~(32'(1) << group);
      end
    end
  end
  return set;
endfunction

// Groups of partition p that hold no X source in any pattern and no static
// mask, so a stuck-at cell there shows wherever the pattern mask allows
function automatic bit compare_clean_group(wjr_tb_compare_set set, int unsigned p,
                                           int unsigned group);
  if (set.static_mask[p][group]) return 1'b0;
  for (int c = group * 16; c < group * 16 + 16; c++) begin
    if (set.config_state[p].x_source[c] != '0) return 1'b0;
  end
  foreach (set.x_extra[n]) begin
    if (set.x_extra[n].partition == p && set.x_extra[n].chain / 16 == group) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic void compare_clear_defects(wjr_tb_compare_set set, int unsigned p);
  for (int c = 0; c < NUM_CHAINS; c++) begin
    set.config_state[p].stuck_mask[c]  = '0;
    set.config_state[p].stuck_value[c] = '0;
  end
endfunction

// ============================================================================
// Session steps
// ============================================================================
task automatic compare_program(wjr_tb_compare_set set, int unsigned shift_div);
  stream_program(set, shift_div);
  write_reg(REG_CTRL, CMP_CTRL_COMPARE);
endtask

// Clears the sticky registers that the checks read, then starts
task automatic compare_start(wjr_tb_compare_set set);
  write_reg(REG_ERROR, 32'hFFFF_FFFF);
  write_reg(REG_EVENT, 32'hFFFF_FFFF);
  u_src.clear_headers();
  compare_watch_start(set);
  stream_start();
endtask

// Packets of pattern k of every active partition, in a partition order
// drawn for each pattern. The packet of pattern 1 of cmp_flip_partition
// carries its first expected bit inverted, which only a check of the
// checks sets.
int cmp_flip_partition = -1;

task automatic compare_send_pattern(wjr_tb_compare_set set, int unsigned k,
                                    wjr_tb_random generator);
  int unsigned order[$];
  for (int p = 0; p < NUM_PARTITIONS; p++) if (set.is_active(p)) order.push_back(p);
  for (int i = order.size() - 1; i > 0; i--) begin
    int unsigned j = generator.range(0, i);
    int unsigned swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  foreach (order[i]) begin
    logic [63:0] words[$];
    set.compare_packet(order[i], k, words);
    if (k == 1 && order[i] == cmp_flip_partition) begin
      int unsigned position = set.warmup * set.channels;
      words[2+position/64][position%64] ^= 1'b1;
    end
    u_src.send(words);
  end
endtask

// Unload packets in a drawn order. With held set they, and everything
// queued behind them, wait at the source until compare_release_unloads.
task automatic compare_send_unloads(wjr_tb_compare_set set, wjr_tb_random generator,
                                    bit held = 1'b0);
  int unsigned order[$];
  for (int p = 0; p < NUM_PARTITIONS; p++) if (set.is_active(p)) order.push_back(p);
  for (int i = order.size() - 1; i > 0; i--) begin
    int unsigned j = generator.range(0, i);
    int unsigned swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  if (held) u_src.close_gate();
  foreach (order[i]) begin
    logic [63:0] words[$];
    set.unload_packet(order[i], words);
    if (held && i == 0) u_src.send_held(words);
    else u_src.send(words);
  end
endtask

// Every packet of the set in the strict order of a compare session
task automatic compare_send_all(wjr_tb_compare_set set, wjr_tb_random generator,
                                bit held_unloads = 1'b0);
  for (int k = 0; k < set.patterns; k++) compare_send_pattern(set, k, generator);
  compare_send_unloads(set, generator, held_unloads);
  stream_send_end(set, set.patterns);
endtask

// Held unload packets go out once window N-1 has been open for delay core
// cycles. The final pass must not have advanced by then, because it needs
// the expected bits of its first observation step.
task automatic compare_release_unloads(wjr_tb_compare_set set, int unsigned delay);
  int unsigned p = 0;
  while (!set.is_active(p)) p++;
  wait_window_open(set, set.patterns - 1, 200000);
  repeat (delay) @(posedge core_clk);
  check(u_src.waits_at_gate(), "the held unload packets left the source before their release");
  check(loaded[p].size() == set.patterns && load_advances[p] == 0, $sformatf(
        "final pass advanced without expected bits: %0d loads ended, %0d advances",
        loaded[p].size(),
        load_advances[p]
        ));
  u_src.open_gate();
endtask

// A whole session of the set: program, start, every packet, end
task automatic compare_run(wjr_tb_compare_set set, wjr_tb_random generator, int unsigned shift_div,
                           bit held_unloads, longint limit, output logic [31:0] status);
  compare_program(set, shift_div);
  compare_start(set);
  compare_send_all(set, generator, held_unloads);
  if (held_unloads) compare_release_unloads(set, 400);
  stream_wait_end(limit, status);
  cmp_watch = 1'b0;
endtask

// ============================================================================
// Register reads
// ============================================================================
task automatic compare_read_status(int unsigned p, output cmp_words_t words);
  for (int w = 0; w < 4; w++) read_reg(CMP_REG_CMP_STATUS + 12'(16 * p + 4 * w), words[w]);
endtask

task automatic compare_read_record(int unsigned n, output cmp_words_t words);
  write_reg(CMP_REG_FAIL_SELECT, 32'(n));
  for (int w = 0; w < 4; w++) read_reg(CMP_REG_FAIL_DATA + 12'(4 * w), words[w]);
endtask

// CMP_STATUS[p] as the model predicts it
function automatic cmp_words_t compare_status_words(wjr_tb_compare_set set, int unsigned p);
  cmp_words_t words = '{default: '0};
  if (set.is_active(p) && set.compare.found[p]) begin
    words[0] = set.compare.first_pattern[p];
    words[1] = 32'h8000_0000 | 32'(set.compare.first_step[p]);
    words[2] = set.compare.count[p];
  end
  return words;
endfunction

function automatic bit compare_words_equal(cmp_words_t got, cmp_words_t expected);
  for (int w = 0; w < 4; w++) if (got[w] !== expected[w]) return 1'b0;
  return 1'b1;
endfunction

function automatic bit compare_words_zero(cmp_words_t got);
  for (int w = 0; w < 4; w++) if (got[w] !== '0) return 1'b0;
  return 1'b1;
endfunction

// FAIL_DATA of model record n
function automatic cmp_words_t compare_record_words(wjr_tb_compare_set set, int unsigned n);
  wjr_ref_pkg::ref_compare_record_t record = set.compare.records[n];
  cmp_words_t                       words;
  words[0] = (32'(record.step) << 16) | (32'(CMP_KIND_COMPARE) << 4) | 32'(record.partition);
  words[1] = record.pattern;
  words[2] = 32'(record.diff);
  words[3] = '0;
  return words;
endfunction

// ============================================================================
// Checks
// ============================================================================
// Result of a compare session that ended normally: STATUS, RESULT,
// CMP_STATUS of every partition, the fail log, the sticky registers, the
// idle egress, and every load, capture and signature of the device. With
// exact_log every mismatch of the model must be in the log in order. Else
// the log holds its first records, and any of them can have been lost
// behind a waiting record of its partition. Then every stored record must
// still be a mismatch of the model, in log order, and the first one the
// first mismatch of the session.
task automatic compare_check_end(wjr_tb_compare_set set, logic [31:0] status, bit exact_log);
  logic       [31:0] data;
  logic       [ 7:0] failed = '0;
  logic       [ 7:0] passed = '0;
  int unsigned       mismatches = set.compare.mismatches();
  logic       [31:0] stored;
  logic       [31:0] lost;
  int                previous = -1;
  cmp_words_t        words;
  cmp_words_t        expected_words;

  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!set.is_active(p)) continue;
    if (set.compare.found[p]) failed[p] = 1'b1;
    else passed[p] = 1'b1;
  end

  // Result
  check(status[2] && status[6:4] == ((failed != 0) ? RESULT_FAIL : RESULT_PASS) &&
        status[11:8] == 0, $sformatf(
        "STATUS 0x%08h, expected done with result %s", status, (failed != 0) ? "FAIL" : "PASS"));
  read_reg(REG_RESULT, data);
  check(data == {16'd0, failed, passed}, $sformatf(
        "RESULT 0x%08h, expected 0x%08h", data, {16'd0, failed, passed}));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    compare_read_status(p, words);
    expected_words = compare_status_words(set, p);
    check(compare_words_equal(words, expected_words), $sformatf(
          "CMP_STATUS[%0d] %08h %08h %08h %08h, expected %08h %08h %08h %08h",
          p,
          words[0],
          words[1],
          words[2],
          words[3],
          expected_words[0],
          expected_words[1],
          expected_words[2],
          expected_words[3]
          ));
  end

  // Fail log
  read_reg(REG_FAIL_COUNT, stored);
  read_reg(REG_FAIL_LOST, lost);
  check(stored + lost == mismatches, $sformatf(
        "FAIL_COUNT %0d + FAIL_LOST %0d, model has %0d mismatches", stored, lost, mismatches));
  if (exact_log) begin
    check(stored == mismatches && lost == 0, $sformatf(
          "FAIL_COUNT %0d, FAIL_LOST %0d, expected %0d and 0", stored, lost, mismatches));
  end else begin
    int unsigned expected_stored = (mismatches < CMP_LOG_DEPTH) ? mismatches : CMP_LOG_DEPTH;
    check(stored == expected_stored, $sformatf(
          "FAIL_COUNT %0d, expected %0d of %0d mismatches", stored, expected_stored, mismatches));
  end
  for (int n = 0; n < stored && n < CMP_LOG_DEPTH; n++) begin
    int index = n;
    compare_read_record(n, words);
    if (!exact_log) begin
      index = set.compare.find(words[0][2:0], words[1], words[0][23:16]);
      if (n == 0 && index != 0) index = -1;
      if (index <= previous) index = -1;
    end
    if (index < 0 || index >= int'(mismatches)) begin
      check(1'b0, $sformatf(
            "fail record %0d: %08h %08h %08h %08h is not the next mismatch of the model",
            n,
            words[0],
            words[1],
            words[2],
            words[3]
            ));
      continue;
    end
    expected_words = compare_record_words(set, index);
    check(compare_words_equal(words, expected_words), $sformatf(
          "fail record %0d: %08h %08h %08h %08h, expected %08h %08h %08h %08h",
          n,
          words[0],
          words[1],
          words[2],
          words[3],
          expected_words[0],
          expected_words[1],
          expected_words[2],
          expected_words[3]
          ));
    previous = index;
  end
  if (stored < CMP_LOG_DEPTH) begin
    compare_read_record(stored, words);
    check(compare_words_zero(words), $sformatf(
          "fail record %0d beyond FAIL_COUNT reads %08h %08h %08h %08h",
          stored,
          words[0],
          words[1],
          words[2],
          words[3]
          ));
  end

  // Sticky registers, ports and the egress
  read_reg(REG_ERROR, data);
  check(data == ((lost != 0) ? CMP_ERROR_FAIL_OVERFLOW : 32'h0), $sformatf(
        "ERROR 0x%08h with %0d records lost", data, lost));
  read_reg(REG_EVENT, data);
  check(data[1:0] == (CMP_EVENT_DONE[1:0] | ((stored != 0) ? CMP_EVENT_FAIL[1:0] : 2'b00)),
        $sformatf("EVENT 0x%08h with %0d records stored", data, stored));
  read_reg(REG_INGRESS_DROPPED, data);
  check(data == 0, $sformatf("INGRESS_DROPPED %0d", data));
  read_reg(REG_EGRESS_DISCARDED, data);
  check(data == 0, $sformatf("EGRESS_DISCARDED %0d", data));
  check(u_src.idle(), "DMA source still holds beats");
  check(u_src.strict_order_break(set.active, set.patterns) < 0,
        "the DMA source broke the strict packet order");
  check(cmp_egress_valid == 0, $sformatf(
        "o_m_axis_tvalid high in %0d core cycles of the compare session", cmp_egress_valid));
  check(u_sink.packets.size() == 0 && u_sink.current.size() == 0, $sformatf(
        "%0d egress packets and %0d beats received", u_sink.packets.size(), u_sink.current.size()));

  // Device
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!set.is_active(p)) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        check(u_mon.idle_pulses[p][d] == 0 && u_mon.shift_pulses[p][d] == 0, $sformatf(
              "inactive partition %0d domain %0d clocked %0d times",
              p,
              d,
              u_mon.idle_pulses[p][d] + u_mon.shift_pulses[p][d]
              ));
      end
      continue;
    end
    compare_check_partition(set, p);
  end
  stream_check_lockstep(set);
endtask

// Loads and captures cell by cell, windows and signature of partition p
task automatic compare_check_partition(wjr_tb_compare_set set, int unsigned p);
  logic [63:0] misr;
  string       first;

  check(loaded[p].size() == set.patterns + 1 && captured[p].size() == set.patterns, $sformatf(
        "partition %0d: %0d loads and %0d captures seen, expected %0d",
        p,
        loaded[p].size(),
        captured[p].size(),
        set.patterns
        ));
  for (int k = 0; k < set.patterns && k < loaded[p].size(); k++) begin
    int unsigned errors = set.expected_load[p][k].compare(loaded[p][k], first);
    check(errors == 0, $sformatf(
          "partition %0d load %0d: %0d cells differ, first %s", p, k, errors, first));
  end
  for (int k = 0; k < set.patterns && k < captured[p].size(); k++) begin
    int unsigned errors = set.expected_capture[p][k].compare(captured[p][k], first);
    check(errors == 0, $sformatf(
          "partition %0d capture %0d: %0d cells differ, first %s", p, k, errors, first));
  end
  check(u_mon.window_counts[p].size() == set.patterns, $sformatf(
        "partition %0d: %0d capture windows seen", p, u_mon.window_counts[p].size()));

  read_reg(REG_MISR + 12'(8 * p), misr[31:0]);
  read_reg(REG_MISR + 12'(8 * p) + 12'h4, misr[63:32]);
  check(misr == set.expected_misr[p], $sformatf(
        "partition %0d MISR 0x%016h, expected 0x%016h", p, misr, set.expected_misr[p]));
endtask

// RESULT and every CMP_STATUS word read zero, as after an aborted session
task automatic compare_check_cleared(string what);
  logic       [31:0] data;
  cmp_words_t        words;
  read_reg(REG_RESULT, data);
  check(data == 0, $sformatf("%s: RESULT 0x%08h, expected zero", what, data));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    compare_read_status(p, words);
    check(compare_words_zero(words), $sformatf(
          "%s: CMP_STATUS[%0d] %08h %08h %08h %08h, expected zero",
          what,
          p,
          words[0],
          words[1],
          words[2],
          words[3]
          ));
  end
endtask

// Shift cycles per pattern from the first advance of one load to the first
// advance of the next, over every pattern of the session
function automatic void compare_pattern_cycles(wjr_tb_stream_set set, int unsigned shift_ratio,
                                               output int unsigned best, output int unsigned worst,
                                               output real mean, output int unsigned spans);
  int unsigned p = 0;
  longint      shift_period = longint'(u_clk.core_high + u_clk.core_low) * shift_ratio;
  longint      total = 0;
  while (!set.is_active(p)) p++;
  best  = '1;
  worst = 0;
  spans = 0;
  for (int k = 0; k + 1 < u_mon.first_shift_edge[p].size() && k + 1 < set.patterns; k++) begin
    longint      delta = u_mon.first_shift_edge[p][k+1] - u_mon.first_shift_edge[p][k];
    int unsigned cycles = int'((delta + shift_period / 2) / shift_period);
    total += cycles;
    spans++;
    if (cycles > worst) worst = cycles;
    if (cycles < best) best = cycles;
  end
  mean = (spans == 0) ? 0.0 : real'(total) / spans;
endfunction
