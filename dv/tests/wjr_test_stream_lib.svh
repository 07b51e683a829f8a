// ============================================================================
// wjr_test_stream_lib.svh : Steps shared by the stream-mode tests
// ============================================================================

// ============================================================================
// Pattern sets
// ============================================================================
// A set of every partition in active, with L_p drawn from 180 to 256 so that
// the longest is 256 and the shortest 180, and shorter chains inside each
// partition. One statically masked group of each partition holds X sources.
function automatic wjr_tb_stream_set stream_random_set(wjr_tb_random generator,
                                                       logic [7:0] active, int unsigned patterns,
                                                       int unsigned channels,
                                                       int unsigned warmup);
  wjr_tb_stream_set set = new(NUM_PARTITIONS, patterns, channels, warmup, active);
  int unsigned      first = 0;
  int unsigned      longest;
  int unsigned      shortest;
  int unsigned      order[4] = '{0, 1, 2, 3};

  while (!active[first]) first++;
  longest  = first;
  shortest = first;
  for (int p = first + 1; p < NUM_PARTITIONS; p++) begin
    if (active[p]) begin
      shortest = p;
      break;
    end
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!active[p]) continue;
    if (p == longest) set.chain_len[p] = 256;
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
    begin
      int unsigned group = generator.range(0, 31);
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
  return set;
endfunction

function automatic int unsigned channel_mode(int unsigned channels);
  case (channels)
    2:       return 0;
    4:       return 1;
    default: return 2;
  endcase
endfunction

// ============================================================================
// Session steps
// ============================================================================
// Partition models take the chains and X sources of the set, with unknown
// power-up content
task automatic stream_prepare(wjr_tb_stream_set set, wjr_tb_random generator);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!set.is_active(p)) continue;
    part_state[p].copy_from(set.config_state[p]);
    part_state[p].scramble(generator);
  end
  x_plan = set;
endtask

