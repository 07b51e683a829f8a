// ============================================================================
// wjr_test_compare_steps.svh : Compare packets, faults and checks of a session
// ============================================================================

localparam logic [11:0] COMPARE_CASE_FAIL_SELECT = 12'h068;
localparam logic [11:0] COMPARE_CASE_FAIL_DATA = 12'h500;
localparam logic [11:0] COMPARE_CASE_STATUS_BASE = 12'h680;
localparam int unsigned COMPARE_CASE_STATUS_WORDS = 4;
localparam int unsigned COMPARE_CASE_MAP_PARTITIONS = 8;
localparam logic [31:0] COMPARE_CASE_CTRL_STREAM = 32'h2;
localparam logic [31:0] COMPARE_CASE_CTRL_COMPARE = 32'h6;
localparam int unsigned COMPARE_CASE_KIND = 3;
localparam int unsigned COMPARE_CASE_LOG_RECORDS = 64;
localparam int unsigned COMPARE_CASE_SPACING = 16;

// Error bits
localparam int unsigned COMPARE_CASE_ERR_PROTOCOL = 0;
localparam int unsigned COMPARE_CASE_ERR_SW_ABORT = 4;
localparam int unsigned COMPARE_CASE_ERR_LOCKED_WRITE = 9;
localparam int unsigned COMPARE_CASE_ERR_FAIL_OVERFLOW = 10;
localparam int unsigned COMPARE_CASE_ERR_CONFIG = 13;

// Packet types
localparam logic [3:0] COMPARE_CASE_TYPE_PATTERN = 4'd1;
localparam logic [3:0] COMPARE_CASE_TYPE_UNLOAD = 4'd3;

// One corrupted expected cycle: the response of pattern k of partition p
// differs from its expected bits in observation step i by diff
typedef struct {
  int unsigned partition;
  int unsigned pattern;
  int unsigned step;
  logic [7:0]  diff;
} compare_case_flip_t;

typedef compare_case_flip_t compare_case_flips_t[$];

// Cycles with m_tvalid high, for the idle egress of a compare session, and
// the ingress beats that the source had sent when the session started
longint compare_case_egress_cycles = 0;
longint compare_case_beat_base = 0;

always @(posedge core_clk) begin
  if (m_tvalid) compare_case_egress_cycles++;
end

// ============================================================================
// Pattern sets
// ============================================================================
// The first active partition has L_p = longest, the second shortest, the
// others lie between. Every fifth chain is shorter than its partition, and
// one statically masked group holds X sources.
function automatic wjr_tb_stream_set compare_case_set(wjr_tb_random generator, logic [7:0] active,
                                                     int unsigned patterns, int unsigned channels,
                                                     int unsigned warmup, int unsigned longest,
                                                     int unsigned shortest);
  wjr_tb_stream_set set = new(NUM_PARTITIONS, patterns, channels, warmup, active);
  int unsigned      rank = 0;
  int unsigned      order[4] = '{0, 1, 2, 3};

  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!active[p]) continue;
    if (rank == 0) set.chain_len[p] = longest;
    else if (rank == 1) set.chain_len[p] = shortest;
    else set.chain_len[p] = generator.range(shortest, longest);
    rank++;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if ((c * 13 + p) % 5 == 0 && set.chain_len[p] > 1) begin
        set.config_state[p].set_length(c, generator.range((set.chain_len[p] + 1) / 2,
                                                          set.chain_len[p] - 1));
      end else begin
        set.config_state[p].set_length(c, set.chain_len[p]);
      end
    end
    begin
      int unsigned group = generator.range(0, NUM_CHAINS / 16 - 1);
      set.static_mask[p] = 32'(1) << group;
      for (int c = group * 16; c < group * 16 + 16; c += 3) begin
        set.config_state[p].add_x_source(c, generator.range(0, set.config_state[p].length[c] - 1));
      end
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
  set.predict();
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  return set;
endfunction

// Configuration of a stream session, with compare or without
task automatic compare_case_program(wjr_tb_stream_set set, int unsigned shift_div, bit compare);
  stream_program(set, shift_div);
  write_reg(REG_CTRL, compare ? COMPARE_CASE_CTRL_COMPARE : COMPARE_CASE_CTRL_STREAM);
