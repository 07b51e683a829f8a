// ============================================================================
// wjr_test_cam_access_reset.svh : TAP register access across a core reset
// ============================================================================

typedef enum int {
  ACCESS_RESET_WRITE,
  ACCESS_RESET_READ,
  ACCESS_RESET_START
} access_reset_op_e;

typedef enum int {
  ACCESS_RESET_IN_FLIGHT,
  ACCESS_RESET_AFTER,
  ACCESS_RESET_UNDECIDED
} access_reset_class_e;

localparam int unsigned ACCESS_RESET_LAST_START = 24;
localparam int unsigned ACCESS_RESET_PHASES = 3;
localparam int unsigned ACCESS_RESET_RESULT_WAIT = 16;
localparam int unsigned ACCESS_RESET_NUM_LENGTHS = 7;
localparam int unsigned ACCESS_RESET_LENGTHS[ACCESS_RESET_NUM_LENGTHS] = '{2, 3, 5, 8, 13, 21, 30};
localparam int unsigned ACCESS_RESET_LAST_CAPTURE = ACCESS_WAIT + 3;
localparam int unsigned ACCESS_RESET_REPORTED = 12;
localparam logic [31:0] ACCESS_RESET_START_REFUSED = 32'h0000_1000;

// Rising edge of the core clock, for the phase of the Update-DR edge
longint access_reset_core_rise = 0;

always @(posedge core_clk) access_reset_core_rise = $time;

// TCK edges after the Update-DR edge at which the calibration captured BUSY
// last high and first low, per kind (write or read) and phase bucket
int          access_reset_busy_high    [2][      ACCESS_RESET_PHASES];
int          access_reset_busy_low     [2][      ACCESS_RESET_PHASES];

// Points run, and failed points per operation and class
int unsigned access_reset_points       [3][                        3];
int unsigned access_reset_failed       [3][                        3];
bit          access_reset_fail_start   [3][ACCESS_RESET_LAST_START+1];
int unsigned access_reset_reported = 0;

function automatic access_t access_reset_word(access_reset_op_e op, logic [31:0] wdata);
  access_t word = '0;
  word[0] = 1'b1;
  word[1] = op != ACCESS_RESET_READ;
  case (op)
    ACCESS_RESET_WRITE: begin
      word[35:4]  = wdata;
      word[47:36] = REG_PATTERN_COUNT;
    end
    ACCESS_RESET_READ: word[47:36] = REG_ID;
    default: begin
      word[35:4]  = CMD_START;
      word[47:36] = REG_CMD;
    end
  endcase
  return word;
endfunction

// Waits in Run-Test/Idle until a scan posted at the next TCK edge would
// place its Update-DR edge in the given third of the core period. The scan
// from Run-Test/Idle has length + 5 rising edges, the last of which is the
// Update-DR edge. A phase within 20 ps of a core edge is skipped, so no
// edge of one clock meets an edge of the other.
task automatic access_reset_align(int unsigned bucket);
  longint period = u_clk.core_high + u_clk.core_low;
  longint tck_period = 2 * u_tap.tck_half;
  longint edges = chain_length() + 5;
  for (int n = 0; n < 32; n++) begin
    longint update;
    longint phase;
    @(posedge tck);
    #1;
    update = $time - 1 + edges * tck_period;
    phase  = (update - access_reset_core_rise) % period;
    if (phase > 20 && phase < period - 20 && phase * ACCESS_RESET_PHASES / period == bucket) break;
  end
endtask

