// ============================================================================
// wjr_test_irq_regs.svh : ERROR, EVENT, IRQ_ENABLE and o_irq
// ============================================================================

localparam int unsigned IRQ_REG_START_REFUSED = 12;
localparam int unsigned IRQ_REG_CONFIG = 13;
localparam int unsigned IRQ_REG_DONE = 0;
localparam int unsigned IRQ_REG_FAIL = 1;
localparam int unsigned IRQ_REG_HOLD_CYCLES = 16;

// Level that the interrupt takes for the given register contents
function automatic logic irq_reg_level(logic [31:0] error, logic [31:0] event_bits,
                                       logic [31:0] enable);
  return |({event_bits[1:0] & enable[17:16], error[15:0] & enable[15:0]});
endfunction

function automatic logic [31:0] irq_reg_event_enable(int unsigned event_bit);
  return 32'(1) << (16 + event_bit);
endfunction

// The three registers read back-to-back against their expected contents,
// then o_irq held at the level they give. The first two cycles after the
// reads are not sampled, so the check allows one cycle of output latency.
task automatic irq_reg_expect(logic [31:0] error, logic [31:0] event_bits, logic [31:0] enable,
                              string what);
  logic        [31:0] data;
  logic               level = irq_reg_level(error, event_bits, enable);
  int unsigned        wrong = 0;
  read_reg(REG_ERROR, data);
  check(data == error, $sformatf("%s: ERROR 0x%08h, expected 0x%08h", what, data, error));
  read_reg(REG_EVENT, data);
  check(data == event_bits, $sformatf("%s: EVENT 0x%08h, expected 0x%08h", what, data, event_bits));
  read_reg(REG_IRQ_ENABLE, data);
  check(data == enable, $sformatf("%s: IRQ_ENABLE 0x%08h, expected 0x%08h", what, data, enable));
  repeat (2) @(posedge core_clk);
  repeat (IRQ_REG_HOLD_CYCLES) begin
    @(negedge core_clk);
    if (irq !== level) wrong++;
  end
  check(wrong == 0, $sformatf(
        "%s: o_irq not %0b in %0d of %0d cycles", what, level, wrong, IRQ_REG_HOLD_CYCLES));
endtask