endtask

// ============================================================================
// Corrupted expected cycles
// ============================================================================
// count cycles spread over the whole set, each partition's at least spacing
// observation steps apart, counted across patterns
function automatic void compare_case_draw_flips(wjr_tb_random generator, wjr_tb_stream_set set,
                                                int unsigned count, int unsigned spacing,
                                                ref compare_case_flips_t flips);
  int unsigned tries = 0;
  while (flips.size() < count && tries < 1000 * count) begin
    compare_case_flip_t flip;
    bit                 clash = 1'b0;
    tries++;
    flip.partition = generator.range(0, NUM_PARTITIONS - 1);
    if (!set.is_active(flip.partition)) continue;
    flip.pattern = generator.range(0, set.patterns - 1);
    flip.step    = generator.range(0, set.chain_len[flip.partition] - 1);
    flip.diff    = 8'(generator.range(1, (1 << set.channels) - 1));
    foreach (flips[i]) begin
      int distance;
      if (flips[i].partition != flip.partition) continue;
      distance = (int'(flips[i].pattern) - int'(flip.pattern)) *
          int'(set.chain_len[flip.partition]) + int'(flips[i].step) - int'(flip.step);
      if (distance < int'(spacing) && -distance < int'(spacing)) clash = 1'b1;
    end
    if (!clash) flips.push_back(flip);
  end
endfunction

function automatic logic [7:0] compare_case_flip(compare_case_flips_t flips, int unsigned p,
                                                 int unsigned k, int unsigned i);
  logic [7:0] diff = '0;
  foreach (flips[f]) begin
    if (flips[f].partition == p && flips[f].pattern == k && flips[f].step == i)
      diff ^= flips[f].diff;
  end
  return diff;
endfunction

// Flips in the order of their compares: pattern, step, then partition
function automatic bit compare_case_before(compare_case_flip_t a, compare_case_flip_t b);
  if (a.pattern != b.pattern) return a.pattern < b.pattern;
  if (a.step != b.step) return a.step < b.step;
  return a.partition < b.partition;
endfunction

function automatic void compare_case_sort(ref compare_case_flips_t flips);
  for (int i = 1; i < flips.size(); i++) begin
    compare_case_flip_t flip = flips[i];
    int                 j = i - 1;
    while (j >= 0 && compare_case_before(flip, flips[j])) begin
      flips[j+1] = flips[j];
      j--;
    end
    flips[j+1] = flip;
  end
endfunction

// ============================================================================
// Packets
// ============================================================================
// Expected bits of observation step i of the response of pattern k, as the
// model's response packet carries them
function automatic logic [7:0] compare_case_expected(wjr_tb_stream_set set, int unsigned p,
                                                     int unsigned k, int unsigned i);
  logic [7:0] bits = '0;
  for (int b = 0; b < set.channels; b++) begin
    int unsigned position = i * set.channels + b;
    bits[b] = set.expected_packet[p][k][2+position/64][position%64];
  end
  return bits;
endfunction

