// ============================================================================
// wjr_test_cam_trst.svh : TRST at power-up with TCK stopped
// ============================================================================

// TRST is low from power-up and TCK never toggles while TMS and TDI wander.
// On odd seeds TRST is released before the core reset ends, on even seeds
// long after. No register may change and no session may start, whatever the
// TAP's random initial state held. Once TCK runs the TAP is in
// Test-Logic-Reset with IDCODE selected and an empty access segment.
task automatic test_cam_trst_powerup();
  localparam int unsigned QUIET_CYCLES = 3000;
  reg_field_t                    rw_list                    [$];
  logic        [           31:0] data;
  logic        [STATUS_BITS-1:0] status;
  access_t                       access;
  scan_t                         tap_out;
  bit                            trst_first = seed % 2 == 1;
  int unsigned                   test_mode_rises = 0;
  int unsigned                   request_rises = 0;
  int unsigned                   tdo_enabled = 0;
  bit                            watching = 1'b1;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 100000;
  u_tap.tck_run = 1'b0;
  set_func_clocks(2083);
  set_shift_ratio(2);

  // Outputs that must stay quiet, and TMS and TDI wandering without TCK
  fork
    while (watching) begin
      @(posedge core_clk);
      if (core_rst_n && test_mode != 0) test_mode_rises++;
      if (core_rst_n && sm_req) request_rises++;
      if (tdo_en || tdo) tdo_enabled++;
    end
    while (watching) begin
      #(generator.range(3000, 90000));
      if (watching) begin
        u_tap.o_tms = generator.percent(50);
        u_tap.o_tdi = generator.percent(50);
      end
    end
  join_none

  // Power-up: core and functional resets with TRST, TCK stopped
  core_rst_n = 1'b0;
  func_rst_n = '0;
  repeat (20) @(posedge core_clk);
  u_mon.enable = 1'b1;
  u_mon.clear_results();
  if (trst_first) u_tap.o_trst_n = 1'b1;
  repeat (4) @(posedge core_clk);
  @(negedge core_clk);
  core_rst_n = 1'b1;
  func_rst_n = '1;
  if (!trst_first) begin
    repeat (500) @(posedge core_clk);
    u_tap.o_trst_n = 1'b1;
  end
  repeat (QUIET_CYCLES) @(posedge core_clk);
  watching = 1'b0;

  check(test_mode_rises == 0, $sformatf("o_test_mode high in %0d core cycles", test_mode_rises));
  check(request_rises == 0, $sformatf("o_sm_req high in %0d core cycles", request_rises));
  check(tdo_enabled == 0, $sformatf(
        "o_tdo or o_tdo_en high in %0d core cycles without TCK", tdo_enabled));
  read_reg(REG_STATUS, data);
  check(data == 0, $sformatf("STATUS 0x%08h", data));
  read_reg(REG_ERROR, data);
  check(data == 0, $sformatf("ERROR 0x%08h", data));
  read_reg(REG_EVENT, data);
  check(data == 0, $sformatf("EVENT 0x%08h", data));
  rw_registers(rw_list);
  foreach (rw_list[i]) begin
    read_reg(rw_list[i].address, data);
    check(data == 0, $sformatf("0x%03h reads 0x%08h, reset value is zero", rw_list[i].address, data
          ));
  end

  // TCK starts with TMS high. The first DR scan reads IDCODE and the access
  // segment shows no access.
  u_tap.o_tms   = 1'b1;
  u_tap.tck_run = 1'b1;
  tap_steps(3, 1'b1);
  tap_forget();
  tap_go_idle();
  tap_dr(32, '0, tap_out);
  check(tap_out[31:0] == IDCODE_VALUE, $sformatf(
        "first DR scan shifted out 0x%08h, expected IDCODE", tap_out[31:0]));
  network_open();
  network_scan(1'b1, 1'b1, '0, status, access);
  check(access == 0, $sformatf("access segment 0x%012h after the TAP reset", access));
  check(status[ST_CORE_READY] && !status[ST_BUSY] && !status[ST_START_READY] && !status[ST_STARTED],
        $sformatf("status segment 0x%02h", status));
  tap_write(REG_PATTERN_COUNT, 32'h0000_1234);
  read_reg(REG_PATTERN_COUNT, data);
  check(data == 32'h0000_1234, $sformatf("PATTERN_COUNT 0x%08h after a TAP write", data));
  if (trst_first) finish_test(", TRST released before the core reset");
  else finish_test(", TRST released after the core reset");
endtask