// A start that is refused with ERROR.START_REFUSED (functional mode) or
// ERROR.CONFIG (stream mode with no active partition)
task automatic irq_reg_refused_start(int unsigned error_bit);
  write_reg(REG_PART_ENABLE, 32'h0);
  write_reg(REG_CTRL, (error_bit == IRQ_REG_START_REFUSED) ? 32'd0 : 32'd2);
  write_reg(REG_CMD, CMD_START);
endtask

task automatic irq_reg_run(wjr_ref_lbist model, logic [63:0] golden, int unsigned result,
                           string run);
  logic [31:0] status;
  bit          pass_seen;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (model.active[p]) u_apb.write64(REG_GOLDEN + 12'(8 * p), golden);
  end
  lbist_go(1'b0, run, pass_seen, status);
  check(status[2] && status[6:4] == result && pass_seen == (result == RESULT_PASS), $sformatf(
        "%s: STATUS 0x%08h and o_sm_pass %0b, expected result %0d", run, status, pass_seen, result
        ));
endtask

task automatic test_irq_regs();
  wjr_tb_random            generator = new(seed_of(32'h1E90_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  logic             [63:0] signature;
  logic             [31:0] start_refused = 32'(1) << IRQ_REG_START_REFUSED;
  logic             [31:0] config_error = 32'(1) << IRQ_REG_CONFIG;
  logic             [31:0] done = 32'(1) << IRQ_REG_DONE;
  logic             [31:0] fail = 32'(1) << IRQ_REG_FAIL;
  logic             [31:0] all_enables = 32'h0003_FFFF;
  int unsigned             part = generator.range(0, NUM_PARTITIONS - 1);

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 100000;
  set_func_clocks(2083);
  set_shift_ratio(2);

  // One short LBIST run on one partition, predicted by the model
  capture_program = lbist_draw_program(generator, 2);
  capture_fn      = new(capture_program);
  capture_fn.keep = 1'b0;
  model           = lbist_draw_model(generator, 8'(1 << part), 8, 16, 3, 0, 0, 0, capture_fn);
  model.run(capture_fn);
  signature = model.signature[part];

  apply_reset(20);
  irq_reg_expect(32'h0, 32'h0, 32'h0, "after reset");

  // ==========================================================================
  // Error bit with its enable set
  // ==========================================================================
  write_reg(REG_IRQ_ENABLE, start_refused);
  irq_reg_expect(32'h0, 32'h0, start_refused, "START_REFUSED enabled, nothing set");
  irq_reg_refused_start(IRQ_REG_START_REFUSED);
  irq_reg_expect(start_refused, 32'h0, start_refused, "START_REFUSED set and enabled");
  write_reg(REG_ERROR, start_refused);
  irq_reg_expect(32'h0, 32'h0, start_refused, "START_REFUSED cleared");

  // ==========================================================================
  // Error bit with its enable clear
  // ==========================================================================
  write_reg(REG_IRQ_ENABLE, 32'h0);
  irq_reg_refused_start(IRQ_REG_START_REFUSED);
  irq_reg_expect(start_refused, 32'h0, 32'h0, "START_REFUSED set, every enable clear");
  write_reg(REG_IRQ_ENABLE, all_enables & ~start_refused);
  irq_reg_expect(start_refused, 32'h0, all_enables & ~start_refused,
                 "START_REFUSED set, every other enable set");

  // Enable set and cleared while the bit is pending
  write_reg(REG_IRQ_ENABLE, start_refused);
  irq_reg_expect(start_refused, 32'h0, start_refused, "START_REFUSED enabled while set");
  write_reg(REG_IRQ_ENABLE, 32'h0);
  irq_reg_expect(start_refused, 32'h0, 32'h0, "START_REFUSED enable cleared while set");

  // Two error bits, one of them enabled, cleared one at a time
  irq_reg_refused_start(IRQ_REG_CONFIG);
  write_reg(REG_IRQ_ENABLE, config_error);
  irq_reg_expect(start_refused | config_error, 32'h0, config_error, "CONFIG enabled");
  write_reg(REG_ERROR, config_error);
  irq_reg_expect(start_refused, 32'h0, config_error, "CONFIG cleared, START_REFUSED left");
  write_reg(REG_ERROR, start_refused);
  irq_reg_expect(32'h0, 32'h0, config_error, "both errors cleared");

  // ==========================================================================
  // Event bits
  // ==========================================================================
  write_reg(REG_IRQ_ENABLE, irq_reg_event_enable(IRQ_REG_DONE));
  lbist_program(model, capture_program, 0, 32'h0000_0011);
  irq_reg_run(model, signature, RESULT_PASS, "passing run");
  irq_reg_expect(32'h0, done, irq_reg_event_enable(IRQ_REG_DONE), "DONE set and enabled");
  write_reg(REG_EVENT, done);
  irq_reg_expect(32'h0, 32'h0, irq_reg_event_enable(IRQ_REG_DONE), "DONE cleared");

  // A wrong golden signature gives one fail record, so FAIL is set
  write_reg(REG_IRQ_ENABLE, irq_reg_event_enable(IRQ_REG_FAIL));
  irq_reg_run(model, signature ^ 64'h1, RESULT_FAIL, "failing run");
  irq_reg_expect(32'h0, done | fail, irq_reg_event_enable(IRQ_REG_FAIL), "FAIL set and enabled");
  write_reg(REG_EVENT, fail);
  irq_reg_expect(32'h0, done, irq_reg_event_enable(IRQ_REG_FAIL), "FAIL cleared, DONE left");
  write_reg(REG_IRQ_ENABLE, irq_reg_event_enable(IRQ_REG_DONE));
  irq_reg_expect(32'h0, done, irq_reg_event_enable(IRQ_REG_DONE), "DONE enabled while set");
  write_reg(REG_EVENT, done);
  irq_reg_expect(32'h0, 32'h0, irq_reg_event_enable(IRQ_REG_DONE), "DONE cleared again");

  // Both events set with only the error enables set
  write_reg(REG_IRQ_ENABLE, 32'h0000_FFFF);
  irq_reg_run(model, signature ^ 64'h1, RESULT_FAIL, "failing run, events not enabled");
  irq_reg_expect(32'h0, done | fail, 32'h0000_FFFF, "DONE and FAIL set, enables clear");
  write_reg(REG_EVENT, done | fail);
  write_reg(REG_IRQ_ENABLE, 32'h0);
  irq_reg_expect(32'h0, 32'h0, 32'h0, "at the end");

  check(u_irqmon.high_checks != 0 && u_irqmon.low_checks != 0, $sformatf(
        "interrupt monitor: %0d checks high and %0d low, expected both",
        u_irqmon.high_checks,
        u_irqmon.low_checks
        ));
  finish_test("");
endtask