// ============================================================================
// Calibration of BUSY
// ============================================================================
// Without a reset, an access is requested and its segment captured at TCK
// edge 3 + j after the Update-DR edge, for j from 0 up to the first capture
// that reads BUSY low. A capture after ACCESS_WAIT idle cycles must read it
// low, and then the result of the access.
task automatic access_reset_calibrate(int unsigned kind, int unsigned bucket);
  access_reset_op_e op = (kind == 0) ? ACCESS_RESET_WRITE : ACCESS_RESET_READ;
  access_reset_busy_high[kind][bucket] = 0;
  access_reset_busy_low[kind][bucket]  = -1;
  for (int j = 0; j <= ACCESS_WAIT; j++) begin
    logic    [STATUS_BITS-1:0] status;
    access_t                   result;
    access_reset_align(bucket);
    network_scan(1'b0, 1'b1, access_reset_word(op, generator.next()), status, result);
    if (j != 0) tap_steps(j, 1'b0);
    network_scan(1'b0, 1'b1, '0, status, result);
    if (result[0]) begin
      access_reset_busy_high[kind][bucket] = j + 3;
      continue;
    end
    access_reset_busy_low[kind][bucket] = j + 3;
    check(result[2:1] == 2'b00 && result[35:4] == ((kind == 0) ? 32'h0 : ID_VALUE), $sformatf(
          "calibration of %s, phase %0d: captured ERROR %0b OVERRUN %0b RDATA 0x%08h",
          op.name(),
          bucket,
          result[1],
          result[2],
          result[35:4]
          ));
    break;
  end
  check(access_reset_busy_low[kind][bucket] >= 0, $sformatf(
        "calibration of %s, phase %0d: BUSY still high at TCK edge %0d after the Update-DR edge",
        op.name(),
        bucket,
        ACCESS_RESET_LAST_CAPTURE
        ));
  if (access_reset_busy_low[kind][bucket] < 0)
    access_reset_busy_low[kind][bucket] = ACCESS_RESET_LAST_CAPTURE + 1;
  $display("INFO %s: %s in phase %0d: BUSY captured high up to TCK edge %0d, low from edge %0d",
           test_name, op.name(), bucket, access_reset_busy_high[kind][bucket],
           access_reset_busy_low[kind][bucket]);
endtask

// ============================================================================
// One point of the sweep
// ============================================================================
// The reset counts as in flight when the core domain is in reset before the
// TCK edge at which BUSY was last captured high, and as after the access
// when i_core_rst_n falls after the edge at which it was first captured
// low. Both bounds keep one TCK period of margin, because the calibration
// ran at another phase inside the same third of the core period. The
// internal reset is taken as starting three core edges after the first
// edge that samples i_core_rst_n low.
task automatic access_reset_point(access_reset_op_e op, int unsigned bucket, int unsigned start,
                                  int unsigned length, bit tap_readback);
  longint                                period = u_clk.core_high + u_clk.core_low;
  longint                                tck_period = 2 * u_tap.tck_half;
  int unsigned                           kind = (op == ACCESS_RESET_READ) ? 1 : 0;
  logic                [           31:0] wdata = generator.next() | 32'h1;
  logic                [           31:0] data;
  logic                [           31:0] status_reg;
  logic                [STATUS_BITS-1:0] status;
  access_t                               result;
  longint                                updates;
  longint                                update_time = 0;
  longint                                fall_time = 0;
  longint                                phase;
  longint                                in_reset;
  access_reset_class_e                   point_class;
  logic                [           11:0] address;
  string                                 problems = "";

  // Request and core reset
  access_reset_align(bucket);
  updates = u_tap.updates_dr;
  fork
    network_scan(1'b0, 1'b1, access_reset_word(op, wdata), status, result);
    begin
      wait (u_tap.updates_dr != updates);
      update_time = $time;
      repeat (start) @(posedge core_clk);
      @(negedge core_clk);
      core_rst_n = 1'b0;
      fall_time  = $time;
      repeat (length) @(negedge core_clk);
      core_rst_n = 1'b1;
    end
  join
  phase = (update_time - access_reset_core_rise) % period;
  if (phase < 0) phase += period;
  in_reset = fall_time + u_clk.core_low + 3 * period - update_time;
  if (in_reset < access_reset_busy_high[kind][bucket] * tck_period - tck_period)
    point_class = ACCESS_RESET_IN_FLIGHT;
  else if (fall_time - update_time > access_reset_busy_low[kind][bucket] * tck_period + tck_period)
    point_class = ACCESS_RESET_AFTER;
  else point_class = ACCESS_RESET_UNDECIDED;

  // Result after the reset
  tap_steps(ACCESS_RESET_RESULT_WAIT, 1'b0);
  network_scan(1'b0, 1'b1, '0, status, result);
  address = (op == ACCESS_RESET_WRITE) ? REG_PATTERN_COUNT : (op == ACCESS_RESET_READ) ? REG_ID
            : REG_CMD;
  if (result[0]) problems = {problems, " BUSY"};
  if (result[1]) problems = {problems, " ERROR"};
  if (result[2]) problems = {problems, " OVERRUN"};
  if (result[47:36] != address) problems = {problems, $sformatf(" ADDR 0x%03h", result[47:36])};
  if (result[35:4] != ((op == ACCESS_RESET_READ) ? ID_VALUE : 32'h0))
    problems = {problems, $sformatf(" RDATA 0x%08h", result[35:4])};

  // Register state over APB, and over the TAP where asked
  case (op)
    ACCESS_RESET_WRITE: begin
      bit written;
      read_reg(REG_PATTERN_COUNT, data);
      written = data == wdata;
      if (!(data == wdata || data == 0)
          || (point_class == ACCESS_RESET_IN_FLIGHT && !written)
          || (point_class == ACCESS_RESET_AFTER && written))
        problems = {problems, $sformatf(" PATTERN_COUNT 0x%08h (APB)", data)};
      if (tap_readback) begin
        access_t        request = '0;
        logic    [31:0] apb_value = data;
        request[0]     = 1'b1;
        request[47:36] = REG_PATTERN_COUNT;
        network_scan(1'b0, 1'b1, request, status, result);
        tap_steps(ACCESS_WAIT, 1'b0);
        network_scan(1'b0, 1'b1, '0, status, result);
        if (result[2:0] != 0 || result[35:4] != apb_value)
          problems = {
            problems,
            $sformatf(
                " PATTERN_COUNT 0x%08h (TAP), segment bits 2:0 %03b", result[35:4], result[2:0]
            )
          };
      end
    end
    ACCESS_RESET_START: begin
      // A start with CTRL.MODE at its reset value is refused, so the start
      // performed after the reset shows as ERROR.START_REFUSED alone. A start
      // performed before the reset is cleared by it.
      bit refused;
      read_reg(REG_ERROR, data);
      read_reg(REG_STATUS, status_reg);
      refused = data == ACCESS_RESET_START_REFUSED;
      if (!(refused || data == 0) || (point_class == ACCESS_RESET_IN_FLIGHT && !refused)
          || (point_class == ACCESS_RESET_AFTER && refused))
        problems = {problems, $sformatf(" ERROR 0x%08h", data)};
      if (status_reg != 0) problems = {problems, $sformatf(" STATUS 0x%08h", status_reg)};
    end
    default: ;
  endcase

  // Tally
  access_reset_points[op][point_class]++;
  if (problems != "") begin
    access_reset_failed[op][point_class]++;
    access_reset_fail_start[op][start] = 1'b1;
    if (access_reset_reported < ACCESS_RESET_REPORTED) begin
      access_reset_reported++;
      $display(
          "ERROR %s: %s, reset %0d core cycles after the Update-DR edge for %0d, phase %0d ps, %s:%s",
          test_name, op.name(), start, length, phase, point_class.name(), problems);
    end
  end
  note($sformatf(
       "%s start %0d length %0d phase %0d %s:%s",
       op.name(),
       start,
       length,
       phase,
       point_class.name(),
       problems
       ));
endtask

// ============================================================================
// Test
// ============================================================================
// NETWORK is selected with SIB 1 alone open. For each third of the core
// period the BUSY window of a write and of a read is calibrated first. Then
// a write of PATTERN_COUNT and a read of ID are requested, and i_core_rst_n
// falls 0 to 24 core cycles after the Update-DR edge and stays low for a
// length drawn from the list in rotation. Two points per kind and phase
// reset the core well after BUSY fell. A write of CMD.START is swept the
// same way at one phase. After the reset the host waits 16 TCK cycles in
// Run-Test/Idle, the bound of an access in flight at a core reset, and scans
// the segment.
task automatic test_cam_access_reset();
  logic        [STATUS_BITS-1:0] status;
  access_t                       result;
  int unsigned                   rotation = seed;
  int unsigned                   total = 0;
  int unsigned                   total_failed = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 400000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  clear_records();
  apply_reset(20);
  tap_forget();
  tap_go_idle();
  tap_select(IR_NETWORK);
  network_scan(1'b0, 1'b1, '0, status, result);

  // Calibration
  for (int bucket = 0; bucket < ACCESS_RESET_PHASES; bucket++) begin
    access_reset_calibrate(0, bucket);
    access_reset_calibrate(1, bucket);
  end

  // Sweep of write and read
  for (int op = 0; op < 2; op++) begin
    for (int bucket = 0; bucket < ACCESS_RESET_PHASES; bucket++) begin
      longint tck_period = 2 * u_tap.tck_half;
      longint period = u_clk.core_high + u_clk.core_low;
      int unsigned after = int'(((access_reset_busy_low[op][bucket] + 1) * tck_period + period - 1)
                                / period) + 1;
      for (int start = 0; start <= ACCESS_RESET_LAST_START; start++) begin
        int unsigned length = ACCESS_RESET_LENGTHS[(start + 2 * bucket + 3 * op + rotation)
                                                   % ACCESS_RESET_NUM_LENGTHS];
        access_reset_point(access_reset_op_e'(op), bucket, start, length, start % 5 == 0);
      end
      access_reset_point(access_reset_op_e'(op), bucket, after, 2, 1'b1);
      access_reset_point(access_reset_op_e'(op), bucket, after + 6, 30, 1'b0);
    end
  end

  // Start command, whose repetition would be visible
  for (int start = 0; start <= ACCESS_RESET_LAST_START; start += 2) begin
    access_reset_point(ACCESS_RESET_START, start % ACCESS_RESET_PHASES, start,
                       ACCESS_RESET_LENGTHS[(start+rotation)%ACCESS_RESET_NUM_LENGTHS], 1'b0);
  end

  // Summary
  for (int op = 0; op < 3; op++) begin
    access_reset_op_e kind = access_reset_op_e'(op);
    string            starts = "";
    int unsigned      points = 0;
    int unsigned      failed = 0;
    for (int c = 0; c < 3; c++) begin
      points += access_reset_points[op][c];
      failed += access_reset_failed[op][c];
    end
    for (int start = 0; start <= ACCESS_RESET_LAST_START; start++)
    if (access_reset_fail_start[op][start]) starts = {starts, $sformatf(" %0d", start)};
    if (starts != "") starts = {", failing reset starts", starts};
    $display(
        "INFO %s: %s: %0d points (%0d in flight, %0d after BUSY fell, %0d undecided), %0d failed (%0d, %0d, %0d)%s",
        test_name, kind.name(), points, access_reset_points[op][0], access_reset_points[op][1],
        access_reset_points[op][2], failed, access_reset_failed[op][0], access_reset_failed[op][1],
        access_reset_failed[op][2], starts);
    check(failed == 0, $sformatf("%s: %0d of %0d points failed", kind.name(), failed, points));
    total += points;
    total_failed += failed;
  end
  finish_test($sformatf(
              ", %0d points of core reset after a TAP access, %0d failed", total, total_failed));
endtask
