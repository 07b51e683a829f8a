// ============================================================================
// wjr_test_stream_proto.svh : Protocol errors in mid-traffic
// ============================================================================

// +CODE=<n> selects the protocol error. Patterns 0 to 2 of every active
// partition are sent, and once window 1 has passed the faulty packet
// follows with the rest of the set behind it. The session must abort with
// cause PROTOCOL, drain the ingress, finish any egress packet through tlast
// and read incomplete, and a following session must pass bit for bit.
task automatic test_stream_proto();
  localparam logic [7:0] ACTIVE = 8'h6D;
  localparam int unsigned INACTIVE = 4;
  localparam int unsigned PATTERNS = 8;
  wjr_tb_random     generator = new(seed_of(32'h9207_0001));
  wjr_tb_stream_set set;
  logic      [31:0] data;
  logic      [63:0] words        [$];
  bit               lasts        [$];
  int unsigned      code = 3;
  int unsigned      target;
  int unsigned      delivered;
  int unsigned      next_pattern = 3;

  if (!$value$plusargs("CODE=%d", code)) code = 3;
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 200000;
  stream_clocks(2);
  u_src.seed(seed_of(32'h9207_0101 + code));
  u_sink.seed(seed_of(32'h9207_0102 + code));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 70;

  set                  = stream_random_set(generator, ACTIVE, PATTERNS, 8, 8);
  set.predict();
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  stream_prepare(set, generator);
  do target = generator.range(0, NUM_PARTITIONS - 1); while (!ACTIVE[target]);

  apply_reset(20);
  read_reg(REG_ID, data);
  stream_program(set, 0);
  stream_start();
  for (int k = 0; k < 3; k++) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) if (ACTIVE[p]) stream_send(set, p, k);
  end
  wait_windows(set, 1);

  // The faulty packet, in place of the target's pattern 3
  set.packet(target, 3, words);
  lasts.delete();
  foreach (words[i]) lasts.push_back(i == words.size() - 1);
  case (code)
    1: begin
      words = '{64'h0000_0000_0000_0005, 64'h0};
      lasts = '{1'b0, 1'b1};
    end
    2: words[0][10:8] = 3'(INACTIVE);
    3: words[0][63:32] = 32'd4;
    4: begin
      words[0][27:16] = words[0][27:16] + 12'd1;
      words.push_back(64'h0);
      lasts[lasts.size()-1] = 1'b0;
      lasts.push_back(1'b1);
    end
    5: lasts[0] = 1'b1;
    6: begin
      // The target's pattern 3 carries the last-pattern flag, then its
      // pattern 4 follows
      words[0][28] = 1'b1;
      u_src.send_framed(words, lasts);
      set.packet(target, 4, words);
      lasts.delete();
      foreach (words[i]) lasts.push_back(i == words.size() - 1);
    end
    7: ;
    default: check(1'b0, $sformatf("no protocol error case %0d", code));
  endcase
  if (code != 7) u_src.send_framed(words, lasts);

  // The rest of the set, which the ingress must discard
  for (int k = 3; k < PATTERNS; k++) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (ACTIVE[p] && (code == 7 || p != target || k > 4)) stream_send(set, p, k);
    end
  end
  stream_send_end(set, (code == 7) ? PATTERNS + 1 : PATTERNS);

  stream_check_aborted(set, 3, delivered);
  read_reg(REG_ERROR, data);
  check(data[0], $sformatf("ERROR 0x%08h without PROTOCOL", data));
  read_reg(REG_PROTO_INFO, data);
  check(data[3:0] == code, $sformatf("PROTO_INFO 0x%08h, expected code %0d", data, code));
  if (code >= 2 && code <= 5) begin
    check(data[10:8] == ((code == 2) ? INACTIVE : target), $sformatf(
          "PROTO_INFO 0x%08h, expected partition %0d", data, (code == 2) ? INACTIVE : target));
  end
  read_reg(REG_INGRESS_DROPPED, data);
  check(data != 0, "INGRESS_DROPPED reads zero after the rest of the set was discarded");
  check_func_clocks_running("after the protocol error");

  stream_follow_up(generator, ACTIVE, "after the protocol error");
  finish_test($sformatf(", code %0d on partition %0d, %0d response packets left", code, target,
                        delivered));
endtask
