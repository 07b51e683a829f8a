// ============================================================================
// wjr_test_compare_session.svh : Good device in a compare session
// ============================================================================

// Eight partitions of unequal chains with X sources under static and
// pattern masks, 60% source valid, W = 8 and 240 MHz shift. +CHANNELS
// selects 8, 4 or 2 channels, and +LATE_UNLOAD holds the unload packets
// until window N-1 has been open for 400 core cycles. +FLIP_EXPECTED
// inverts one expected bit in one packet after the prediction, which the
// checks must then report.
task automatic test_compare_session();
  localparam int unsigned PATTERNS = 6;
  int unsigned       channels = 8;
  bit                late_unload;
  wjr_tb_random      generator;
  wjr_tb_compare_set set;
  logic       [31:0] status;
  logic       [31:0] data;
  int unsigned       best;
  int unsigned       worst;
  int unsigned       spans;
  real               mean;
  string             measured;

  if (!$value$plusargs("CHANNELS=%d", channels)) channels = 8;
  late_unload = $test$plusargs("LATE_UNLOAD");
  if ($test$plusargs("FLIP_EXPECTED")) cmp_flip_partition = 3;
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 150000;
  generator = new(seed_of(32'hC3A0_0001 + channels));
  stream_clocks(2);
  u_src.seed(seed_of(32'hC3A0_0101));
  u_sink.seed(seed_of(32'hC3A0_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 70;

  set = compare_random_set(generator, 8'hFF, PATTERNS, channels, 8);
  set.predict_compare();
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  check(set.compare.mismatches() == 0, $sformatf(
        "model: good device has %0d mismatches", set.compare.mismatches()));
  stream_prepare(set, generator);

  apply_reset(20);
  read_reg(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID reads 0x%08h", data));

  compare_run(set, generator, 0, late_unload, 120000, status);
  compare_check_end(set, status, 1'b1);
  check(u_xmon.unknown_masked != 0, "the X monitor saw no masked unknown bit");
  compare_pattern_cycles(set, 2, best, worst, mean, spans);
  measured = $sformatf(
      ", %0d channels, %0d patterns, L = %0d, %0d to %0d shift cycles per pattern (mean %.1f), %0d stalled loads",
      channels,
      PATTERNS,
      set.session_len,
      best,
      worst,
      mean,
      compare_stalled_loads(set, 2)
  );
  if (late_unload) measured = {measured, ", unload packets held"};
  finish_test(measured);
endtask
