// ============================================================================
// wjr_test_stream_abort.svh : Software abort and discarded responses
// ============================================================================

// Writes CMD.ABORT and returns once the write has completed
task automatic stream_abort();
  abort_time = -1;
  write_reg(REG_CMD, CMD_ABORT);
endtask

// Abort in the middle of load 2, then a following session
task automatic test_stream_abort_shift();
  wjr_tb_random     generator = new(seed_of(32'hAB07_0001));
  wjr_tb_stream_set set;
  int unsigned      delivered;
  int unsigned      advance;
  real              latest;

  stream_order_setup(generator, 8'hFF, 6, set);
  advance = generator.range(5, 170);
  stream_start();
  stream_send_all(set);
  wait_advance(set, 2, advance);
  edge_log_start();
  stream_abort();
  check(abort_time >= 0, "abort write not seen");
  check_clock_return(set.active, abort_time, "abort mid-shift", latest);
  stream_check_aborted(set, 1, delivered);
  check_func_clocks_running("after the abort");
  stream_follow_up(generator, set.active, "after the abort");
  finish_test($sformatf(", abort at advance %0d of load 2, clocks back after %.1f core cycles",
                        advance, latest));
endtask

// Abort inside the capture pulse train of one domain. The aborted slot gives
// four pulses from a 50 MHz clock while the other domains run at 100 MHz.
// The abort is written on the first pulse of the train, so its take request
// still finds the train running after the two functional cycles of the
// synchronizer. A double pulse cannot be cut from its first pulse, because
// the take would have to arrive within one functional cycle.
task automatic test_stream_abort_pulse();
  localparam int unsigned FAST_PERIOD = 10000;
  localparam int unsigned SLOW_PERIOD = 20000;
  localparam int unsigned PROGRAMMED_PULSES = 4;
  localparam int unsigned TOLERANCE = 2;

  wjr_tb_random     generator = new(seed_of(32'hAB07_0002));
  wjr_tb_stream_set set;
  logic      [31:0] data;
  int unsigned      delivered;
  int unsigned      slot;
  int unsigned      domain;
  int               pulses_seen;
  int               train_pulses;
  longint           edges            [$];
  longint           gap;
  real              latest;
  longint           start;

  // Set with one slow four-pulse slot
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 150000;
  u_src.seed(seed_of(32'h0DE5_0101));
  u_sink.seed(seed_of(32'h0DE5_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 80;
  set                  = stream_random_set(generator, 8'hFF, 6, 8, 8);
  slot                 = generator.range(0, 3);
  domain               = set.capture_program[slot].domain;
  set.capture_program[slot].pulses = PROGRAMMED_PULSES;
  set.predict();
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));

  stream_clocks(2, FAST_PERIOD);
  u_clk.set_func(domain, SLOW_PERIOD, 211 + 263 * domain);
  u_mon.func_high[domain] = (SLOW_PERIOD + 1) / 2;
  u_mon.func_low[domain]  = SLOW_PERIOD / 2;

  stream_prepare(set, generator);
  apply_reset(20);
  read_reg(REG_ID, data);
  stream_program(set, 0);

  // Abort on the first pulse of the train
  stream_start();
  stream_send_all(set);
  wait_window_open(set, 2);
  edge_log_start();
  start = core_cycle;
  while (u_mon.current[0][domain] == 0 && core_cycle - start < 4000) @(posedge core_clk);
  check(u_mon.current[0][domain] == 1, $sformatf(
        "domain %0d: %0d capture pulses seen when the abort was due", domain,
        u_mon.current[0][domain]));
  stream_abort();
  pulses_seen = u_mon.current[0][domain];
  check_clock_return(set.active, abort_time, "abort in a pulse train", latest);

  // Pulses of the train ahead of the return edge
  edges        = edge_times[0][domain];
  train_pulses = edges.size() - 1;
  while (train_pulses > 0 && edges[train_pulses] - edges[train_pulses-1] <= SLOW_PERIOD + TOLERANCE
         && edges[train_pulses] - edges[train_pulses-1] + TOLERANCE >= SLOW_PERIOD) begin
    train_pulses--;
  end
  check(train_pulses >= pulses_seen && train_pulses <= PROGRAMMED_PULSES, $sformatf(
        "domain %0d: %0d pulses before the clock returned, %0d seen at the abort, %0d programmed",
        domain,
        train_pulses,
        pulses_seen,
        PROGRAMMED_PULSES
        ));
  for (int i = 1; i < train_pulses; i++) begin
    check(edges[i] - edges[i-1] <= SLOW_PERIOD + TOLERANCE, $sformatf(
          "domain %0d: pulse %0d of the train came %0d ps after the one before", domain, i,
          edges[i] - edges[i-1]));
  end

  // At least one period without a pulse between the train and the return
  if (train_pulses > 0) begin
    gap = edges[train_pulses] - edges[train_pulses-1];
    check(gap + TOLERANCE >= 2 * SLOW_PERIOD, $sformatf(
          "domain %0d: clock back %0d ps after the last pulse of the train", domain, gap));
  end
  $display("INFO %s: domain %0d gave %0d of %0d pulses before its clock returned", test_name,
           domain, train_pulses, PROGRAMMED_PULSES);

  stream_check_aborted(set, 1, delivered);
  check_func_clocks_running("after the abort");
  stream_follow_up(generator, set.active, "after the abort");
  finish_test($sformatf(
              ", abort in slot %0d (domain %0d) after %0d pulse, %0d of %0d pulses given, clocks back after %.1f core cycles",
              slot, domain, pulses_seen, train_pulses, PROGRAMMED_PULSES, latest));
endtask

// Responses waiting in the egress FIFOs when an abort comes are discarded
// and counted. The first session holds the sink off and aborts in window
// 2, so the responses of patterns 0 and 1 are discarded, except a packet
// whose header was already offered. The second
// aborts in window 3 with a random sink, so the responses of patterns 0 to
// 2 either leave whole or are counted.
task automatic test_stream_abort_discard();
  wjr_tb_random     generator = new(seed_of(32'hAB07_0003));
  wjr_tb_stream_set set;
  int unsigned      delivered;
  int unsigned      active_count;
  logic      [31:0] prior;
  logic      [31:0] later;

  stream_order_setup(generator, 8'hFF, 6, set);
  active_count = $countones(set.active);

  u_sink.hold_off = 1'b1;
  read_reg(REG_EGRESS_DISCARDED, prior);
  stream_start();
  stream_send_all(set);
  wait_window_open(set, 2);
  stream_abort();

  // An egress header already offered cannot be withdrawn, so at most that
  // one packet leaves once the sink is ready again
  repeat (2000) @(posedge core_clk);
  u_sink.hold_off = 1'b0;
  stream_check_aborted(set, 1, delivered);
  repeat (500) @(posedge core_clk);
  check(u_sink.packets.size() <= 1, $sformatf(
        "%0d packets of the aborted session left after the clear", u_sink.packets.size()));
  read_reg(REG_EGRESS_DISCARDED, later);
  check(u_sink.packets.size() + later - prior == 2 * active_count, $sformatf(
        "EGRESS_DISCARDED grew by %0d and %0d packets left with the sink held, expected %0d in all",
        later - prior, u_sink.packets.size(), 2 * active_count));

  read_reg(REG_ERROR, prior);
  write_reg(REG_ERROR, prior);
  set = stream_random_set(generator, 8'hFF, 6, 8, 8);
  set.predict();
  stream_prepare(set, generator);
  stream_program(set, 0);
  read_reg(REG_EGRESS_DISCARDED, prior);
  u_sink.ready_percent = 30;
  stream_start();
  stream_send_all(set);
  wait_window_open(set, 3);
  stream_abort();
  stream_check_aborted(set, 1, delivered);
  read_reg(REG_EGRESS_DISCARDED, later);
  check(delivered + (later - prior) == 3 * active_count, $sformatf(
        "%0d responses left and %0d discarded, expected %0d in all", delivered, later - prior,
        3 * active_count));
  u_sink.ready_percent = 80;
  stream_follow_up(generator, set.active, "after the aborts");
  finish_test($sformatf(", second session: %0d responses left, %0d discarded", delivered,
                        later - prior));
endtask
