// ============================================================================
// wjr_test_stream_modes.svh : Stream sessions at every shift ratio
// ============================================================================

// One short session at each shift ratio of +SHIFT_DIVS (a digit string,
// for example 12 for core/4 and core/8) with +CHANNELS channels, on one
// instance and one reset. Four random partitions, 60% source valid and a
// sink with random ready and long stalls, and every session checked bit
// for bit, in order and exactly once.
task automatic test_stream_modes();
  int unsigned      channels = 8;
  string            ratios = "012";
  wjr_tb_random     generator;
  wjr_tb_stream_set set;
  logic      [31:0] data;
  string            measured;
  string            figures = "";

  if (!$value$plusargs("CHANNELS=%d", channels)) channels = 8;
  if (!$value$plusargs("SHIFT_DIVS=%s", ratios)) ratios = "012";
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 60000 * ratios.len();
  generator = new(seed_of(32'h30DE_0001 + channels));
  u_src.seed(seed_of(32'h30DE_0101 + channels));
  u_sink.seed(seed_of(32'h30DE_0102 + channels));
  u_src.valid_percent   = 60;
  u_sink.ready_percent  = 85;
  u_sink.stall_permille = 2;
  u_sink.stall_min      = 20;
  u_sink.stall_max      = 200;
  set_func_clocks(2083);

  apply_reset(20);
  read_reg(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID reads 0x%08h", data));

  for (int n = 0; n < ratios.len(); n++) begin
    int unsigned      shift_div = ratios[n] - "0";
    logic        [7:0] active = '0;
    string            tag;

    check(shift_div <= 2, $sformatf("+SHIFT_DIVS digit %s", ratios.substr(n, n)));
    if (shift_div > 2) break;
    tag = $sformatf("%0d channels, shift core/%0d", channels, 2 << shift_div);
    while ($countones(active) < 4) active[generator.range(0, NUM_PARTITIONS - 1)] = 1'b1;

    set = stream_random_set(generator, active, 4, channels, generator.range(1, 12));
    set.predict();
    check(set.unknown_bits == 0, $sformatf("%s: model sees %0d unknown bits", tag,
                                           set.unknown_bits));
    stream_prepare(set, generator);
    set_shift_ratio(2 << shift_div);
    stream_run_clean(set, shift_div, 60000, measured);
    note($sformatf("%s done%s", tag, measured));
    figures = {figures, $sformatf("; %s, partitions 0x%02h", tag, active)};
  end
  finish_test(figures);
endtask
