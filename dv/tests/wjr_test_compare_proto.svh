// ============================================================================
// wjr_test_compare_proto.svh : Protocol errors of compare sessions
// ============================================================================

// ============================================================================
// Ending of a session that a protocol error cut short
// ============================================================================
// The faulty header is packet number bad of the list. Everything behind it
// must be taken with tready high and counted as dropped, the session must
// read incomplete with cause PROTOCOL, RESULT and CMP_STATUS must read zero,
// and PROTO_INFO must hold the code, the partition and the headers before
// the error.
task automatic compare_case_check_proto(wjr_tb_stream_set set, words_t packets[$],
                                        int unsigned bad, int unsigned code, int unsigned part,
                                        bit on_header, bit compare, string what);
  logic   [31:0] data;
  longint        beats_before = compare_case_beat_base;
  longint        beats_after = 0;
  longint        start = core_cycle;
  int unsigned   stalls = 0;
  int unsigned   delivered;
  longint        taken;
  longint        first_stall = 0;
  longint        first_beat = 0;

  for (int i = 0; i < bad; i++) beats_before += packets[i].size();
  for (int i = bad; i < packets.size(); i++) beats_after += packets[i].size();
  beats_after--;

  // The faulty header is taken, then every later beat without a stall
  while (u_src.beats_sent <= beats_before && core_cycle - start < 100000) @(posedge core_clk);
  check(u_src.beats_sent > beats_before, $sformatf(
        "%s: faulty header never taken, %0d of %0d beats sent", what, u_src.beats_sent,
        beats_before));
  taken = core_cycle;
  while (!u_src.idle() && core_cycle - start < 140000) begin
    @(negedge core_clk);
    if (s_tvalid && !s_tready) begin
      if (stalls == 0) begin
        first_stall = core_cycle - taken;
        first_beat  = u_src.beats_sent - beats_before - 1;
      end
      stalls++;
    end
  end
  check(stalls == 0, $sformatf(
        "%s: tready low in %0d cycles after the faulty header, first %0d cycles after it with beat %0d behind it offered",
        what, stalls, first_stall, first_beat));

  stream_check_aborted(set, 3, delivered);
  read_reg(REG_ERROR, data);
  check(data[COMPARE_CASE_ERR_PROTOCOL], $sformatf("%s: ERROR 0x%08h without PROTOCOL", what,
                                                   data));
  read_reg(REG_PROTO_INFO, data);
  check(data[3:0] == 4'(code) && data[31:16] == 16'(bad) && data[10:8] == 3'(part),
        $sformatf("%s: PROTO_INFO 0x%08h, expected code %0d, partition %0d, %0d headers prior",
                  what, data, code, part, bad));

  // The faulty header is counted with the beats behind it or not, and a
  // count check made on beat 1 keeps that beat out
  read_reg(REG_INGRESS_DROPPED, data);
  check(data + (on_header ? 0 : 1) >= beats_after && data <= beats_after + 1, $sformatf(
        "%s: INGRESS_DROPPED %0d, expected the %0d beats behind the faulty header", what, data,
        beats_after));
  compare_case_check_clear(what);
  if (compare) begin
    check(compare_case_egress_cycles == 0, $sformatf(
          "%s: egress valid in %0d cycles of a compare session", what, compare_case_egress_cycles));
  end
  check_func_clocks_running(what);
endtask