function automatic void compare_case_pack(logic [7:0] cycles[$], int unsigned channels,
                                          ref logic [63:0] words[$]);
  int unsigned first = words.size();
  repeat ((cycles.size() * channels + 63) / 64) words.push_back('0);
  foreach (cycles[t]) begin
    for (int b = 0; b < channels; b++) begin
      int unsigned position = t * channels + b;
      words[first+position/64][position%64] = cycles[t][b];
    end
  end
endfunction

function automatic logic [63:0] compare_case_header(logic [3:0] kind, int unsigned p,
                                                    int unsigned beats, bit last,
                                                    int unsigned index);
  logic [63:0] header = '0;
  header[3:0]   = kind;
  header[10:8]  = 3'(p);
  header[27:16] = 12'(beats);
  header[28]    = last;
  header[63:32] = index;
  return header;
endfunction

// Pattern packet k: warm-up, then per advance the expected bits of the
// unload cycle and the stimulus of the real load cycle
function automatic void compare_case_pattern(wjr_tb_stream_set set, compare_case_flips_t flips,
                                             int unsigned p, int unsigned k,
                                             ref logic [63:0] words[$]);
  logic [7:0]  cycles[$];
  int unsigned length = set.chain_len[p];
  int unsigned pad = set.session_len - length;
  for (int t = 0; t < set.warmup; t++) cycles.push_back(set.stimulus[p][k][t]);
  for (int i = 0; i < set.session_len; i++) begin
    if (k >= 1 && i < length)
      cycles.push_back(compare_case_expected(set, p, k - 1, i) ^ compare_case_flip(flips, p, k - 1, i));
    if (i >= pad) cycles.push_back(set.stimulus[p][k][set.warmup+i-pad]);
  end
  words.delete();
  words.push_back('0);
  words.push_back({32'h0, set.mask[p][k]});
  compare_case_pack(cycles, set.channels, words);
  words[0] = compare_case_header(COMPARE_CASE_TYPE_PATTERN, p, words.size() - 2,
                                 k == set.patterns - 1, k);
endfunction

// Unload packet: the expected response of the last pattern
function automatic void compare_case_unload(wjr_tb_stream_set set, compare_case_flips_t flips,
                                            int unsigned p, ref logic [63:0] words[$]);
  logic [7:0]  cycles[$];
  int unsigned last = set.patterns - 1;
  for (int i = 0; i < set.chain_len[p]; i++)
    cycles.push_back(compare_case_expected(set, p, last, i) ^ compare_case_flip(flips, p, last, i));
  words.delete();
  words.push_back('0);
  words.push_back('0);
  compare_case_pack(cycles, set.channels, words);
  words[0] = compare_case_header(COMPARE_CASE_TYPE_UNLOAD, p, words.size() - 2, 1'b0, last);
endfunction

// Every packet of a compare session in the strict order: pattern k of every
// active partition before pattern k+1, the unload packets, then the end of
// the set
function automatic void compare_case_strict(wjr_tb_stream_set set, compare_case_flips_t flips,
                                            ref words_t packets[$]);
  logic [63:0] words[$];
  packets.delete();
  for (int k = 0; k < set.patterns; k++) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (!set.is_active(p)) continue;
      compare_case_pattern(set, flips, p, k, words);
      packets.push_back(words);
    end
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!set.is_active(p)) continue;
    compare_case_unload(set, flips, p, words);
    packets.push_back(words);
  end
  set.end_packet(set.patterns, words);
  packets.push_back(words);
endfunction

function automatic void compare_case_send(words_t packets[$]);
  foreach (packets[i]) u_src.send(packets[i]);
endfunction

function automatic int unsigned compare_case_beats(words_t packets[$]);
  int unsigned beats = 0;
  foreach (packets[i]) beats += packets[i].size();
  return beats;
endfunction

task automatic compare_case_start();
  clear_records();
  u_sink.packets.delete();
  u_sink.current.delete();
  compare_case_egress_cycles = 0;
  compare_case_beat_base     = u_src.beats_sent;
  write_reg(REG_CMD, CMD_START);
endtask

// A core and functional reset from a falling clock edge, so that the reset
// pins never change on the rising edge that samples them
task automatic compare_case_reset();
  @(negedge core_clk);
  apply_reset(20);
endtask

// ============================================================================
// Checks
// ============================================================================
// CMP_STATUS and RESULT all zero, after any session but a compare session
// that ended normally
task automatic compare_case_check_clear(string what);
  logic [31:0] data;
  read_reg(REG_RESULT, data);
  check(data == 0, $sformatf("%s: RESULT 0x%08h, expected zero", what, data));
  for (int p = 0; p < COMPARE_CASE_MAP_PARTITIONS; p++) begin
    for (int w = 0; w < COMPARE_CASE_STATUS_WORDS; w++) begin
      read_reg(COMPARE_CASE_STATUS_BASE + 12'(16 * p + 4 * w), data);
      check(data == 0, $sformatf("%s: CMP_STATUS[%0d] word %0d reads 0x%08h, expected zero",
                                 what, p, w, data));
    end
  end
endtask

// Fail record n of the log as its four words
task automatic compare_case_record(int unsigned n, output logic [31:0] words[4]);
  write_reg(COMPARE_CASE_FAIL_SELECT, 32'(n));
  for (int w = 0; w < 4; w++) read_reg(COMPARE_CASE_FAIL_DATA + 12'(4 * w), words[w]);
endtask

function automatic bit compare_case_record_is(logic [31:0] words[4], compare_case_flip_t flip);
  return words[0][2:0] == 3'(flip.partition) && words[0][5:4] == 2'(COMPARE_CASE_KIND) &&
      words[0][23:16] == 8'(flip.step) && words[1] == flip.pattern && words[2] == 32'(flip.diff) &&
      words[3] == 0;
endfunction

// The records in the log are compare records of the flips, in the order of
// their compares, with none invented. With exact set every flip must be
// stored. Returns the records stored.
task automatic compare_case_check_log(compare_case_flips_t flips, bit exact, string what,
                                      output int unsigned stored);
  compare_case_flips_t order = flips;
  logic         [31:0] count;
  logic         [31:0] words  [4];
  int unsigned         next = 0;

  compare_case_sort(order);
  read_reg(REG_FAIL_COUNT, count);
  stored = count;
  check(count <= COMPARE_CASE_LOG_RECORDS, $sformatf("%s: FAIL_COUNT %0d", what, count));
  if (exact) begin
    check(count == order.size(), $sformatf("%s: FAIL_COUNT %0d, expected %0d records", what,
                                           count, order.size()));
  end
  for (int n = 0; n < count && n < COMPARE_CASE_LOG_RECORDS; n++) begin
    compare_case_record(n, words);
    while (next < order.size() && !compare_case_record_is(words, order[next])) begin
      check(!exact, $sformatf(
            "%s: record %0d is not partition %0d pattern %0d step %0d diff 0x%02h", what, n,
            order[next].partition, order[next].pattern, order[next].step, order[next].diff));
      next++;
    end
    check(next < order.size(), $sformatf(
          "%s: record %0d (0x%08h 0x%08h 0x%08h 0x%08h) is no corrupted cycle or out of order",
          what, n, words[0], words[1], words[2], words[3]));
    next++;
  end
endtask

// Result, CMP_STATUS and fail log of a compare session that ended normally
task automatic compare_case_check_result(wjr_tb_stream_set set, compare_case_flips_t flips,
                                         logic [31:0] status, bit exact_log, string what);
  compare_case_flips_t order = flips;
  logic         [ 7:0] failed = '0;
  logic         [31:0] data;
  logic         [31:0] expected_error;
  logic         [31:0] lost;
  int unsigned         stored;

  compare_case_sort(order);
  foreach (order[i]) failed[order[i].partition] = 1'b1;
  check(status[0] == 1'b0 && status[2] && status[11:8] == 0 &&
        status[6:4] == ((failed == 0) ? RESULT_PASS : RESULT_FAIL), $sformatf(
        "%s: STATUS 0x%08h, expected done with result %s", what, status,
        (failed == 0) ? "PASS" : "FAIL"));
  read_reg(REG_RESULT, data);
  check(data == {16'h0, failed, set.active & ~failed}, $sformatf(
        "%s: RESULT 0x%08h, expected 0x%08h", what, data, {16'h0, failed, set.active & ~failed}));

  // First mismatch and count of every partition
  for (int p = 0; p < COMPARE_CASE_MAP_PARTITIONS; p++) begin
    logic [31:0] expected[COMPARE_CASE_STATUS_WORDS];
    foreach (expected[w]) expected[w] = '0;
    foreach (order[i]) begin
      if (order[i].partition != p) continue;
      if (expected[2] == 0) begin
        expected[0] = order[i].pattern;
        expected[1] = 32'h8000_0000 | 32'(order[i].step);
      end
      expected[2]++;
    end
    for (int w = 0; w < COMPARE_CASE_STATUS_WORDS; w++) begin
      read_reg(COMPARE_CASE_STATUS_BASE + 12'(16 * p + 4 * w), data);
      check(data == expected[w], $sformatf("%s: CMP_STATUS[%0d] word %0d reads 0x%08h, expected 0x%08h",
                                           what, p, w, data, expected[w]));
    end
  end

  // Records and their loss
  compare_case_check_log(flips, exact_log, what, stored);
  read_reg(REG_FAIL_LOST, lost);
  check(stored + lost == flips.size() && (lost == 0 || !exact_log), $sformatf(
        "%s: FAIL_COUNT %0d + FAIL_LOST %0d, expected %0d mismatches", what, stored, lost,
        flips.size()));
  expected_error = (lost != 0) ? (32'h1 << COMPARE_CASE_ERR_FAIL_OVERFLOW) : 32'h0;
  read_reg(REG_ERROR, data);
  check(data == expected_error, $sformatf("%s: ERROR 0x%08h, expected 0x%08h", what, data,
                                          expected_error));
endtask

// Loads, captures and signatures of a compare session, and an egress that
// sent nothing
task automatic compare_case_check_partitions(wjr_tb_stream_set set, logic [31:0] dropped,
                                             logic [31:0] discarded, string what);
  logic [31:0] data;
  check(compare_case_egress_cycles == 0 && u_sink.packets.size() == 0 &&
        u_sink.current.size() == 0, $sformatf(
        "%s: egress valid in %0d cycles, %0d packets received", what, compare_case_egress_cycles,
        u_sink.packets.size()));
  read_reg(REG_INGRESS_DROPPED, data);
  check(data == dropped, $sformatf("%s: INGRESS_DROPPED %0d, %0d before the session", what, data,
                                   dropped));
  read_reg(REG_EGRESS_DISCARDED, data);
  check(data == discarded, $sformatf("%s: EGRESS_DISCARDED %0d, %0d before the session", what,
                                     data, discarded));
  check(u_src.idle(), $sformatf("%s: DMA source still holds beats", what));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    logic [63:0] misr;
    string       first;
    if (!set.is_active(p)) continue;
    check(loaded[p].size() == set.patterns + 1 && captured[p].size() == set.patterns, $sformatf(
          "%s: partition %0d: %0d loads and %0d captures seen, expected %0d", what, p,
          loaded[p].size(), captured[p].size(), set.patterns));
    for (int k = 0; k < set.patterns && k < loaded[p].size(); k++) begin
      int unsigned errors = set.expected_load[p][k].compare(loaded[p][k], first);
      check(errors == 0, $sformatf("%s: partition %0d load %0d: %0d cells differ, first %s", what,
                                   p, k, errors, first));
    end
    for (int k = 0; k < set.patterns && k < captured[p].size(); k++) begin
      int unsigned errors = set.expected_capture[p][k].compare(captured[p][k], first);
      check(errors == 0, $sformatf("%s: partition %0d capture %0d: %0d cells differ, first %s",
                                   what, p, k, errors, first));
    end
    read_reg(REG_MISR + 12'(8 * p), misr[31:0]);
    read_reg(REG_MISR + 12'(8 * p) + 12'h4, misr[63:32]);
    check(misr == set.expected_misr[p], $sformatf("%s: partition %0d MISR 0x%016h, expected 0x%016h",
                                                  what, p, misr, set.expected_misr[p]));
  end
  stream_check_lockstep(set);
endtask

// A whole compare session in the strict order that must end normally
task automatic compare_case_run(wjr_tb_stream_set set, compare_case_flips_t flips,
                                int unsigned shift_div, longint limit, string what);
  words_t      packets  [$];
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] dropped;
  logic [31:0] discarded;
  read_reg(REG_ERROR, data);
  write_reg(REG_ERROR, data);
  read_reg(REG_INGRESS_DROPPED, dropped);
  read_reg(REG_EGRESS_DISCARDED, discarded);
  compare_case_program(set, shift_div, 1'b1);
  compare_case_strict(set, flips, packets);
  compare_case_start();
  compare_case_send(packets);
  stream_wait_end(limit, status);
  compare_case_check_partitions(set, dropped, discarded, what);
  compare_case_check_result(set, flips, status, 1'b1, what);
endtask