task automatic stream_program(wjr_tb_stream_set set, int unsigned shift_div);
  write_reg(REG_CTRL, 32'd2);
  write_reg(REG_PART_ENABLE, 32'(set.active));
  write_reg(REG_SHIFT_CFG, (32'(set.warmup) << 16) | (32'(channel_mode(set.channels)) << 4) |
                               32'(shift_div));
  write_reg(REG_WINDOW_CFG, (32'd0 << 8) | (32'd1 << 4) | 32'd1);
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(set.capture_program));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    write_reg(REG_CHAIN_LEN + 12'(4 * p), set.is_active(p) ? set.chain_len[p] : 32'd0);
    write_reg(REG_STATIC_MASK + 12'(4 * p), set.static_mask[p]);
  end
  write_reg(REG_RUN_WATCHDOG, 32'd0);
endtask

// Packets in the plain order: pattern by pattern, partition by partition
task automatic stream_send_all(wjr_tb_stream_set set, int unsigned first_pattern = 0);
  for (int k = first_pattern; k < set.patterns; k++) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (set.is_active(p)) stream_send(set, p, k);
    end
  end
  stream_send_end(set, set.patterns);
endtask

task automatic stream_send(wjr_tb_stream_set set, int unsigned p, int unsigned k);
  logic [63:0] words[$];
  set.packet(p, k, words);
  u_src.send(words);
endtask

task automatic stream_send_end(wjr_tb_stream_set set, int unsigned count);
  logic [63:0] words[$];
  set.end_packet(count, words);
  u_src.send(words);
endtask

task automatic stream_start();
  clear_records();
  u_sink.packets.delete();
  u_sink.current.delete();
  write_reg(REG_CMD, CMD_START);
endtask

// Polls STATUS until BUSY falls, failing the test after limit core cycles
task automatic stream_wait_end(longint limit, output logic [31:0] status);
  longint start = core_cycle;
  forever begin
    read_reg(REG_STATUS, status);
    if (!status[0]) break;
    if (core_cycle - start > limit) begin
      check(1'b0, $sformatf("session still busy after %0d core cycles: STATUS 0x%08h", limit,
                            status));
      break;
    end
    repeat (32) @(posedge core_clk);
  end
endtask

// Waits until the first active partition has completed n windows
task automatic wait_windows(wjr_tb_stream_set set, int unsigned n, longint limit = 200000);
  int unsigned p = 0;
  longint      start = core_cycle;
  while (!set.is_active(p)) p++;
  while (captured[p].size() < n && core_cycle - start < limit) @(posedge core_clk);
  check(captured[p].size() >= n, $sformatf("window %0d never reached", n));
endtask

// ============================================================================
// Scoreboards
// ============================================================================
// Response packets of partition p in their order of arrival
function automatic void sink_packets(int unsigned p, ref words_t packets[$]);
  packets.delete();
  foreach (u_sink.packets[i]) begin
    if (u_sink.packets[i].size() != 0 && u_sink.packets[i][0][10:8] == p)
      packets.push_back(u_sink.packets[i]);
  end
endfunction

function automatic int unsigned words_differ(words_t got, words_t expected, output int first);
  int unsigned differ = 0;
  first = -1;
  foreach (expected[i]) begin
    if (i >= got.size() || got[i] !== expected[i]) begin
      differ++;
      if (first < 0) first = i;
    end
  end
  return differ;
endfunction

// Every load, capture, response and signature of a complete session
task automatic stream_check_complete(wjr_tb_stream_set set, logic [31:0] status);
  logic [31:0] data;

  check(status[2] && status[6:4] == RESULT_COMPLETE && status[11:8] == 0, $sformatf(
        "STATUS 0x%08h, expected done with result COMPLETE", status));
  read_reg(REG_ERROR, data);
  check(data == 0, $sformatf("ERROR 0x%08h", data));
  read_reg(REG_INGRESS_DROPPED, data);
  check(data == 0, $sformatf("INGRESS_DROPPED %0d", data));
  read_reg(REG_EGRESS_DISCARDED, data);
  check(data == 0, $sformatf("EGRESS_DISCARDED %0d", data));
  check(u_src.idle(), "DMA source still holds beats");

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
    stream_check_partition(set, p);
  end
  stream_check_lockstep(set);
endtask

task automatic stream_check_partition(wjr_tb_stream_set set, int unsigned p);
  words_t      packets[$];
  logic [63:0] misr;
  string       first;

  // Loads and captures, cell by cell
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

  // Responses in order, each exactly once
  sink_packets(p, packets);
  check(packets.size() == set.patterns, $sformatf(
        "partition %0d: %0d response packets, expected %0d", p, packets.size(), set.patterns));
  for (int k = 0; k < set.patterns && k < packets.size(); k++) begin
    int          first_word;
    int unsigned differ = words_differ(packets[k], set.expected_packet[p][k], first_word);
    check(packets[k].size() == set.expected_packet[p][k].size() && differ == 0, $sformatf(
          "partition %0d response %0d: %0d words (expected %0d), %0d differ, first word %0d: 0x%016h, expected 0x%016h",
          p,
          k,
          packets[k].size(),
          set.expected_packet[p][k].size(),
          differ,
          first_word,
          (first_word < 0 || first_word >= packets[k].size()) ? 64'h0 : packets[k][first_word],
          (first_word < 0) ? 64'h0 : set.expected_packet[p][k][first_word]
          ));
  end

  // Signature
  read_reg(REG_MISR + 12'(8 * p), misr[31:0]);
  read_reg(REG_MISR + 12'(8 * p) + 12'h4, misr[63:32]);
  check(misr == set.expected_misr[p], $sformatf(
        "partition %0d MISR 0x%016h, expected 0x%016h", p, misr, set.expected_misr[p]));
endtask

// Every active partition shifted the same number of times in every domain
task automatic stream_check_lockstep(wjr_tb_stream_set set);
  int reference = -1;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!set.is_active(p)) continue;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (reference < 0) reference = u_mon.shift_pulses[p][d];
      check(u_mon.shift_pulses[p][d] == reference, $sformatf(
            "partition %0d domain %0d: %0d shift pulses, partition of reference %0d",
            p,
            d,
            u_mon.shift_pulses[p][d],
            reference
            ));
    end
  end
endtask

// Shift cycles from the first advance of one load to the first advance of
// the next, for every pattern. With require set, a pattern below 94% fails.
task automatic stream_efficiency(wjr_tb_stream_set set, int unsigned shift_ratio, bit require,
                                 output string measured);
  int unsigned p = 0;
  int unsigned shift_period = (u_clk.core_high + u_clk.core_low) * shift_ratio;
  int unsigned worst = 0;
  int unsigned best = '1;
  int unsigned total = 0;
  int unsigned spans = 0;
  logic [31:0] stats;

  while (!set.is_active(p)) p++;
  for (int k = 0; k + 1 < u_mon.first_shift_edge[p].size() && k + 1 < set.patterns; k++) begin
    longint      delta = u_mon.first_shift_edge[p][k+1] - u_mon.first_shift_edge[p][k];
    int unsigned cycles = int'((delta + shift_period / 2) / shift_period);
    total += cycles;
    spans++;
    if (cycles > worst) worst = cycles;
    if (cycles < best) best = cycles;
    if (require && 100 * set.session_len < 94 * cycles) begin
      check(1'b0, $sformatf(
            "pattern %0d: %0d shift cycles for L = %0d, efficiency %.1f%% is below 94%%",
            k,
            cycles,
            set.session_len,
            100.0 * set.session_len / cycles
            ));
    end
  end
  check(spans == set.patterns - 1, $sformatf("%0d load starts measured", spans + 1));
  read_reg(REG_CAPTURE_STATS, stats);
  measured = "";
  if (spans != 0) begin
    measured = $sformatf(
        ", L = %0d: %0d to %0d shift cycles per pattern (mean %.1f), worst efficiency %.1f%% (target 94%%), CAPTURE_STATS %0d",
        set.session_len,
        best,
        worst,
        real'(total) / spans,
        100.0 * set.session_len / worst,
        stats
    );
  end
endtask

// Whole scoreboard of a session that must pass, returning its figures
task automatic stream_run_clean(wjr_tb_stream_set set, int unsigned shift_div, longint limit,
                                output string measured);
  logic [31:0] status;
  stream_program(set, shift_div);
  stream_start();
  stream_send_all(set);
  stream_wait_end(limit, status);
  stream_check_complete(set, status);
  stream_efficiency(set, 2 << shift_div, 1'b0, measured);
endtask

// ============================================================================
// Ending of a session that was cut short
// ============================================================================
// An aborted session reads incomplete with its cause, its remaining ingress
// beats are taken, and every response packet that left is whole: a header
// of this session and its payload length, with each word either the
// expected one or zero. Returns the packets that left per partition.
task automatic stream_check_aborted(wjr_tb_stream_set set, int unsigned cause,
                                    output int unsigned delivered);
  logic [31:0] status;
  longint      start = core_cycle;

  stream_wait_end(20000, status);
  check(status[2] && status[6:4] == RESULT_INCOMPL && status[11:8] == cause, $sformatf(
        "STATUS 0x%08h, expected done, result INCOMPL, cause %0d", status, cause));
  check(scan_en == '0, $sformatf("scan enable 0x%02h after the abort", scan_en));
  check(test_mode == '0, $sformatf("test mode 0x%02h after the abort", test_mode));

  // The DMA never hangs, the rest of the set is discarded
  while (!u_src.idle() && core_cycle - start < 40000) @(posedge core_clk);
  check(u_src.idle(), $sformatf("DMA source still holds %0d beats", u_src.pending.size()));

  delivered = 0;
  check(u_sink.current.size() == 0, $sformatf(
        "egress packet of %0d beats left without tlast", u_sink.current.size()));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    words_t packets[$];
    sink_packets(p, packets);
    check(set.is_active(p) || packets.size() == 0, $sformatf(
          "%0d response packets from inactive partition %0d", packets.size(), p));
    if (!set.is_active(p)) continue;
    check(packets.size() <= set.patterns, $sformatf(
          "partition %0d: %0d response packets", p, packets.size()));
    for (int k = 0; k < packets.size() && k < set.patterns; k++) begin
      int unsigned bad = 0;
      check(packets[k].size() == set.expected_packet[p][k].size(), $sformatf(
            "partition %0d response %0d after abort: %0d words, expected %0d",
            p,
            k,
            packets[k].size(),
            set.expected_packet[p][k].size()
            ));
      for (int i = 0; i < packets[k].size() && i < set.expected_packet[p][k].size(); i++) begin
        if (i < 2 && packets[k][i] !== set.expected_packet[p][k][i]) bad++;
        if (i >= 2 && packets[k][i] !== set.expected_packet[p][k][i] && packets[k][i] !== '0)
          bad++;
      end
      check(bad == 0, $sformatf(
            "partition %0d response %0d after abort: %0d words neither expected nor zero",
            p,
            k,
            bad
            ));
    end
    delivered += packets.size();
  end
endtask

// A second session on the same instance that must pass bit for bit
task automatic stream_follow_up(wjr_tb_random generator, logic [7:0] active, string tag);
  wjr_tb_stream_set set;
  logic      [31:0] status;
  logic      [31:0] data;

  read_reg(REG_ERROR, data);
  write_reg(REG_ERROR, data);
  set = stream_random_set(generator, active, 4, 8, 8);
  set.predict();
  check(set.unknown_bits == 0, $sformatf("%s: model sees %0d unknown bits", tag,
                                         set.unknown_bits));
  stream_prepare(set, generator);
  stream_program(set, 0);
  read_reg(REG_INGRESS_DROPPED, data);
  stream_start();
  stream_send_all(set);
  stream_wait_end(100000, status);
  check(status[2] && status[6:4] == RESULT_COMPLETE, $sformatf(
        "%s: following session STATUS 0x%08h", tag, status));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (set.is_active(p)) stream_check_partition(set, p);
  end
  stream_check_lockstep(set);
  read_reg(REG_ERROR, data);
  check(data == 0, $sformatf("%s: following session ERROR 0x%08h", tag, data));
endtask

// Functional clocks of 480 MHz and the monitor widths to match
task automatic stream_clocks(int unsigned shift_ratio, int unsigned func_period = 2083);
  set_func_clocks(func_period);
  set_shift_ratio(shift_ratio);
endtask

// ============================================================================
// Clock return
// ============================================================================
function automatic void edge_log_start();
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) edge_times[p][d].delete();
  end
  edge_log = 1'b1;
endfunction

// Logs partition clock edges for 200 core cycles after event_time and finds,
// for every clock of an active partition, the first rising edge from which
// every later edge is one functional period apart. That edge must come
// within 64 core cycles of the event, and scan enable must be low by then.
// Returns the latest one in core cycles.
task automatic check_clock_return(logic [7:0] active, longint event_time, string what,
                                  output real latest);
  int unsigned core_period = u_clk.core_high + u_clk.core_low;
  latest = 0.0;
  while ($time < event_time + 64 * core_period) @(posedge core_clk);
  check(scan_en == '0, $sformatf("%s: scan enable 0x%02h 64 core cycles after the event", what,
                                 scan_en));
  while ($time < event_time + 200 * core_period) @(posedge core_clk);
  edge_log = 1'b0;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!active[p]) continue;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      longint period = u_clk.func_high[d] + u_clk.func_low[d];
      int     i = edge_times[p][d].size() - 1;
      real    back;
      if (edge_times[p][d].size() < 4) begin
        check(1'b0, $sformatf("%s: partition %0d domain %0d clock not running after the event",
                              what, p, d));
        continue;
      end
      while (i > 0 && edge_times[p][d][i] - edge_times[p][d][i-1] <= period + 2 &&
             edge_times[p][d][i] - edge_times[p][d][i-1] + 2 >= period) begin
        i--;
      end
      back = real'(edge_times[p][d][i] - event_time) / core_period;
      check(back <= 64.0, $sformatf(
            "%s: partition %0d domain %0d functional clock back %.1f core cycles after the event",
            what,
            p,
            d,
            back
            ));
      if (back > latest) latest = back;
    end
  end
endtask

// Every partition clock runs at its functional rate
task automatic check_func_clocks_running(string what);
  int unsigned prior[NUM_PARTITIONS][NUM_DOMAINS];
  int unsigned core_period = u_clk.core_high + u_clk.core_low;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) prior[p][d] = u_mon.total_pulses[p][d];
  end
  repeat (200) @(posedge core_clk);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      int unsigned expected = 200 * core_period / (u_clk.func_high[d] + u_clk.func_low[d]);
      int unsigned seen = u_mon.total_pulses[p][d] - prior[p][d];
      check(seen + 2 >= expected && seen <= expected + 2, $sformatf(
            "%s: partition %0d domain %0d gave %0d pulses in 200 core cycles, expected %0d",
            what,
            p,
            d,
            seen,
            expected
            ));
    end
  end
endtask

// Waits until the first active partition has made n advances of load k
task automatic wait_advance(wjr_tb_stream_set set, int unsigned k, int unsigned n,
                            longint limit = 60000);
  int unsigned p = 0;
  longint      start = core_cycle;
  while (!set.is_active(p)) p++;
  while (!(loaded[p].size() == k && load_advances[p] >= n) && core_cycle - start < limit)
    @(posedge core_clk);
  check(loaded[p].size() == k && load_advances[p] >= n, $sformatf(
        "advance %0d of load %0d never reached (load %0d, advance %0d)",
        n,
        k,
        loaded[p].size(),
        load_advances[p]
        ));
endtask

// Waits until window k of the first active partition has opened
task automatic wait_window_open(wjr_tb_stream_set set, int unsigned k, longint limit = 60000);
  int unsigned p = 0;
  longint      start = core_cycle;
  while (!set.is_active(p)) p++;
  while (loaded[p].size() < k + 1 && core_cycle - start < limit) @(posedge core_clk);
  check(loaded[p].size() >= k + 1, $sformatf("window %0d never opened", k));
endtask
