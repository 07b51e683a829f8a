// ============================================================================
// wjr_test_cam_regs.svh : Register access through the TAP
// ============================================================================

// Register, the bits that read back, and whether a session locks it
typedef struct {
  logic [11:0] address;
  logic [31:0] bits;
  bit          locked;
} reg_field_t;

function automatic void rw_registers(ref reg_field_t list[$]);
  list.delete();
  list.push_back('{12'h008, 32'h0000_0003, 1'b1});
  list.push_back('{12'h01C, 32'h0003_FFFF, 1'b0});
  list.push_back('{12'h020, 32'(2 ** NUM_PARTITIONS - 1), 1'b1});
  list.push_back('{12'h024, 32'h003F_0733, 1'b1});
  list.push_back('{12'h028, 32'h0000_3F77, 1'b1});
  list.push_back('{12'h02C, 32'h1F1F_1F1F, 1'b1});
  list.push_back('{12'h030, 32'hFFFF_FFFF, 1'b1});
  list.push_back('{12'h034, 32'hFFFF_FFFF, 1'b1});
  list.push_back('{12'h038, 32'hFFFF_FFFF, 1'b1});
  list.push_back('{12'h03C, 32'hFFFF_FFFF, 1'b1});
  list.push_back('{12'h040, 32'hFFFF_FFFF, 1'b1});
  list.push_back('{12'h060, 32'h0000_001F, 1'b1});
  list.push_back('{12'h068, 32'h0000_003F, 1'b0});
  list.push_back('{12'h070, 32'hFFFF_FFFF, 1'b1});
  list.push_back('{12'h074, 32'h0000_FFFF, 1'b1});
  list.push_back('{12'h0C0, 32'h7777_7777, 1'b1});
  list.push_back('{12'h0C4, 32'h7777_7777, 1'b1});
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    list.push_back('{REG_CHAIN_LEN + 12'(4 * p), 32'h0000_01FF, 1'b1});
    list.push_back('{REG_STATIC_MASK + 12'(4 * p), 32'hFFFF_FFFF, 1'b1});
    list.push_back('{REG_GOLDEN + 12'(8 * p), 32'hFFFF_FFFF, 1'b1});
    list.push_back('{REG_GOLDEN + 12'(8 * p + 4), 32'hFFFF_FFFF, 1'b1});
  end
  for (int e = 0; e < 16; e++) begin
    list.push_back('{REG_SEED + 12'(8 * e), 32'hFFFF_FFFF, 1'b1});
    list.push_back('{REG_SEED + 12'(8 * e + 4), 32'hFFFF_FFFF, 1'b1});
    list.push_back('{REG_MASK_TABLE + 12'(16 * e), 32'hFFFF_FFFF, 1'b1});
    list.push_back('{REG_MASK_TABLE + 12'(16 * e + 4), 32'h8000_0007, 1'b1});
    list.push_back('{REG_MASK_TABLE + 12'(16 * e + 8), 32'hFFFF_FFFF, 1'b1});
    list.push_back('{REG_CHECKPOINT + 12'(16 * e), 32'hFFFF_FFFF, 1'b1});
    list.push_back('{REG_CHECKPOINT + 12'(16 * e + 4), 32'h8000_07FF, 1'b1});
    list.push_back('{REG_CHECKPOINT + 12'(16 * e + 8), 32'hFFFF_FFFF, 1'b1});
    list.push_back('{REG_CHECKPOINT + 12'(16 * e + 12), 32'hFFFF_FFFF, 1'b1});
  end
endfunction

// A sample of the list drawn from the seed, always with CTRL first
function automatic void pick_registers(reg_field_t list[$], int unsigned count,
                                       ref reg_field_t picked[$]);
  picked.delete();
  picked.push_back(list[0]);
  while (picked.size() < count) begin
    reg_field_t candidate = list[generator.range(1, list.size()-1)];
    bit         seen = 1'b0;
    foreach (picked[i]) if (picked[i].address == candidate.address) seen = 1'b1;
    if (!seen) picked.push_back(candidate);
  end
endfunction

