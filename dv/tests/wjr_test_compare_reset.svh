// ============================================================================
// wjr_test_compare_reset.svh : Core reset in the middle of a compare session
// ============================================================================

// Core reset in the middle of load 2 of a compare session whose partitions
// have already failed. An APB read and an ingress beat are offered in the
// first cycle after the reset. Every register, CTRL.COMPARE, RESULT,
// CMP_STATUS and the fail log must read their reset values, and the next
// compare session must report only its own mismatches.
task automatic test_compare_reset_core();
  wjr_tb_random        generator = new(seed_of(32'h2E5C_0001));
  wjr_tb_stream_set    set;
  compare_case_flips_t early;
  compare_case_flips_t later;
  words_t              packets         [$];
  logic         [31:0] data;
  logic         [31:0] status;
  int unsigned         advance;
  int unsigned         closed_errors = 0;
  real                 latest;

  compare_case_abort_setup(generator, set, early);
  advance = generator.range(5, set.session_len - 5);
  compare_case_strict(set, early, packets);
  compare_case_start();
  compare_case_send(packets);
  wait_advance(set, 2, advance);

  // Reset for 12 cycles, the stream ports closed from edge 3 and the
  // request from edge 4
  edge_log_start();
  @(negedge core_clk);
  core_rst_n = 1'b0;
  abort_time = $time + u_clk.core_high;
  u_src.flush();
  for (int i = 0; i < 12; i++) begin
    @(posedge core_clk);
    if ((i >= 3 && (s_tready || m_tvalid)) || (i >= 4 && sm_req)) closed_errors++;
  end
  @(negedge core_clk);
  core_rst_n = 1'b1;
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
  read_reg(REG_CTRL, data);
  check(data == 0, $sformatf("CTRL 0x%08h after the core reset", data));
  read_reg(REG_FAIL_COUNT, data);
  check(data == 0, $sformatf("FAIL_COUNT %0d after the core reset", data));
  read_reg(REG_FAIL_LOST, data);
  check(data == 0, $sformatf("FAIL_LOST %0d after the core reset", data));
  compare_case_check_clear("after the core reset");
  check(compare_case_egress_cycles == 0, $sformatf("egress valid in %0d cycles",
                                                   compare_case_egress_cycles));
  check_func_clocks_running("after the core reset");

  // The next session reports its own mismatches only
  set = compare_case_set(generator, 8'h5A, 4, 4, 8, 64, 40);
  compare_case_draw_flips(generator, set, 3, COMPARE_CASE_SPACING, later);
  stream_prepare(set, generator);
  compare_case_run(set, later, 0, 100000, "after the core reset");
  finish_test($sformatf(", reset at advance %0d of load 2, clocks back after %.1f core cycles",
                        advance, latest));
endtask
