// ============================================================================
// wjr_test_compare_regs.svh : CTRL.COMPARE, its start check and CMP_STATUS
// ============================================================================

localparam logic [11:0] COMPARE_CASE_FIRST_UNMAPPED = 12'h700;

task automatic compare_case_access(bit write, logic [11:0] address, logic [31:0] data,
                                   bit expect_error, string what, output logic [31:0] read_data);
  logic slave_error;
  u_apb.transfer(write, address, data, 4'hF, read_data, slave_error);
  if (u_apb.hung) finish_test("");
  check(slave_error == expect_error, $sformatf("%s: %s of 0x%03h gave PSLVERR %0b, expected %0b",
                                               what, write ? "write" : "read", address,
                                               slave_error, expect_error));
endtask

task automatic compare_case_expect(logic [11:0] address, logic [31:0] expected, string what);
  logic [31:0] data;
  compare_case_access(1'b0, address, 32'h0, 1'b0, what, data);
  check(data == expected, $sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, address,
                                    data, expected));
endtask

// ERROR holds exactly the given bits, which are then cleared
task automatic compare_case_error(logic [31:0] expected, string what);
  logic [31:0] data;
  read_reg(REG_ERROR, data);
  check(data == expected, $sformatf("%s: ERROR 0x%08h, expected 0x%08h", what, data, expected));
  write_reg(REG_ERROR, data);
endtask

// A start that must be refused with ERROR.CONFIG, before any request,
// clock hand-over or change of STATUS
task automatic compare_case_refused(logic [31:0] ctrl, string what);
  logic [31:0] prior;
  logic [31:0] after;
  int unsigned seen = 0;
  write_reg(REG_CTRL, ctrl);
  read_reg(REG_STATUS, prior);
  write_reg(REG_CMD, CMD_START);
  repeat (200) begin
    @(posedge core_clk);
    if (sm_req || test_mode != '0) seen++;
  end
  check(seen == 0, $sformatf("%s: request or test mode high in %0d cycles after the start", what,
                             seen));
  read_reg(REG_STATUS, after);
  check(after == prior, $sformatf("%s: STATUS 0x%08h after the refused start, 0x%08h before",
                                   what, after, prior));
  compare_case_error(32'h1 << COMPARE_CASE_ERR_CONFIG, what);
endtask

// Writes to CTRL and CMP_STATUS during a session: CTRL is locked and keeps
// its value, CMP_STATUS is read-only and reads zero
task automatic compare_case_locked(logic [31:0] ctrl, string what);
  logic [31:0] data;
  compare_case_access(1'b1, REG_CTRL, ctrl ^ 32'h4, 1'b1, what, data);
  compare_case_expect(REG_CTRL, ctrl, $sformatf("%s, COMPARE toggled", what));
  compare_case_access(1'b1, REG_CTRL, ctrl, 1'b1, what, data);
  compare_case_expect(REG_CTRL, ctrl, what);
  compare_case_error(32'h1 << COMPARE_CASE_ERR_LOCKED_WRITE, what);
  for (int w = 0; w < COMPARE_CASE_STATUS_WORDS; w++) begin
    compare_case_access(1'b1, COMPARE_CASE_STATUS_BASE + 12'(4 * w), 32'hFFFF_FFFF, 1'b1, what,
                        data);
  end
  compare_case_error(32'h0, $sformatf("%s, CMP_STATUS written", what));
  compare_case_check_clear(what);
endtask

task automatic test_compare_regs();
  wjr_tb_random     generator = new(seed_of(32'h4E95_0001));
  wjr_tb_stream_set set;
  logic      [31:0] data;
  logic      [31:0] status;
  logic      [31:0] dropped;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 200000;
  stream_clocks(2);
  apply_reset(20);
  read_reg(REG_ID, data);

  // Reset values, the map and read-only CMP_STATUS
  compare_case_expect(REG_CTRL, 32'h0, "after reset");
  compare_case_check_clear("after reset");
  compare_case_access(1'b0, COMPARE_CASE_FIRST_UNMAPPED, 32'h0, 1'b1, "past CMP_STATUS", data);
  for (int p = 0; p < COMPARE_CASE_MAP_PARTITIONS; p++) begin
    compare_case_access(1'b1, COMPARE_CASE_STATUS_BASE + 12'(16 * p + 4 * generator.range(0, 3)),
                        generator.next(), 1'b1, "CMP_STATUS written", data);
  end
  compare_case_check_clear("after writes to CMP_STATUS");
  compare_case_error(32'h0, "after writes to CMP_STATUS");

  // CTRL bit 2 is stored, the bits above it are reserved
  write_reg(REG_CTRL, 32'hFFFF_FFFF);
  compare_case_expect(REG_CTRL, 32'h7, "CTRL all ones");
  write_reg(REG_CTRL, COMPARE_CASE_CTRL_COMPARE);
  compare_case_expect(REG_CTRL, COMPARE_CASE_CTRL_COMPARE, "CTRL compare");

  // COMPARE outside stream mode refuses a valid start, which the same
  // configuration without it takes
  set = compare_case_set(generator, 8'h21, 4, 8, 8, 32, 24);
  stream_prepare(set, generator);
  compare_case_program(set, 0, 1'b1);
  write_reg(REG_PATTERN_COUNT, 32'd4);
  compare_case_refused(32'h5, "LBIST with COMPARE");
  compare_case_refused(32'h7, "tester mode with COMPARE");
  write_reg(REG_CTRL, 32'h1);
  write_reg(REG_CMD, CMD_START);
  read_reg(REG_STATUS, status);
  check(status[0], $sformatf("LBIST without COMPARE: STATUS 0x%08h, expected busy", status));
  stream_abort();
  wait_idle(16, status);
  check(status[6:4] == RESULT_INCOMPL, $sformatf("LBIST abort: STATUS 0x%08h", status));
  compare_case_error(32'h1 << COMPARE_CASE_ERR_SW_ABORT, "LBIST abort");
  compare_case_check_clear("after the LBIST abort");

  // Locked in a compare session that waits for stimulus, and in a stream
  // session
  read_reg(REG_INGRESS_DROPPED, dropped);
  write_reg(REG_CTRL, COMPARE_CASE_CTRL_COMPARE);
  compare_case_start();
  repeat (300) @(posedge core_clk);
  read_reg(REG_STATUS, status);
  check(status[0], $sformatf("compare session: STATUS 0x%08h, expected busy", status));
  compare_case_locked(COMPARE_CASE_CTRL_COMPARE, "compare session");
  stream_abort();
  wait_idle(16, status);
  check(status[6:4] == RESULT_INCOMPL && status[11:8] == 1, $sformatf(
        "compare abort: STATUS 0x%08h", status));
  compare_case_error(32'h1 << COMPARE_CASE_ERR_SW_ABORT, "compare abort");
  compare_case_check_clear("after the compare abort");

  write_reg(REG_CTRL, COMPARE_CASE_CTRL_STREAM);
  compare_case_start();
  repeat (300) @(posedge core_clk);
  compare_case_locked(COMPARE_CASE_CTRL_STREAM, "stream session");
  stream_abort();
  wait_idle(16, status);
  compare_case_error(32'h1 << COMPARE_CASE_ERR_SW_ABORT, "stream abort");
  compare_case_check_clear("after the stream abort");

  // CTRL takes writes again, and the compare session it selects passes
  write_reg(REG_CTRL, COMPARE_CASE_CTRL_STREAM);
  compare_case_expect(REG_CTRL, COMPARE_CASE_CTRL_STREAM, "CTRL after the sessions");
  read_reg(REG_INGRESS_DROPPED, data);
  check(data == dropped, $sformatf("INGRESS_DROPPED %0d, %0d before the sessions", data, dropped));
  begin
    compare_case_flips_t flips;
    compare_case_draw_flips(generator, set, 2, COMPARE_CASE_SPACING, flips);
    stream_prepare(set, generator);
    compare_case_run(set, flips, 0, 60000, "compare session after the locked writes");
  end
  finish_test("");
endtask
