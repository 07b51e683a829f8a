// ============================================================================
// wjr_tb_tap_host.sv : IEEE 1149.1 TAP host with its own TCK
// ============================================================================

`timescale 1ps / 1ps

module wjr_tb_tap_host
  import wjr_tb_pkg::ERROR_PRINT_LIMIT;
#(
  parameter int unsigned MAX_SCAN = 512
) (
  output logic o_tck,
  output logic o_trst_n,
  output logic o_tms,
  output logic o_tdi,
  input  logic i_tdo,
  input  logic i_tdo_en
);

  typedef logic [MAX_SCAN-1:0] scan_t;

  typedef enum int {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  // ==========================================================================
  // Settings and record
  // ==========================================================================
  // 50 MHz TCK. TMS and TDI change on the falling edge and TDO is sampled on
  // the rising edge, so the host never races the TAP.
  int unsigned tck_half = 10000;
  bit          tck_run = 1'b1;
  bit          check_tdo_en = 1'b1;

  tap_state_e  state = TEST_LOGIC_RESET;
  bit          state_known = 1'b0;
  int unsigned errors = 0;
  longint      tck_edges = 0;
  longint      updates_dr = 0;
  longint      captures_dr = 0;
  longint      capture_dr_time = 0;
  longint      reset_entry_time = 0;

  // TRST falls 1 ns after time zero. A two-state simulator has no X-to-0
  // edge, so a TRST that is low from time zero would never trigger the
  // asynchronous reset that the power-up level gives in silicon.
  initial begin
    o_tck    = 1'b0;
    o_trst_n = 1'b1;
    o_tms    = 1'b1;
    o_tdi    = 1'b0;
    #1000;
    o_trst_n = 1'b0;
  end

  // ==========================================================================
  // TCK
  // ==========================================================================
  // A stopped TCK parks low and restarts with a whole low phase.
  initial begin
    #11;
    forever begin
      if (tck_run) begin
        #(tck_half);
        o_tck = 1'b1;
        #(tck_half);
        o_tck = 1'b0;
      end else begin
        #(tck_half);
      end
    end
  end

  // ==========================================================================
  // State follower
  // ==========================================================================
  function automatic tap_state_e next_state(tap_state_e current, logic tms);
    case (current)
      TEST_LOGIC_RESET: return tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    return tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        return tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         return tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         return tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        return tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        return tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         return tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         return tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        return tms ? SELECT_DR : RUN_TEST_IDLE;
      default:          return TEST_LOGIC_RESET;
    endcase
  endfunction

  // The TAP follows TMS on every rising edge, whoever drives it. TRST puts
  // it in Test-Logic-Reset at once, and TMS is ignored on the first two
  // rising edges after TRST rises, while the release is synchronized.
  int unsigned ignore_edges = 0;

  function automatic void report(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR %s", message);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("ERROR TAP: more than %0d errors, later ones are counted but not printed",
               ERROR_PRINT_LIMIT);
    end
  endfunction

  always @(posedge o_tck or negedge o_trst_n) begin
    if (!o_trst_n) begin
      if (state != TEST_LOGIC_RESET || !state_known) reset_entry_time = $time;
      state        <= TEST_LOGIC_RESET;
      state_known  <= 1'b1;
      ignore_edges <= 2;
    end else if (ignore_edges != 0) begin
      tck_edges++;
      ignore_edges <= ignore_edges - 1;
    end else begin
      tck_edges++;
      if (state_known && check_tdo_en) begin
        if (i_tdo_en !== (state == SHIFT_DR || state == SHIFT_IR)) begin
          report($sformatf("TAP: TDO enable %b in state %s at %0t", i_tdo_en, state.name(), $time));
        end
      end
      if (state == UPDATE_DR) updates_dr++;
      if (state == CAPTURE_DR) begin
        captures_dr++;
        capture_dr_time = $time;
      end
      if (state != TEST_LOGIC_RESET && next_state(state, o_tms) == TEST_LOGIC_RESET)
        reset_entry_time = $time;
      state <= next_state(state, o_tms);
    end
  end

  // TDO changes only on the falling edge
  always @(i_tdo) begin
    if (o_trst_n && tck_run && o_tck === 1'b1 && state_known) begin
      report($sformatf("TAP: TDO changed while TCK was high at %0t", $time));
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================
  // One TCK cycle with the given TMS and TDI, returning the TDO that the
  // rising edge of that cycle saw
  task automatic step(input logic tms, input logic tdi, output logic tdo);
    @(negedge o_tck);
    o_tms = tms;
    o_tdi = tdi;
    @(posedge o_tck);
    tdo = i_tdo;
    #1;
  endtask

  task automatic steps(input int unsigned count, input logic tms);
    logic unused;
    repeat (count) step(tms, 1'b0, unused);
  endtask

  // Waits in Run-Test/Idle, or any state with TMS low
  task automatic idle(input int unsigned cycles);
    steps(cycles, 1'b0);
  endtask

  // Five cycles with TMS high reach Test-Logic-Reset from any state
  task automatic reset_by_tms();
    steps(5, 1'b1);
    if (state != TEST_LOGIC_RESET) begin
      report("TAP host: not in Test-Logic-Reset after five TMS cycles");
    end
  endtask

  // TRST low for the given time, independent of TCK
  task automatic pulse_trst(input int unsigned low_time);
    o_trst_n = 1'b0;
    o_tms    = 1'b1;
    #(low_time);
    o_trst_n = 1'b1;
  endtask

  task automatic go_idle();
    for (int n = 0; n < 4 && state == TEST_LOGIC_RESET; n++) steps(1, 1'b0);
    if (state != RUN_TEST_IDLE) begin
      report($sformatf("TAP host: expected Run-Test/Idle, in %s", state.name()));
    end
  endtask

  // ==========================================================================
  // Pauses
  // ==========================================================================
  // With pause_percent above zero, every scan pauses before each shifted bit
  // and after the last one with that chance, for 1 to pause_longest cycles in
  // Pause-DR or Pause-IR. The draws come from pause_state, which the test
  // seeds, so a seed always gives the same pauses.
  int unsigned pause_percent = 0;
  int unsigned pause_longest = 8;
  logic [31:0] pause_state = 32'h1;
  longint      pauses_dr = 0;
  longint      pauses_ir = 0;
  longint      empty_scans = 0;

  function automatic void pause_seed(logic [31:0] value);
    pause_state = (value == 0) ? 32'h1 : value;
  endfunction

  function automatic int unsigned pause_draw(int unsigned count);
    pause_state ^= pause_state << 13;
    pause_state ^= pause_state >> 17;
    pause_state ^= pause_state << 5;
    return pause_state % count;
  endfunction

  function automatic bit pause_here();
    return pause_percent != 0 && pause_draw(100) < pause_percent;
  endfunction

  // From Exit1 through Pause and Exit2, leaving towards Shift or Update.
  // TDO is disabled outside Shift and must read zero on every edge.
  task automatic pause(input bit ir, input logic leave_tms);
    int unsigned cycles = 1 + pause_draw(pause_longest);
    logic        tdo;
    if (state != (ir ? EXIT1_IR : EXIT1_DR)) begin
      report($sformatf("TAP host: pause from %s", state.name()));
    end
    step(1'b0, 1'b0, tdo);
    check_idle_tdo(tdo);
    for (int unsigned n = 1; n < cycles; n++) begin
      step(1'b0, 1'b0, tdo);
      check_idle_tdo(tdo);
    end
    step(1'b1, 1'b0, tdo);
    check_idle_tdo(tdo);
    step(leave_tms, 1'b0, tdo);
    check_idle_tdo(tdo);
    if (ir) pauses_ir++;
    else pauses_dr++;
  endtask

  function automatic void check_idle_tdo(logic tdo);
    if (tdo !== 1'b0) begin
      report($sformatf("TAP: TDO %b outside Shift at %0t", tdo, $time));
    end
  endfunction

  // ==========================================================================
  // Scans
  // ==========================================================================
  // Shifts length bits from Run-Test/Idle, bit 0 first, and returns to
  // Run-Test/Idle through Update. The captured bits come back in the same
  // order. A length of zero goes from Capture straight to Exit1 and Update,
  // so nothing is shifted.
  task automatic scan(input bit ir, input int unsigned length, input scan_t data_in,
                      output scan_t data_out);
    logic tdo;
    bit   paused;
    bit   last;
    data_out = '0;
    go_idle();
    steps(1, 1'b1);
    if (ir) steps(1, 1'b1);
    steps(1, 1'b0);

    // Capture to Shift, or to Exit1 for a pause or an empty scan
    paused = pause_here();
    if (length == 0 || paused) begin
      steps(1, 1'b1);
      if (paused) pause(ir, length == 0);
    end else begin
      steps(1, 1'b0);
    end

    // Shift, leaving for every pause and after the last bit
    for (int unsigned i = 0; i < length; i++) begin
      last   = i == length - 1;
      paused = pause_here();
      step(last || paused, data_in[i], tdo);
      data_out[i] = tdo;
      if (paused) pause(ir, last);
    end

    // Update to Run-Test/Idle
    if (state == (ir ? EXIT1_IR : EXIT1_DR)) steps(1, 1'b1);
    steps(1, 1'b0);
    if (state != RUN_TEST_IDLE) begin
      report($sformatf("TAP host: scan ended in %s", state.name()));
    end
  endtask

  task automatic scan_ir(input int unsigned length, input scan_t data_in, output scan_t data_out);
    scan(1'b1, length, data_in, data_out);
  endtask

  task automatic scan_dr(input int unsigned length, input scan_t data_in, output scan_t data_out);
    scan(1'b0, length, data_in, data_out);
  endtask

  // Capture-DR, Exit1-DR and Update-DR with no shift cycle
  task automatic scan_dr_empty();
    scan_t unused;
    scan(1'b0, 0, '0, unused);
    empty_scans++;
  endtask

  // Five TMS ones from Select-IR-Scan, the first of which already reaches
  // Test-Logic-Reset
  task automatic reset_from_select_ir();
    go_idle();
    steps(2, 1'b1);
    if (state != SELECT_IR) begin
      report($sformatf("TAP host: expected Select-IR-Scan, in %s", state.name()));
    end
    reset_by_tms();
  endtask

endmodule
