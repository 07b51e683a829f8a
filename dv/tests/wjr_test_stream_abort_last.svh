// ============================================================================
// wjr_test_stream_abort_last.svh : Abort around the last advance of a response
// ============================================================================

localparam int unsigned LAST_PATTERNS = 4;
localparam int unsigned LAST_CHANNELS = 8;
localparam int unsigned LAST_WARMUP = 8;
localparam int unsigned LAST_LEAD = 3;
localparam int unsigned LAST_WAIT_LIMIT = 20000;

// ============================================================================
// Chain clocks
// ============================================================================
// Rising edges of every partition clock input with scan enable high. The
// models shift only while test mode is high as well, and after an abort
// test mode can fall at the edge of the last shift pulse, so such pulses
// are counted apart.
bit          last_watch = 1'b0;
int unsigned last_scan_pulses[NUM_PARTITIONS][NUM_DOMAINS];
int unsigned last_mode_low   [NUM_PARTITIONS][NUM_DOMAINS];
longint      last_port_time  [NUM_PARTITIONS];
int unsigned last_target_part = 0;
int unsigned last_target_pulses = 0;
longint      last_target_time = -1;

for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_last_ports
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always @(posedge part_clk[p][d]) begin
      if (last_watch && scan_en[p]) begin
        last_scan_pulses[p][d]++;
        if (!test_mode[p]) last_mode_low[p][d]++;
        if (d == 0) begin
          last_port_time[p] = $time;
          if (p == last_target_part && last_scan_pulses[p][d] == last_target_pulses)
            last_target_time = $time;
        end
      end
    end
  end
end

// Shift edges counted by each partition model, copied on request
event        last_sample;
int unsigned last_model_edges[NUM_PARTITIONS][NUM_DOMAINS];

for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_last_models
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always @(last_sample) last_model_edges[p][d] = g_part[p].u_part.shift_edges[d];
  end
end

task automatic last_sample_models(output int unsigned edges[NUM_PARTITIONS][NUM_DOMAINS]);
  ->last_sample;
  #1;
  edges = last_model_edges;
endtask

// ============================================================================
// Egress monitor
// ============================================================================
// Per core edge, with the values of the cycle that the edge ends. A header
// beat 0 appears at the first edge that samples a packet's first beat with
// tvalid high. It counts as offered before the abort up to the edge after
// the access edge of the CMD.ABORT write.
int unsigned last_headers = 0;
int unsigned last_late_headers = 0;
int unsigned last_whole = 0;
int unsigned last_whole_at_abort = 0;
bit          last_in_packet = 1'b0;
bit          last_offered_at_abort = 1'b0;
longint      last_abort_edge = -1;

always @(posedge core_clk) begin
  if (last_watch) begin
    longint core_period;
    bit     late;
    core_period = u_clk.core_high + u_clk.core_low;
    late        = last_abort_edge >= 0 && $time > last_abort_edge + core_period;

    if (m_tvalid && !last_in_packet) begin
      if (late) last_late_headers++;
      else last_headers++;
    end
    if (m_tvalid) last_in_packet = 1'b1;
    if (m_tvalid && m_tready && m_tlast) begin
      last_in_packet = 1'b0;
      last_whole++;
    end

    if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
        apb_paddr == REG_CMD && apb_pwdata[1] && last_abort_edge < 0) begin
      last_abort_edge       = $time;
      last_offered_at_abort = m_tvalid;
      last_whole_at_abort   = last_whole;
    end
  end
end

function automatic void last_watch_start(int unsigned part, int unsigned pulses);
  last_target_part   = part;
  last_target_pulses = pulses;
  last_target_time   = -1;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    last_port_time[p] = -1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      last_scan_pulses[p][d] = 0;
      last_mode_low[p][d]    = 0;
    end
  end
  last_headers          = 0;
  last_late_headers     = 0;
  last_whole            = 0;
  last_whole_at_abort   = 0;
  last_in_packet        = 1'b0;
  last_offered_at_abort = 1'b0;
  last_abort_edge       = -1;
  last_watch            = 1'b1;
endfunction

