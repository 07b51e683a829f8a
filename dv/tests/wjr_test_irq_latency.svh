// ============================================================================
// wjr_test_irq_latency.svh : o_irq latency from register access edges
// ============================================================================

localparam int unsigned IRQ_LATENCY_HOLD = 8;
localparam int unsigned IRQ_LATENCY_POLLS = 400;
localparam logic [31:0] IRQ_LATENCY_SW_ABORT = 32'h0000_0010;
localparam logic [31:0] IRQ_LATENCY_START_REFUSED = 32'h0000_1000;
localparam logic [31:0] IRQ_LATENCY_CONFIG = 32'h0000_2000;
localparam logic [31:0] IRQ_LATENCY_DONE = 32'h0000_0001;
localparam logic [31:0] IRQ_LATENCY_DONE_ENABLE = 32'h0001_0000;

// ============================================================================
// Trace
// ============================================================================
// Cycle n ends at the n-th rising core edge. o_irq is sampled on the falling
// edge inside each cycle and kept under the number of that cycle, which the
// rising edge before it has counted. PREADY changes just after a rising edge,
// so it is sampled there too, and the rising edge that ends the cycle uses
// that sample with PSEL and PENABLE, which the master drives on the falling
// edge.
longint irq_latency_cycle = 0;
bit     irq_latency_on = 1'b0;
logic   irq_latency_trace        [longint];
logic   irq_latency_pready = 1'b0;
longint irq_latency_setup = -1;
longint irq_latency_access = -1;
longint irq_latency_access_setup = -1;

always @(negedge core_clk) begin
  irq_latency_pready = apb_pready;
  if (irq_latency_on) irq_latency_trace[irq_latency_cycle+1] = irq;
end

always @(posedge core_clk) begin
  irq_latency_cycle++;
  if (apb_psel && !apb_penable) irq_latency_setup = irq_latency_cycle;
  if (apb_psel && apb_penable && irq_latency_pready) begin
    irq_latency_access       = irq_latency_cycle;
    irq_latency_access_setup = irq_latency_setup;
  end
end

task automatic irq_latency_trace_start();
  irq_latency_trace.delete();
  irq_latency_access = -1;
  irq_latency_on     = 1'b1;
endtask

function automatic longint irq_latency_first();
  longint n = 0;
  void'(irq_latency_trace.first(n));
  return n;
endfunction

function automatic longint irq_latency_last();
  longint n = 0;
  void'(irq_latency_trace.last(n));
  return n;
endfunction

// o_irq in cycle n, X outside the trace
function automatic logic irq_latency_at(longint n);
  return irq_latency_trace.exists(n) ? irq_latency_trace[n] : 1'bx;
endfunction

// ============================================================================
// Register model
// ============================================================================
logic [31:0] irq_latency_error = '0;
logic [31:0] irq_latency_event = '0;
logic [31:0] irq_latency_enable = '0;

function automatic logic irq_latency_level();
  return |({irq_latency_event[1:0] & irq_latency_enable[17:16],
            irq_latency_error[15:0] & irq_latency_enable[15:0]});
endfunction

function automatic void irq_latency_apply(logic [11:0] address, logic [31:0] data,
                                          logic [31:0] error_set);
  case (address)
    REG_ERROR:      irq_latency_error &= ~data;
    REG_EVENT:      irq_latency_event &= ~data;
    REG_IRQ_ENABLE: irq_latency_enable = data & 32'h0003_FFFF;
    default:        ;
  endcase
  irq_latency_error |= error_set;
endfunction

task automatic irq_latency_expect_regs(string what);
  logic [31:0] data;
  read_reg(REG_ERROR, data);
  check(data == irq_latency_error, $sformatf(
        "%s: ERROR 0x%08h, expected 0x%08h", what, data, irq_latency_error));
  read_reg(REG_EVENT, data);
  check(data == irq_latency_event, $sformatf(
        "%s: EVENT 0x%08h, expected 0x%08h", what, data, irq_latency_event));
  read_reg(REG_IRQ_ENABLE, data);
  check(data == irq_latency_enable, $sformatf(
        "%s: IRQ_ENABLE 0x%08h, expected 0x%08h", what, data, irq_latency_enable));
endtask

// ============================================================================
// One write and the cycles around its access edge
// ============================================================================
// The write changes the register at its access edge A, the edge that ends
// access cycle A, and sets the ERROR bits in error_set at the same edge.
// o_irq must change at edge A + 1, so it keeps the old level in every cycle
// up to A + 1 and has the new level from cycle A + 2 for IRQ_LATENCY_HOLD
// cycles. A write that leaves the level alone must leave o_irq steady.
int unsigned irq_latency_edges = 0;

