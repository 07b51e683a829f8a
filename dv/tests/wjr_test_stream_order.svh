// ============================================================================
// wjr_test_stream_order.svh : Reordered packets and the mask queue
// ============================================================================

// Common start of the order tests: a set, reset and configuration
task automatic stream_order_setup(wjr_tb_random generator, logic [7:0] active,
                                  int unsigned patterns, output wjr_tb_stream_set set,
                                  input int unsigned func_period = 2083);
  logic [31:0] data;
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 150000;
  stream_clocks(2, func_period);
  u_src.seed(seed_of(32'h0DE5_0101));
  u_sink.seed(seed_of(32'h0DE5_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 80;
  set                  = stream_random_set(generator, active, patterns, 8, 8);
  set.predict();
  check(set.unknown_bits == 0, $sformatf("model sees %0d unknown bits", set.unknown_bits));
  stream_prepare(set, generator);
  apply_reset(20);
  read_reg(REG_ID, data);
  stream_program(set, 0);
endtask

// One group of partitions runs a whole pattern ahead of the others, which
// is the furthest the packet order allows: A0 A1 B0 A2 B1 ... A(N-1) B(N-2)
// B(N-1), where A and B are the two groups.
task automatic test_stream_reorder();
  wjr_tb_random     generator = new(seed_of(32'h0DE5_0001));
  wjr_tb_stream_set set;
  logic      [ 7:0] ahead;
  logic      [31:0] status;

  stream_order_setup(generator, 8'hFF, 8, set);
  ahead = 8'(generator.next());
  if (ahead == 8'h00 || ahead == 8'hFF) ahead = 8'h0F;
  note($sformatf("partitions 0x%02h run ahead", ahead));

  stream_start();
  for (int k = 0; k <= set.patterns; k++) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (ahead[p] && k < set.patterns) stream_send(set, p, k);
    end
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (!ahead[p] && k >= 1) stream_send(set, p, k - 1);
    end
  end
  stream_send_end(set, set.patterns);
  stream_wait_end(120000, status);
  stream_check_complete(set, status);
  finish_test($sformatf(", partitions 0x%02h ahead", ahead));
endtask

// Partitions 0 and 1 hold patterns 0 and 1. Once load 1 runs, the DMA sends
// P0 pattern 2, P0 pattern 3 and only then P1 pattern 2, so P0 holds the
// masks of patterns 0 to 3 while load 1 waits for P1.
task automatic test_stream_mask_queue();
  wjr_tb_random     generator = new(seed_of(32'h0DE5_0002));
  wjr_tb_stream_set set;
  logic      [31:0] status;

  stream_order_setup(generator, 8'h03, 7, set);
  stream_start();
  for (int k = 0; k < 2; k++) begin
    stream_send(set, 0, k);
    stream_send(set, 1, k);
  end
  wait_windows(set, 1);
  note("load 1 running");
  stream_send(set, 0, 2);
  stream_send(set, 0, 3);
  stream_send(set, 1, 2);
  stream_send(set, 1, 3);
  for (int k = 4; k < set.patterns; k++) begin
    stream_send(set, 0, k);
    stream_send(set, 1, k);
  end
  stream_send_end(set, set.patterns);
  stream_wait_end(120000, status);
  stream_check_complete(set, status);
  finish_test("");
endtask
