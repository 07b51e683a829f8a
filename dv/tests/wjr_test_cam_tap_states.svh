// ============================================================================
// wjr_test_cam_tap_states.svh : Paused, empty and reset TAP scans
// ============================================================================

// Bypass scan of 41 bits, which must return zero and then the pattern
task automatic check_bypass(logic [3:0] instruction, string how);
  scan_t pattern = scan_t'({generator.next(), generator.next()});
  scan_t tap_out;
  tap_dr(41, pattern, tap_out);
  check(tap_out[0] == 1'b0 && tap_out[40:1] == pattern[39:0], $sformatf(
        "%s instruction 0x%h: bypass shifted out 0x%011h for 0x%010h",
        how,
        instruction,
        tap_out[40:0],
        pattern[39:0]
        ));
endtask

task automatic check_idcode(string how);
  scan_t tap_out;
  tap_dr(32, scan_t'(generator.next()), tap_out);
  check(tap_out[31:0] == IDCODE_VALUE, $sformatf(
        "%s IDCODE scan 0x%08h, expected 0x%08h", how, tap_out[31:0], IDCODE_VALUE));
endtask

// Captures the access segment without a request and checks the result of
// the last access
task automatic check_last_access(logic [11:0] address, logic [31:0] rdata, string how);
  logic [STATUS_BITS-1:0] status;
  access_t                result;
  network_open();
  network_scan(1'b1, 1'b1, '0, status, result);
  check(result[2:0] == 0 && result[35:4] == rdata && result[47:36] == address, $sformatf(
        "%s: access segment captured 0x%012h, expected ADDR 0x%03h and RDATA 0x%08h",
        how,
        result,
        address,
        rdata
        ));
endtask

task automatic test_cam_tap_states();
  reg_field_t                    rw_list        [$];
  reg_field_t                    picked         [$];
  logic        [           31:0] value          [$];
  logic        [           31:0] data;
  logic        [           31:0] unpaused;
  logic        [           31:0] apb_data;
  logic        [           31:0] expected_build;
  logic        [STATUS_BITS-1:0] status;
  access_t                       result;
  int unsigned                   written;

  set_func_clocks(2083);
  set_shift_ratio(2);
  clear_records();
  apply_reset(20);
  tap_forget();
  u_tap.pause_seed(generator.next());
  u_tap.pause_longest = 6;

  // ==========================================================================
  // Paused IDCODE and BYPASS scans
  // ==========================================================================
  // A pause before every bit and after the last one, then random pauses
  u_tap.pause_percent = 100;
  tap_go_idle();
  check_idcode("fully paused, after reset,");
  tap_select(IR_BYPASS);
  check_bypass(IR_BYPASS, "fully paused");
  tap_select(IR_IDCODE);
  check_idcode("fully paused");

  u_tap.pause_percent = 20;
  u_tap.pause_longest = 12;
  for (int n = 0; n < 6; n++) begin
    logic [3:0] code = 4'(generator.next());
    if (code == IR_NETWORK) code = IR_BYPASS;
    tap_select(code);
    if (code == IR_IDCODE) check_idcode("paused");
    else check_bypass(code, "paused");
  end

  // ==========================================================================
  // Paused register accesses
  // ==========================================================================
  tap_wait_status(ST_CORE_READY, 1'b1, 20, status);
  expected_build = 32'h8000_0000 | (32'(MAX_CHAIN_LEN) << 20) | (32'(NUM_CHAINS) << 8)
                   | 32'(NUM_PARTITIONS);
  tap_read(REG_ID, data);
  check(data == ID_VALUE, $sformatf("paused read of ID 0x%08h", data));
  tap_read(REG_BUILD, data);
  check(data == expected_build, $sformatf(
        "paused read of BUILD 0x%08h, expected 0x%08h", data, expected_build));
  tap_write(REG_ID, generator.next(), 1'b1);

  // Writes and reads with random pauses, then each register read again
  // without pauses and over APB
  rw_registers(rw_list);
  pick_registers(rw_list, 10, picked);
  foreach (picked[i]) begin
    logic [31:0] word = generator.next();
    // CTRL stays out of tester mode
    if (picked[i].address == REG_CTRL) word[1:0] = 2'd1;
    value.push_back(word);
    u_tap.pause_percent = generator.percent(50) ? 20 : 0;
    tap_write(picked[i].address, word);
  end
  foreach (picked[i]) begin
    logic [31:0] expected = value[i] & picked[i].bits;
    u_tap.pause_percent = 20;
    tap_read(picked[i].address, data);
    u_tap.pause_percent = 0;
    tap_read(picked[i].address, unpaused);
    read_reg(picked[i].address, apb_data);
    check(data == expected && unpaused == expected && apb_data == expected, $sformatf(
          "0x%03h reads 0x%08h paused, 0x%08h unpaused and 0x%08h over APB, expected 0x%08h",
          picked[i].address,
          data,
          unpaused,
          apb_data,
          expected
          ));
  end

  // ==========================================================================
  // Zero-bit DR scans
  // ==========================================================================
  // The last access is a write, so its captured RDATA is zero. A request
  // made by an empty scan would be a read (WRITE captures ERROR, which is
  // clear) and would leave the register value in RDATA.
  written = 0;
  foreach (picked[i]) if ((value[i] & picked[i].bits) != 0) written = i;
  u_tap.pause_percent = 0;
  tap_write(picked[written].address, value[written]);
  tap_go_idle();
  u_tap.scan_dr_empty();
  u_tap.pause_percent = 100;
  u_tap.scan_dr_empty();
  u_tap.pause_percent = 0;
  check_last_access(picked[written].address, 32'h0, "after empty scans with both SIBs open");

  // Every SIB setting survives an empty scan
  for (int setting = 0; setting < 4; setting++) begin
    bit next_status = setting[0];
    bit next_access = setting[1];
    network_scan(next_status, next_access, '0, status, result);
    u_tap.pause_percent = generator.percent(50) ? 100 : 0;
    u_tap.scan_dr_empty();
    u_tap.pause_percent = 0;
    network_scan(next_status, next_access, '0, status, result);
  end
  check_last_access(picked[written].address, 32'h0, "after empty scans in every SIB setting");

  // Empty scans under IDCODE and BYPASS, then every register unchanged
  tap_select(IR_IDCODE);
  u_tap.scan_dr_empty();
  tap_select(IR_BYPASS);
  u_tap.scan_dr_empty();
  check_bypass(IR_BYPASS, "after an empty scan,");
  foreach (picked[i]) begin
    logic [31:0] expected = value[i] & picked[i].bits;
    read_reg(picked[i].address, apb_data);
    check(apb_data == expected, $sformatf(
          "0x%03h reads 0x%08h after empty scans, expected 0x%08h",
          picked[i].address,
          apb_data,
          expected
          ));
  end

  // ==========================================================================
  // Test-Logic-Reset from Select-IR-Scan
  // ==========================================================================
  // Before each reset the network is selected with both SIBs open and the
  // access segment holds a read of ID, which the reset must clear.
  for (int round = 0; round < 2; round++) begin
    u_tap.pause_percent = round == 0 ? 0 : 20;
    tap_read(REG_ID, data);
    check(data == ID_VALUE, $sformatf("read of ID 0x%08h before the reset", data));
    u_tap.reset_from_select_ir();
    tap_forget();
    tap_go_idle();
    check_idcode("after the reset from Select-IR-Scan,");

    // Two-bit chain with both SIBs closed, then ADDR and RDATA cleared
    tap_select(IR_NETWORK);
    network_scan(1'b0, 1'b0, '0, status, result);
    check_last_access(12'h000, 32'h0, "after the reset from Select-IR-Scan");
  end

  // The registers are outside the TAP reset
  foreach (picked[i]) begin
    logic [31:0] expected = value[i] & picked[i].bits;
    read_reg(picked[i].address, apb_data);
    check(apb_data == expected, $sformatf(
          "0x%03h reads 0x%08h after the TAP reset, expected 0x%08h",
          picked[i].address,
          apb_data,
          expected
          ));
  end

  check(u_tap.pauses_dr != 0 && u_tap.pauses_ir != 0 && u_tap.empty_scans != 0, $sformatf(
        "scans paused %0d times in DR and %0d in IR, %0d empty scans",
        u_tap.pauses_dr,
        u_tap.pauses_ir,
        u_tap.empty_scans
        ));
  finish_test($sformatf(", %0d DR and %0d IR pauses, %0d empty scans", u_tap.pauses_dr,
                        u_tap.pauses_ir, u_tap.empty_scans));
endtask
