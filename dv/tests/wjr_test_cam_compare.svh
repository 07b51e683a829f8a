// ============================================================================
// wjr_test_cam_compare.svh : Compare registers absent from the camera build
// ============================================================================

// CTRL bit 2 is reserved in the camera build: it reads zero, ignores
// writes and never refuses a start. CMP_STATUS is not in the map, so every
// access to it completes with PSLVERR (ERROR over the TAP). None of these
// sets a bit in ERROR.
task automatic test_cam_compare_regs();
  localparam logic [11:0] CMP_STATUS_BASE = 12'h680;
  localparam int unsigned CMP_STATUS_BYTES = 128;
  logic [31:0] data;
  logic [31:0] status;
  program_t    capture_program;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 200000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  clear_records();
  apply_reset(20);
  tap_forget();
  tap_go_idle();

  // CTRL over APB and through the TAP
  write_reg(REG_CTRL, 32'hFFFF_FFFF);
  read_reg(REG_CTRL, data);
  check(data == 32'h3, $sformatf("CTRL 0x%08h after writing all ones, expected 0x3", data));
  write_reg(REG_CTRL, 32'h6);
  read_reg(REG_CTRL, data);
  check(data == 32'h2, $sformatf("CTRL 0x%08h after writing 0x6, expected 0x2", data));
  tap_write(REG_CTRL, 32'h5);
  tap_read(REG_CTRL, data);
  check(data == 32'h1, $sformatf("CTRL 0x%08h through the TAP after writing 0x5", data));

  // Every CMP_STATUS word over APB, a drawn one of each partition through
  // the TAP
  for (int offset = 0; offset < CMP_STATUS_BYTES; offset += 4) begin
    read_reg(CMP_STATUS_BASE + 12'(offset), data, 1'b1);
    write_reg(CMP_STATUS_BASE + 12'(offset), generator.next(), 1'b1);
  end
  for (int p = 0; p < 8; p++) begin
    logic [11:0] address = CMP_STATUS_BASE + 12'(16 * p + 4 * generator.range(0, 3));
    tap_read(address, data, 1'b1);
    tap_write(address, generator.next(), 1'b1);
  end
  read_reg(REG_ERROR, data);
  check(data == 0, $sformatf("ERROR 0x%08h after the CMP_STATUS accesses", data));

  // An LBIST start with bit 2 written is taken
  capture_program = random_program();
  write_reg(REG_PART_ENABLE, 32'h1);
  write_reg(REG_CHAIN_LEN, 32'd16);
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(capture_program));
  write_reg(REG_PATTERN_COUNT, 32'd2);
  write_reg(REG_CTRL, 32'h5);
  write_reg(REG_CMD, CMD_START);
  read_reg(REG_STATUS, status);
  read_reg(REG_ERROR, data);
  check(status[0] && data == 0, $sformatf(
        "LBIST start with CTRL bit 2 written: STATUS 0x%08h, ERROR 0x%08h, expected busy", status,
        data));
  write_reg(REG_CMD, 32'h2);
  wait_idle(16, status);
  check(status[6:4] == 3'd3 && status[11:8] == 4'd1, $sformatf(
        "STATUS 0x%08h after the abort, expected INCOMPL with cause SW_ABORT", status));
  finish_test("");
endtask
