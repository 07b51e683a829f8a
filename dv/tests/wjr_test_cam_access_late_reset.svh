// ============================================================================
// wjr_test_cam_access_late_reset.svh : Core reset late in a TAP register access
// ============================================================================

typedef enum int {
  LATE_RESET_WRITE,
  LATE_RESET_READ
} late_reset_op_e;

// Sweep and placement
localparam int unsigned LATE_RESET_LAST_IDLE = 6;
localparam int unsigned LATE_RESET_FIRST_DELAY = 5;
localparam int unsigned LATE_RESET_LAST_DELAY = 14;
localparam int unsigned LATE_RESET_SHORTEST = 4;
localparam int unsigned LATE_RESET_LONGEST = 30;
localparam int unsigned LATE_RESET_CORE_EDGES = 3;
localparam int unsigned LATE_RESET_RESULT_WAIT = 16;
localparam int unsigned LATE_RESET_PHASE_IDLE = 7;
localparam int unsigned LATE_RESET_WRITE_PASSES = 2;

typedef struct {
  late_reset_op_e op;
  int unsigned    idle;
  int unsigned    delay;
  int unsigned    length;
  logic [31:0]    data;
  longint         update_time;
  longint         fall_time;
  longint         in_reset_time;
  longint         release_time;
  longint         capture_time;
  longint         apb_done_time;
  access_t        early;
} late_reset_point_t;

// Rising edge of the core clock, for the phase of the Update-DR edge
longint late_reset_core_rise = 0;

always @(posedge core_clk) late_reset_core_rise = $time;

// The point whose result the next scan captures, and the segment captured
// before its request
late_reset_point_t late_reset_previous;
bit                late_reset_have_previous = 1'b0;
access_t           late_reset_before;

// Points and failures per operation, by BUSY at the scan after the reset,
// and in-flight points per idle count
int unsigned       late_reset_points               [2] [                     2];
int unsigned       late_reset_failed               [2] [                     2];
int unsigned       late_reset_repeated             [2];
int unsigned       late_reset_idle_points          [2] [LATE_RESET_LAST_IDLE+1];
int unsigned       late_reset_idle_failed          [2] [LATE_RESET_LAST_IDLE+1];

function automatic access_t late_reset_word(late_reset_point_t point);
  access_t word = '0;
  word[0]     = 1'b1;
  word[1]     = point.op == LATE_RESET_WRITE;
  word[35:4]  = (point.op == LATE_RESET_WRITE) ? point.data : 32'h0;
  word[47:36] = REG_PATTERN_COUNT;
  return word;
endfunction

// Idles in Run-Test/Idle for a drawn number of TCK cycles and then until a
// scan posted at the next TCK edge captures at least 16 TCK cycles after
// the last release of i_core_rst_n. An Update-DR edge within 20 ps of a core
// edge is avoided, so the order of the two edges never rests on the
// simulator's event order.
task automatic late_reset_wait(longint release_time);
  longint      period = u_clk.core_high + u_clk.core_low;
  longint      tck_period = 2 * u_tap.tck_half;
  longint      edges = chain_length() + 5;
  int unsigned extra = generator.range(0, LATE_RESET_PHASE_IDLE);
  forever begin
    longint last_edge;
    longint phase;
    @(posedge tck);
    #1;
    last_edge = $time - 1;
    phase     = (last_edge + edges * tck_period - late_reset_core_rise) % period;
    if (extra != 0) extra--;
    else if (last_edge + 3 * tck_period >= release_time + LATE_RESET_RESULT_WAIT * tck_period
             && phase > 20 && phase < period - 20)
      break;
  end
endtask