// ============================================================================
// Test
// ============================================================================
// +CASE=<name> picks the error. Four partitions of 8 channels, W = 8 and
// L_p from 40 to 64 cells run six patterns, except where a case needs
// other sizes. The packet list of the strict order is changed at one place
// and sent whole, so the error arrives in mid-traffic. A clean compare
// session follows on the same instance.
task automatic test_compare_proto();
  localparam logic [7:0] ACTIVE = 8'hA6;
  localparam int unsigned PATTERNS = 6;
  wjr_tb_random        generator = new(seed_of(32'hC0B7_0001));
  wjr_tb_stream_set    set;
  compare_case_flips_t flips;
  words_t              packets   [$];
  logic         [63:0] words     [$];
  logic         [31:0] data;
  string               name = "beats_pattern";
  int unsigned         code;
  int unsigned         part;
  int unsigned         bad;
  int unsigned         target;
  int unsigned         others    [$];
  int unsigned         longest = 64;
  int unsigned         warmup = 8;
  bit                  compare = 1'b1;
  bit                  on_header = 1'b0;

  if (!$value$plusargs("CASE=%s", name)) name = "beats_pattern";
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 250000;
  stream_clocks(2);
  u_src.seed(seed_of(32'hC0B7_0101));
  u_sink.seed(seed_of(32'hC0B7_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 70;

  // An unload packet in a session without compare has the size of a pattern
  // packet at these sizes, so only its type is wrong
  if (name == "unload_stream") begin
    longest = 250;
    warmup  = 6;
    compare = 1'b0;
  end
  set = compare_case_set(generator, ACTIVE, PATTERNS, 8, warmup, longest,
                         compare ? (longest * 5) / 8 : longest);
  stream_prepare(set, generator);
  for (int p = 0; p < NUM_PARTITIONS; p++) if (ACTIVE[p]) others.push_back(p);
  target = others[generator.range(0, others.size() - 1)];

  apply_reset(20);
  read_reg(REG_ID, data);
  compare_case_program(set, 0, compare);
  compare_case_strict(set, flips, packets);
  part = target;

  // Index of packet k of partition p in the strict list
  begin
    int unsigned active_count = others.size();
    int unsigned rank = 0;
    foreach (others[i]) if (others[i] == target) rank = i;

    case (name)
      // Code 4: pattern 0 sized as a later pattern, pattern 3 sized as a
      // packet outside compare, an unload packet one beat long
      "beats_first": begin
        code = 4;
        bad  = rank;
        compare_case_pattern(set, flips, target, 1, words);
        words[0] = compare_case_header(COMPARE_CASE_TYPE_PATTERN, target, words.size() - 2, 1'b0,
                                       0);
        packets[bad] = words;
      end
      "beats_pattern": begin
        code = 4;
        bad  = 3 * active_count + rank;
        set.packet(target, 3, words);
        packets[bad] = words;
      end
      "beats_unload": begin
        code = 4;
        bad  = PATTERNS * active_count + rank;
        packets[bad].push_back('0);
        packets[bad][0][27:16] = packets[bad][0][27:16] + 12'd1;
      end

      // Code 8: an unload packet in a stream session, after the last
      // pattern packet of every partition
      "unload_stream": begin
        code = 8;
        bad  = PATTERNS * active_count;
        for (int k = 0; k < PATTERNS; k++) begin
          foreach (others[i]) begin
            set.packet(others[i], k, words);
            packets[k*active_count+i] = words;
          end
        end
        compare_case_unload(set, flips, target, words);
        packets[bad] = words;
        for (int i = 1; i < active_count; i++) packets.delete(bad + 1);
        check(words.size() == packets[0].size(), $sformatf(
              "unload packet of %0d words, pattern packet of %0d", words.size(),
              packets[0].size()));
      end

      // Code 9: no unload packet of the target before the end of the set, a
      // second unload packet, and an unload packet ahead of the last pattern
      "unload_missing": begin
        code = 9;
        bad  = PATTERNS * active_count + active_count - 1;
        packets.delete(PATTERNS * active_count + rank);
      end
      "unload_repeat": begin
        code = 9;
        bad  = (PATTERNS + 1) * active_count;
        packets.insert(bad, packets[PATTERNS*active_count+rank]);
      end
      "unload_early": begin
        code = 9;
        bad  = (PATTERNS - 1) * active_count;
        packets.insert(bad, packets[PATTERNS*active_count+rank]);
        packets.delete(PATTERNS * active_count + rank + 1);
      end

      // Code 10: the target's pattern 3 and 4 ahead of the others' pattern
      // 3, and its unload packet ahead of the others' last pattern
      "order_ahead": begin
        code  = 10;
        bad   = 3 * active_count + 1;
        words = packets[4*active_count+rank];
        packets.delete(4 * active_count + rank);
        packets.insert(3 * active_count, packets[3*active_count+rank]);
        packets.delete(3 * active_count + rank + 1);
        packets.insert(bad, words);
      end
      "order_unload": begin
        code  = 10;
        bad   = (PATTERNS - 1) * active_count + 1;
        words = packets[PATTERNS*active_count+rank];
        packets.delete(PATTERNS * active_count + rank);
        packets.insert((PATTERNS - 1) * active_count,
                       packets[(PATTERNS-1)*active_count+rank]);
        packets.delete((PATTERNS - 1) * active_count + rank + 1);
        packets.insert(bad, words);
      end
      default: check(1'b0, $sformatf("no protocol error case %s", name));
    endcase
  end
  on_header = code >= 9;

  compare_case_start();
  compare_case_send(packets);
  compare_case_check_proto(set, packets, bad, code, part, on_header, compare, name);

  // A clean compare session on the same instance
  begin
    wjr_tb_stream_set follow = compare_case_set(generator, ACTIVE, 4, 4, 8, 48, 32);
    compare_case_flips_t follow_flips;
    compare_case_draw_flips(generator, follow, 3, COMPARE_CASE_SPACING, follow_flips);
    stream_prepare(follow, generator);
    compare_case_run(follow, follow_flips, 0, 100000, $sformatf("%s: following session", name));
  end
  finish_test($sformatf(", case %s: code %0d on partition %0d after %0d headers", name, code,
                        part, bad));
endtask

// ============================================================================
// Packet order of the stream port in a compare session
// ============================================================================
// Three partitions of 256-cell chains at 8 channels and W = 16, where two
// pattern packets of one partition do not fit its FIFO. The first
// partition runs one pattern ahead, the furthest the order of a stream
// session allows: from the first pattern, then, after a core reset, from
// pattern 3, where its pattern 4 waits for room that only load 3 could
// free. Both must end in protocol error 10 and never hang. The same set in
// the strict order must pass.
task automatic compare_case_ahead(wjr_tb_stream_set set, int unsigned from, int unsigned lead,
                                  ref words_t packets[$]);
  compare_case_flips_t none;
  words_t              strict[$];
  int unsigned         count = $countones(set.active);
  compare_case_strict(set, none, strict);
  packets.delete();
  for (int i = 0; i < from * count; i++) packets.push_back(strict[i]);
  for (int k = from; k <= set.patterns; k++) begin
    for (int r = 0; r < count; r++) begin
      if (r == lead && k < set.patterns) packets.push_back(strict[k*count+r]);
    end
    for (int r = 0; r < count; r++) begin
      if (r != lead && k > from) packets.push_back(strict[(k-1)*count+r]);
    end
  end
  for (int i = set.patterns * count; i < strict.size(); i++) packets.push_back(strict[i]);
endtask

task automatic test_compare_order();
  localparam logic [7:0] ACTIVE = 8'h49;
  localparam int unsigned PATTERNS = 5;
  wjr_tb_random        generator = new(seed_of(32'hC0DE_2801));
  wjr_tb_stream_set    set;
  compare_case_flips_t none;
  words_t              packets   [$];
  logic         [31:0] data;
  int unsigned         lead = 0;
  int unsigned         part = 0;
  int unsigned         count = $countones(ACTIVE);
  int unsigned         rank = 0;
  longint              waited = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  stream_clocks(2);
  u_src.seed(seed_of(32'hC0DE_2802));
  u_sink.seed(seed_of(32'hC0DE_2803));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 70;
  set                  = compare_case_set(generator, ACTIVE, PATTERNS, 8, 16, 256, 256);
  lead                 = generator.range(0, count - 1);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!ACTIVE[p]) continue;
    if (rank == lead) part = p;
    rank++;
  end
  check(set.session_len == 256, $sformatf("L = %0d", set.session_len));

  // Ahead from the first pattern
  stream_prepare(set, generator);
  apply_reset(20);
  read_reg(REG_ID, data);
  compare_case_program(set, 0, 1'b1);
  compare_case_ahead(set, 0, lead, packets);
  compare_case_start();
  compare_case_send(packets);
  compare_case_check_proto(set, packets, 1, 10, part, 1'b1, 1'b1, "ahead from pattern 0");

  // Ahead from pattern 3, the header of pattern 4 waiting for room
  stream_prepare(set, generator);
  compare_case_reset();
  read_reg(REG_ID, data);
  compare_case_program(set, 0, 1'b1);
  compare_case_ahead(set, 3, lead, packets);
  compare_case_start();
  compare_case_send(packets);
  begin
    longint prior = compare_case_beat_base;
    longint start = core_cycle;
    for (int i = 0; i < 3 * count + 1; i++) prior += packets[i].size();
    while (u_src.beats_sent <= prior && core_cycle - start < 100000) begin
      @(negedge core_clk);
      if (u_src.beats_sent == prior && s_tvalid && !s_tready) waited++;
    end
  end
  compare_case_check_proto(set, packets, 3 * count + 1, 10, part, 1'b1, 1'b1,
                           "ahead from pattern 3");

  // The strict order
  stream_prepare(set, generator);
  compare_case_run(set, none, 0, 150000, "strict order");
  finish_test($sformatf(", partition %0d ahead, its pattern 4 header waited %0d cycles for room",
                        part, waited));
endtask

// ============================================================================
// Errors of the feature in each phase of a session
// ============================================================================
// Each error of a compare session (4, 9 and 10) and the unload packet of a
// stream session (8) is offered in the clock hand-over, in a load and in a
// capture window, every session after a core reset of its own. Two
// partitions of 32 cells at 2 channels, W = 4, shift at 60 MHz and
// functional clocks at 50 MHz make every phase long enough to aim at. The
// stream session uses 30 cells and W = 2, where an unload packet has the
// size of a pattern packet. +CODE=<n> runs the three phases of code n only.
task automatic test_compare_proto_phases();
  localparam logic [7:0] ACTIVE = 8'h03;
  localparam int unsigned STAGES = 3;
  localparam int unsigned KINDS = 4;
  localparam int unsigned SHIFT_DIV = 2;
  wjr_tb_random        generator = new(seed_of(32'hC0B7_0201));
  wjr_tb_stream_set    set;
  wjr_tb_stream_set    plain;
  compare_case_flips_t none;
  words_t              strict    [$];
  words_t              packets   [$];
  logic         [63:0] faulty    [$];
  logic         [63:0] words     [$];
  logic         [31:0] data;
  int unsigned         target;
  int unsigned         other;
  int unsigned         code;
  int unsigned         bad;
  string               what;
  string               landed = "";
  int unsigned         only = 0;
  int unsigned         codes[KINDS] = '{4, 8, 9, 10};

  if (!$value$plusargs("CODE=%d", only)) only = 0;
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  stream_clocks(2 << SHIFT_DIV, 20000);
  u_src.seed(seed_of(32'hC0B7_0202));
  u_sink.seed(seed_of(32'hC0B7_0203));
  u_src.valid_percent  = 100;
  u_sink.ready_percent = 100;
  set                  = compare_case_set(generator, ACTIVE, 4, 2, 4, 32, 32);
  plain                = compare_case_set(generator, ACTIVE, 2, 2, 2, 30, 30);
  target               = generator.range(0, 1);
  other                = 1 - target;
  compare_case_strict(set, none, strict);

  for (int kind = 0; kind < KINDS; kind++) begin
    if (only != 0 && codes[kind] != only) continue;
    for (int stage = 0; stage < STAGES; stage++) begin
      wjr_tb_stream_set session = (kind == 1) ? plain : set;
      bit               compare = kind != 1;
      packets.delete();

      // Packets ahead of the faulty one and the faulty one. The strict
      // list holds pattern k of partition p at 2k + p.
      case (kind)
        0: begin
          code = 4;
          if (stage == 0) begin
            compare_case_pattern(set, none, target, 1, faulty);
            faulty[0] = compare_case_header(COMPARE_CASE_TYPE_PATTERN, target, faulty.size() - 2,
                                            1'b0, 0);
          end else begin
            for (int i = 0; i < 4; i++) packets.push_back(strict[i]);
            set.packet(target, 2, faulty);
          end
        end
        1: begin
          code = 8;
          for (int k = 0; k < plain.patterns; k++) begin
            for (int p = 0; p < 2; p++) begin
              plain.packet(p, k, words);
              packets.push_back(words);
            end
          end
          compare_case_unload(plain, none, target, faulty);
          check(faulty.size() == packets[0].size(), $sformatf(
                "unload packet of %0d words, pattern packet of %0d", faulty.size(),
                packets[0].size()));
        end
        2: begin
          code = 9;
          if (stage != 0) for (int i = 0; i < 4; i++) packets.push_back(strict[i]);
          compare_case_unload(set, none, target, faulty);
        end
        default: begin
          code = 10;
          if (stage == 0) begin
            packets.push_back(strict[target]);
            faulty = strict[2+target];
          end else begin
            for (int i = 0; i < 4; i++) packets.push_back(strict[i]);
            packets.push_back(strict[4+target]);
            faulty = strict[6+target];
          end
        end
      endcase
      bad = packets.size();
      packets.push_back(faulty);
      what = $sformatf("code %0d in %s", code, (stage == 0) ? "the hand-over" :
                       (stage == 1) ? "a load" : "a capture window");

      stream_prepare(session, generator);
      compare_case_reset();
      read_reg(REG_ID, data);
      compare_case_program(session, SHIFT_DIV, compare);
      compare_case_start();
      case (stage)
        0: compare_case_send(packets);
        1: begin
          for (int i = 0; i < bad; i++) u_src.send(packets[i]);
          wait_advance(session, 1, 8, 20000);
          u_src.send(faulty);
        end
        default: begin
          for (int i = 0; i < bad; i++) u_src.send(packets[i]);
          wait_window_open(session, 0, 20000);
          u_src.send(faulty);
        end
      endcase

      // Where the faulty header was first offered, as the ports show it
      begin
        longint prior = compare_case_beat_base;
        longint start = core_cycle;
        for (int i = 0; i < bad; i++) prior += packets[i].size();
        while (!(u_src.beats_sent == prior && s_tvalid) && core_cycle - start < 20000)
          @(negedge core_clk);
        landed = {landed, $sformatf(" %0d:%s", code, (scan_en[target] && load_advances[target] != 0)
                                    ? "load" : !scan_en[target] && test_mode[target] ? "window" :
                                    "start")};
      end
      compare_case_check_proto(session, packets, bad, code, target, code >= 9, compare, what);
    end
  end
  finish_test($sformatf(", faulty headers offered at%s", landed));
endtask