task automatic irq_latency_write(logic [11:0] address, logic [31:0] data, logic [31:0] error_set,
                                 string what);
  logic        level_before = irq_latency_level();
  logic        level_after;
  longint      access;
  longint      first;
  longint      changed = -1;
  int unsigned wrong = 0;
  longint      first_wrong = 0;

  repeat ($urandom_range(3, 0)) @(posedge core_clk);
  irq_latency_apply(address, data, error_set);
  level_after = irq_latency_level();
  irq_latency_trace_start();
  write_reg(address, data);
  repeat (IRQ_LATENCY_HOLD + 2) @(posedge core_clk);
  irq_latency_on = 1'b0;
  access         = irq_latency_access;
  first          = irq_latency_first();
  if (access < 0) begin
    check(1'b0, $sformatf("%s: access phase not seen", what));
    return;
  end

  for (longint n = first; n <= access + 1 + IRQ_LATENCY_HOLD; n++) begin
    logic expected = (n <= access + 1) ? level_before : level_after;
    logic level = irq_latency_at(n);
    if (level !== expected) begin
      if (wrong == 0) first_wrong = n;
      wrong++;
    end
    if (changed < 0 && n > first && level !== irq_latency_at(n - 1)) changed = n;
  end
  if (level_before != level_after) irq_latency_edges++;
  check(wrong == 0, $sformatf(
        "%s: o_irq %0b to %0b expected at edge A + 1, %0d of %0d cycles wrong, first in cycle A + (%0d), first change in cycle A + (%0d), A = %0d",
        what,
        level_before,
        level_after,
        wrong,
        access + 2 + IRQ_LATENCY_HOLD - first,
        first_wrong - access,
        (changed < 0) ? 0 : changed - access,
        access
        ));
endtask

// ============================================================================
// Abort and the end of the session
// ============================================================================
// EVENT.DONE is set in the cycle in which STATUS.BUSY falls, an edge that
// the ports do not show. STATUS is polled with back-to-back reads, each of
// which returns its setup cycle s. With DONE the only enabled bit, a read
// with BUSY high at s needs o_irq low up to cycle s + 1, and one with BUSY
// low needs it high from s + 1 on.
task automatic irq_latency_abort(string what);
  logic   [31:0] status;
  longint        busy_setup = -1;
  longint        idle_setup = -1;
  longint        abort_access;
  longint        first;
  longint        last;
  int unsigned   polls = 0;
  int unsigned   wrong = 0;

  irq_latency_trace_start();
  write_reg(REG_CMD, CMD_ABORT);
  abort_access = irq_latency_access;
  do begin
    read_reg(REG_STATUS, status);
    polls++;
    if (status[0]) busy_setup = irq_latency_access_setup;
    else idle_setup = irq_latency_access_setup;
  end while (status[0] && polls < IRQ_LATENCY_POLLS);
  repeat (IRQ_LATENCY_HOLD) @(posedge core_clk);
  irq_latency_on = 1'b0;
  first          = irq_latency_first();
  last           = irq_latency_last();
  check(idle_setup >= 0, $sformatf("%s: STATUS.BUSY high in %0d polls", what, polls));
  if (idle_setup < 0 || abort_access < 0) return;

  // Low until the abort has acted and while BUSY read high
  for (longint n = first; n <= abort_access + 1; n++) if (irq_latency_at(n) !== 1'b0) wrong++;
  for (longint n = abort_access + 2; n <= busy_setup + 1; n++)
  if (irq_latency_at(n) !== 1'b0) wrong++;
  for (longint n = idle_setup + 1; n <= last; n++) if (irq_latency_at(n) !== 1'b1) wrong++;
  check(wrong == 0, $sformatf(
        "%s: o_irq wrong in %0d cycles, abort access cycle %0d, BUSY high at %0d, low at %0d",
        what,
        wrong,
        abort_access,
        busy_setup,
        idle_setup
        ));
  irq_latency_event |= IRQ_LATENCY_DONE;
  irq_latency_error |= IRQ_LATENCY_SW_ABORT;
endtask

// An LBIST session of one partition whose grant never comes, so it stays
// busy until it is aborted
task automatic irq_latency_session_config(int unsigned part);
  write_reg(REG_CTRL, 32'd1);
  write_reg(REG_PART_ENABLE, 32'(1) << part);
  write_reg(REG_CHAIN_LEN + 12'(4 * part), 32'd8);
  write_reg(REG_SHIFT_CFG, 32'h0);
  write_reg(REG_CAPTURE_CFG, 32'h0000_0010);
  write_reg(REG_PATTERN_COUNT, 32'd1);
  write_reg(REG_GRANT_TIMEOUT, 32'd0);
  write_reg(REG_RUN_WATCHDOG, 32'd0);
  u_sm.refuse = 1'b1;
endtask

// ============================================================================
// Test
// ============================================================================
task automatic test_irq_latency();
  logic        [31:0] status;
  int unsigned        part = $urandom_range(NUM_PARTITIONS - 1, 0);
  logic        [31:0] refused = IRQ_LATENCY_START_REFUSED;
  logic        [31:0] config_error = IRQ_LATENCY_CONFIG;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 50000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  apply_reset(20);
  irq_latency_expect_regs("after reset");

  // Refused start in functional mode, cleared by a write of one
  irq_latency_write(REG_IRQ_ENABLE, refused, '0, "START_REFUSED enabled");
  irq_latency_write(REG_CMD, CMD_START, refused, "start refused in functional mode");
  irq_latency_expect_regs("START_REFUSED set");
  irq_latency_write(REG_ERROR, refused, '0, "START_REFUSED cleared");

  // Enable written while the bit is set
  irq_latency_write(REG_IRQ_ENABLE, '0, '0, "enables cleared");
  irq_latency_write(REG_CMD, CMD_START, refused, "start refused, enable clear");
  irq_latency_write(REG_IRQ_ENABLE, refused, '0, "START_REFUSED enabled while set");
  irq_latency_write(REG_IRQ_ENABLE, '0, '0, "START_REFUSED enable cleared while set");
  irq_latency_write(REG_IRQ_ENABLE, refused | config_error, '0, "START_REFUSED enabled again");
  irq_latency_expect_regs("START_REFUSED set, enabled with CONFIG");
  irq_latency_write(REG_ERROR, refused, '0, "START_REFUSED cleared again");

  // Start with no active partition
  write_reg(REG_CTRL, 32'd1);
  write_reg(REG_PART_ENABLE, 32'h0);
  irq_latency_write(REG_CMD, CMD_START, config_error, "start with no active partition");
  irq_latency_expect_regs("CONFIG set");
  irq_latency_write(REG_ERROR, config_error, '0, "CONFIG cleared");

  // Start while busy
  irq_latency_session_config(part);
  irq_latency_write(REG_CMD, CMD_START, '0, "start accepted");
  read_reg(REG_STATUS, status);
  check(status[0], $sformatf("STATUS 0x%08h after a start with no grant, expected BUSY", status));
  irq_latency_write(REG_CMD, CMD_START, refused, "start refused while busy");
  irq_latency_write(REG_ERROR, refused, '0, "START_REFUSED cleared while busy");

  // DONE raised by an abort and cleared by a write of one
  irq_latency_write(REG_IRQ_ENABLE, IRQ_LATENCY_DONE_ENABLE, '0, "DONE enabled");
  irq_latency_abort("abort with DONE enabled");
  irq_latency_expect_regs("after the abort");
  irq_latency_write(REG_EVENT, IRQ_LATENCY_DONE, '0, "DONE cleared");

  // DONE set with its enable clear, then enabled. Clearing it leaves
  // SW_ABORT pending.
  irq_latency_write(REG_IRQ_ENABLE, '0, '0, "enables cleared before the second session");
  irq_latency_write(REG_CMD, CMD_START, '0, "second start accepted");
  write_reg(REG_CMD, CMD_ABORT);
  wait_idle(4, status);
  irq_latency_event |= IRQ_LATENCY_DONE;
  irq_latency_error |= IRQ_LATENCY_SW_ABORT;
  irq_latency_expect_regs("after the second abort");
  irq_latency_write(REG_IRQ_ENABLE, IRQ_LATENCY_DONE_ENABLE, '0, "DONE enabled while set");
  irq_latency_write(REG_IRQ_ENABLE, IRQ_LATENCY_DONE_ENABLE | IRQ_LATENCY_SW_ABORT, '0,
                    "SW_ABORT enabled beside DONE");
  irq_latency_write(REG_EVENT, IRQ_LATENCY_DONE, '0, "DONE cleared, SW_ABORT pending");
  irq_latency_write(REG_ERROR, IRQ_LATENCY_SW_ABORT, '0, "SW_ABORT cleared");
  irq_latency_expect_regs("at the end");
  u_sm.refuse = 1'b0;

  finish_test($sformatf(", %0d writes moved o_irq, partition %0d", irq_latency_edges, part));
endtask