// ============================================================================
// Judgement of one point
// ============================================================================
// An access whose segment still showed BUSY after the core reset had begun
// must be performed after the reset. An access that showed BUSY low is held
// only to the bounds that hold for every access.
task automatic late_reset_judge(late_reset_point_t point, access_t final_result,
                                logic [31:0] count);
  longint             tck_period = 2 * u_tap.tck_half;
  int unsigned        op = point.op;
  bit                 busy = point.early[0];
  bit                 write = point.op == LATE_RESET_WRITE;
  logic        [31:0] early_data = point.early[35:4];
  logic        [31:0] final_data = final_result[35:4];
  string              problems = "";

  // Placement
  if (point.in_reset_time >= point.capture_time)
    problems = {problems, " core reset after the Capture-DR edge"};
  if (point.apb_done_time >= point.update_time)
    problems = {problems, " APB write after the request"};

  // Segment at the scan after the reset
  if (point.early[2]) problems = {problems, " OVERRUN (first scan)"};
  if (point.early[47:36] != REG_PATTERN_COUNT)
    problems = {problems, $sformatf(" ADDR 0x%03h (first scan)", point.early[47:36])};
  if (busy && {point.early[35:4], point.early[1]} != {late_reset_before[35:4], late_reset_before[1]})
    problems = {
      problems,
      $sformatf(" ERROR %0b RDATA 0x%08h with BUSY (first scan)", point.early[1], early_data)
    };
  if (!busy && point.early[1]) problems = {problems, " ERROR (first scan)"};
  if (!busy && !(early_data == 0 || (!write && early_data == point.data)))
    problems = {problems, $sformatf(" RDATA 0x%08h (first scan)", early_data)};

  // Segment 16 TCK cycles after the release
  if (final_result[0]) problems = {problems, " BUSY"};
  if (final_result[1]) problems = {problems, " ERROR"};
  if (final_result[2]) problems = {problems, " OVERRUN"};
  if (final_result[47:36] != REG_PATTERN_COUNT)
    problems = {problems, $sformatf(" ADDR 0x%03h", final_result[47:36])};
  if ((write || busy) ? final_data != 0 : !(final_data == 0 || final_data == point.data))
    problems = {problems, $sformatf(" RDATA 0x%08h", final_data)};

  // Register over APB
  if (!write ? count != 0 : busy ? count != point.data : !(count == 0 || count == point.data))
    problems = {problems, $sformatf(" PATTERN_COUNT 0x%08h", count)};

  // Tally
  late_reset_points[op][busy]++;
  if (!busy && (write ? count == point.data : final_data == 0)) late_reset_repeated[op]++;
  if (busy) late_reset_idle_points[op][point.idle]++;
  if (problems != "") begin
    late_reset_failed[op][busy]++;
    if (busy) late_reset_idle_failed[op][point.idle]++;
  end
  check(problems == "", $sformatf(
        "%s 0x%08h, j %0d, reset %0d ps after TCK edge j + 1 for %0d core cycles, BUSY %0b:%s",
        point.op.name(),
        point.data,
        point.idle,
        point.fall_time - point.update_time - (point.idle + 1) * tck_period,
        point.length,
        busy,
        problems
        ));
  note($sformatf(
       "%s j %0d delay %0d length %0d BUSY %0b:%s",
       point.op.name(),
       point.idle,
       point.delay,
       point.length,
       busy,
       problems
       ));
endtask

