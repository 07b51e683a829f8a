// ============================================================================
// wjr_test_stream_egress_last.svh : Egress full at the last advance of a load
// ============================================================================

// One partition at 8 channels with the sink held off, for every even chain
// length from 160 to 176, so that the egress FIFO fills at a different
// advance of a load in each session, around the last advance of load 6.
// Each session must stop, then complete bit for bit once the sink runs
// again.
task automatic test_stream_egress_last();
  localparam int unsigned PATTERNS = 8;
  wjr_tb_random     generator = new(seed_of(32'hD270_0005));
  wjr_tb_stream_set set;
  logic      [31:0] status;
  logic      [31:0] data;
  logic      [ 7:0] active = '0;
  int unsigned      part;
  int unsigned      at_last = 0;
  string            stops = "";

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 400000;
  stream_clocks(2);
  u_src.seed(seed_of(32'hD270_0105));
  u_sink.seed(seed_of(32'hD270_0106));
  u_src.valid_percent  = 100;
  u_sink.ready_percent = 100;
  part                 = generator.range(0, NUM_PARTITIONS - 1);
  active[part]         = 1'b1;
  apply_reset(20);
  read_reg(REG_ID, data);

  for (int unsigned length = 160; length <= 176; length += 2) begin
    bit stalled;
    set = new(NUM_PARTITIONS, PATTERNS, 8, 8, active);
    set.chain_len[part] = length;
    for (int c = 0; c < NUM_CHAINS; c++) set.config_state[part].set_length(c, length);
    for (int s = 0; s < 4; s++) set.capture_program[s] = '{1'b1, s, 2};
    set.draw(generator, 8, 32'h0);
    set.predict();
    check(set.unknown_bits == 0, $sformatf("L = %0d: model sees %0d unknown bits", length,
                                           set.unknown_bits));
    stream_prepare(set, generator);
    stream_program(set, 0);

    u_sink.hold_off = 1'b1;
    stream_start();
    stream_send_all(set);
    wait_still(set, 600, 20000, stalled);
    check(stalled, $sformatf("L = %0d: the session never stopped with the sink held off",
                             length));
    if (stalled && load_advances[part] == length - 1) at_last++;
    stops = {stops, $sformatf(" %0d:%0d/%0d", length, loaded[part].size(), load_advances[part])};
    u_sink.hold_off = 1'b0;
    stream_wait_end(120000, status);
    stream_check_complete(set, status);
  end
  finish_test($sformatf(", %0d of 9 sessions stopped at the last advance (L:load/advance)%s",
                        at_last, stops));
endtask
