// ============================================================================
// wjr_test_compare_eff.svh : Shift efficiency of compare sessions
// ============================================================================

// Eight partitions of 256-cell chains, 60% source valid and four domains
// of two pulses at 480 MHz. +CHANNELS and +SHIFT_DIV select the case. At 4
// channels and 240 MHz every pattern must reach 94%, with W = 8, which
// gives the same 35 beats per packet as W = 16 and leaves the window time
// for the capture. At 8 channels W = 16, as in the predicted figures. At
// 240 MHz the DMA limits the session, and the mean must lie within three
// points of the predicted 56.5%, so a sequencer that loses shift cycles of
// its own while the DMA is the limit still fails. At 120 MHz no load may
// stall on stimulus. +WARMUP sets another W.
task automatic test_compare_eff();
  localparam int unsigned PATTERNS = 6;
  localparam real PREDICTED_C8 = 56.5;
  int unsigned       channels = 4;
  int unsigned       shift_div = 0;
  int unsigned       ratio;
  int unsigned       warmup;
  wjr_tb_random      generator;
  wjr_tb_compare_set set;
  logic       [31:0] status;
  int unsigned       best;
  int unsigned       worst;
  int unsigned       spans;
  int unsigned       stalled;
  real               mean;
  real               mean_efficiency;
  string             measured;

  if (!$value$plusargs("CHANNELS=%d", channels)) channels = 4;
  if (!$value$plusargs("SHIFT_DIV=%d", shift_div)) shift_div = 0;
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 150000;
  if (!$value$plusargs("WARMUP=%d", warmup)) warmup = (channels == 8) ? 16 : 8;
  ratio     = 2 << shift_div;
  generator = new(seed_of(32'hC3EF_0001 + channels * 16 + shift_div));
  stream_clocks(ratio);
  u_src.seed(seed_of(32'hC3EF_0101));
  u_sink.seed(seed_of(32'hC3EF_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 70;

  set = compare_random_set(generator, 8'hFF, PATTERNS, channels, warmup, 1'b1);
  set.predict_compare();
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  check(set.compare.mismatches() == 0, $sformatf(
        "model: good device has %0d mismatches", set.compare.mismatches()));
  stream_prepare(set, generator);

  apply_reset(20);
  compare_run(set, generator, shift_div, 1'b0, 120000, status);
  compare_check_end(set, status, 1'b1);

  compare_pattern_cycles(set, ratio, best, worst, mean, spans);
  stalled = compare_stalled_loads(set, ratio);
  check(spans == PATTERNS - 1, $sformatf("%0d load starts measured", spans + 1));
  mean_efficiency = (spans == 0) ? 0.0 : 100.0 * set.session_len / mean;
  measured = $sformatf(
      ", %0d channels, W = %0d, shift core/%0d, L = %0d: %0d to %0d shift cycles per pattern (mean %.1f), efficiency worst %.1f%% mean %.1f%%, %0d of %0d loads stalled",
      channels,
      warmup,
      ratio,
      set.session_len,
      best,
      worst,
      mean,
      (worst == 0) ? 0.0 : 100.0 * set.session_len / worst,
      mean_efficiency,
      stalled,
      cmp_load_first.size()
  );

  if (channels == 4 && shift_div == 0) begin
    check(100 * set.session_len >= 94 * worst, $sformatf(
          "worst pattern %0d shift cycles for L = %0d, below 94%%", worst, set.session_len));
    measured = {measured, " (target 94%)"};
  end
  if (channels == 8 && shift_div == 0) begin
    check(mean_efficiency >= 53.5 && mean_efficiency <= 59.5, $sformatf(
          "mean efficiency %.1f%% outside 53.5%% to 59.5%%", mean_efficiency));
    measured = {measured, $sformatf(" (predicted %.1f%%)", PREDICTED_C8)};
  end
  if (shift_div == 1) begin
    check(stalled == 0 && cmp_load_first.size() == PATTERNS + 1, $sformatf(
          "%0d of %0d loads stalled on stimulus", stalled, cmp_load_first.size()));
  end
  finish_test(measured);
endtask
