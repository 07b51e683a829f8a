// ============================================================================
// wjr_test_stream_flow.svh : Stalls at the FIFOs and the end of a session
// ============================================================================

// Core cycles in which the first active partition has not advanced
task automatic wait_still(wjr_tb_stream_set set, int unsigned cycles, longint limit,
                          output bit seen);
  int unsigned p = 0;
  int unsigned last;
  int unsigned still = 0;
  longint      start = core_cycle;
  while (!set.is_active(p)) p++;
  last = u_mon.shift_pulses[p][0];
  seen = 1'b0;
  while (core_cycle - start < limit) begin
    @(posedge core_clk);
    if (u_mon.shift_pulses[p][0] == last && scan_en[p]) still++;
    else still = 0;
    last = u_mon.shift_pulses[p][0];
    if (still >= cycles) begin
      seen = 1'b1;
      break;
    end
  end
endtask

// One partition's ingress runs dry at the last advance of load K: its
// packet K+1 is held back until every partition has made L-1 advances of
// that load, so the last advance must wait for it and every partition
// waits with it.
task automatic test_stream_dry_last();
  localparam int unsigned K = 3;
  wjr_tb_random     generator = new(seed_of(32'hD270_0001));
  wjr_tb_stream_set set;
  logic      [31:0] status;
  int unsigned      late;
  longint           start;
  bit               held = 1'b1;

  stream_order_setup(generator, 8'hFF, 7, set);
  late = generator.range(0, NUM_PARTITIONS - 1);
  stream_start();
  for (int k = 0; k <= K + 1; k++) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (k <= K || p != late) stream_send(set, p, k);
    end
  end

  // Every partition stops one advance before the end of load K
  start = core_cycle;
  while (!(loaded[late].size() == K && load_advances[late] == set.session_len - 1) &&
         core_cycle - start < 60000) begin
    @(posedge core_clk);
  end
  check(loaded[late].size() == K && load_advances[late] == set.session_len - 1, $sformatf(
        "partition %0d never reached advance %0d of load %0d (load %0d, advance %0d)",
        late,
        set.session_len - 1,
        K,
        loaded[late].size(),
        load_advances[late]
        ));
  repeat (400) @(posedge core_clk);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (loaded[p].size() != K || load_advances[p] != set.session_len - 1) held = 1'b0;
  end
  check(held, "not every partition held at the last advance while one ingress was dry");
  note("releasing the late packet");

  stream_send(set, late, K + 1);
  for (int k = K + 2; k < set.patterns; k++) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) stream_send(set, p, k);
  end
  stream_send_end(set, set.patterns);
  stream_wait_end(120000, status);
  stream_check_complete(set, status);
  finish_test($sformatf(", partition %0d dry at the end of load %0d", late, K));
endtask

// The sink is held off until the session has stopped on full egress FIFOs
task automatic test_stream_egress_full();
  wjr_tb_random     generator = new(seed_of(32'hD270_0002));
  wjr_tb_stream_set set;
  logic      [31:0] status;
  bit               stalled;
  int unsigned      shifts;

  stream_order_setup(generator, 8'hFF, 8, set);
  u_sink.hold_off = 1'b1;
  stream_start();
  stream_send_all(set);
  wait_still(set, 600, 60000, stalled);
  check(stalled, "the session never stopped with the sink held off");
  shifts = u_mon.shift_pulses[0][0];
  check(loaded[0].size() < set.patterns, $sformatf(
        "%0d loads done with the sink held off", loaded[0].size()));
  note($sformatf("stalled after %0d loads with %0d packets waiting", loaded[0].size(),
                 u_sink.packets.size()));
  check(u_sink.packets.size() == 0, "packets left while the sink was held off");
  u_sink.hold_off = 1'b0;
  stream_wait_end(120000, status);
  stream_check_complete(set, status);
  finish_test($sformatf(", stalled after %0d shift cycles", shifts));
endtask

// Every ingress FIFO is empty when the session starts, and stays empty for
// a while, so the session must wait without advancing
task automatic test_stream_empty_start();
  wjr_tb_random     generator = new(seed_of(32'hD270_0003));
  wjr_tb_stream_set set;
  logic      [31:0] status;

  stream_order_setup(generator, 8'hFF, 5, set);
  stream_start();
  repeat (1500) @(posedge core_clk);
  read_reg(REG_STATUS, status);
  check(status[0], $sformatf("STATUS 0x%08h while waiting for the first packet", status));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    check(u_mon.shift_pulses[p][0] == 0, $sformatf(
          "partition %0d shifted %0d times without stimulus", p, u_mon.shift_pulses[p][0]));
  end
  stream_send_all(set);
  stream_wait_end(120000, status);
  stream_check_complete(set, status);
  finish_test("");
endtask

// The sink stops when the final pass starts and stays off well after the
// last advance. The session must stay busy until every response has left.
task automatic test_stream_drain_end();
  wjr_tb_random     generator = new(seed_of(32'hD270_0004));
  wjr_tb_stream_set set;
  logic      [31:0] status;
  longint           start;

  stream_order_setup(generator, 8'hFF, 5, set);
  stream_start();
  stream_send_all(set);
  start = core_cycle;
  while (loaded[0].size() < set.patterns && core_cycle - start < 60000) @(posedge core_clk);
  u_sink.hold_off = 1'b1;
  while (loaded[0].size() < set.patterns + 1 && core_cycle - start < 60000) @(posedge core_clk);
  check(loaded[0].size() == set.patterns + 1, "final pass never ended");
  repeat (3000) @(posedge core_clk);
  read_reg(REG_STATUS, status);
  check(status[0], $sformatf("STATUS 0x%08h with responses still waiting", status));
  check(u_sink.packets.size() < set.patterns * NUM_PARTITIONS, "no response was waiting");
  u_sink.hold_off = 1'b0;
  stream_wait_end(60000, status);
  stream_check_complete(set, status);
  finish_test("");
endtask