task automatic test_cam_regs();
  reg_field_t                    rw_list        [$];
  reg_field_t                    picked         [$];
  logic        [           31:0] data;
  logic        [           31:0] apb_data;
  logic        [           31:0] value          [$];
  logic        [           31:0] expected_build;
  scan_t                         tap_out;
  logic        [STATUS_BITS-1:0] status;
  int unsigned                   boundary;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  clear_records();
  apply_reset(20);
  tap_forget();

  // ==========================================================================
  // Instructions
  // ==========================================================================
  tap_go_idle();
  tap_dr(32, '0, tap_out);
  check(tap_out[31:0] == IDCODE_VALUE, $sformatf(
        "IDCODE after reset 0x%08h, expected 0x%08h", tap_out[31:0], IDCODE_VALUE));
  begin
    logic [3:0] codes[2];
    codes[0] = IR_BYPASS;
    do codes[1] = 4'(generator.next()); while (codes[1] inside {IR_IDCODE, IR_NETWORK, IR_BYPASS});
    foreach (codes[i]) begin
      scan_t pattern = scan_t'({generator.next(), generator.next()});
      tap_select(codes[i]);
      tap_dr(41, pattern, tap_out);
      check(tap_out[0] == 1'b0 && tap_out[40:1] == pattern[39:0], $sformatf(
            "instruction 0x%h: bypass shifted out 0x%011h for 0x%010h",
            codes[i],
            tap_out[40:0],
            pattern[39:0]
            ));
    end
  end
  tap_select(IR_IDCODE);
  tap_dr(32, '0, tap_out);
  check(tap_out[31:0] == IDCODE_VALUE, $sformatf("IDCODE 0x%08h", tap_out[31:0]));

  // The network in its other SIB settings: the access segment alone (50
  // bits) for a read of ID, the status segment alone (10 bits), and both
  // closed (2 bits). Every scan checks the SIB bits at their positions.
  begin
    access_t request = '0;
    access_t result;
    tap_select(IR_NETWORK);
    network_scan(1'b0, 1'b1, '0, status, result);
    request[0]     = 1'b1;
    request[47:36] = REG_ID;
    network_scan(1'b0, 1'b1, request, status, result);
    tap_steps(ACCESS_WAIT, 1'b0);
    network_scan(1'b1, 1'b0, '0, status, result);
    check(result[35:4] == ID_VALUE && result[2:0] == 0 && result[47:36] == REG_ID, $sformatf(
          "access segment alone: ID read captured 0x%012h", result));
    network_scan(1'b0, 1'b0, '0, status, result);
    check(status[ST_CORE_READY], $sformatf("status segment alone read 0x%02h", status));
    network_scan(1'b0, 1'b0, '0, status, result);
  end
  tap_wait_status(ST_CORE_READY, 1'b1, 20, status);

  // ==========================================================================
  // Read-only registers
  // ==========================================================================
  expected_build = 32'h8000_0000 | (32'(MAX_CHAIN_LEN) << 20) | (32'(NUM_CHAINS) << 8)
                   | 32'(NUM_PARTITIONS);
  tap_read(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID 0x%08h through the TAP", data));
  tap_read(REG_BUILD, data);
  check(data == expected_build, $sformatf("BUILD 0x%08h, expected 0x%08h", data, expected_build));
  tap_write(REG_ID, generator.next(), 1'b1);
  tap_write(REG_BUILD, generator.next(), 1'b1);
  tap_write(REG_STATUS, 32'h0000_0071, 1'b1);
  tap_write(REG_MISR + 12'(8 * generator.range(0, NUM_PARTITIONS - 1)), generator.next(), 1'b1);
  tap_read(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID 0x%08h after a write", data));
  tap_read(REG_STATUS, data);
  check(data == 0, $sformatf("STATUS 0x%08h after reset and a write", data));

  // ==========================================================================
  // Read/write registers, written and read back on both ports
  // ==========================================================================
  rw_registers(rw_list);
  pick_registers(rw_list, 16, picked);
  foreach (picked[i]) begin
    logic [31:0] word = generator.next();
    // CTRL.MODE must not select tester mode before the locked-register step
    if (picked[i].address == REG_CTRL) word[1:0] = 2'd1;
    value.push_back(word);
    if (generator.percent(50)) tap_write(picked[i].address, word);
    else write_reg(picked[i].address, word);
  end
  foreach (picked[i]) begin
    logic [31:0] expected = value[i] & picked[i].bits;
    tap_read(picked[i].address, data);
    read_reg(picked[i].address, apb_data);
    check(data == expected && apb_data == expected, $sformatf(
          "0x%03h reads 0x%08h (TAP) and 0x%08h (APB), expected 0x%08h",
          picked[i].address,
          data,
          apb_data,
          expected
          ));
  end

  // ==========================================================================
  // Write-only command register
  // ==========================================================================
  tap_read(REG_CMD, data);
  check(data == 0, $sformatf("CMD reads 0x%08h", data));
  tap_write(REG_CMD, CMD_ABORT);
  tap_read(REG_STATUS, data);
  check(data == 0, $sformatf("STATUS 0x%08h after an abort while idle", data));
  tap_read(REG_ERROR, data);
  check(data == 0, $sformatf("ERROR 0x%08h after an abort while idle", data));

  // ==========================================================================
  // Write-one-to-clear errors and the interrupt
  // ==========================================================================
  tap_write(REG_IRQ_ENABLE, 32'h0000_0000);
  tap_write(REG_CTRL, 32'd0);
  tap_write(REG_CMD, CMD_START);
  tap_write(REG_CTRL, 32'd2);
  tap_write(REG_CMD, CMD_START);
  tap_read(REG_ERROR, data);
  check(data == 32'h0000_3000, $sformatf(
        "ERROR 0x%08h after a start in functional mode and one in stream mode, expected START_REFUSED and CONFIG",
        data
        ));
  check(!irq, "o_irq high with every enable clear");
  tap_write(REG_IRQ_ENABLE, 32'h0000_1000);
  repeat (8) @(posedge core_clk);
  check(irq, "o_irq low with ERROR.START_REFUSED set and enabled");
  tap_write(REG_ERROR, 32'h0000_0000);
  tap_read(REG_ERROR, data);
  check(data == 32'h0000_3000, $sformatf("ERROR 0x%08h after writing zero", data));
  tap_write(REG_ERROR, 32'h0000_1000);
  tap_read(REG_ERROR, data);
  check(data == 32'h0000_2000, $sformatf("ERROR 0x%08h after clearing START_REFUSED", data));
  repeat (8) @(posedge core_clk);
  check(!irq, "o_irq high after the enabled error was cleared");
  write_reg(REG_ERROR, 32'h0000_2000);
  tap_read(REG_ERROR, data);
  check(data == 0, $sformatf("ERROR 0x%08h after clearing CONFIG over APB", data));
  tap_write(REG_IRQ_ENABLE, 32'h0000_0000);

  // ==========================================================================
  // Locked registers while a tester session waits for its marker
  // ==========================================================================
  begin
    reg_field_t        locked    [$];
    reg_field_t        target;
    logic       [31:0] old_value;
    foreach (rw_list[i])
    if (rw_list[i].locked && rw_list[i].address != REG_CTRL) locked.push_back(rw_list[i]);

    // Every partition gets a valid length and its own two pins, so the start
    // is valid whichever partitions the checks look at
    tap_write(REG_CTRL, 32'd3);
    tap_write(REG_PART_ENABLE, 32'h0000_0081);
    tap_write(REG_SHIFT_CFG, 32'd4 << 16);
    tap_write(REG_WINDOW_CFG, 32'd20 << 8);
    tap_write(REG_CAPTURE_CFG, 32'h0000_0010);
    tap_write(REG_PATTERN_COUNT, 32'd1);
    tap_write(REG_RUN_WATCHDOG, 32'd0);
    for (int p = 0; p < NUM_PARTITIONS; p++) tap_write(REG_CHAIN_LEN + 12'(4 * p), 32'd8);
    tap_write(REG_PIN_MAP, 32'hECA8_6420);
    tap_write(REG_MASK_TABLE + 12'h4, 32'h0);
    for (int e = 0; e < 16; e++) tap_write(REG_CHECKPOINT + 12'(16 * e + 4), 32'h0);
    tap_write(REG_CMD, CMD_START);
    tap_wait_status(ST_START_READY, 1'b1, 200, status);
    tap_read(REG_STATUS, data);
    check(data[0], $sformatf("STATUS 0x%08h while the session waits for its marker", data));

    // A locked register over the TAP and another over APB
    target = locked[generator.range(0, locked.size()-1)];
    tap_read(target.address, old_value);
    tap_write(target.address, ~old_value, 1'b1);
    tap_read(target.address, data);
    check(data == old_value, $sformatf(
          "locked 0x%03h changed to 0x%08h from 0x%08h", target.address, data, old_value));
    target = locked[generator.range(0, locked.size()-1)];
    read_reg(target.address, old_value);
    write_reg(target.address, ~old_value, 1'b1);
    tap_read(target.address, data);
    check(data == old_value, $sformatf(
          "locked 0x%03h changed to 0x%08h from 0x%08h over APB", target.address, data, old_value));

    // Registers that are not locked still take writes
    tap_write(REG_IRQ_ENABLE, 32'h0001_0000);
    tap_read(REG_IRQ_ENABLE, data);
    check(data == 32'h0001_0000, $sformatf("IRQ_ENABLE 0x%08h during a session", data));
    tap_write(REG_FAIL_SELECT, 32'd5);
    read_reg(REG_FAIL_SELECT, data);
    check(data == 32'd5, $sformatf("FAIL_SELECT 0x%08h during a session", data));

    // A second start is refused, an abort ends the session
    tap_write(REG_CMD, CMD_START);
    tap_write(REG_CMD, CMD_ABORT);
    tap_wait_status(ST_BUSY, 1'b0, 100, status);
    tap_read(REG_STATUS, data);
    check(!data[0] && data[2] && data[6:4] == RESULT_INCOMPL && data[11:8] == 1, $sformatf(
          "STATUS 0x%08h after the abort, expected done, INCOMPL, SW_ABORT", data));
    tap_read(REG_ERROR, data);
    check(data == 32'h0000_1210, $sformatf(
          "ERROR 0x%08h, expected SW_ABORT, LOCKED_WRITE and START_REFUSED", data));
    tap_read(REG_EVENT, data);
    check(data[1:0] == 2'b01, $sformatf("EVENT 0x%08h after the session ended", data));
    check(irq, "o_irq low with EVENT.DONE set and enabled");
    tap_write(REG_EVENT, 32'h1);
    tap_read(REG_EVENT, data);
    check(data == 0, $sformatf("EVENT 0x%08h after clearing DONE", data));
    repeat (8) @(posedge core_clk);
    check(!irq, "o_irq high after EVENT.DONE was cleared");
    tap_write(REG_ERROR, 32'hFFFF_FFFF);
    tap_write(REG_IRQ_ENABLE, 32'h0);
    tap_read(REG_ERROR, data);
    check(data == 0, $sformatf("ERROR 0x%08h after clearing every bit", data));

    // Idle again, so the locked register takes the write
    tap_write(target.address, ~old_value);
    read_reg(target.address, data);
    check(data == (~old_value & target.bits), $sformatf(
          "0x%03h reads 0x%08h after the session, expected 0x%08h",
          target.address,
          data,
          ~old_value & target.bits
          ));
  end

  // ==========================================================================
  // Unmapped and unaligned addresses
  // ==========================================================================
  begin
    logic [11:0] addresses[$] = '{
        12'h078,
        12'h07C,
        12'h0C8,
        12'h0FC,
        12'h510,
        12'h5FC,
        12'hFFC,
        12'h009,
        12'h102
    };
    addresses.push_back(12'h680 + 12'(4 * generator.range(0, 607)));
    foreach (addresses[i]) begin
      tap_read(addresses[i], data, 1'b1);
      tap_write(addresses[i], generator.next(), 1'b1);
      read_reg(addresses[i], apb_data, 1'b1);
    end
  end

  // ==========================================================================
  // APB and TAP in the same core cycle
  // ==========================================================================
  cam_same_cycle(boundary);

  finish_test($sformatf(", TAP read served after an APB write up to %0d core cycles later", boundary
              ));
endtask

// ============================================================================
// Snapshot and fail-log windows
// ============================================================================
task automatic test_cam_windows();
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  apply_reset(20);
  tap_forget();
  tap_go_idle();
  cam_check_windows();
  finish_test("");
endtask

// ============================================================================
// Windows after an LBIST run with snapshots and a wrong golden
// ============================================================================
// The run is configured over APB and started through the TAP. The snapshots
// and fail records are read through the TAP and over APB and compared with
// the reference model's session model.
task automatic cam_check_windows();
  localparam int unsigned PATTERNS = 7;
  wjr_ref_pkg::wjr_ref_lbist                      model = new(NUM_CHAINS);
  cam_capture                                     capture_fn;
  program_t                                       capture_program = random_program();
  logic                      [NUM_PARTITIONS-1:0] active = '0;
  logic                      [              31:0] data;
  logic                      [              31:0] apb_data;
  logic                      [              31:0] status;
  int unsigned                                    wrong;
  int unsigned                                    first_active;

  capture_fn = new(capture_program);
  while ($countones(active) < 2) active[generator.range(0, NUM_PARTITIONS-1)] = 1'b1;
  model.active            = active;
  model.lp_weight         = generator.range(0, 3);
  model.reload_interval   = generator.range(0, 3);
  model.snapshot_interval = generator.range(2, 3);
  model.patterns          = PATTERNS;
  foreach (model.seeds[e]) model.seeds[e] = {generator.next(), generator.next()};
  model.mask_table[0] = '{
      1'b1,
      3'(generator.range(0, NUM_PARTITIONS - 1)),
      32'd2,
      32'(1) << generator.range(0, 31)
  };
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int          lens                             [] = new[NUM_CHAINS];
    int unsigned length = generator.range(16, 40);
    if (!active[p]) continue;
    for (int c = 0; c < NUM_CHAINS; c++) lens[c] = (c % 5 == 2) ? length - c % 7 : length;
    model.set_lengths(p, lens);
    model.static_mask[p] = 32'(1) << generator.range(0, 31);
    part_state[p].clear_defects();
    for (int c = 0; c < NUM_CHAINS; c++) part_state[p].set_length(c, lens[c]);
    part_state[p].scramble(generator);
    capture_fn.config_state[p] = new(NUM_CHAINS);
    capture_fn.config_state[p].copy_from(part_state[p]);
  end
  first_active = 0;
  while (!active[first_active]) first_active++;
  model.run(capture_fn);
  check(model.x_count == 0, $sformatf("model: %0d unknown bits observed", model.x_count));

  // Golden of one partition wrong, so the fail log holds one record
  wrong = 0;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    model.golden[p] = model.signature[p];
    if (active[p] && wrong == 0) begin
      int unsigned flip = generator.range(0, 63);
      model.golden[p][flip] = ~model.golden[p][flip];
      wrong                 = p + 1;
    end
  end
  model.run(capture_fn);

  write_reg(REG_CTRL, 32'd1);
  write_reg(REG_PART_ENABLE, 32'(active));
  write_reg(REG_SHIFT_CFG, 32'(model.lp_weight) << 8);
  write_reg(REG_WINDOW_CFG, 32'h0000_0011);
  write_reg(REG_CAPTURE_CFG, capture_cfg_word(capture_program));
  write_reg(REG_PATTERN_COUNT, PATTERNS);
  write_reg(REG_RELOAD_INTERVAL, model.reload_interval);
  write_reg(REG_SNAPSHOT_INTERVAL, model.snapshot_interval);
  write_reg(REG_GRANT_TIMEOUT, 32'd0);
  write_reg(REG_RUN_WATCHDOG, 32'd0);
  foreach (model.seeds[e]) write_reg64(REG_SEED + 12'(8 * e), model.seeds[e]);
  for (int e = 0; e < 16; e++) begin
    write_reg(REG_MASK_TABLE + 12'(16 * e), model.mask_table[e].pattern);
    write_reg(REG_MASK_TABLE + 12'(16 * e + 4), {
              model.mask_table[e].valid, 28'd0, 3'(model.mask_table[e].partition)});
    write_reg(REG_MASK_TABLE + 12'(16 * e + 8), model.mask_table[e].mask);
    write_reg(REG_CHECKPOINT + 12'(16 * e + 4), 32'h0);
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!active[p]) continue;
    write_reg(REG_CHAIN_LEN + 12'(4 * p), model.chain_len[p]);
    write_reg(REG_STATIC_MASK + 12'(4 * p), model.static_mask[p]);
    write_reg64(REG_GOLDEN + 12'(8 * p), model.golden[p]);
  end

  clear_records();
  u_sm.grant_delay = generator.range(4, 30);
  begin
    int unsigned dones_before = u_sm.dones;
    tap_write(REG_CMD, CMD_START);
    wait (u_sm.dones == dones_before + 1);
  end
  check(!u_sm.last_pass, "o_sm_pass high with a wrong golden signature");
  wait (!sm_req);
  wait_idle(64, status);
  check(status[6:4] == RESULT_FAIL, $sformatf("STATUS 0x%08h after the LBIST run", status));

  // Snapshots, every word on both ports
  tap_read(REG_SNAP_STATUS, data);
  check(data[5:0] == model.snapshots.size() && !data[8], $sformatf(
        "SNAP_STATUS 0x%08h, model has %0d snapshots", data, model.snapshots.size()));
  foreach (model.snapshots[n]) begin
    wjr_ref_pkg::wjr_ref_snapshot        expected = model.snapshots[n];
    logic                         [31:0] words                         [$];
    tap_write(REG_SNAP_SELECT, n);
    words.push_back(expected.pattern);
    words.push_back({7'd0, 1'b0, 8'd0, 3'd0, 5'(expected.mask_ptr), 4'd0, 4'(expected.seed_ptr)});
    for (int p = 0; p < NUM_PARTITIONS; p++) words[1][16+p] = expected.check_done[p];
    words.push_back(model.reload_interval == 0 ? 0 : expected.to_reload);
    words.push_back('0);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (!expected.check_done[p]) words[3][4*p+:4] = 4'(expected.check_ptr[p]);
    end
    // Checkpoint fields of inactive partitions are not compared
    for (int w = 0; w < 4; w++) begin
      logic [31:0] compared = '1;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (active[p]) continue;
        if (w == 1) compared[16+p] = 1'b0;
        if (w == 3) compared[4*p+:4] = 4'h0;
      end
      if (w == 3) begin
        for (int p = 0; p < NUM_PARTITIONS; p++)
        if (expected.check_done[p]) compared[4*p+:4] = 4'h0;
      end
      tap_read(REG_SNAP_DATA + 12'(4 * w), data);
      read_reg(REG_SNAP_DATA + 12'(4 * w), apb_data);
      data &= compared;
      apb_data &= compared;
      check(data == words[w] && apb_data == data, $sformatf(
            "snapshot %0d global word %0d: 0x%08h (TAP), 0x%08h (APB), model 0x%08h",
            n,
            w,
            data,
            apb_data,
            words[w]
            ));
    end
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      logic [31:0] part_words[5];
      if (!active[p]) continue;
      part_words[0] = expected.ring[p][31:0];
      part_words[1] = expected.ring[p][63:32];
      part_words[2] = 32'(expected.toggle[p]);
      part_words[3] = expected.misr[p][31:0];
      part_words[4] = expected.misr[p][63:32];
      // The first active partition is read through the TAP, the others over
      // APB, to keep the run short
      for (int w = 0; w < 5; w++) begin
        if (p == first_active) tap_read(REG_SNAP_DATA + 12'h10 + 12'(24 * p + 4 * w), data);
        else read_reg(REG_SNAP_DATA + 12'h10 + 12'(24 * p + 4 * w), data);
        check(data == part_words[w], $sformatf(
              "snapshot %0d partition %0d word %0d: 0x%08h, model 0x%08h",
              n,
              p,
              w,
              data,
              part_words[w]
              ));
      end
    end
  end
  tap_write(REG_SNAP_DATA, generator.next(), 1'b1);

  // Fail log
  tap_read(REG_FAIL_COUNT, data);
  check(data == model.fails_stored(), $sformatf(
        "FAIL_COUNT %0d, model %0d", data, model.fails_stored()));
  for (int n = 0; n <= model.fails_stored(); n++) begin
    logic [31:0] words[4] = '{default: '0};
    if (n < model.fails_stored()) begin
      wjr_ref_pkg::ref_fail_record_t record = model.fails[n];
      words[0] = {8'd0, record.step, 10'd0, record.kind, 1'b0, 3'(record.partition)};
      words[1] = record.pattern;
      words[2] = record.signature[31:0];
      words[3] = record.signature[63:32];
    end
    tap_write(REG_FAIL_SELECT, n);
    for (int w = 0; w < 4; w++) begin
      tap_read(REG_FAIL_DATA + 12'(4 * w), data);
      read_reg(REG_FAIL_DATA + 12'(4 * w), apb_data);
      check(data == words[w] && apb_data == data, $sformatf(
            "fail record %0d word %0d: 0x%08h (TAP), 0x%08h (APB), model 0x%08h",
            n,
            w,
            data,
            apb_data,
            words[w]
            ));
    end
  end
  tap_write(REG_FAIL_DATA + 12'h4, generator.next(), 1'b1);
endtask

// ============================================================================
// APB and TAP access in neighbouring core cycles
// ============================================================================
// The TAP read request reaches the register file as the core's TAP request
// level, first seen high in cycle T. A write to the same register over APB
// is swept across the cycles around it. By the rule of the specification
// the APB write is served first when its access phase is in cycle T + 1 or
// earlier (setup phase in or before T), and the TAP read then returns the
// written value. Later, the TAP read is served first, and an APB access
// phase in cycle T + 2 takes one wait state.
longint tap_req_cycle = -1;
longint apb_access_cycle = -1;
longint apb_done_cycle = -1;
longint sweep_cycle = 0;
logic   tap_req_seen = 1'b0;
logic   tap_req_mid = 1'b0;
logic   pready_mid = 1'b0;

// The request level and PREADY change just after a rising edge, so they are
// sampled on the falling edge, and the rising edge that ends the cycle uses
// those samples. PSEL and PENABLE change on the falling edge and are read on
// the rising one. The cycles are counted here, so the numbers never depend
// on the order of processes on one edge.
always @(negedge core_clk) begin
  tap_req_mid = u_dut.u_core.i_tap_req;
  pready_mid  = apb_pready;
end

always @(posedge core_clk) begin
  sweep_cycle++;
  if (tap_req_mid && !tap_req_seen && tap_req_cycle < 0) tap_req_cycle = sweep_cycle;
  tap_req_seen = tap_req_mid;
  if (apb_psel && apb_penable && apb_access_cycle < 0) apb_access_cycle = sweep_cycle;
  if (apb_psel && apb_penable && pready_mid && apb_done_cycle < 0) apb_done_cycle = sweep_cycle;
end

task automatic cam_same_cycle(output int unsigned boundary);
  int unsigned        seen       [int];
  longint             plain_waits[2];
  logic        [31:0] data;
  boundary = 0;

  // Wait states of a write and a read with the TAP idle: none, by Access
  for (int i = 0; i < 2; i++) begin
    apb_access_cycle = -1;
    apb_done_cycle   = -1;
    if (i == 0) u_apb.write(REG_PATTERN_COUNT, generator.next());
    else u_apb.read(REG_PATTERN_COUNT, data);
    plain_waits[i] = apb_done_cycle - apb_access_cycle;
  end
  check(plain_waits[0] == 0 && plain_waits[1] == 0, $sformatf(
        "APB write and read with the TAP idle took %0d and %0d wait states, expected none",
        plain_waits[0],
        plain_waits[1]
        ));

  for (int offset = 0; offset < 10; offset++) begin
    logic    [           31:0] first_value = generator.next();
    logic    [           31:0] second_value = ~first_value;
    logic    [           31:0] count_read;
    longint                    updates;
    longint                    lead;
    logic    [STATUS_BITS-1:0] status;
    access_t                   result;
    write_reg(REG_PATTERN_COUNT, first_value);
    network_open();
    updates          = u_tap.updates_dr;
    tap_req_cycle    = -1;
    apb_access_cycle = -1;
    apb_done_cycle   = -1;
    fork
      tap_request(1'b0, REG_PATTERN_COUNT, 32'h0, 1'b0);
      begin
        wait (u_tap.updates_dr != updates);
        repeat (offset) @(posedge core_clk);
        u_apb.write(REG_PATTERN_COUNT, second_value);
      end
    join
    network_scan(1'b1, 1'b1, '0, status, result);
    count_read = result[35:4];
    if (tap_req_cycle < 0 || apb_access_cycle < 0 || apb_done_cycle < 0) begin
      check(1'b0, $sformatf("offset %0d: TAP request or APB access not seen", offset));
      continue;
    end
    lead = apb_access_cycle - tap_req_cycle;
    if (lead >= -2 && lead <= 3) seen[int'(lead)] = 1;
    check(count_read == ((lead <= 1) ? second_value : first_value), $sformatf(
          "APB access phase in core cycle %0d, TAP request from cycle %0d: TAP read 0x%08h, expected 0x%08h",
          apb_access_cycle,
          tap_req_cycle,
          count_read,
          (lead <= 1) ? second_value : first_value
          ));
    check(apb_done_cycle - apb_access_cycle == plain_waits[0] + ((lead == 2) ? 1 : 0), $sformatf(
          "APB access phase in core cycle %0d, TAP request from cycle %0d: %0d wait states, %0d without the TAP",
          apb_access_cycle,
          tap_req_cycle,
          apb_done_cycle - apb_access_cycle,
          plain_waits[0]
          ));
    if (count_read == second_value && lead > 0 && lead > boundary) boundary = int'(lead);
  end
  check(seen.exists(0) && seen.exists(1) && seen.exists(2), $sformatf(
        "the sweep did not place the APB access phase in cycles T, T + 1 and T + 2 (seen %0d)",
        seen.size()
        ));
endtask
