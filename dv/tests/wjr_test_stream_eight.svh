// ============================================================================
// wjr_test_stream_eight.svh : Eight partitions streaming with backpressure
// ============================================================================

// All eight partitions with unequal chains, 60% source valid and a sink
// with random ready and long stalls. +CHANNELS and +SHIFT_DIV select the
// channel count and the shift ratio. At 240 MHz shift every pattern must
// reach 94% shift efficiency.
task automatic test_stream_eight();
  int unsigned      channels = 8;
  int unsigned      shift_div = 0;
  wjr_tb_random     generator;
  wjr_tb_stream_set set;
  logic      [31:0] status;
  logic      [31:0] data;
  string            measured;

  if (!$value$plusargs("CHANNELS=%d", channels)) channels = 8;
  if (!$value$plusargs("SHIFT_DIV=%d", shift_div)) shift_div = 0;
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 150000;
  generator = new(seed_of(32'hE16B_0001 + channels * 16 + shift_div));
  stream_clocks(2 << shift_div);
  u_src.seed(seed_of(32'hE16B_0101));
  u_sink.seed(seed_of(32'hE16B_0102));
  u_src.valid_percent   = 60;
  u_sink.ready_percent  = 85;
  u_sink.stall_permille = 2;
  u_sink.stall_min      = 20;
  u_sink.stall_max      = 200;

  set = stream_random_set(generator, 8'hFF, 10, channels, 8);
  set.predict();
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  stream_prepare(set, generator);

  apply_reset(20);
  read_reg(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID reads 0x%08h", data));

  stream_program(set, shift_div);
  stream_start();
  stream_send_all(set);
  stream_wait_end(120000, status);
  stream_check_complete(set, status);
  stream_efficiency(set, 2 << shift_div, shift_div == 0, measured);
  measured = $sformatf(", %0d channels, shift core/%0d, %0d long sink stalls%s", channels,
                       2 << shift_div, u_sink.long_stalls, measured);
  finish_test(measured);
endtask
