// ============================================================================
// wjr_test_weight_regs.svh : WEIGHT and WEIGHT_ENABLE over APB
// ============================================================================

// Register contents as the access rules predict them
weight_reg_words_t        weight_reg_shadow;
logic              [31:0] weight_reg_enable_shadow;
int unsigned              weight_reg_refused = 0;
int unsigned              weight_reg_partial = 0;

task automatic weight_reg_shadow_clear();
  foreach (weight_reg_shadow[p, w]) weight_reg_shadow[p][w] = '0;
  weight_reg_enable_shadow = '0;
endtask

task automatic weight_reg_transfer(bit write, logic [11:0] address, logic [31:0] data,
                               logic [3:0] strobe, output logic [31:0] read_data,
                               output logic slave_error);
  u_apb.transfer(write, address, data, strobe, read_data, slave_error);
  if (u_apb.hung) finish_test("");
endtask

// ============================================================================
// Checked accesses
// ============================================================================
// A write to word w of partition p. With busy set the register is locked,
// and the write must be refused whatever its data.
task automatic weight_reg_write(int unsigned p, int unsigned w, logic [31:0] data, logic [3:0] strobe,
                            bit busy, string what);
  logic [31:0] stored;
  logic [31:0] unused;
  logic        slave_error;
  bit          reserved = weight_reg_merge(p, w, weight_reg_shadow[p][w], data, strobe, stored);
  bit          refuse = busy || reserved;
  weight_reg_transfer(1'b1, weight_reg_address(p, w), data, strobe, unused, slave_error);
  check(slave_error == refuse, $sformatf(
        "%s: write 0x%08h with PSTRB %04b to WEIGHT[%0d] word %0d gave PSLVERR %0b, expected %0b",
        what, data, strobe, p, w, slave_error, refuse));
  if (refuse) weight_reg_refused++;
  else begin
    weight_reg_shadow[p][w] = stored;
    if (strobe != 4'hF) weight_reg_partial++;
  end
endtask

task automatic weight_reg_enable_write(logic [31:0] data, logic [3:0] strobe, bit busy, string what);
  logic [31:0] unused;
  logic        slave_error;
  bit          refuse = busy || strobe != 4'hF;
  weight_reg_transfer(1'b1, WEIGHT_ENABLE_ADDR, data, strobe, unused, slave_error);
  check(slave_error == refuse, $sformatf(
        "%s: write 0x%08h with PSTRB %04b to WEIGHT_ENABLE gave PSLVERR %0b, expected %0b", what,
        data, strobe, slave_error, refuse));
  if (refuse) weight_reg_refused++;
  else weight_reg_enable_shadow = data & WEIGHT_ENABLE_BITS;
endtask

task automatic weight_reg_check_word(int unsigned p, int unsigned w, string what);
  logic [31:0] data;
  logic        slave_error;
  weight_reg_transfer(1'b0, weight_reg_address(p, w), 32'h0, 4'h0, data, slave_error);
  check(!slave_error && data == weight_reg_shadow[p][w], $sformatf(
        "%s: WEIGHT[%0d] word %0d reads 0x%08h (PSLVERR %0b), expected 0x%08h", what, p, w, data,
        slave_error, weight_reg_shadow[p][w]));
endtask

task automatic weight_reg_check_all(string what);
  logic [31:0] data;
  logic        slave_error;
  weight_reg_transfer(1'b0, WEIGHT_ENABLE_ADDR, 32'h0, 4'h0, data, slave_error);
  check(!slave_error && data == weight_reg_enable_shadow, $sformatf(
        "%s: WEIGHT_ENABLE reads 0x%08h (PSLVERR %0b), expected 0x%08h", what, data, slave_error,
        weight_reg_enable_shadow));
  for (int p = 0; p < WEIGHT_MAP_PARTITIONS; p++) begin
    for (int w = 0; w < WEIGHT_WORDS; w++) weight_reg_check_word(p, w, what);
  end
endtask

// ============================================================================
// Access across a core reset
// ============================================================================
// The transfer is in its access phase before the reset pin rises, so it
// completes in the first cycle in which PREADY reads high. Returns the number
// of core cycles from the release to the completion.
task automatic weight_reg_reset_access(bit write, logic [11:0] address, logic [31:0] data,
                                   logic [3:0] strobe, output logic [31:0] read_data,
                                   output logic slave_error, output int unsigned waited);
  longint release_cycle = 0;
  @(negedge core_clk);
  core_rst_n = 1'b0;
  repeat (8) @(posedge core_clk);
  fork
    weight_reg_transfer(write, address, data, strobe, read_data, slave_error);
    begin
      repeat (3) @(negedge core_clk);
      core_rst_n    = 1'b1;
      release_cycle = core_cycle;
    end
  join
  waited = 32'(core_cycle - release_cycle);
  weight_reg_shadow_clear();
endtask

// ============================================================================
// Test
// ============================================================================
task automatic test_weight_regs();
  localparam int unsigned RANDOM_ACCESSES = 400;

  wjr_tb_random            generator = new(seed_of(32'h5747_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  logic             [63:0] signature        [];
  logic             [31:0] data;
  logic             [31:0] status;
  logic             [31:0] word;
  logic                    slave_error;
  bit                      pass_seen;
  int unsigned             p;
  int unsigned             w;
  int unsigned             waited;
  int unsigned             dones_before;

  watchdog_limit = 200000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  clear_records();
  apply_reset(20);
  weight_reg_shadow_clear();

  // ==========================================================================
  // Reset values
  // ==========================================================================
  weight_reg_check_all("after reset");

  // ==========================================================================
  // Full writes of legal codes
  // ==========================================================================
  // Bits 31:30 and the unused fields of word 3 carry random data, which
  // must be dropped.
  for (p = 0; p < WEIGHT_MAP_PARTITIONS; p++) begin
    for (w = 0; w < WEIGHT_WORDS; w++) begin
      weight_reg_write(p, w, weight_reg_legal_word(generator), 4'hF, 1'b0, "full legal write");
    end
  end
  weight_reg_enable_write(generator.next(), 4'hF, 1'b0, "full write");
  weight_reg_check_all("after full writes");

  // A reserved code in the unused fields of word 3 is not stored and does
  // not refuse the write
  p    = generator.range(0, NUM_PARTITIONS - 1);
  word = weight_reg_legal_word(generator);
  word[3*generator.range(2, 9)+:3] = 3'(generator.range(5, 7));
  weight_reg_write(p, 3, word, 4'hF, 1'b0, "reserved code outside the fields of word 3");
  weight_reg_check_word(p, 3, "reserved code outside the fields of word 3");

  // ==========================================================================
  // Reserved codes
  // ==========================================================================
  for (int code = WEIGHT_LAST_CODE + 1; code < 8; code++) begin
    int unsigned field;
    p     = generator.range(0, NUM_PARTITIONS - 1);
    w     = generator.range(0, WEIGHT_WORDS - 1);
    field = (w == 3) ? generator.range(0, 1) : generator.range(0, WEIGHT_FIELDS - 1);
    word  = weight_reg_legal_word(generator);
    word[3*field+:3] = 3'(code);
    weight_reg_write(p, w, word, 4'hF, 1'b0, $sformatf("reserved code %0d", code));
    weight_reg_check_word(p, w, $sformatf("reserved code %0d", code));
  end

  // ==========================================================================
  // Byte lanes joined into a reserved code
  // ==========================================================================
  // Group 2 of a word holds 100 in bits 8:6. A write of byte 0 alone with
  // bits 7:6 = 01 would store 101, so it must be refused. The same write
  // with bits 7:6 = 00 stores the legal 100 and is merged.
  p    = generator.range(0, NUM_PARTITIONS - 1);
  w    = generator.range(0, 2);
  word = weight_reg_legal_word(generator);
  word[8:6] = 3'd4;
  weight_reg_write(p, w, word, 4'hF, 1'b0, "lane case setup");
  word = weight_reg_legal_word(generator);
  word[8:6] = 3'b001;
  weight_reg_write(p, w, word, 4'b0001, 1'b0, "lane case 100 to 101");
  weight_reg_check_word(p, w, "lane case 100 to 101");
  word[8:6] = 3'b000;
  weight_reg_write(p, w, word, 4'b0001, 1'b0, "lane case 100 kept");
  weight_reg_check_word(p, w, "lane case 100 kept");

  // Every single lane of a legal word
  for (int lane = 0; lane < 4; lane++) begin
    p = generator.range(0, NUM_PARTITIONS - 1);
    w = generator.range(0, WEIGHT_WORDS - 1);
    weight_reg_write(p, w, weight_reg_legal_word(generator), 4'(1 << lane), 1'b0, "one lane");
    weight_reg_check_word(p, w, "one lane");
  end

  // WEIGHT_ENABLE takes full words only
  for (int strobe = 0; strobe < 15; strobe++) begin
    weight_reg_enable_write(generator.next(), 4'(strobe), 1'b0, "partial WEIGHT_ENABLE");
  end
  weight_reg_check_all("after the directed writes");

  // ==========================================================================
  // Random accesses against the shadow
  // ==========================================================================
  for (int n = 0; n < RANDOM_ACCESSES; n++) begin
    int unsigned kind = generator.range(0, 99);
    logic [3:0] strobe = generator.percent(50) ? 4'hF : 4'(generator.range(0, 15));
    p = generator.range(0, WEIGHT_MAP_PARTITIONS - 1);
    w = generator.range(0, WEIGHT_WORDS - 1);
    if (kind < 45) weight_reg_write(p, w, weight_reg_legal_word(generator), strobe, 1'b0, "random legal");
    else if (kind < 60) begin
      word = weight_reg_legal_word(generator);
      word[3*generator.range(0, WEIGHT_FIELDS - 1)+:3] = 3'(generator.range(5, 7));
      weight_reg_write(p, w, word, strobe, 1'b0, "random with a reserved code");
    end else if (kind < 72) weight_reg_write(p, w, generator.next(), strobe, 1'b0, "random data");
    else if (kind < 82) begin
      weight_reg_enable_write(generator.next(), generator.percent(75) ? 4'hF : strobe, 1'b0,
                          "random WEIGHT_ENABLE");
    end else weight_reg_check_word(p, w, "random read");
  end
  weight_reg_check_all("after the random accesses");

  // ==========================================================================
  // Locked while a session runs
  // ==========================================================================
  // The run is unweighted, because the codes act only through an enable bit,
  // so the model of the plain run predicts its signatures. A locked write
  // that went through would change them.
  capture_program = lbist_draw_program(generator, generator.range(1, 4));
  capture_fn = new(capture_program);
  capture_fn.keep = 1'b0;
  model = lbist_draw_model(generator, 8'(1) << generator.range(0, NUM_PARTITIONS - 1), 24, 40,
                           16, generator.range(0, 4), 0, 0, capture_fn);
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[q]) signature[q] = model.signature[q];
  lbist_set_golden(model, signature);
  model.run(capture_fn);
  lbist_program(model, capture_program, 0, 32'h0000_0011);
  weight_reg_enable_write(32'h0, 4'hF, 1'b0, "before the session");

  dones_before = u_sm.dones;
  write_reg(REG_CMD, CMD_START);
  read_reg(REG_STATUS, status);
  check(status[0], $sformatf("STATUS 0x%08h right after CMD.START, expected BUSY", status));
  p = generator.range(0, NUM_PARTITIONS - 1);
  w = generator.range(0, WEIGHT_WORDS - 1);
  weight_reg_write(p, w, weight_reg_legal_word(generator), 4'hF, 1'b1, "locked full write");
  weight_reg_write(p, w, weight_reg_legal_word(generator), 4'b0110, 1'b1, "locked partial write");
  word = weight_reg_legal_word(generator);
  word[2:0] = 3'd6;
  weight_reg_write(p, w, word, 4'hF, 1'b1, "locked write with a reserved code");
  weight_reg_enable_write(32'hFFFF, 4'hF, 1'b1, "locked WEIGHT_ENABLE");
  weight_reg_enable_write(32'hFFFF, 4'b0011, 1'b1, "locked partial WEIGHT_ENABLE");
  weight_reg_check_word(p, w, "during the session");
  read_reg(REG_STATUS, status);
  check(status[0], $sformatf(
        "STATUS 0x%08h after the locked writes: the session ended before them", status));
  read_reg(REG_ERROR, data);
  check(data[WEIGHT_LOCKED_WRITE_BIT], $sformatf(
        "ERROR 0x%08h without LOCKED_WRITE after the locked writes", data));

  wait (u_sm.dones == dones_before + 1);
  pass_seen = u_sm.last_pass;
  wait (!sm_req);
  wait_idle(32, status);
  lbist_check_run(model, "session with locked writes", pass_seen, status);
  write_reg(REG_ERROR, 32'hFFFF);
  weight_reg_check_all("after the session");
  weight_reg_write(p, w, weight_reg_legal_word(generator), 4'hF, 1'b0, "after the session");
  weight_reg_check_word(p, w, "after the session");

  // ==========================================================================
  // First cycle after a core reset
  // ==========================================================================
  // Bits 8:6 hold 100 before the reset. The reset clears them, so byte 0
  // with bits 7:6 = 01 now stores the legal 001 and the other bytes read
  // zero. A merge with the contents from before the reset would refuse it.
  p    = generator.range(0, NUM_PARTITIONS - 1);
  w    = generator.range(0, 2);
  word = weight_reg_legal_word(generator);
  word[8:6] = 3'd4;
  weight_reg_write(p, w, word, 4'hF, 1'b0, "before the core reset");
  word = weight_reg_legal_word(generator);
  word[8:6] = 3'b001;
  weight_reg_reset_access(1'b1, weight_reg_address(p, w), word, 4'b0001, data, slave_error, waited);
  check(!slave_error, "write in the first cycle after a core reset gave PSLVERR");
  check(waited >= 12, $sformatf(
        "write across a core reset completed %0d core cycles after the release, inside the reset",
        waited));
  void'(weight_reg_merge(p, w, '0, word, 4'b0001, weight_reg_shadow[p][w]));
  weight_reg_check_all("after a write in the first cycle after a core reset");

  // A read there returns the reset value
  weight_reg_write(p, w, weight_reg_legal_word(generator), 4'hF, 1'b0, "before the second core reset");
  weight_reg_enable_write(32'h0000_A5A5, 4'hF, 1'b0, "before the second core reset");
  weight_reg_reset_access(1'b0, weight_reg_address(p, w), 32'h0, 4'h0, data, slave_error, waited);
  check(!slave_error && data == 0, $sformatf(
        "read in the first cycle after a core reset: 0x%08h, PSLVERR %0b, expected zero", data,
        slave_error));
  check(waited >= 12, $sformatf(
        "read across a core reset completed %0d core cycles after the release", waited));
  weight_reg_check_all("after a read in the first cycle after a core reset");

  // WEIGHT_ENABLE written there
  word = generator.next();
  weight_reg_reset_access(1'b1, WEIGHT_ENABLE_ADDR, word, 4'hF, data, slave_error, waited);
  check(!slave_error, "WEIGHT_ENABLE write in the first cycle after a core reset gave PSLVERR");
  weight_reg_enable_shadow = word & WEIGHT_ENABLE_BITS;
  weight_reg_check_all("after a WEIGHT_ENABLE write in the first cycle after a core reset");

  check(weight_reg_refused > 0 && weight_reg_partial > 0, $sformatf(
        "only %0d writes refused and %0d partial writes merged", weight_reg_refused, weight_reg_partial));
  finish_test($sformatf(", %0d writes refused, %0d partial writes merged", weight_reg_refused,
                        weight_reg_partial));
endtask