// ============================================================================
// Sets
// ============================================================================
// Fresh stimulus for every session, so that data left over from the
// session before cannot match the model. One chain in five is shorter.
function automatic wjr_tb_stream_set last_set(wjr_tb_random generator, logic [7:0] active,
                                              int unsigned lengths[NUM_PARTITIONS]);
  wjr_tb_stream_set set = new(NUM_PARTITIONS, LAST_PATTERNS, LAST_CHANNELS, LAST_WARMUP, active);
  int unsigned      order[4] = '{0, 1, 2, 3};

  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!active[p]) continue;
    set.chain_len[p] = lengths[p];
    for (int c = 0; c < NUM_CHAINS; c++) begin
      set.config_state[p].set_length(c, ((c * 13 + p) % 5 == 0) ?
                                     generator.range(lengths[p] / 2, lengths[p] - 1) : lengths[p]);
    end
  end
  for (int i = 3; i > 0; i--) begin
    int unsigned j = generator.range(0, i);
    int unsigned swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  for (int s = 0; s < 4; s++) set.capture_program[s] = '{1'b1, order[s], 2};
  set.draw(generator, 8, 32'h0);
  set.predict();
  return set;
endfunction

// Complete responses of a partition that received the given advances
function automatic int unsigned last_complete(int unsigned advances, int unsigned part_len,
                                              int unsigned session_len, int unsigned patterns);
  int unsigned complete;
  if (advances < part_len) return 0;
  complete = (advances - part_len) / session_len;
  return (complete > patterns) ? patterns : complete;
endfunction

// ============================================================================
// One run
// ============================================================================
// Counts of the runs of a test, by where the abort fell
typedef struct {
  int unsigned runs;
  int unsigned at_edge;
  int unsigned short_one;
  int unsigned short_more;
  int unsigned complete;
  int unsigned offered;
  int unsigned late;
  int unsigned mode_low;
} last_stats_t;

// The access edge of CMD.ABORT is placed offset core edges from the shift
// edge that advance (pattern + 1) * L + L_p - 1 of the target partition
// would have without a stall. The prediction starts LAST_LEAD advances
// earlier, inside the same load.
task automatic last_abort_run(wjr_tb_random generator, wjr_tb_stream_set set, int unsigned part,
                              int unsigned pattern, int offset, int unsigned shift_div,
                              string what, inout last_stats_t stats);
  int unsigned ratio = 2 << shift_div;
  longint      core_period = u_clk.core_high + u_clk.core_low;
  int unsigned last_advance = (pattern + 1) * set.session_len + set.chain_len[part] - 1;
  int unsigned base[NUM_PARTITIONS][NUM_DOMAINS];
  int unsigned edges[NUM_PARTITIONS][NUM_DOMAINS];
  int unsigned received;
  int unsigned complete[NUM_PARTITIONS];
  int unsigned delivered;
  int unsigned expected;
  int unsigned total_complete = 0;
  int unsigned discarded;
  logic [31:0] prior;
  logic [31:0] later;
  logic [31:0] data;
  longint      start;
  longint      predicted;
  longint      trigger;
  string       counts = "";
  string       place;

  check(set.unknown_bits == 0, $sformatf("%s: model sees %0d unknown bits", what,
                                         set.unknown_bits));
  stream_prepare(set, generator);
  set_shift_ratio(ratio);
  stream_program(set, shift_div);
  read_reg(REG_EGRESS_DISCARDED, prior);

  // Session up to the lead advance
  last_sample_models(base);
  last_watch_start(part, last_advance + 1);
  stream_start();
  stream_send_all(set);
  start = core_cycle;
  while (last_scan_pulses[part][0] < last_advance + 1 - LAST_LEAD &&
         core_cycle - start < LAST_WAIT_LIMIT) begin
    @(posedge core_clk);
    #1;
  end
  check(last_scan_pulses[part][0] >= last_advance + 1 - LAST_LEAD, $sformatf(
        "%s: partition %0d reached %0d advances, waited for %0d", what, part,
        last_scan_pulses[part][0], last_advance + 1 - LAST_LEAD));

  // Abort on the chosen core edge. The write has its setup edge one core
  // edge after the edge that it starts behind.
  trigger   = last_port_time[part];
  predicted = trigger + longint'(LAST_LEAD * ratio) * core_period;
  note($sformatf("%s: advance %0d of partition %0d at %0d ps, abort placed at %0d ps", what,
                 last_advance - LAST_LEAD, part, trigger, predicted + offset * core_period));
  while (longint'($time) < predicted + (offset - 2) * core_period) @(posedge core_clk);
  stream_abort();
  u_mon.abort_cut = last_abort_edge;
  check(last_abort_edge == predicted + offset * core_period, $sformatf(
        "%s: abort access edge at %0d ps, placed at %0d ps", what, last_abort_edge,
        predicted + offset * core_period));

  // Session end and the packets that left
  stream_check_aborted(set, 1, delivered);
  note($sformatf("%s: session ended", what));
  read_reg(REG_EGRESS_DISCARDED, later);
  discarded       = later - prior;
  last_watch      = 1'b0;
  u_mon.abort_cut = -1;
  last_sample_models(edges);

  // Advances that every partition received, the same at every clock input,
  // and the edges that each model shifted on
  received = last_scan_pulses[part][0];
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      int unsigned want = set.is_active(p) ? received : 0;
      check(last_scan_pulses[p][d] == want, $sformatf(
            "%s: partition %0d domain %0d took %0d shift pulses, partition %0d domain 0 took %0d",
            what, p, d, last_scan_pulses[p][d], part, received));
      check(edges[p][d] - base[p][d] == last_scan_pulses[p][d] - last_mode_low[p][d], $sformatf(
            "%s: partition %0d domain %0d model shifted on %0d edges, %0d pulses with scan enable high, %0d of them with test mode low",
            what, p, d, edges[p][d] - base[p][d], last_scan_pulses[p][d],
            last_mode_low[p][d]));
    end
  end
  if (last_mode_low[part][0] != 0) stats.mode_low++;

  // Complete responses, and no packet of an incomplete one
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    words_t packets[$];
    if (!set.is_active(p)) continue;
    complete[p] = last_complete(received, set.chain_len[p], set.session_len, set.patterns);
    total_complete += complete[p];
    sink_packets(p, packets);
    check(packets.size() <= complete[p], $sformatf(
          "%s: partition %0d sent %0d response packets, %0d responses complete after %0d advances",
          what, p, packets.size(), complete[p], received));
    counts = {counts, $sformatf(" %0d:%0d/%0d", p, packets.size(), complete[p])};
  end

  // Packets whole at the abort edge carry their response exactly
  begin
    int unsigned sent[NUM_PARTITIONS] = '{default: 0};
    for (int i = 0; i < last_whole_at_abort && i < u_sink.packets.size(); i++) begin
      int          first;
      int unsigned p;
      int unsigned k;
      p = u_sink.packets[i][0][10:8];
      k = sent[p];
      sent[p]++;
      if (!set.is_active(p) || k >= set.patterns) continue;
      check(words_differ(u_sink.packets[i], set.expected_packet[p][k], first) == 0 &&
            u_sink.packets[i].size() == set.expected_packet[p][k].size(), $sformatf(
            "%s: partition %0d response %0d, whole before the abort, differs from word %0d", what,
            p, k, first));
    end
  end

  // Headers on the port and the discard count
  check(last_abort_edge >= 0, $sformatf("%s: the abort write was not seen", what));
  check(last_late_headers == 0, $sformatf(
        "%s: %0d header beats 0 appeared after the edge after the abort edge", what,
        last_late_headers));
  check(delivered == last_headers + last_late_headers, $sformatf(
        "%s: %0d packets received, %0d header beats 0 appeared", what, delivered,
        last_headers + last_late_headers));
  check(total_complete >= last_headers, $sformatf(
        "%s: %0d header beats 0 appeared, %0d responses complete", what, last_headers,
        total_complete));
  expected = (total_complete >= last_headers) ? total_complete - last_headers : 0;
  check(discarded == expected, $sformatf(
        "%s: EGRESS_DISCARDED grew by %0d, expected %0d (%0d complete, %0d header beats 0 appeared, %0d advances, sent/complete per partition%s)",
        what, discarded, expected, total_complete, last_headers, received, counts));

  // Where the abort fell
  stats.runs++;
  if (last_offered_at_abort) stats.offered++;
  if (received > last_advance) begin
    stats.complete++;
    if (last_target_time == last_abort_edge) stats.at_edge++;
    if (last_target_time != predicted) stats.late++;
  end else if (received == last_advance) begin
    stats.short_one++;
  end else begin
    stats.short_more++;
  end
  if (received <= last_advance) place = $sformatf("%0d advances short", last_advance + 1 - received);
  else if (last_target_time == last_abort_edge) place = "at its shift edge";
  else place = $sformatf("%0d ps from its shift edge", last_abort_edge - last_target_time);
  $display(
      "INFO %s: %s: partitions 0x%02h, L %0d, core/%0d, target %0d/%0d (advance %0d), offset %0d: abort %s, %0d advances (%0d with test mode low), %s, sent/complete%s, EGRESS_DISCARDED +%0d",
      test_name, what, set.active, set.session_len, ratio, part, pattern, last_advance, offset,
      place, received, last_mode_low[part][0],
      last_offered_at_abort ? "packet offered" : "no packet offered", counts, discarded);

  read_reg(REG_ERROR, data);
  write_reg(REG_ERROR, data);
endtask

// ============================================================================
// Sweep
// ============================================================================
// One set of partitions and lengths, a fresh stimulus for each offset, and
// the abort swept over every core edge of the shift cycles of advances
// last - 2 to last
task automatic last_sweep(wjr_tb_random generator, logic [7:0] active,
                          int unsigned lengths[NUM_PARTITIONS], int unsigned part,
                          int unsigned pattern, int unsigned shift_div, string tag,
                          inout last_stats_t stats);
  int ratio = 2 << shift_div;
  for (int offset = -2 * ratio; offset < ratio; offset++) begin
    wjr_tb_stream_set set = last_set(generator, active, lengths);
    last_abort_run(generator, set, part, pattern, offset, shift_div,
                   $sformatf("%s offset %0d", tag, offset), stats);
  end
endtask

// ============================================================================
// Test
// ============================================================================
// Partitions 2, 6 and 7 with L_p of 8, 14 and 17 at 120 MHz around the last
// advance of response 1 of partition 6, then three drawn sets at 240, 60
// and 120 MHz. The source is valid in 80% of cycles and the sink ready in
// about 10%, so that response packets wait on the egress port.
task automatic test_stream_abort_last();
  wjr_tb_random generator = new(seed_of(32'hA1A5_0001));
  last_stats_t  stats = '{default: 0};
  int unsigned  lengths[NUM_PARTITIONS] = '{default: 0};
  int unsigned  divs[3] = '{0, 2, 1};
  logic  [31:0] data;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 600000;
  stream_clocks(4);
  u_src.seed(seed_of(32'hA1A5_0101));
  u_sink.seed(seed_of(32'hA1A5_0102));
  u_src.valid_percent  = 80;
  u_sink.ready_percent = 10;
  apply_reset(20);
  read_reg(REG_ID, data);

  // Set of the reported case
  lengths[2] = 8;
  lengths[6] = 14;
  lengths[7] = 17;
  last_sweep(generator, 8'hC4, lengths, 6, 1, 1, "fixed", stats);

  // Drawn sets
  foreach (divs[n]) begin
    logic [7:0] active = '0;
    int unsigned part;
    int unsigned count = generator.range(3, 4);
    while ($countones(active) < count) active[generator.range(0, NUM_PARTITIONS - 1)] = 1'b1;
    for (int p = 0; p < NUM_PARTITIONS; p++) lengths[p] = active[p] ? generator.range(5, 32) : 0;
    do part = generator.range(0, NUM_PARTITIONS - 1); while (!active[part]);
    last_sweep(generator, active, lengths, part, generator.range(1, 2), divs[n],
               $sformatf("drawn %0d", n), stats);
  end

  check(stats.at_edge != 0, $sformatf(
        "no abort access edge fell on the shift edge of a target's last advance (%0d runs)",
        stats.runs));
  check(stats.short_one != 0, $sformatf(
        "no abort left a target response short of its last advance only (%0d runs)",
        stats.runs));
  check(stats.offered != 0, "no abort came while a packet was offered");
  finish_test($sformatf(
              ", %0d runs: %0d with a packet offered, target complete in %0d (abort at its shift edge %0d, last advance off its predicted edge %0d), short by one advance %0d, by more %0d, last pulse with test mode low %0d, %0d shift pulses cut by an abort",
              stats.runs, stats.offered, stats.complete, stats.at_edge, stats.late,
              stats.short_one, stats.short_more, stats.mode_low, u_mon.cut_shift_pulses));
endtask
