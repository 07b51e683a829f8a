// ============================================================================
// wjr_test_compare_seq.svh : Compare and stream sessions in sequence, stalls
// ============================================================================

// First mismatch of each of four partitions placed at the edges of an
// unload: step 0 of load 2, the last step of load 1, and step 0 and the last
// step of the final pass
function automatic void compare_case_edge_flips(wjr_tb_random generator, wjr_tb_stream_set set,
                                                ref compare_case_flips_t flips);
  int unsigned rank = 0;
  flips.delete();
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    compare_case_flip_t flip;
    if (!set.is_active(p)) continue;
    flip.partition = p;
    flip.diff      = 8'(generator.range(1, (1 << set.channels) - 1));
    case (rank % 4)
      0: begin
        flip.pattern = 1;
        flip.step    = 0;
      end
      1: begin
        flip.pattern = 0;
        flip.step    = set.chain_len[p] - 1;
      end
      2: begin
        flip.pattern = set.patterns - 1;
        flip.step    = 0;
      end
      default: begin
        flip.pattern = set.patterns - 1;
        flip.step    = set.chain_len[p] - 1;
      end
    endcase
    flips.push_back(flip);
    rank++;
  end
endfunction

// A stream session without compare on the same instance, which must send
// exactly the model's responses and leave RESULT and CMP_STATUS zero
task automatic compare_case_stream_run(wjr_tb_stream_set set, string what);
  logic [31:0] status;
  logic [31:0] data;
  read_reg(REG_ERROR, data);
  write_reg(REG_ERROR, data);
  compare_case_program(set, 0, 1'b0);
  stream_start();
  stream_send_all(set);
  stream_wait_end(100000, status);
  stream_check_complete(set, status);
  compare_case_check_clear(what);
endtask

// ============================================================================
// Compare, stream and compare again
// ============================================================================
// A compare session at 2 channels that fails, a stream session at 8
// channels, and a compare session at 4 channels with other mismatches. No
// result, record or response of one session may show in the next.
task automatic test_compare_seq_modes();
  wjr_tb_random        generator = new(seed_of(32'h5E9C_0001));
  wjr_tb_stream_set    set;
  compare_case_flips_t flips;
  logic         [31:0] data;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  stream_clocks(2);
  u_src.seed(seed_of(32'h5E9C_0101));
  u_sink.seed(seed_of(32'h5E9C_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 70;
  apply_reset(20);
  read_reg(REG_ID, data);

  set = compare_case_set(generator, 8'hF0, 5, 2, 8, 96, 60);
  compare_case_edge_flips(generator, set, flips);
  stream_prepare(set, generator);
  compare_case_run(set, flips, 0, 150000, "compare at 2 channels");

  set = compare_case_set(generator, 8'h3C, 4, 8, 8, 128, 80);
  stream_prepare(set, generator);
  compare_case_stream_run(set, "stream after compare");

  set = compare_case_set(generator, 8'h0F, 5, 4, 8, 96, 60);
  compare_case_edge_flips(generator, set, flips);
  compare_case_draw_flips(generator, set, flips.size() + 6, COMPARE_CASE_SPACING, flips);
  stream_prepare(set, generator);
  compare_case_run(set, flips, 0, 150000, "compare after stream");
  finish_test($sformatf(", %0d corrupted cycles in the last session", flips.size()));
endtask

// ============================================================================
// Stalls on expected bits
// ============================================================================
// Three partitions of 249-cell chains at 8 channels and W = 16. Then the
// expected and stimulus bits of the last advance of a load, and the expected
// bits of the last cycle of an unload packet, each start a beat of their
// own. The last beat of the last pattern packet is held, so the last
// advance of load N-1, which needs no stimulus of a next pattern, waits on
// exactly those bits. Then the unload packets are held back well after the
// last pattern packet, and the last beat of the final unload packet is held
// once more. Every partition mismatches in the last step of the final pass.
task automatic compare_case_hold(wjr_tb_stream_set set, int unsigned loads, int unsigned advances,
                                 int unsigned cycles, string what);
  int unsigned moved = 0;
  for (int c = 0; c < cycles; c++) begin
    @(posedge core_clk);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (!set.is_active(p)) continue;
      if (loaded[p].size() != loads || load_advances[p] != advances || !scan_en[p]) moved++;
    end
  end
  check(moved == 0, $sformatf(
        "%s: %0d partition cycles away from advance %0d of the load after %0d loads", what, moved,
        advances, loads));
endtask

// Sends a packet without its last beat, which is returned
task automatic compare_case_split(logic [63:0] words[$], output logic [63:0] head[$],
                                  output logic [63:0] tail[$]);
  bit lasts[$];
  head = words;
  tail.delete();
  tail.push_back(head.pop_back());
  foreach (head[i]) lasts.push_back(1'b0);
  u_src.send_framed(head, lasts);
endtask

task automatic test_compare_stall();
  localparam logic [7:0] ACTIVE = 8'h92;
  localparam int unsigned PATTERNS = 4;
  localparam int unsigned LENGTH = 249;
  localparam int unsigned HOLD = 600;
  wjr_tb_random        generator = new(seed_of(32'h57A1_0001));
  wjr_tb_stream_set    set;
  compare_case_flips_t flips;
  words_t              packets   [$];
  logic         [63:0] head      [$];
  logic         [63:0] tail      [$];
  logic         [31:0] data;
  logic         [31:0] status;
  logic         [31:0] dropped;
  int unsigned         count = $countones(ACTIVE);
  int unsigned         unloads;
  longint              released;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  stream_clocks(2);
  u_src.seed(seed_of(32'h57A1_0101));
  u_sink.seed(seed_of(32'h57A1_0102));
  u_src.valid_percent = 60;
  set                 = compare_case_set(generator, ACTIVE, PATTERNS, 8, 16, LENGTH, LENGTH);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (ACTIVE[p]) flips.push_back('{p, PATTERNS - 1, LENGTH - 1, 8'(generator.range(1, 255))});
  end
  stream_prepare(set, generator);
  apply_reset(20);
  read_reg(REG_ID, data);
  read_reg(REG_INGRESS_DROPPED, dropped);
  compare_case_program(set, 0, 1'b1);
  compare_case_strict(set, flips, packets);
  unloads = PATTERNS * count;
  check(packets[unloads-1].size() == 67 && packets[unloads][0][27:16] == 32, $sformatf(
        "pattern packet of %0d words, unload packet of %0d beats", packets[unloads-1].size(),
        packets[unloads][0][27:16]));

  // Every pattern packet, the last one without its last beat
  compare_case_start();
  for (int i = 0; i < unloads - 1; i++) u_src.send(packets[i]);
  compare_case_split(packets[unloads-1], head, tail);
  wait_advance(set, PATTERNS - 1, LENGTH - 1, 100000);
  compare_case_hold(set, PATTERNS - 1, LENGTH - 1, HOLD, "last beat of the last pattern held");
  u_src.send(tail);

  // The unload packets long after, the last beat of the last one held
  wait_windows(set, PATTERNS, 20000);
  compare_case_hold(set, PATTERNS, 0, 3 * HOLD, "unload packets late");
  for (int i = unloads; i < unloads + count - 1; i++) u_src.send(packets[i]);
  compare_case_split(packets[unloads+count-1], head, tail);
  wait_advance(set, PATTERNS, LENGTH - 1, 20000);
  compare_case_hold(set, PATTERNS, LENGTH - 1, HOLD, "last beat of the last unload held");
  read_reg(REG_STATUS, status);
  check(status[0] && status[11:8] == 0, $sformatf("STATUS 0x%08h while the bits are held",
                                                   status));
  u_src.send(tail);
  u_src.send(packets[unloads+count]);
  released = core_cycle;
  stream_wait_end(20000, status);
  compare_case_check_partitions(set, dropped, 0, "stalled session");
  compare_case_check_result(set, flips, status, 1'b1, "stalled session");
  finish_test($sformatf(", session ended %0d core cycles after the last beat was released",
                        core_cycle - released));
endtask

// ============================================================================
// Fail log overflow
// ============================================================================
// A compare session with more spaced mismatches than the log holds keeps
// the first 64 in compare order and counts the rest as lost. A session in
// which four partitions mismatch in the same twelve consecutive steps loses
// records in the collector, which passes on one record per shift cycle,
// while CMP_STATUS keeps every first mismatch and count.
task automatic test_compare_overflow();
  wjr_tb_random        generator = new(seed_of(32'h0F10_0001));
  wjr_tb_stream_set    set;
  compare_case_flips_t flips;
  compare_case_flips_t kept;
  logic         [31:0] data;
  logic         [31:0] status;
  logic         [31:0] lost;
  words_t              packets   [$];
  int unsigned         stored;
  int unsigned         first;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  stream_clocks(2);
  u_src.seed(seed_of(32'h0F10_0101));
  u_src.valid_percent = 70;
  apply_reset(20);
  read_reg(REG_ID, data);

  // Log full
  set = compare_case_set(generator, 8'hFF, 4, 4, 8, 64, 48);
  compare_case_draw_flips(generator, set, 80, COMPARE_CASE_SPACING, flips);
  check(flips.size() > COMPARE_CASE_LOG_RECORDS, $sformatf("only %0d mismatches drawn",
                                                           flips.size()));
  stream_prepare(set, generator);
  compare_case_program(set, 0, 1'b1);
  compare_case_strict(set, flips, packets);
  compare_case_start();
  compare_case_send(packets);
  stream_wait_end(100000, status);
  compare_case_check_partitions(set, 0, 0, "log full");
  compare_case_check_result(set, flips, status, 1'b0, "log full");
  kept = flips;
  compare_case_sort(kept);
  while (kept.size() > COMPARE_CASE_LOG_RECORDS) void'(kept.pop_back());
  compare_case_check_log(kept, 1'b1, "log full", stored);
  read_reg(REG_FAIL_LOST, lost);
  check(lost == flips.size() - COMPARE_CASE_LOG_RECORDS, $sformatf(
        "log full: FAIL_LOST %0d, expected %0d", lost, flips.size() - COMPARE_CASE_LOG_RECORDS));

  // Collector busy
  read_reg(REG_ERROR, data);
  write_reg(REG_ERROR, data);
  set = compare_case_set(generator, 8'h55, 3, 8, 8, 64, 48);
  flips.delete();
  first = generator.range(0, 30);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!set.is_active(p)) continue;
    for (int i = first; i < first + 12; i++) flips.push_back('{p, 1, i, 8'(generator.range(1, 255))});
  end
  stream_prepare(set, generator);
  compare_case_program(set, 0, 1'b1);
  compare_case_strict(set, flips, packets);
  compare_case_start();
  compare_case_send(packets);
  stream_wait_end(100000, status);
  compare_case_check_partitions(set, 0, 0, "collector busy");
  compare_case_check_result(set, flips, status, 1'b0, "collector busy");
  read_reg(REG_FAIL_LOST, lost);
  check(lost != 0, $sformatf("collector busy: no record lost of %0d in %0d shift cycles",
                             flips.size(), 12));
  finish_test($sformatf(", %0d records lost in the collector", lost));
endtask
