// ============================================================================
// wjr_test_compare_abort.svh : Software abort of a compare session
// ============================================================================

// Common start: four partitions at 4 channels, W = 8, L_p from 96 to 128,
// six patterns, and corrupted expected cycles in the responses of patterns
// 0 and 1 so that some partitions have failed before the session is cut
// short
task automatic compare_case_abort_setup(wjr_tb_random generator, output wjr_tb_stream_set set,
                                        output compare_case_flips_t early);
  logic [31:0] data;
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 250000;
  stream_clocks(2);
  u_src.seed(seed_of(32'hAB0C_0101));
  u_sink.seed(seed_of(32'hAB0C_0102));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 80;
  set                  = compare_case_set(generator, 8'h5A, 6, 4, 8, 128, 96);
  stream_prepare(set, generator);
  early.delete();
  while (early.size() < 4) begin
    compare_case_flips_t draw;
    compare_case_draw_flips(generator, set, 1, COMPARE_CASE_SPACING, draw);
    if (draw.size() != 0 && draw[0].pattern <= 1) begin
      bit clash = 1'b0;
      foreach (early[i]) begin
        if (early[i].partition == draw[0].partition && early[i].pattern == draw[0].pattern)
          clash = 1'b1;
      end
      if (!clash) early.push_back(draw[0]);
    end
  end
  apply_reset(20);
  read_reg(REG_ID, data);
  compare_case_program(set, 0, 1'b1);
endtask

// After the abort: incomplete with cause SW_ABORT, RESULT and CMP_STATUS
// zero, the egress idle, and the fail log holding the records of the
// corrupted cycles of pattern 0, which were compared a whole load before
// the abort, in their order and with nothing invented
task automatic compare_case_after_abort(wjr_tb_stream_set set, compare_case_flips_t early,
                                        string what);
  compare_case_flips_t first;
  logic         [31:0] data;
  int unsigned         delivered;
  int unsigned         stored;

  stream_check_aborted(set, 1, delivered);
  read_reg(REG_ERROR, data);
  check(data[COMPARE_CASE_ERR_SW_ABORT], $sformatf("%s: ERROR 0x%08h without SW_ABORT", what,
                                                   data));
  compare_case_check_clear(what);
  check(compare_case_egress_cycles == 0, $sformatf("%s: egress valid in %0d cycles", what,
                                                   compare_case_egress_cycles));
  compare_case_check_log(early, 1'b0, what, stored);
  foreach (early[i]) if (early[i].pattern == 0) first.push_back(early[i]);
  check(stored >= first.size(), $sformatf(
        "%s: %0d records kept, but %0d corrupted cycles of pattern 0 were compared a load earlier",
        what, stored, first.size()));
  check_func_clocks_running(what);
endtask

// A clean compare session that must pass, then the figures of the test
task automatic compare_case_clean_follow(wjr_tb_random generator, string what);
  wjr_tb_stream_set    follow = compare_case_set(generator, 8'h5A, 4, 4, 8, 64, 40);
  compare_case_flips_t none;
  stream_prepare(follow, generator);
  compare_case_run(follow, none, 0, 100000, what);
endtask

// Abort in the middle of load 2
task automatic test_compare_abort_shift();
  wjr_tb_random        generator = new(seed_of(32'hAB0C_0001));
  wjr_tb_stream_set    set;
  compare_case_flips_t early;
  words_t              packets   [$];
  int unsigned         advance;
  real                 latest;

  compare_case_abort_setup(generator, set, early);
  advance = generator.range(5, set.session_len - 5);
  compare_case_strict(set, early, packets);
  compare_case_start();
  compare_case_send(packets);
  wait_advance(set, 2, advance);
  edge_log_start();
  stream_abort();
  check(abort_time >= 0, "abort write not seen");
  check_clock_return(set.active, abort_time, "abort mid-shift", latest);
  compare_case_after_abort(set, early, "abort mid-shift");
  compare_case_clean_follow(generator, "after the abort");
  finish_test($sformatf(", abort at advance %0d of load 2, clocks back after %.1f core cycles",
                        advance, latest));
endtask

// Abort in window 2, a drawn number of core cycles after scan enable fell,
// which lands in the settle cycles or in the pulse trains
task automatic test_compare_abort_capture();
  wjr_tb_random        generator = new(seed_of(32'hAB0C_0002));
  wjr_tb_stream_set    set;
  compare_case_flips_t early;
  words_t              packets   [$];
  int unsigned         delay;
  real                 latest;

  compare_case_abort_setup(generator, set, early);
  delay = generator.range(2, 10);
  compare_case_strict(set, early, packets);
  compare_case_start();
  compare_case_send(packets);
  wait_window_open(set, 2);
  repeat (delay) @(posedge core_clk);
  check(scan_en == '0, $sformatf("scan enable 0x%02h %0d core cycles into window 2", scan_en,
                                 delay));
  edge_log_start();
  stream_abort();
  check(abort_time >= 0, "abort write not seen");
  check_clock_return(set.active, abort_time, "abort in a capture window", latest);
  compare_case_after_abort(set, early, "abort in a capture window");
  compare_case_clean_follow(generator, "after the abort");
  finish_test($sformatf(
              ", abort %0d core cycles into window 2, clocks back after %.1f core cycles", delay,
              latest));
endtask
