// ============================================================================
// wjr_test_stream_reset.svh : Resets and a stopped clock under traffic
// ============================================================================

// An APB read of STATUS and one stray ingress beat are offered in the first
// cycle after a reset ends. Both must complete within limit core cycles,
// and the beat, outside any session, is counted as dropped.
task automatic access_after_reset(int unsigned limit, string what);
  logic   [31:0] data;
  longint        start = core_cycle;
  longint        sent_before = u_src.beats_sent;
  longint        taken_cycle;
  logic   [31:0] dropped;
  logic   [63:0] beat           [$];

  beat = '{64'h0000_0000_0000_0002};
  u_src.valid_percent = 100;
  u_src.send(beat);
  read_reg(REG_STATUS, data);
  check(core_cycle - start <= limit + 3, $sformatf(
        "%s: first APB read took %0d core cycles", what, core_cycle - start));
  while (u_src.beats_sent == sent_before && core_cycle - start < 200) @(posedge core_clk);
  taken_cycle = core_cycle;
  check(u_src.beats_sent != sent_before && taken_cycle - start <= limit + 3, $sformatf(
        "%s: first ingress beat taken after %0d core cycles", what, taken_cycle - start));

  // STRAY_DATA is set on the second edge after the transfer, and a read
  // returns the register of its setup cycle
  repeat (2) @(posedge core_clk);
  read_reg(REG_ERROR, data);
  read_reg(REG_INGRESS_DROPPED, dropped);
  check(data[8], $sformatf(
        "%s: ERROR 0x%08h without STRAY_DATA, INGRESS_DROPPED %0d, beat taken %0d cycles after the reset",
        what, data, dropped, taken_cycle - start));
  write_reg(REG_ERROR, 32'h100);

  // A second stray beat well after the reset
  sent_before = u_src.beats_sent;
  u_src.send(beat);
  repeat (64) @(posedge core_clk);
  read_reg(REG_ERROR, data);
  check(u_src.beats_sent != sent_before && data[8], $sformatf(
        "%s: stray beat 64 cycles later: taken %0b, ERROR 0x%08h", what,
        u_src.beats_sent != sent_before, data));
  write_reg(REG_ERROR, 32'h100);
  u_src.valid_percent = 60;
endtask

// Core reset in the middle of load 2
task automatic test_stream_reset_core();
  wjr_tb_random     generator = new(seed_of(32'h2E5E_0001));
  wjr_tb_stream_set set;
  logic      [31:0] data;
  logic      [31:0] status;
  int unsigned      advance;
  int unsigned      closed_errors = 0;
  real              latest;
  longint           release_cycle;

  stream_order_setup(generator, 8'hFF, 6, set);
  advance = generator.range(5, 170);
  stream_start();
  stream_send_all(set);
  wait_advance(set, 2, advance);

  // Reset for 12 cycles. Counting from the first edge that samples the
  // reset low as edge 0, the stream ports are closed from edge 3 and the
  // request from edge 4.
  edge_log_start();
  @(negedge core_clk);
  core_rst_n = 1'b0;
  abort_time = $time + u_clk.core_high;
  u_src.flush();
  for (int i = 0; i < 12; i++) begin
    @(posedge core_clk);
    if ((i >= 3 && (s_tready || m_tvalid)) || (i >= 4 && sm_req)) begin
      closed_errors++;
      $display("INFO %s: reset cycle %0d: tready %b, egress tvalid %b, request %b", test_name, i,
               s_tready, m_tvalid, sm_req);
    end
  end
  @(negedge core_clk);
  core_rst_n    = 1'b1;
  release_cycle = core_cycle;
  check(closed_errors == 0, $sformatf(
        "%0d cycles in reset with tready, egress tvalid or the request high", closed_errors));
  check(scan_en == '0 && test_mode == '0, $sformatf(
        "scan enable 0x%02h, test mode 0x%02h after the reset", scan_en, test_mode));

  // The first accesses once the reset ends
  access_after_reset(16, "after the core reset");
  check_clock_return(set.active, abort_time, "core reset", latest);
  read_reg(REG_STATUS, status);
  check(status[0] == 1'b0 && status[6:4] == RESULT_NONE, $sformatf(
        "STATUS 0x%08h after the core reset, expected idle with result NONE", status));
  read_reg(REG_PART_ENABLE, data);
  check(data == 0, $sformatf("PART_ENABLE 0x%08h after the core reset", data));
  read_reg(REG_CHAIN_LEN, data);
  check(data == 0, $sformatf("CHAIN_LEN[0] 0x%08h after the core reset", data));
  check_func_clocks_running("after the core reset");

  u_sink.packets.delete();
  u_sink.current.delete();
  stream_follow_up(generator, set.active, "after the core reset");
  finish_test($sformatf(", reset at advance %0d of load 2, clocks back after %.1f core cycles",
                        advance, latest));
endtask

// Each functional-domain reset alone: first outside a session, where the
// domain keeps its clock, then in a session (shift for domains 0 and 2,
// capture window for 1 and 3), which must abort with cause FUNC_RESET.
task automatic test_stream_reset_func();
  wjr_tb_random     generator = new(seed_of(32'h2E5E_0002));
  wjr_tb_stream_set set;
  logic      [31:0] data;
  int unsigned      delivered;
  int unsigned      prior;
  real              latest;
  real              worst = 0.0;

  stream_order_setup(generator, 8'hFF, 5, set);

  for (int d = 0; d < NUM_DOMAINS; d++) begin
    // Outside a session
    prior = u_mon.total_pulses[0][d];
    @(negedge core_clk);
    func_rst_n[d] = 1'b0;
    repeat (20) @(posedge core_clk);
    check(u_mon.total_pulses[0][d] - prior >= 15, $sformatf(
          "domain %0d clock stopped during its reset outside a session", d));
    func_rst_n[d] = 1'b1;
    repeat (10) @(posedge core_clk);

    // In a session
    if (d != 0) begin
      set = stream_random_set(generator, 8'hFF, 5, 8, 8);
      set.predict();
      stream_prepare(set, generator);
      stream_program(set, 0);
    end
    stream_start();
    stream_send_all(set);
    if (d % 2 == 0) wait_advance(set, 2, generator.range(5, 170));
    else wait_window_open(set, 2);
    edge_log_start();
    @(negedge core_clk);
    func_rst_n[d] = 1'b0;
    abort_time    = $time + u_clk.core_high;
    repeat (8) @(posedge core_clk);
    @(negedge core_clk);
    func_rst_n[d] = 1'b1;
    access_after_reset(1, $sformatf("after the reset of domain %0d", d));
    check_clock_return(set.active, abort_time, $sformatf("domain %0d reset", d), latest);
    if (latest > worst) worst = latest;
    stream_check_aborted(set, 6, delivered);
    read_reg(REG_ERROR, data);
    check(data[5], $sformatf("domain %0d reset: ERROR 0x%08h without FUNC_RESET", d, data));
    write_reg(REG_ERROR, data);
    check_func_clocks_running($sformatf("after the reset of domain %0d", d));
  end
  stream_follow_up(generator, 8'hFF, "after the functional resets");
  finish_test($sformatf(", clocks back within %.1f core cycles", worst));
endtask

// A functional clock that is stopped at the clock hand-over, and one that
// stops during the final pass so that the return cannot finish
task automatic test_stream_func_clock_stop();
  wjr_tb_random     generator = new(seed_of(32'h2E5E_0003));
  wjr_tb_stream_set set;
  logic      [31:0] data;
  logic      [31:0] status;
  int unsigned      domain;
  int unsigned      delivered;

  stream_order_setup(generator, 8'hFF, 5, set);
  domain = generator.range(0, NUM_DOMAINS - 1);

  // Hand-over
  u_clk.func_run[domain] = 1'b0;
  repeat (10) @(posedge core_clk);
  stream_start();
  stream_send_all(set);
  stream_check_aborted(set, 9, delivered);
  read_reg(REG_ERROR, data);
  check(data[15], $sformatf("hand-over: ERROR 0x%08h without FUNC_CLOCK", data));
  write_reg(REG_ERROR, data);
  u_clk.func_run[domain] = 1'b1;
  repeat (100) @(posedge core_clk);
  check_func_clocks_running("after the stopped clock ran again");

  // Return
  set = stream_random_set(generator, 8'hFF, 4, 8, 8);
  set.predict();
  stream_prepare(set, generator);
  stream_program(set, 0);
  stream_start();
  stream_send_all(set);
  wait_windows(set, set.patterns);
  u_clk.func_run[domain] = 1'b0;
  stream_wait_end(20000, status);
  check(status[2] && status[6:4] == RESULT_INCOMPL && status[11:8] == 9, $sformatf(
        "return: STATUS 0x%08h, expected INCOMPL with cause FUNC_CLOCK", status));
  read_reg(REG_ERROR, data);
  check(data[15], $sformatf("return: ERROR 0x%08h without FUNC_CLOCK", data));
  write_reg(REG_ERROR, data);
  u_clk.func_run[domain] = 1'b1;
  repeat (100) @(posedge core_clk);
  check_func_clocks_running("after the stopped clock ran again");

  stream_follow_up(generator, 8'hFF, "after the stopped clock");
  finish_test($sformatf(", domain %0d stopped", domain));
endtask
