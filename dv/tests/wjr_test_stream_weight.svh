// ============================================================================
// wjr_test_stream_weight.svh : Stream sessions with weights programmed
// ============================================================================

// Every seed entry is enabled and every code in use, yet the model's
// predictions without weights must hold, because compression loads are never
// weighted.
task automatic test_stream_weighted();
  wjr_tb_random            generator = new(seed_of(32'h5E16_0003));
  wjr_ref_lbist            weights = new(NUM_CHAINS);
  wjr_tb_stream_set        set;
  logic             [31:0] data;
  string                   measured;
  string                   figures = "";
  int unsigned             modes                                   [2];

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 120000;
  u_src.seed(seed_of(32'h5E16_0101));
  u_sink.seed(seed_of(32'h5E16_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 80;
  set_func_clocks(2083);
  set_shift_ratio(2);
  modes[0] = 8;
  modes[1] = generator.percent(50) ? 4 : 2;

  apply_reset(20);
  read_reg(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID reads 0x%08h", data));
  weights.weight_enable = 16'hFFFF;
  weight_draw_codes(generator, weights);
  weight_program(weights, "stream session");

  foreach (modes[n]) begin
    logic  [7:0] active = '0;
    string       tag = $sformatf("%0d channels", modes[n]);
    while ($countones(active) < 3) active[generator.range(0, NUM_PARTITIONS-1)] = 1'b1;
    set = stream_random_set(generator, active, 4, modes[n], generator.range(1, 12));
    set.predict();
    check(set.unknown_bits == 0, $sformatf("%s: model sees %0d unknown bits", tag, set.unknown_bits
          ));
    stream_prepare(set, generator);
    stream_run_clean(set, 0, 60000, measured);
    figures = {figures, $sformatf("; %s, partitions 0x%02h", tag, active)};
  end
  finish_test(figures);
endtask