// ============================================================================
// One point of the sweep
// ============================================================================
// The scan that captures the result of the previous point requests the
// access of this one, and the APB steps run in its shift cycles. Without a
// request the scan only captures.
task automatic late_reset_point(late_reset_point_t point, bit request);
  longint                    updates;
  longint                    captures;
  longint                    update_time = 0;
  longint                    fall_time = 0;
  longint                    in_reset_time = 0;
  longint                    release_time = 0;
  longint                    apb_done_time = 0;
  logic    [STATUS_BITS-1:0] status;
  access_t                   final_result;
  access_t                   early = '0;
  logic    [           31:0] count = '0;

  late_reset_wait(late_reset_have_previous ? late_reset_previous.release_time : 0);
  updates  = u_tap.updates_dr;
  captures = u_tap.captures_dr;
  fork
    // Host
    begin
      network_scan(1'b0, 1'b1, request ? late_reset_word(point) : '0, status, final_result);
      if (request) begin
        if (point.idle != 0) tap_steps(point.idle, 1'b0);
        network_scan(1'b0, 1'b1, '0, status, early);
      end
    end

    // Previous register value, then the value that a read must not return
    begin
      wait (u_tap.captures_dr != captures);
      read_reg(REG_PATTERN_COUNT, count);
      if (request && point.op == LATE_RESET_READ) write_reg(REG_PATTERN_COUNT, point.data);
      apb_done_time = $time;
    end

    // Core reset
    if (request) begin
      wait (u_tap.updates_dr != updates);
      update_time = $time;
      repeat (point.idle + 1) @(posedge tck);
      repeat (point.delay) @(posedge core_clk);
      @(negedge core_clk);
      core_rst_n = 1'b0;
      fall_time  = $time;
      // In reset from the third core edge after the first that samples it low
      repeat (LATE_RESET_CORE_EDGES + 1) @(posedge core_clk);
      in_reset_time = $time;
      repeat (point.length - LATE_RESET_CORE_EDGES) @(negedge core_clk);
      core_rst_n   = 1'b1;
      release_time = $time;
    end
  join

  if (late_reset_have_previous) late_reset_judge(late_reset_previous, final_result, count);
  late_reset_before        = final_result;
  point.update_time        = update_time;
  point.fall_time          = fall_time;
  point.in_reset_time      = in_reset_time;
  point.release_time       = release_time;
  point.capture_time       = u_tap.capture_dr_time;
  point.apb_done_time      = apb_done_time;
  point.early              = early;
  late_reset_previous      = point;
  late_reset_have_previous = request;
endtask

// ============================================================================
// Test
// ============================================================================
// NETWORK is selected with SIB 1 alone open. Every point requests a write of
// PATTERN_COUNT, or a read of it after an APB write, idles j TCK cycles and
// scans the segment with START clear. i_core_rst_n falls after TCK edge
// j + 1 from the Update-DR edge and a number of core edges, so that the
// core domain is in reset three core edges later, before the Capture-DR edge
// of that scan. Writes sweep j and the delay twice, reads once, with drawn
// reset lengths.
task automatic test_cam_access_late_reset();
  logic              [STATUS_BITS-1:0] status;
  access_t                             result;
  late_reset_point_t                   point;
  int unsigned                         total = 0;
  int unsigned                         total_failed = 0;
  int unsigned                         in_flight = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 400000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  clear_records();
  apply_reset(20);
  tap_forget();
  tap_go_idle();
  tap_select(IR_NETWORK);
  network_scan(1'b0, 1'b1, '0, status, result);

  // Sweep
  for (int pass = 0; pass <= LATE_RESET_WRITE_PASSES; pass++) begin
    for (int idle = 0; idle <= LATE_RESET_LAST_IDLE; idle++) begin
      for (int delay = LATE_RESET_FIRST_DELAY; delay <= LATE_RESET_LAST_DELAY; delay++) begin
        point.op     = (pass < LATE_RESET_WRITE_PASSES) ? LATE_RESET_WRITE : LATE_RESET_READ;
        point.idle   = idle;
        point.delay  = delay;
        point.length = generator.range(LATE_RESET_SHORTEST, LATE_RESET_LONGEST);
        do point.data = generator.next(); while (point.data == 0);
        late_reset_point(point, 1'b1);
      end
    end
  end
  late_reset_point(point, 1'b0);

  // Summary
  for (int op = 0; op < 2; op++) begin
    late_reset_op_e kind = late_reset_op_e'(op);
    string          by_idle = "";
    for (int idle = 0; idle <= LATE_RESET_LAST_IDLE; idle++)
    by_idle = {
      by_idle,
      $sformatf(" %0d/%0d", late_reset_idle_failed[op][idle], late_reset_idle_points[op][idle])
    };
    $display("INFO %s: %s: BUSY high after the reset in %0d points, %0d failed", test_name,
             kind.name(), late_reset_points[op][1], late_reset_failed[op][1]);
    $display(
        "INFO %s: %s: BUSY low after the reset in %0d points, %0d failed, %0d performed after the reset",
        test_name, kind.name(), late_reset_points[op][0], late_reset_failed[op][0],
        late_reset_repeated[op]);
    $display("INFO %s: %s: failed of BUSY-high points for j = 0 to %0d:%s", test_name, kind.name(),
             LATE_RESET_LAST_IDLE, by_idle);
    total += late_reset_points[op][0] + late_reset_points[op][1];
    total_failed += late_reset_failed[op][0] + late_reset_failed[op][1];
    in_flight += late_reset_points[op][1];
  end
  finish_test($sformatf(
              ", %0d points of core reset late in a TAP access (%0d in flight), %0d failed",
              total,
              in_flight,
              total_failed
              ));
endtask
