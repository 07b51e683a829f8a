// ============================================================================
// wjr_clk_ctrl_tb.sv : Clock controller self-checking testbench
// ============================================================================

`timescale 1ps / 1ps

module wjr_clk_ctrl_tb #(
  parameter bit TESTER = 1'b0
);
  import wjr_lbist_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // 480 MHz core clock, 1042 ps high and 1041 ps low
  localparam int unsigned CORE_HIGH = 1042;
  localparam int unsigned CORE_LOW = 1041;
  localparam int unsigned CORE_PERIOD = CORE_HIGH + CORE_LOW;
  localparam int unsigned MIN_LOW = CORE_LOW - 1;
  localparam int unsigned ABORT_LIMIT = 64;
  localparam int unsigned TAKE_CODE_WIDTH = 2;
  // Scan enable falls this many core edges after the edge that sees the
  // abort, release or reset of the session flop
  localparam int unsigned SCAN_EN_DELAY = 1;
  localparam int unsigned CAPTURE_CLOCK_LIMIT = 512;
  localparam int unsigned FUNC_CLOCK_LIMIT = 512;
  localparam int unsigned TESTER_CLOCK_LIMIT = 32;
  localparam int unsigned RELEASE_LIMIT = 16;
  localparam int unsigned WAIT_LIMIT = 4000;
  localparam int unsigned CAPTURE_LIMIT = 200;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int unsigned BUDGET_ROUNDS = 240;
  // A functional run this long cannot be a capture train
  localparam int unsigned RUN_MIN = MAX_PULSES + 2;

  // Functional clock half periods in ps
  localparam int unsigned HALF_480 = 1041;
  localparam int unsigned HALF_200 = 2500;
  localparam int unsigned HALF_50 = 10000;
  localparam int unsigned HALF_TESTER = 5000;

  typedef int unsigned counts_t[NUM_PARTITIONS][NUM_DOMAINS];

  // ==========================================================================
  // Clocks
  // ==========================================================================
  logic                          core_clk;
  logic        [NUM_DOMAINS-1:0] func_clk;
  int unsigned                   func_high       [NUM_DOMAINS];
  int unsigned                   func_low        [NUM_DOMAINS];
  int unsigned                   func_delay      [NUM_DOMAINS];
  longint                        func_rise_t     [NUM_DOMAINS];
  longint                        func_prev_rise_t[NUM_DOMAINS];
  longint                        func_fall_t     [NUM_DOMAINS];
  bit                            func_stop       [NUM_DOMAINS];
  bit                            func_stop_high  [NUM_DOMAINS];
  bit                            func_held       [NUM_DOMAINS];

  initial begin
    core_clk = 1'b0;
    forever begin
      #(CORE_LOW);
      core_clk = 1'b1;
      #(CORE_HIGH);
      core_clk = 1'b0;
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_func_clk
    initial begin
      func_clk[d] = 1'b0;
      #(1 + 317 * d);
      forever begin
        func_prev_rise_t[d] = func_rise_t[d];
        func_rise_t[d]      = $time;
        func_clk[d]         = 1'b1;
        #(func_high[d]);
        if (func_stop[d] && func_stop_high[d]) begin
          func_held[d] = 1'b1;
          wait (!func_stop[d]);
          func_held[d] = 1'b0;
        end
        func_fall_t[d] = $time;
        func_clk[d]    = 1'b0;
        #(func_low[d] + func_delay[d]);
        func_delay[d] = 0;
        if (func_stop[d] && !func_stop_high[d]) begin
          func_held[d] = 1'b1;
          wait (!func_stop[d]);
          func_held[d] = 1'b0;
        end
      end
    end
  end

  // Period of one functional clock, taken at its next edge
  function automatic void set_func(int unsigned domain, int unsigned half);
    func_high[domain] = half;
    func_low[domain]  = half;
  endfunction

  // Tester clock, stopped low or high on request
  bit     tester_stop;
  bit     tester_stop_high;
  bit     tester_held;
  longint tester_rise_t;

  initial begin
    tester_clk = 1'b0;
    #(557);
    forever begin
      tester_rise_t = $time;
      tester_clk    = 1'b1;
      #(HALF_TESTER);
      if (tester_stop && tester_stop_high) begin
        tester_held = 1'b1;
        wait (!tester_stop);
        tester_held = 1'b0;
      end
      tester_clk = 1'b0;
      #(HALF_TESTER);
      if (tester_stop && !tester_stop_high) begin
        tester_held = 1'b1;
        wait (!tester_stop);
        tester_held = 1'b0;
      end
    end
  end

  // Moves the phase of every functional clock by a random amount
  function automatic void shuffle_phases();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      func_delay[d] = $urandom_range(2 * func_low[d]);
    end
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                                core_rst_n;
  logic          [   NUM_DOMAINS-1:0]                  func_rst_n;
  logic                                                core_rst_int_n;
  logic                                                clk_shift;
  logic                                                shift_rst_n;
  shift_div_e                                          shift_div;
  logic          [NUM_PARTITIONS-1:0]                  part_en;
  logic                                                clk_take;
  logic                                                clk_taken;
  logic                                                abort;
  logic                                                clk_released;
  logic                                                func_reset;
  logic          [  DOMAIN_WIDTH-1:0]                  func_reset_domain;
  logic                                                take_late;
  logic                                                return_late;
  logic          [   NUM_DOMAINS-1:0]                  func_late_domains;
  logic                                                tester_clk_lost;
  logic                                                capture_late;
  logic                                                tester_clk;
  logic                                                tester_sel;
  logic                                                advance;
  logic scan_en_seq;
  logic delivered;
  logic                                                capture_start;
  capture_prog_t                                       capture_prog;
  logic                                                capture_done;
  logic          [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] part_clk;
  logic          [NUM_PARTITIONS-1:0]                  scan_en;
  logic          [NUM_PARTITIONS-1:0]                  test_mode;

  wjr_clk_ctrl #(
    .TESTER_CLOCK(TESTER)
  ) u_dut (
    .i_core_clk         (core_clk),
    .i_core_rst_n       (core_rst_n),
    .i_func_clk         (func_clk),
    .i_func_rst_n       (func_rst_n),
    .i_tester_clk       (tester_clk),
    .i_tester_sel       (tester_sel),
    .o_core_rst_n       (core_rst_int_n),
    .o_clk_shift        (clk_shift),
    .o_shift_rst_n      (shift_rst_n),
    .i_shift_div        (shift_div),
    .i_part_en          (part_en),
    .i_clk_take         (clk_take),
    .o_clk_taken        (clk_taken),
    .i_abort            (abort),
    .o_clk_released     (clk_released),
    .o_func_reset       (func_reset),
    .o_func_reset_domain(func_reset_domain),
    .o_take_late        (take_late),
    .o_return_late      (return_late),
    .o_func_late_domains(func_late_domains),
    .o_tester_clk_lost  (tester_clk_lost),
    .o_capture_late     (capture_late),
    .i_advance          (advance),
    .i_scan_en          (scan_en_seq),
    .o_delivered        (delivered),
    .i_capture_start    (capture_start),
    .i_capture_prog     (capture_prog),
    .o_capture_done     (capture_done),
    .o_part_clk         (part_clk),
    .o_scan_en          (scan_en),
    .o_test_mode        (test_mode)
  );

  // ==========================================================================
  // Skewed take code
  // ==========================================================================
  // A second OCC of domain 0 whose take code the testbench drives bit by bit,
  // so that the two bits of the step from 11 to 00 made by a core reset can
  // reach its synchronizer on either side of one functional edge
  logic        [TAKE_CODE_WIDTH-1:0] skew_code;
  logic        [ NUM_PARTITIONS-1:0] skew_part_clk;
  logic                              skew_done;
  logic                              skew_ready;
  logic        [TAKE_CODE_WIDTH-1:0] skew_echo;
  logic                              skew_heartbeat;
  bit                                skew_count_on;
  int unsigned                       skew_func_edges;
  int unsigned                       skew_pulses     [NUM_PARTITIONS];
  int unsigned                       skew_runs;

  wjr_occ #(
    .TAKE_CODE_WIDTH(TAKE_CODE_WIDTH)
  ) u_skew_occ (
    .i_core_rst_n (core_rst_n),
    .i_func_clk   (func_clk[0]),
    .i_func_rst_n (1'b1),
    .i_shift_clk  (clk_shift),
    .i_shift_en   (1'b0),
    .i_take_code  (skew_code),
    .i_shift_busy (1'b0),
    .i_start      (1'b0),
    .i_pulses_m1  ('0),
    .i_part_en    ('0),
    .o_done       (skew_done),
    .o_shift_ready(skew_ready),
    .o_take_echo  (skew_echo),
    .o_heartbeat  (skew_heartbeat),
    .o_part_clk   (skew_part_clk)
  );

  always @(posedge func_clk[0]) begin
    if (skew_count_on) skew_func_edges++;
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_skew_mon
    always @(posedge skew_part_clk[p]) begin
      if (skew_count_on) skew_pulses[p]++;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  longint      core_cycles;
  string       scenario;
  int unsigned errors;
  int unsigned sessions;
  int unsigned captures;
  int unsigned loads;
  int unsigned aborts;
  int unsigned func_resets;
  int unsigned core_resets;
  int unsigned stopped_sessions;
  int unsigned tester_sessions;
  int unsigned tester_stops;
  longint      pulses_checked;
  int unsigned abort_return_max;
  int unsigned scan_en_fall_max;
  int unsigned scan_en_fall_min;
  int unsigned capture_stops;
  int unsigned double_aborts;
  int unsigned second_pulses;
  int unsigned retakes;
  int unsigned reset_sweeps;
  int unsigned double_before;
  int unsigned double_withdrawn;
  int unsigned double_both;
  int unsigned reset_stops;
  int unsigned reset_take_480;
  int unsigned reset_take_50;
  int unsigned reset_return_max;
  int unsigned release_return_max;
  int unsigned reset_release_max;
  int unsigned budget_min;
  int unsigned budget_max;
  longint      budget_sum;
  int unsigned budget_count;
  int unsigned budget_hist        [32];
  int unsigned other_min;
  int unsigned other_max;

  // The first failed check ends the run, so that a fault gives its verdict
  // at once instead of running every later scenario into its wait limits
  task automatic fail(string text);
    $display("ERROR %s at %0t", text, $time);
    errors++;
    $display("FAIL wjr_clk_ctrl_tb: %0d errors, first at %0d core cycles in %s", errors,
             core_cycles, scenario);
    $fatal(1);
  endtask

  // ==========================================================================
  // Late and lost reports
  // ==========================================================================
  // Every report must be expected by the running scenario, checked from the
  // power-up reset on
  bit          reports_on;
  bit          expect_take_late;
  bit          expect_return_late;
  bit          expect_tester_lost;
  bit          expect_capture_late;
  int unsigned capture_late_seen;
  longint      capture_late_t;
  int unsigned take_late_seen;
  int unsigned return_late_seen;
  int unsigned tester_lost_seen;
  longint      take_late_t;
  longint      return_late_t;
  longint      tester_lost_t;

  always @(posedge core_clk) begin
    if (reports_on && take_late) begin
      take_late_seen++;
      take_late_t = $time;
      if (!expect_take_late) fail("hand-over reported late with every clock running");
    end
    if (reports_on && return_late) begin
      return_late_seen++;
      return_late_t = $time;
      if (!expect_return_late) fail("return reported late with every clock running");
    end
    if (reports_on && capture_late) begin
      capture_late_seen++;
      capture_late_t = $time;
      if (!expect_capture_late) fail("capture program reported late with every clock running");
    end
    if (reports_on && tester_clk_lost) begin
      tester_lost_seen++;
      tester_lost_t = $time;
      if (!expect_tester_lost) fail("tester clock reported lost while running");
    end
  end

  // ==========================================================================
  // Partition clock monitor
  // ==========================================================================
  // Every pulse must be one whole high phase of exactly one source clock:
  // it rises with that source and falls with the same source.
  longint      shift_rise_t;
  longint      shift_fall_t;
  bit          monitor_on;
  bit          window_phase;
  bit          load_phase;
  counts_t     shift_cnt;
  counts_t     func_cnt;
  longint      last_part_func_rise[NUM_PARTITIONS][NUM_DOMAINS];
  longint      run_start          [NUM_PARTITIONS][NUM_DOMAINS];
  int unsigned run_len            [NUM_PARTITIONS][NUM_DOMAINS];
  longint      returned_t         [NUM_PARTITIONS][NUM_DOMAINS];
  int unsigned return_run;

  always @(posedge clk_shift) shift_rise_t = $time;
  always @(negedge clk_shift) shift_fall_t = $time;

    // ==========================================================================
  // Delivered report
  // ==========================================================================
  // The report read at a rising edge of clk_shift must equal the state of
  // the shift gate latch at the rising edge before, whenever that edge came
  // with an advance. The latch of domain 0 stands for all of them, because a
  // session holds every domain ready.
  bit          delivered_due = 1'b0;
  logic        delivered_given;
  longint      delivered_checks = 0;
  longint      delivered_withheld = 0;

  always @(posedge clk_shift) begin
    if (delivered_due && core_rst_int_n && shift_rst_n) begin
      delivered_checks++;
      if (!delivered_given) delivered_withheld++;
      if (delivered !== delivered_given) begin
        fail($sformatf("delivered report %b after an edge whose shift gate latched %b", delivered,
                       delivered_given));
      end
    end
    delivered_due = advance;
    #1;
    delivered_given = u_dut.g_occ[0].u_occ.u_shift_gate.enable_latched;
  end

  // Rising edges of the functional pulses of one watched partition clock
  bit          watch_on;
  int unsigned watch_part;
  int unsigned watch_domain;
  longint      watch_rises  [$];

  task automatic classify_pulse(int unsigned p, int unsigned d, longint rise, longint fall);
    bit from_func;
    bit from_shift;
    #1;
    from_func  = (func_rise_t[d] == rise) && (func_fall_t[d] == fall);
    from_shift = (shift_rise_t == rise) && (shift_fall_t == fall);
    // Coincident sources are told apart by the phase of the session
    if (from_func && from_shift) begin
      if (load_phase) from_func = 1'b0;
      else from_shift = 1'b0;
    end
    pulses_checked++;
    if (from_func) begin
      func_cnt[p][d]++;
      if (watch_on && p == int'(watch_part) && d == int'(watch_domain)) watch_rises.push_back(rise);
      if (last_part_func_rise[p][d] == func_prev_rise_t[d]) begin
        run_len[p][d]++;
      end else begin
        run_start[p][d] = rise;
        run_len[p][d]   = 1;
      end
      last_part_func_rise[p][d] = rise;
      // First functional run since the return was armed
      if (returned_t[p][d] == -1 && run_len[p][d] >= return_run) begin
        returned_t[p][d] = run_start[p][d];
      end
    end else if (from_shift) begin
      shift_cnt[p][d]++;
      if (fall - rise < 64'(CORE_PERIOD) - 1) begin
        fail($sformatf("p%0d d%0d: shift pulse of %0d ps", p, d, fall - rise));
      end
    end else begin
      fail($sformatf(
           "p%0d d%0d: pulse %0d..%0d is not one whole pulse of a source", p, d, rise, fall));
    end
  endtask

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_mon_part
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_mon_domain
      longint rise_t = -1;
      longint fall_t = -1;

      always @(posedge part_clk[p][d]) begin
        rise_t = monitor_on ? $time : -1;
        if (monitor_on && fall_t >= 0 && rise_t - fall_t < 64'(MIN_LOW)) begin
          fail($sformatf("p%0d d%0d: low phase of %0d ps", p, d, rise_t - fall_t));
        end
      end

      always @(negedge part_clk[p][d]) begin
        fall_t = monitor_on ? $time : -1;
        if (monitor_on && rise_t >= 0) begin
          fork
            classify_pulse(p, d, rise_t, fall_t);
          join_none
        end
      end
    end
  end

  // ==========================================================================
  // Scan enable monitor
  // ==========================================================================
  // No partition clock of a partition rises less than one core period before
  // or after a change of its scan enable. An early capture start is issued
  // ahead of the sequencer's scan enable on purpose, so those windows are not
  // checked.
  bit     scan_mon_off;
  longint scan_change_t[NUM_PARTITIONS];
  longint part_rise_t  [NUM_PARTITIONS];

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_scan_mon
    initial begin
      scan_change_t[p] = -100_000;
      part_rise_t[p]   = -100_000;
    end

    always @(scan_en[p]) begin
      scan_change_t[p] = $time;
      if (monitor_on && !scan_mon_off && $time - part_rise_t[p] < 64'(CORE_PERIOD)) begin
        fail($sformatf(
             "p%0d: scan enable changed %0d ps after a partition clock edge",
             p,
             $time - part_rise_t[p]
             ));
      end
    end

    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
      always @(posedge part_clk[p][d]) begin
        part_rise_t[p] = $time;
        if (monitor_on && !scan_mon_off && $time - scan_change_t[p] < 64'(CORE_PERIOD)) begin
          fail($sformatf(
               "p%0d d%0d: partition clock edge %0d ps after a scan enable change",
               p,
               d,
               $time - scan_change_t[p]
               ));
        end
      end
    end
  end

  function automatic counts_t snapshot(input counts_t counts);
    return counts;
  endfunction

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  always @(posedge core_clk) begin
    core_cycles++;
    if (core_cycles > WATCHDOG_CYCLES) begin
      $display("FAIL wjr_clk_ctrl_tb: cycle watchdog after %0d core cycles in %s", core_cycles,
               scenario);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Core-side control
  // ==========================================================================
  task automatic core_wait(int unsigned cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  task automatic take_clocks();
    int unsigned n = 0;
    @(posedge core_clk);
    clk_take <= 1'b1;
    while (!clk_taken) begin
      @(posedge core_clk);
      if (++n > WAIT_LIMIT) begin
        fail("clocks never taken");
        return;
      end
    end
    @(posedge core_clk);
    if (test_mode != part_en) fail($sformatf("test mode %b, expected %b", test_mode, part_en));
    sessions++;
  endtask

  task automatic wait_released();
    int unsigned n = 0;
    while (!clk_released) begin
      @(posedge core_clk);
      if (++n > WAIT_LIMIT) begin
        fail("clocks never released");
        return;
      end
    end
  endtask

  task automatic release_clocks();
    @(posedge core_clk);
    clk_take <= 1'b0;
    @(posedge core_clk);
    wait_released();
  endtask

  // Records the start of the next functional run of every partition clock
  function automatic void arm_return(int unsigned run);
    return_run = run;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) returned_t[p][d] = -1;
    end
  endfunction

  // Abort sampled by the next core edge, which is returned
  task automatic pulse_abort(output longint seen_t);
    @(posedge core_clk);
    abort <= 1'b1;
    @(posedge core_clk);
    seen_t = $time;
    arm_return(RUN_MIN);
    abort <= 1'b0;
    aborts++;
  endtask

  // Set by every fall of the internal core reset
  bit int_reset_seen;

  always @(negedge core_rst_int_n) int_reset_seen = 1'b1;

  // Edges from the one that samples the pin high to the end of the internal
  // reset, which after a short pin pulse may not even have begun yet
  task automatic measure_release(output int unsigned cycles);
    @(posedge core_clk);
    cycles = 0;
    #1;
    while (!(int_reset_seen && core_rst_int_n) && cycles < WAIT_LIMIT) begin
      @(posedge core_clk);
      #1;
      cycles++;
    end
    if (cycles > reset_release_max) reset_release_max = cycles;
    if (cycles > RELEASE_LIMIT) fail($sformatf("internal reset ended after %0d cycles", cycles));
    if (shift_rst_n) fail("shift domain left reset before the core");
  endtask

  // ==========================================================================
  // Shift-side sequencer model
  // ==========================================================================
  bit seq_abandon;

  task automatic seq_reset();
    advance     <= 1'b0;
    scan_en_seq <= 1'b1;
    load_phase   = 1'b0;
    window_phase = 1'b0;
    seq_abandon  = 1'b0;
  endtask

  // Active partitions shift once per advance, in every domain
  task automatic seq_load(int unsigned length, int unsigned stall_pct, bit tight = 1'b0);
    counts_t     start_counts;
    counts_t     func_start;
    int unsigned issued = 0;
    start_counts = snapshot(shift_cnt);
    func_start   = snapshot(func_cnt);
    load_phase   = 1'b1;
    while (issued < length && !seq_abandon) begin
      @(posedge clk_shift);
      if ($urandom_range(99) >= stall_pct) begin
        advance <= 1'b1;
        issued++;
      end else begin
        advance <= 1'b0;
      end
    end
    @(posedge clk_shift);
    advance <= 1'b0;
    if (!tight) repeat (2) @(posedge clk_shift);
    load_phase = 1'b0;
    if (seq_abandon) return;
    if (tight) begin
      // Last pulse lands on the next edge
      fork
        begin
          repeat (2) @(posedge clk_shift);
          check_load(start_counts, func_start, issued, 1'b1);
        end
      join_none
      return;
    end
    check_load(start_counts, func_start, issued, 1'b0);
  endtask

  // A tight load is followed by an early window, whose capture pulses may
  // already have started when this check runs, so only its shift pulses count
  task automatic check_load(counts_t start_counts, counts_t func_start, int unsigned issued,
                            bit shift_only);
    loads++;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        int unsigned expected = part_en[p] ? issued : 0;
        if (shift_cnt[p][d] - start_counts[p][d] != expected) begin
          fail($sformatf(
               "p%0d d%0d: %0d shift pulses in a load of %0d advances",
               p,
               d,
               shift_cnt[p][d] - start_counts[p][d],
               expected
               ));
        end
        if (!shift_only && func_cnt[p][d] != func_start[p][d]) begin
          fail($sformatf("p%0d d%0d: functional pulse during a load", p, d));
        end
      end
    end
  endtask

  function automatic int unsigned programmed_pulses(int unsigned domain);
    for (int s = 0; s < NUM_CAPTURE_SLOTS; s++) begin
      if (capture_prog[s].enable && 32'(capture_prog[s].domain) == domain) begin
        return 32'(capture_prog[s].pulses_m1) + 1;
      end
    end
    return 0;
  endfunction

  // Window: scan enable falls, one settle cycle, capture, scan enable rises.
  // Returns the shift cycles from the start toggle to the done pulse. An early
  // window issues the start right after the last advance, ahead of the
  // sequencer's own timing, to press on the shift-gate interlock.
  task automatic seq_window(output int unsigned latency, input bit early = 1'b0);
    counts_t     func_before;
    counts_t     shift_before;
    int unsigned cycles = 0;
    latency      = 0;
    func_before  = snapshot(func_cnt);
    shift_before = snapshot(shift_cnt);
    window_phase = 1'b1;
    scan_mon_off = early;
    if (early) begin
      capture_start <= ~capture_start;
      @(posedge clk_shift);
      scan_en_seq <= 1'b0;
    end else begin
      @(posedge clk_shift);
      scan_en_seq <= 1'b0;
      repeat (2) @(posedge clk_shift);
      capture_start <= ~capture_start;
    end
    forever begin
      @(posedge clk_shift);
      cycles++;
      // The last shift pulse of a tight load ends inside an early window
      if (early && cycles == 2) shift_before = snapshot(shift_cnt);
      if (seq_abandon) begin
        window_phase = 1'b0;
        scan_mon_off = 1'b0;
        return;
      end
      if (capture_done) break;
      if (cycles > CAPTURE_LIMIT) begin
        fail("capture done never seen");
        window_phase = 1'b0;
        return;
      end
    end
    latency = cycles - 1;
    scan_en_seq <= 1'b1;
    repeat (2) @(posedge clk_shift);
    window_phase = 1'b0;
    scan_mon_off = 1'b0;
    captures++;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        int unsigned expected = part_en[p] ? programmed_pulses(d) : 0;
        if (func_cnt[p][d] - func_before[p][d] != expected) begin
          fail($sformatf(
               "p%0d d%0d: %0d capture pulses, programmed %0d",
               p,
               d,
               func_cnt[p][d] - func_before[p][d],
               expected
               ));
        end
        if (shift_cnt[p][d] != shift_before[p][d]) begin
          fail($sformatf("p%0d d%0d: shift pulse inside a capture window", p, d));
        end
      end
    end
  endtask

  // ==========================================================================
  // Checks of functional mode
  // ==========================================================================
  function automatic int unsigned slowest_half();
    int unsigned half = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (func_high[d] > half) half = func_high[d];
    end
    return half;
  endfunction

  // Every partition clock has followed its functional clock since `since`
  task automatic check_functional(string tag, longint since);
    longint settle_ps = 8 * slowest_half();
    #(settle_ps);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (last_part_func_rise[p][d] != func_rise_t[d]
            && last_part_func_rise[p][d] != func_prev_rise_t[d]) begin
          fail($sformatf("%s: p%0d d%0d does not follow its functional clock", tag, p, d));
        end else if (run_start[p][d] > since) begin
          fail($sformatf(
               "%s: p%0d d%0d functional only from %0t, expected by %0t",
               tag,
               p,
               d,
               run_start[p][d],
               since
               ));
        end
      end
    end
    if (scan_en != '0) fail($sformatf("%s: scan enable %b in functional mode", tag, scan_en));
    if (test_mode != '0) fail($sformatf("%s: test mode %b in functional mode", tag, test_mode));
  endtask

  // Functional clocks back within ABORT_LIMIT core cycles of the edge that saw
  // the abort, with a run of return_run pulses starting by then
  typedef enum int {
    RETURN_ABORT,
    RETURN_RESET,
    RETURN_RELEASE
  } return_kind_e;

  task automatic check_abort_return(string tag, longint seen_t, bit check_now,
                                    return_kind_e kind = RETURN_ABORT, int skip = -1);
    longint      limit_t = seen_t + longint'(ABORT_LIMIT) * CORE_PERIOD;
    int unsigned cycles;
    #1;
    if (check_now && clk_taken) fail($sformatf("%s: clocks still taken after the abort edge", tag));
    if (check_now) begin
      logic [NUM_PARTITIONS-1:0] scan_before = scan_en;
      cycles = 0;
      while (scan_en != '0 && cycles <= SCAN_EN_DELAY) begin
        @(posedge core_clk);
        #1;
        cycles++;
      end
      if (scan_en != '0 || (scan_before != '0 && cycles != SCAN_EN_DELAY)) begin
        fail($sformatf(
             "%s: scan enable %b low %0d core edges after the abort edge, expected %0d",
             tag,
             scan_before,
             cycles,
             SCAN_EN_DELAY
             ));
      end
      if (scan_before != '0) begin
        if (cycles > scan_en_fall_max) scan_en_fall_max = cycles;
        if (cycles < scan_en_fall_min) scan_en_fall_min = cycles;
      end
    end
    while ($time < limit_t + 2 * (64'(return_run) + 1) * slowest_half() + 10) @(posedge core_clk);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (d == skip) continue;
        if (returned_t[p][d] < 0 || returned_t[p][d] > limit_t) begin
          fail($sformatf(
               "%s: p%0d d%0d functional from %0t, limit %0t", tag, p, d, returned_t[p][d], limit_t
               ));
        end else if (returned_t[p][d] > seen_t) begin
          cycles = int'((returned_t[p][d] - seen_t + 64'(CORE_PERIOD) - 1) / 64'(CORE_PERIOD));
          case (kind)
            RETURN_RESET:   if (cycles > reset_return_max) reset_return_max = cycles;
            RETURN_RELEASE: if (cycles > release_return_max) release_return_max = cycles;
            default:        if (cycles > abort_return_max) abort_return_max = cycles;
          endcase
        end
      end
    end
  endtask

  // ==========================================================================
  // Programs
  // ==========================================================================
  function automatic capture_prog_t random_prog(int unsigned slots, int unsigned max_pulses);
    capture_prog_t prog;
    int unsigned   order[$];
    for (int d = 0; d < NUM_DOMAINS; d++) order.push_back(d);
    order.shuffle();
    prog = '0;
    for (int s = 0; s < int'(slots); s++) begin
      prog[s].enable    = 1'b1;
      prog[s].domain    = DOMAIN_WIDTH'(order[s]);
      prog[s].pulses_m1 = PULSE_CNT_WIDTH'($urandom_range(max_pulses - 1));
    end
    return prog;
  endfunction

  function automatic logic [NUM_PARTITIONS-1:0] random_parts();
    logic [NUM_PARTITIONS-1:0] parts;
    do parts = NUM_PARTITIONS'($urandom); while (parts == '0);
    return parts;
  endfunction

  // Config changes only between sessions
  task automatic configure(shift_div_e div, logic [NUM_PARTITIONS-1:0] parts, capture_prog_t prog);
    @(posedge core_clk);
    shift_div    <= div;
    part_en      <= parts;
    capture_prog <= prog;
    @(posedge core_clk);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  // The code of the second OCC idles at 11, as after every odd-numbered
  // session, and steps to 00 as in a core reset. One bit arrives lead ps
  // before a rising functional edge and the other lag ps after it. Every
  // partition clock of that OCC must pulse on every functional edge.
  task automatic skewed_reset_code(bit early_bit, int unsigned lead, int unsigned lag);
    int unsigned half = func_high[0];
    scenario  = $sformatf("skewed_reset_code bit %0d %0d/%0d ps", early_bit, lead, lag);
    skew_code = 2'b11;
    repeat (8) @(posedge func_clk[0]);
    skew_func_edges = 0;
    for (int p = 0; p < NUM_PARTITIONS; p++) skew_pulses[p] = 0;
    skew_count_on = 1'b1;
    repeat (2) @(posedge func_clk[0]);

    @(negedge func_clk[0]);
    #(half - lead);
    skew_code[early_bit] = 1'b0;
    #(lead + lag);
    skew_code[~early_bit] = 1'b0;
    repeat (10) @(posedge func_clk[0]);

    #1;
    skew_count_on = 1'b0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (skew_pulses[p] != skew_func_edges) begin
        fail($sformatf(
             "skewed reset code: p%0d gave %0d pulses for %0d functional edges",
             p,
             skew_pulses[p],
             skew_func_edges
             ));
      end
    end
    skew_runs++;
  endtask

  // Both bit orders, skews from a few ps to almost one 480 MHz period
  task automatic skewed_reset_sweep();
    int unsigned skews[4] = '{30, 200, 500, 900};
    set_func(0, HALF_480);
    repeat (4) @(posedge func_clk[0]);
    for (int b = 0; b < 2; b++) begin
      foreach (skews[k]) begin
        skewed_reset_code(b[0], skews[k], skews[k]);
        skewed_reset_code(b[0], skews[k], 30);
      end
    end
    set_default_clocks();
    core_wait(8);
  endtask

  task automatic power_up();
    int unsigned shift_edges = 0;
    int unsigned high_cycles = 0;
    scenario       = "power_up";
    core_rst_n     = 1'b0;
    func_rst_n     = '0;
    int_reset_seen = 1'b1;
    core_wait(6);
    reports_on = 1'b1;
    func_rst_n = '1;
    fork
      begin
        repeat (24) @(posedge core_clk);
      end
      begin
        repeat (24) @(posedge clk_shift) shift_edges++;
      end
    join_any
    if (shift_edges < 8) fail($sformatf("clk_shift gave %0d edges in reset", shift_edges));
    @(posedge core_clk);
    core_rst_n <= 1'b1;
    measure_release(high_cycles);
    monitor_on = 1'b1;
    wait_released();
    check_functional("power-up", $time + 4 * slowest_half());
  endtask

  // Random programs at mixed functional clocks
  task automatic mixed_sessions(int unsigned count, shift_div_e div);
    scenario = "mixed_sessions";
    for (int n = 0; n < int'(count); n++) begin
      int unsigned latency;
      configure(div, random_parts(), random_prog($urandom_range(1, NUM_CAPTURE_SLOTS), MAX_PULSES));
      shuffle_phases();
      take_clocks();
      seq_reset();
      seq_load(MAX_CHAIN_LEN / 16, 0);
      seq_window(latency);
      for (int k = 0; k < 4; k++) begin
        seq_load($urandom_range(4, 40), $urandom_range(0, 50));
        shuffle_phases();
        seq_window(latency);
        if (latency < other_min) other_min = latency;
        if (latency > other_max) other_max = latency;
      end
      seq_load(8, 20);
      release_clocks();
      check_functional($sformatf("session %0d", n), $time);
    end
  endtask

  // Capture starts issued on the edge of the last advance
  task automatic early_start_sessions(shift_div_e div);
    int unsigned latency;
    scenario = "early_start_sessions";
    configure(div, random_parts(), random_prog($urandom_range(1, NUM_CAPTURE_SLOTS), MAX_PULSES));
    shuffle_phases();
    take_clocks();
    seq_reset();
    for (int k = 0; k < 6; k++) begin
      seq_load($urandom_range(4, 24), 10, 1'b1);
      seq_window(latency, 1'b1);
      shuffle_phases();
    end
    seq_load(4, 0);
    release_clocks();
    check_functional("early start", $time);
  endtask

  // The take withdrawn while advances run: no abort, the divider keeps going.
  // An aligned release reaches the session flop on a rising edge of
  // clk_shift, so the last shift pulse is a whole high phase after it.
  task automatic release_during_shift(shift_div_e div, bit aligned);
    longint seen_t;
    scenario = "release_during_shift";
    configure(div, random_parts(), random_prog(2, 2));
    shuffle_phases();
    take_clocks();
    seq_reset();
    fork
      begin
        int unsigned latency;
        while (!seq_abandon) begin
          seq_load($urandom_range(16, 60), 0);
          if (!seq_abandon) seq_window(latency);
        end
      end
      begin
        int unsigned ratio = (div == SHIFT_DIV_2) ? 2 : (div == SHIFT_DIV_4) ? 4 : 8;
        while (!load_phase) @(posedge core_clk);
        core_wait($urandom_range(3, 40));
        if (aligned) begin
          @(posedge clk_shift);
          core_wait(ratio - 1);
        end
        clk_take <= 1'b0;
        @(posedge core_clk);
        seen_t = $time;
        arm_return(RUN_MIN);
        seq_abandon = 1'b1;
        check_abort_return("release during shift", seen_t, 1'b1, RETURN_RELEASE);
        check_functional("release during shift", $time);
      end
    join
    wait_released();
    seq_reset();
    core_wait(8);
  endtask

  // Four slots of two pulses at 480 MHz, the capture window budget case
  task automatic budget_sessions();
    scenario = "budget_sessions";
    for (int d = 0; d < NUM_DOMAINS; d++) set_func(d, HALF_480);
    for (int n = 0; n < 4; n++) begin
      capture_prog_t prog;
      prog = random_prog(NUM_CAPTURE_SLOTS, 1);
      for (int s = 0; s < NUM_CAPTURE_SLOTS; s++) prog[s].pulses_m1 = 2'd1;
      configure(SHIFT_DIV_2, random_parts(), prog);
      take_clocks();
      seq_reset();
      for (int k = 0; k < int'(BUDGET_ROUNDS / 4); k++) begin
        int unsigned latency;
        shuffle_phases();
        seq_load($urandom_range(2, 12), 10);
        seq_window(latency);
        budget_count++;
        budget_sum += 64'(latency);
        if (latency < budget_min) budget_min = latency;
        if (latency > budget_max) budget_max = latency;
        if (latency < 32) budget_hist[latency]++;
      end
      release_clocks();
    end
  endtask

  // Shift clock period during a load at each ratio
  task automatic ratio_check(shift_div_e div);
    int unsigned expected = (div == SHIFT_DIV_2) ? 2 : (div == SHIFT_DIV_4) ? 4 : 8;
    longint      last_t;
    scenario = "ratio_check";
    configure(div, random_parts(), random_prog(2, 2));
    take_clocks();
    seq_reset();
    @(posedge clk_shift);
    last_t = $time;
    for (int k = 0; k < 16; k++) begin
      @(posedge clk_shift);
      if ($time - last_t != longint'(expected) * CORE_PERIOD) begin
        fail($sformatf("clk_shift period %0d ps at ratio %0d", $time - last_t, expected));
      end
      last_t = $time;
    end
    release_clocks();
  endtask

  typedef enum int {
    AT_SHIFT,
    AT_DOUBLE_PULSE,
    AT_BETWEEN_PULSES,
    AT_BETWEEN_SLOTS,
    AT_TAKE
  } abort_point_e;

  // Abort from the core while the sequencer model runs
  // The second pulse of a slow double pulse is whole or absent: the monitor
  // rejects any partial pulse, and no pulse may start in the low phase after
  // the second one, before the functional return begins
  task automatic count_second_pulse(int unsigned p, int unsigned d, int unsigned count_before,
                                    longint first_fall_t);
    longint period_t = longint'(64'(func_high[d]) + 64'(func_low[d]));
    #(period_t + 64'(func_low[d]) / 2);
    case (func_cnt[p][d] - count_before)
      1: ;
      2: second_pulses++;
      default:
      fail($sformatf(
           "p%0d d%0d: %0d pulses around an abort between two pulses",
           p,
           d,
           func_cnt[p][d] - count_before
           ));
    endcase
    double_aborts++;
  endtask

  task automatic abort_session(abort_point_e point, shift_div_e div);
    longint                             seen_t;
    capture_prog_t                      prog;
    logic          [NUM_PARTITIONS-1:0] parts;
    int unsigned                        slow;
    int unsigned                        fast;
    int unsigned                        watch_p;
    int unsigned                        pulses_before;
    longint                             first_fall_t;
    scenario = "abort_session";
    parts    = random_parts();
    watch_p  = 0;
    while (!parts[watch_p]) watch_p++;
    // Domains 0 and 3 run at 480 MHz, domain 2 at 50 MHz
    fast = 0;
    slow = 2;
    prog = '0;
    case (point)
      AT_DOUBLE_PULSE: begin
        prog[0] = '{
            enable: 1'b1,
            domain: DOMAIN_WIDTH'(slow),
            pulses_m1: 2'(1 + $urandom_range(2))
        };
        prog[1] = '{enable: 1'b1, domain: DOMAIN_WIDTH'(fast), pulses_m1: 2'd1};
      end
      AT_BETWEEN_PULSES: begin
        prog[0] = '{enable: 1'b1, domain: DOMAIN_WIDTH'(slow), pulses_m1: 2'd1};
        prog[1] = '{enable: 1'b1, domain: DOMAIN_WIDTH'(fast), pulses_m1: 2'd1};
      end
      AT_BETWEEN_SLOTS: begin
        prog[0] = '{enable: 1'b1, domain: DOMAIN_WIDTH'(fast), pulses_m1: 2'd0};
        prog[1] = '{enable: 1'b1, domain: DOMAIN_WIDTH'(slow), pulses_m1: 2'd1};
        prog[2] = '{enable: 1'b1, domain: DOMAIN_WIDTH'(1), pulses_m1: 2'd1};
      end
      default: prog = random_prog($urandom_range(1, NUM_CAPTURE_SLOTS), MAX_PULSES);
    endcase
    configure(div, parts, prog);
    shuffle_phases();
    if (point == AT_TAKE) begin
      @(posedge core_clk);
      clk_take <= 1'b1;
      core_wait($urandom_range(1, 12));
      pulse_abort(seen_t);
      check_abort_return("abort at take", seen_t, 1'b1);
      check_functional("abort at take", $time);
    end else begin
      take_clocks();
      seq_reset();
      fork
        begin
          int unsigned latency;
          while (!seq_abandon) begin
            seq_load($urandom_range(8, 40), 20);
            if (!seq_abandon) seq_window(latency);
          end
        end
        begin
          case (point)
            AT_SHIFT: begin
              int unsigned target = shift_cnt[watch_p][0] + $urandom_range(3, 60);
              while (!(load_phase && shift_cnt[watch_p][0] >= target)) @(posedge core_clk);
            end
            AT_DOUBLE_PULSE: begin
              while (!window_phase) @(posedge core_clk);
              @(posedge part_clk[watch_p][slow]);
            end
            AT_BETWEEN_PULSES: begin
              // Sampled in the low phase after the first of two 50 MHz pulses
              while (!window_phase) @(posedge core_clk);
              pulses_before = func_cnt[watch_p][slow];
              @(negedge part_clk[watch_p][slow]);
              first_fall_t = $time;
            end
            default: begin
              int unsigned pulses_seen;
              while (!window_phase) @(posedge core_clk);
              pulses_seen = func_cnt[watch_p][fast];
              while (func_cnt[watch_p][fast] == pulses_seen) @(posedge core_clk);
            end
          endcase
          pulse_abort(seen_t);
          seq_abandon = 1'b1;
          if (point == AT_BETWEEN_PULSES) begin
            if (seen_t - first_fall_t >= longint'(func_low[slow])) begin
              fail($sformatf(
                   "abort edge %0d ps after the first pulse, not between the pulses",
                   seen_t - first_fall_t
                   ));
            end
            fork
              count_second_pulse(watch_p, slow, pulses_before, first_fall_t);
            join_none
          end
          check_abort_return($sformatf("abort %s", point.name()), seen_t, 1'b1);
          check_functional($sformatf("abort %s", point.name()), $time);
        end
      join
    end
    wait_released();
    @(posedge core_clk);
    clk_take <= 1'b0;
    seq_reset();
    // The sequencer clear step resets its capture toggle at random
    if ($urandom_range(1) != 0) capture_start <= 1'b0;
    core_wait(8);
    if (!clk_released) fail("clocks not released after an abort");
  endtask

  // A take aborted or withdrawn during the hand-over and raised again at
  // once, in the cycle after the release or after the withdrawal. The new
  // session must capture exactly its program, with every pulse whole and
  // the gate assertions of every OCC on.
  task automatic retake_sessions(shift_div_e div, bit by_abort);
    scenario = "retake_sessions";
    for (int n = 0; n < 6; n++) begin
      longint      seen_t;
      int unsigned latency;
      configure(div, random_parts(), random_prog($urandom_range(1, NUM_CAPTURE_SLOTS), 2));
      shuffle_phases();
      @(posedge core_clk);
      clk_take <= 1'b1;
      core_wait($urandom_range(1, 12));
      // After an abort the take stays low until the release, as the session
      // control holds it through the clear step
      if (by_abort) begin
        pulse_abort(seen_t);
        clk_take <= 1'b0;
        wait_released();
      end else begin
        @(posedge core_clk);
        clk_take <= 1'b0;
        @(posedge core_clk);
      end
      take_clocks();
      seq_reset();
      seq_load($urandom_range(6, 20), 10);
      seq_window(latency);
      seq_load(4, 0);
      release_clocks();
      check_functional("retake", $time);
      retakes++;
    end
  endtask

  // The abort edge is swept over every core cycle of four functional
  // periods after the capture start of a 50 MHz double pulse. The pulses of
  // the slow domain on one partition are sorted by their first gap of more
  // than one period. A gap after the first capture pulse means that the
  // second was withdrawn, a gap after the second that both were given, and
  // no gap that the abort came before the train. The first case must occur.
  task automatic abort_double_sweep();
    int unsigned slow = 2;
    int unsigned window = func_cycles(HALF_50, 4);
    longint      period = 2 * longint'(HALF_50);
    scenario = "abort_double_sweep";
    for (int unsigned offset = 0; offset <= window; offset++) begin
      capture_prog_t                      prog;
      logic          [NUM_PARTITIONS-1:0] parts;
      longint                             seen_t;
      int                                 gap;
      prog       = '0;
      prog[0]    = '{enable: 1'b1, domain: DOMAIN_WIDTH'(slow), pulses_m1: 2'd1};
      parts      = random_parts();
      watch_part = 0;
      while (!parts[watch_part]) watch_part++;
      watch_domain = slow;
      configure(SHIFT_DIV_2, parts, prog);
      shuffle_phases();
      take_clocks();
      seq_reset();
      seq_load(8, 0);

      // Window whose done is not awaited
      window_phase = 1'b1;
      @(posedge clk_shift);
      scan_en_seq <= 1'b0;
      repeat (2) @(posedge clk_shift);
      watch_rises.delete();
      watch_on = 1'b1;
      capture_start <= ~capture_start;
      core_wait(offset);
      pulse_abort(seen_t);
      window_phase = 1'b0;
      check_abort_return("abort before a double pulse", seen_t, 1'b1);
      watch_on = 1'b0;

      gap      = -1;
      for (int k = 1; k < watch_rises.size(); k++) begin
        if (watch_rises[k] - watch_rises[k-1] > period + period / 2) begin
          gap = k;
          break;
        end
      end
      case (gap)
        -1:      double_before++;
        1:       double_withdrawn++;
        2:       double_both++;
        default: fail($sformatf("abort before a double pulse: %0d pulses before the return", gap));
      endcase

      wait_released();
      @(posedge core_clk);
      clk_take <= 1'b0;
      seq_reset();
      if ($urandom_range(1) != 0) capture_start <= 1'b0;
      core_wait(8);
    end
    if (double_withdrawn == 0) fail("abort before a double pulse: second pulse never withdrawn");
  endtask

  // Functional reset of one domain during shift: reported, then aborted
  task automatic func_reset_session(shift_div_e div);
    longint      seen_t;
    int unsigned domain = $urandom_range(NUM_DOMAINS - 1);
    scenario = "func_reset_session";
    configure(div, random_parts(), random_prog($urandom_range(1, NUM_CAPTURE_SLOTS), 2));
    take_clocks();
    seq_reset();
    fork
      begin
        int unsigned latency;
        while (!seq_abandon) begin
          seq_load($urandom_range(8, 40), 20);
          if (!seq_abandon) seq_window(latency);
        end
      end
      begin
        int unsigned n = 0;
        while (!load_phase) @(posedge core_clk);
        core_wait($urandom_range(2, 30));
        func_rst_n[domain] = 1'b0;
        fork
          begin
            #($urandom_range(1, 3) * func_high[domain] * 2);
            func_rst_n[domain] = 1'b1;
          end
        join_none
        while (!func_reset) begin
          @(posedge core_clk);
          if (++n > WAIT_LIMIT) begin
            fail("functional reset never reported");
            break;
          end
        end
        if (func_reset && func_reset_domain != DOMAIN_WIDTH'(domain)) begin
          fail($sformatf(
               "functional reset reported for domain %0d, expected %0d", func_reset_domain, domain
               ));
        end
        func_resets++;
        pulse_abort(seen_t);
        seq_abandon = 1'b1;
        check_abort_return("functional reset", seen_t, 1'b1);
        check_functional("functional reset", $time);
      end
    join
    wait_released();
    @(posedge core_clk);
    clk_take <= 1'b0;
    seq_reset();
    core_wait(8);
  endtask

  // Two domains held in reset across a take: reported once, lower domain
  task automatic func_reset_at_take();
    longint      seen_t;
    int unsigned low = $urandom_range(NUM_DOMAINS - 2);
    int unsigned high = $urandom_range(low + 1, NUM_DOMAINS - 1);
    int unsigned reports = 0;
    int unsigned n = 0;
    scenario = "func_reset_at_take";
    configure(SHIFT_DIV_2, random_parts(), random_prog(1, 1));
    func_rst_n[low]  = 1'b0;
    func_rst_n[high] = 1'b0;
    core_wait(40);
    @(posedge core_clk);
    clk_take <= 1'b1;
    while (!func_reset && n < WAIT_LIMIT) begin
      @(posedge core_clk);
      n++;
    end
    if (!func_reset) fail("functional reset at take never reported");
    else if (func_reset_domain != DOMAIN_WIDTH'(low)) begin
      fail($sformatf(
           "functional reset reported for domain %0d, expected %0d", func_reset_domain, low));
    end
    func_resets++;
    pulse_abort(seen_t);
    check_abort_return("functional reset at take", seen_t, 1'b1);
    for (int k = 0; k < 40; k++) begin
      @(posedge core_clk);
      if (func_reset) reports++;
    end
    if (reports != 0) fail("functional reset reported twice in one session");
    func_rst_n[low]  = 1'b1;
    func_rst_n[high] = 1'b1;
    wait_released();
    @(posedge core_clk);
    clk_take <= 1'b0;
    core_wait(8);
  endtask

  // Functional reset outside a session: no report, the clocks keep running,
  // and a capture in that domain works as soon as the next session starts
  task automatic func_reset_idle();
    int unsigned   domain = $urandom_range(NUM_DOMAINS - 1);
    longint        start_t;
    bit            reported = 1'b0;
    int unsigned   latency;
    capture_prog_t prog;
    scenario           = "func_reset_idle";
    start_t            = $time;
    func_rst_n[domain] = 1'b0;
    repeat (12) begin
      @(posedge core_clk);
      if (func_reset) reported = 1'b1;
    end
    func_rst_n[domain] = 1'b1;
    if (reported) fail("functional reset reported outside a session");
    check_functional("functional reset while idle", start_t);
    prog    = '0;
    prog[0] = '{enable: 1'b1, domain: DOMAIN_WIDTH'(domain), pulses_m1: 2'd1};
    configure(SHIFT_DIV_2, random_parts(), prog);
    take_clocks();
    seq_reset();
    seq_load(6, 0);
    seq_window(latency);
    release_clocks();
    check_functional("capture after a functional reset", $time);
  endtask

  // Core reset in mid-session, with the pin sampled low for low_cycles edges.
  // With take_first the controller asks for the clocks again in the first
  // cycle after the internal reset ends.
  task automatic core_reset_session(shift_div_e div, bit in_window, bit take_first,
                                    int unsigned low_cycles);
    longint      seen_t;
    int unsigned shift_edges = 0;
    int unsigned high_cycles = 0;
    int unsigned latency;
    scenario = "core_reset_session";
    configure(div, random_parts(), random_prog($urandom_range(1, NUM_CAPTURE_SLOTS), 3));
    take_clocks();
    seq_reset();
    fork
      begin
        while (!seq_abandon) begin
          seq_load($urandom_range(8, 40), 20);
          if (!seq_abandon) seq_window(latency);
        end
      end
      begin
        if (in_window) begin
          while (!window_phase) @(posedge core_clk);
          core_wait($urandom_range(2, 8));
        end else begin
          while (!load_phase) @(posedge core_clk);
          core_wait($urandom_range(2, 30));
        end
        @(posedge core_clk);
        core_rst_n <= 1'b0;
        int_reset_seen = 1'b0;
        @(posedge core_clk);
        seen_t = $time;
        // Loads only: every functional pulse after the reset is a returned clock
        arm_return(in_window ? RUN_MIN : 1);
        core_resets++;
        seq_abandon = 1'b1;
        // The controller is held in reset with the rest of the core
        clk_take <= 1'b0;
        abort    <= 1'b0;
        fork
          begin
            if (low_cycles > 1) core_wait(low_cycles - 1);
            core_rst_n <= 1'b1;
            measure_release(high_cycles);
            if (take_first) clk_take <= 1'b1;
          end
          begin
            // Session flop reset two edges after the pin is sampled low, and
            // scan enable one edge later
            core_wait(2);
            #1;
            if (test_mode != '0) fail($sformatf("test mode %b in a core reset", test_mode));
            core_wait(SCAN_EN_DELAY);
            #1;
            if (scan_en != '0) fail($sformatf("scan enable %b in a core reset", scan_en));
          end
          begin
            if (low_cycles >= 8) begin
              fork
                begin
                  repeat (low_cycles) @(posedge clk_shift) shift_edges++;
                end
                begin
                  core_wait(low_cycles);
                end
              join_any
              if (shift_edges < low_cycles / 2 - 2) begin
                fail($sformatf(
                     "clk_shift gave %0d edges in %0d core cycles of reset", shift_edges, low_cycles
                     ));
              end
            end
          end
        join
        check_abort_return("core reset", seen_t, 1'b0, RETURN_RESET);
      end
    join
    seq_reset();
    if (!take_first) begin
      check_functional("core reset", $time);
      @(posedge core_clk);
      clk_take <= 1'b1;
    end
    begin
      int unsigned n = 0;
      while (!clk_taken) begin
        @(posedge core_clk);
        if (++n > WAIT_LIMIT) begin
          fail("take after a core reset never completed");
          break;
        end
      end
    end
    sessions++;
    seq_load(12, 10);
    seq_window(latency);
    release_clocks();
    check_functional("after core reset", $time);
  endtask

  // ==========================================================================
  // Stopped functional clock
  // ==========================================================================
  // Holds a functional clock at its next edge of the given level
  task automatic stop_func(int unsigned domain, bit high);
    func_stop_high[domain] = high;
    func_stop[domain]      = 1'b1;
    wait (func_held[domain]);
    // The last pulse is classified just after its falling edge
    #(2);
  endtask

  // Pulses on every partition clock of one domain
  function automatic longint domain_pulses(int unsigned domain);
    longint total = 0;
    for (int p = 0; p < NUM_PARTITIONS; p++) total += 64'(func_cnt[p][domain]) + 64'(shift_cnt[p][domain]);
    return total;
  endfunction

  // Waits for a late report, which must come after the limit and not long
  // after it
  task automatic wait_late(string tag, ref int unsigned seen, input int unsigned reports_at,
                           input longint from_t, ref longint at_t);
    int unsigned n = 0;
    while (seen == reports_at) begin
      @(posedge core_clk);
      if (++n > FUNC_CLOCK_LIMIT + 16) begin
        fail($sformatf("%s: no late report", tag));
        return;
      end
    end
    if (at_t - from_t < longint'(64'(FUNC_CLOCK_LIMIT) - 2) * CORE_PERIOD) begin
      fail($sformatf("%s: late report after %0d ps, before the limit", tag, at_t - from_t));
    end
  endtask

  // A program whose slots avoid one domain
  function automatic capture_prog_t prog_without(int unsigned domain);
    capture_prog_t prog = '0;
    int unsigned   slot = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (d != int'(domain)) begin
        prog[slot] = '{enable: 1'b1, domain: DOMAIN_WIDTH'(d), pulses_m1: 2'(slot % 2)};
        slot++;
      end
    end
    return prog;
  endfunction

  // The clock of one domain stops before the take. The hand-over is reported
  // late, the abort brings the other domains back, and the stopped domain
  // follows its clock again once it runs.
  task automatic stopped_at_take(bit high);
    int unsigned domain = $urandom_range(NUM_DOMAINS - 1);
    int unsigned reports_at;
    longint      take_t;
    longint      seen_t;
    longint      pulses;
    scenario = "stopped_at_take";
    configure(SHIFT_DIV_2, random_parts(), prog_without(domain));
    stop_func(domain, high);
    pulses           = domain_pulses(domain);
    expect_take_late = 1'b1;
    reports_at       = take_late_seen;
    @(posedge core_clk);
    clk_take <= 1'b1;
    @(posedge core_clk);
    take_t = $time;
    wait_late("stopped at take", take_late_seen, reports_at, take_t, take_late_t);
    if (clk_taken) fail("stopped at take: clocks taken");
    if (!func_late_domains[domain]) begin
      fail($sformatf("stopped at take: late domains %b without %0d", func_late_domains, domain));
    end
    expect_take_late = 1'b0;
    pulse_abort(seen_t);
    check_abort_return("stopped at take", seen_t, 1'b1, RETURN_ABORT, domain);
    wait_released();
    @(posedge core_clk);
    clk_take <= 1'b0;
    core_wait(8);
    if (domain_pulses(domain) != pulses) fail("stopped at take: pulse on the stopped domain");
    func_stop[domain] = 1'b0;
    // Two synchronizer stages and the branch flop on the returning clock
    #(12 * slowest_half());
    check_functional("stopped at take, clock back", $time);
    stopped_sessions++;
  endtask

  // The clock of one domain stops during a session. The return is reported
  // late, the release completes, a second take is reported late while the
  // clock is still stopped, and the domain comes back once its clock runs.
  task automatic stopped_in_session(bit high, bit by_abort);
    int unsigned   domain = $urandom_range(NUM_DOMAINS - 1);
    int unsigned   reports_at;
    int unsigned   latency;
    longint        end_t;
    longint        take_t;
    longint        seen_t;
    longint        pulses;
    capture_prog_t prog;
    scenario = "stopped_in_session";
    prog     = prog_without(domain);
    configure(SHIFT_DIV_2, random_parts(), prog);
    take_clocks();
    seq_reset();
    seq_load(8, 0);
    seq_window(latency);
    stop_func(domain, high);
    seq_load(12, 20);
    seq_window(latency);
    seq_load(6, 0);
    expect_return_late = 1'b1;
    reports_at         = return_late_seen;
    if (by_abort) begin
      pulse_abort(seen_t);
    end else begin
      @(posedge core_clk);
      clk_take <= 1'b0;
      @(posedge core_clk);
      seen_t = $time;
      arm_return(RUN_MIN);
    end
    end_t = seen_t;
    check_abort_return("stopped in session", seen_t, 1'b1, RETURN_ABORT, domain);
    wait_late("stopped in session", return_late_seen, reports_at, end_t, return_late_t);
    if (func_late_domains != NUM_DOMAINS'(1 << domain)) begin
      fail($sformatf(
           "stopped in session: late domains %b, expected domain %0d", func_late_domains, domain));
    end
    wait_released();
    expect_return_late = 1'b0;
    @(posedge core_clk);
    clk_take <= 1'b0;
    core_wait(8);
    pulses           = domain_pulses(domain);

    // Still stopped: the domain stays out of the next hand-over
    expect_take_late = 1'b1;
    reports_at       = take_late_seen;
    @(posedge core_clk);
    clk_take <= 1'b1;
    @(posedge core_clk);
    take_t = $time;
    wait_late("second take", take_late_seen, reports_at, take_t, take_late_t);
    expect_take_late = 1'b0;
    pulse_abort(seen_t);
    check_abort_return("second take", seen_t, 1'b1, RETURN_ABORT, domain);
    wait_released();
    @(posedge core_clk);
    clk_take <= 1'b0;
    core_wait(8);
    if (domain_pulses(domain) != pulses) fail("stopped in session: pulse on the stopped domain");

    // Clock back: functional at once, then a capture in that domain
    func_stop[domain] = 1'b0;
    // Two synchronizer stages and the branch flop on the returning clock
    #(12 * slowest_half());
    check_functional("stopped in session, clock back", $time);
    prog    = '0;
    prog[0] = '{enable: 1'b1, domain: DOMAIN_WIDTH'(domain), pulses_m1: 2'd1};
    configure(SHIFT_DIV_2, random_parts(), prog);
    take_clocks();
    seq_reset();
    seq_load(6, 0);
    seq_window(latency);
    release_clocks();
    check_functional("capture after a stopped clock", $time);
    stopped_sessions++;
  endtask

  // The clock of the first slot's domain stops before or inside its pulse
  // train. The capture program is reported late, the abort brings the other
  // domains back, the return of the stopped domain is reported late, and a
  // session with the clock running again captures in that domain.
  task automatic stopped_in_capture(bit high, bit mid_train);
    int unsigned                        domain = $urandom_range(NUM_DOMAINS - 1);
    int unsigned                        other = (domain + 1) % NUM_DOMAINS;
    int unsigned                        reports_at;
    int unsigned                        latency;
    int unsigned                        watch_p;
    longint                             start_t;
    longint                             seen_t;
    capture_prog_t                      prog;
    logic          [NUM_PARTITIONS-1:0] parts;
    scenario = "stopped_in_capture";
    prog     = '0;
    prog[0]  = '{enable: 1'b1, domain: DOMAIN_WIDTH'(domain), pulses_m1: 2'd1};
    prog[1]  = '{enable: 1'b1, domain: DOMAIN_WIDTH'(other), pulses_m1: 2'd0};
    parts    = random_parts();
    watch_p  = 0;
    while (!parts[watch_p]) watch_p++;
    configure(SHIFT_DIV_2, parts, prog);
    take_clocks();
    seq_reset();
    seq_load(8, 0);
    seq_window(latency);
    seq_load(6, 0);
    if (!mid_train) stop_func(domain, high);

    // Capture window whose done never comes
    expect_capture_late = 1'b1;
    reports_at          = capture_late_seen;
    window_phase        = 1'b1;
    @(posedge clk_shift);
    scan_en_seq <= 1'b0;
    repeat (2) @(posedge clk_shift);
    capture_start <= ~capture_start;
    start_t = $time;
    if (mid_train) begin
      @(posedge part_clk[watch_p][domain]);
      stop_func(domain, high);
    end
    begin
      int unsigned n = 0;
      while (capture_late_seen == reports_at) begin
        @(posedge core_clk);
        if (capture_done) fail("stopped in capture: capture done with a stopped clock");
        if (++n > CAPTURE_CLOCK_LIMIT + 16) begin
          fail("stopped in capture: no late capture report");
          break;
        end
      end
    end
    if (capture_late_t - start_t < longint'(CAPTURE_CLOCK_LIMIT) * CORE_PERIOD) begin
      fail(
          $sformatf(
          "stopped in capture: late report after %0d ps, before the limit", capture_late_t - start_t
          ));
    end
    expect_capture_late = 1'b0;

    // The session control aborts on the report
    expect_return_late  = 1'b1;
    reports_at          = return_late_seen;
    pulse_abort(seen_t);
    window_phase = 1'b0;
    check_abort_return("stopped in capture", seen_t, 1'b1, RETURN_ABORT, domain);
    wait_late("stopped in capture", return_late_seen, reports_at, seen_t, return_late_t);
    if (func_late_domains != NUM_DOMAINS'(1 << domain)) begin
      fail($sformatf(
           "stopped in capture: late domains %b, expected domain %0d", func_late_domains, domain));
    end
    wait_released();
    expect_return_late = 1'b0;
    @(posedge core_clk);
    clk_take <= 1'b0;
    seq_reset();
    if ($urandom_range(1) != 0) capture_start <= 1'b0;
    core_wait(8);

    // Clock back: functional again, then a capture in that domain
    func_stop[domain] = 1'b0;
    #(12 * slowest_half());
    check_functional("stopped in capture, clock back", $time);
    configure(SHIFT_DIV_2, random_parts(), prog);
    take_clocks();
    seq_reset();
    seq_load(6, 0);
    seq_window(latency);
    release_clocks();
    check_functional("capture after a stopped capture clock", $time);
    capture_stops++;
  endtask

  // ==========================================================================
  // Core reset across a withdrawn take
  // ==========================================================================
  // Core cycles in the given number of functional periods, rounded up
  function automatic int unsigned func_cycles(int unsigned half, int unsigned periods);
    return (periods * 2 * half + CORE_PERIOD - 1) / CORE_PERIOD;
  endfunction

  // Every domain at one frequency, restored by set_default_clocks
  function automatic void set_all_func(int unsigned half);
    for (int d = 0; d < NUM_DOMAINS; d++) set_func(d, half);
  endfunction

  function automatic void set_default_clocks();
    set_func(0, HALF_480);
    set_func(1, HALF_200);
    set_func(2, HALF_50);
    set_func(3, HALF_480 + 3);
  endfunction

  // Take raised and withdrawn once the OCCs hold it in their synchronizers
  task automatic withdrawn_take(int unsigned hold_cycles);
    @(posedge core_clk);
    clk_take <= 1'b1;
    core_wait(hold_cycles);
    clk_take <= 1'b0;
  endtask

  // A take withdrawn and completed moves the Gray take count by two steps.
  // The take that a reset cuts short then starts once from each of the two
  // even counts, and only the one that is not zero makes the reset a jump.
  task automatic completed_take(int unsigned hold_cycles);
    withdrawn_take(hold_cycles);
    core_wait(2);
    wait_released();
  endtask

  // Core reset pin low for one sample, with the take raised again in the
  // cycle of the pin release. Returns the edge that samples the pin high.
  task automatic reset_and_retake(output longint release_t);
    core_rst_n <= 1'b0;
    int_reset_seen = 1'b0;
    @(posedge core_clk);
    core_rst_n <= 1'b1;
    clk_take   <= 1'b1;
    @(posedge core_clk);
    release_t = $time;
    core_resets++;
    seq_abandon = 1'b1;
    seq_reset();
  endtask

  // Core cycles from the edge that samples the pin high to the first cycle
  // in which the controller can accept a take
  task automatic wait_first_take(string tag, longint release_t, output int unsigned cycles);
    // The controller enters its reset only two edges after the pin sample
    core_wait(2);
    cycles = 0;
    while (!clk_released && !clk_taken) begin
      @(posedge core_clk);
      if (++cycles > WAIT_LIMIT) begin
        fail($sformatf("%s: clocks never released after the core reset", tag));
        return;
      end
    end
    if ($time > release_t) cycles = int'(($time - release_t) / 64'(CORE_PERIOD));
  endtask

  task automatic wait_taken(string tag);
    int unsigned n = 0;
    while (!clk_taken) begin
      @(posedge core_clk);
      if (++n > WAIT_LIMIT) begin
        fail($sformatf("%s: take never completed", tag));
        return;
      end
    end
    @(posedge core_clk);
    if (test_mode != part_en)
      fail($sformatf("%s: test mode %b, expected %b", tag, test_mode, part_en));
    sessions++;
  endtask

  // The sequencer model asks to shift before the session starts, so every
  // shift gate opens in the first clk_shift low phase of the session. The
  // scan enable monitor is off until then, because the sequencer of the
  // block never advances before it has seen the session.
  task automatic advance_until_taken();
    int unsigned n = 0;
    scan_mon_off = 1'b1;
    while (!clk_taken && n < WAIT_LIMIT) begin
      @(posedge clk_shift);
      advance <= 1'b1;
      n++;
    end
    @(posedge clk_shift);
    advance <= 1'b0;
    repeat (2) @(posedge clk_shift);
    scan_mon_off = 1'b0;
  endtask

  // One session right after the take, then the release
  task automatic short_session(string tag);
    int unsigned latency;
    seq_abandon = 1'b0;
    seq_load(12, 10);
    seq_window(latency);
    seq_load(4, 0);
    release_clocks();
    check_functional(tag, $time);
  endtask

  // The core reset pin is sampled low at every core cycle of three
  // functional periods after a withdrawn take, while the OCCs still carry
  // the take, and the take rises again at once. Each offset runs from both
  // even take counts. Every domain runs at the given frequency. Each new
  // session must shift and capture exactly its program, with the gate
  // assertions of every OCC and the monitor on.
  task automatic reset_retake_sweep(int unsigned half, ref int unsigned release_max);
    int unsigned hold = (3 * half + CORE_PERIOD - 1) / CORE_PERIOD;
    int unsigned window = func_cycles(half, 3);
    scenario = $sformatf("reset_retake_sweep %0d ps", 2 * half);
    set_all_func(half);
    for (int unsigned run = 0; run < 2 * (window + 1); run++) begin
      int unsigned offset = run / 2;
      longint      release_t;
      int unsigned cycles;
      configure(SHIFT_DIV_2, random_parts(), random_prog($urandom_range(1, NUM_CAPTURE_SLOTS), 2));
      shuffle_phases();
      if (run % 2 == 1) completed_take(hold);
      withdrawn_take(hold);
      core_wait(offset);
      reset_and_retake(release_t);
      fork
        wait_first_take("reset sweep", release_t, cycles);
        advance_until_taken();
      join
      if (cycles > release_max) release_max = cycles;
      wait_taken("reset sweep");
      short_session("reset sweep");
      reset_sweeps++;
    end
    set_default_clocks();
    core_wait(8);
  endtask

  // The 50 MHz clock of one domain stops within the window of a core reset
  // that follows a withdrawn take, and the take rises again at once. The
  // take must wait for that domain. If late is clear the clock runs again
  // well inside FUNC_CLOCK_LIMIT and the session runs with a capture in the
  // domain. Otherwise it runs again after the return limit, the hand-over is
  // reported late and aborted, and the next session captures in the domain.
  // An extra completed take first moves the take count by two steps.
  task automatic reset_retake_stopped(bit high, bit late, bit extra_take);
    int unsigned   domain = 2;
    int unsigned   hold = (3 * HALF_50 + CORE_PERIOD - 1) / CORE_PERIOD;
    int unsigned   reports_at;
    longint        release_t;
    longint        seen_t;
    longint        pulses;
    capture_prog_t prog;
    scenario = "reset_retake_stopped";
    prog     = '0;
    prog[0]  = '{enable: 1'b1, domain: DOMAIN_WIDTH'(domain), pulses_m1: 2'd1};
    prog[1]  = '{enable: 1'b1, domain: DOMAIN_WIDTH'(0), pulses_m1: 2'd0};
    configure(SHIFT_DIV_2, random_parts(), prog);
    shuffle_phases();
    if (extra_take) completed_take(hold);
    withdrawn_take(hold);
    core_wait($urandom_range(func_cycles(HALF_50, 1)));
    stop_func(domain, high);
    core_wait($urandom_range(func_cycles(HALF_50, 1)));
    if (late) begin
      expect_return_late = 1'b1;
      reports_at         = return_late_seen;
    end
    reset_and_retake(release_t);
    pulses = domain_pulses(domain);

    if (!late) begin
      core_wait($urandom_range(100, 300));
      if (clk_taken) fail("stopped in a core reset: clocks taken with a clock stopped");
      if (domain_pulses(domain) != pulses) fail("stopped in a core reset: pulse while stopped");
      func_stop[domain] = 1'b0;
      wait_taken("stopped in a core reset");
      short_session("stopped in a core reset, clock back");
    end else begin
      wait_late("stopped in a core reset", return_late_seen, reports_at, release_t, return_late_t);
      expect_return_late = 1'b0;
      expect_take_late   = 1'b1;
      reports_at         = take_late_seen;
      core_wait($urandom_range(20, 200));
      if (clk_taken) fail("stopped in a core reset: clocks taken with a late domain");
      if (domain_pulses(domain) != pulses) fail("stopped in a core reset: pulse while stopped");
      func_stop[domain] = 1'b0;
      wait_late("take after a core reset", take_late_seen, reports_at, return_late_t, take_late_t);
      expect_take_late = 1'b0;
      if (clk_taken) fail("stopped in a core reset: clocks taken after a late hand-over");
      pulse_abort(seen_t);
      clk_take <= 1'b0;
      wait_released();
      core_wait(8);
      take_clocks();
      seq_reset();
      short_session("stopped in a core reset, next session");
    end
    reset_stops++;
  endtask

  // ==========================================================================
  // Tester clock
  // ==========================================================================
  // clk_shift runs from the divider at the configured ratio
  task automatic check_divider(string tag, shift_div_e div);
    int unsigned expected = (div == SHIFT_DIV_2) ? 2 : (div == SHIFT_DIV_4) ? 4 : 8;
    longint      last_t;
    @(posedge clk_shift);
    last_t = $time;
    for (int k = 0; k < 8; k++) begin
      @(posedge clk_shift);
      if ($time - last_t != longint'(expected) * CORE_PERIOD) begin
        fail($sformatf("%s: clk_shift period %0d ps, not the divider", tag, $time - last_t));
      end
      last_t = $time;
    end
  endtask

  // A session on the tester clock, ended normally
  task automatic tester_session(shift_div_e div);
    int unsigned latency;
    longint      last_t;
    scenario = "tester_session";
    configure(div, random_parts(), random_prog($urandom_range(1, NUM_CAPTURE_SLOTS), MAX_PULSES));
    @(posedge core_clk);
    tester_sel <= 1'b1;
    take_clocks();
    seq_reset();
    @(posedge clk_shift);
    last_t = $time;
    @(posedge clk_shift);
    if ($time - last_t != 2 * HALF_TESTER)
      fail("tester session: clk_shift is not the tester clock");
    for (int k = 0; k < 3; k++) begin
      seq_load($urandom_range(4, 24), 20);
      seq_window(latency);
    end
    seq_load(4, 0);
    release_clocks();
    @(posedge core_clk);
    tester_sel <= 1'b0;
    check_divider("after a tester session", div);
    check_functional("tester session", $time);
    tester_sessions++;
  endtask

  // The tester clock stops during a tester session, alone or with an abort
  // in the same cycle (a TAP reset). The loss is reported, the abort brings
  // the functional clocks back within the abort limit, and clk_shift returns
  // to the divider so that the clear step can run.
  task automatic tester_clock_stop(bit high, bit with_abort);
    int unsigned reports_at;
    int unsigned n = 0;
    longint      seen_t;
    scenario = "tester_clock_stop";
    configure(SHIFT_DIV_2, random_parts(), random_prog($urandom_range(1, NUM_CAPTURE_SLOTS), 2));
    @(posedge core_clk);
    tester_sel <= 1'b1;
    take_clocks();
    seq_reset();
    expect_tester_lost = 1'b1;
    reports_at         = tester_lost_seen;
    fork
      begin
        int unsigned latency;
        while (!seq_abandon) begin
          seq_load($urandom_range(8, 40), 20);
          if (!seq_abandon) seq_window(latency);
        end
      end
      begin
        while (!load_phase) @(posedge core_clk);
        core_wait($urandom_range(3, 40));
        tester_stop_high = high;
        tester_stop      = 1'b1;
        wait (tester_held);
        if (with_abort) begin
          pulse_abort(seen_t);
          seq_abandon = 1'b1;
        end
        while (tester_lost_seen == reports_at) begin
          @(posedge core_clk);
          if (++n > 4 * TESTER_CLOCK_LIMIT) begin
            fail("tester clock loss never reported");
            break;
          end
        end
        // Limit, synchronizer and edge detector, from the last rising edge
        if (tester_lost_t - tester_rise_t > longint'(64'(TESTER_CLOCK_LIMIT) + 5) * CORE_PERIOD) begin
          fail($sformatf(
               "tester clock loss reported %0d ps after its last rising edge",
               tester_lost_t - tester_rise_t
               ));
        end
        if (!with_abort) begin
          pulse_abort(seen_t);
          seq_abandon = 1'b1;
        end
        check_abort_return("tester clock stop", seen_t, 1'b1);
      end
    join
    wait_released();
    @(posedge core_clk);
    clk_take   <= 1'b0;
    tester_sel <= 1'b0;
    seq_reset();
    check_divider("tester clock stopped", SHIFT_DIV_2);
    expect_tester_lost = 1'b0;
    tester_stop        = 1'b0;
    check_functional("tester clock stop", $time);
    tester_stops++;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors              = 0;
    core_cycles         = 0;
    monitor_on          = 1'b0;
    scan_mon_off        = 1'b0;
    tester_sel          = 1'b0;
    tester_stop         = 1'b0;
    tester_stop_high    = 1'b0;
    tester_held         = 1'b0;
    reports_on          = 1'b0;
    expect_take_late    = 1'b0;
    expect_return_late  = 1'b0;
    expect_tester_lost  = 1'b0;
    take_late_seen      = 0;
    stopped_sessions    = 0;
    tester_sessions     = 0;
    tester_stops        = 0;
    return_late_seen    = 0;
    tester_lost_seen    = 0;
    budget_min          = '1;
    other_min           = '1;
    abort_return_max    = 0;
    scan_en_fall_max    = 0;
    scan_en_fall_min    = '1;
    capture_stops       = 0;
    double_aborts       = 0;
    second_pulses       = 0;
    retakes             = 0;
    reset_sweeps        = 0;
    double_before       = 0;
    double_withdrawn    = 0;
    double_both         = 0;
    watch_on            = 1'b0;
    reset_stops         = 0;
    reset_take_480      = 0;
    reset_take_50       = 0;
    capture_late_seen   = 0;
    expect_capture_late = 1'b0;
    reset_return_max    = 0;
    release_return_max  = 0;
    reset_release_max   = 0;
    skew_runs           = 0;
    skew_count_on       = 1'b0;
    skew_code           = 2'b11;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      func_stop[d]        = 1'b0;
      func_stop_high[d]   = 1'b0;
      func_held[d]        = 1'b0;
      func_delay[d]       = 0;
      func_rise_t[d]      = -10;
      func_prev_rise_t[d] = -20;
      func_fall_t[d]      = -10;
    end
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        shift_cnt[p][d]           = 0;
        func_cnt[p][d]            = 0;
        last_part_func_rise[p][d] = -1;
        run_start[p][d]           = 0;
        run_len[p][d]             = 0;
        returned_t[p][d]          = -2;
      end
    end
    set_default_clocks();
    shift_div     = SHIFT_DIV_2;
    part_en       = '1;
    capture_prog  = '0;
    clk_take      = 1'b0;
    abort         = 1'b0;
    advance       = 1'b0;
    scan_en_seq   = 1'b1;
    capture_start = 1'b0;

    power_up();
    skewed_reset_sweep();

    mixed_sessions(6, SHIFT_DIV_2);
    ratio_check(SHIFT_DIV_2);
    ratio_check(SHIFT_DIV_4);
    ratio_check(SHIFT_DIV_8);
    mixed_sessions(2, SHIFT_DIV_4);
    mixed_sessions(2, SHIFT_DIV_8);

    for (int n = 0; n < 3; n++) begin
      abort_session(AT_SHIFT, SHIFT_DIV_2);
      abort_session(AT_DOUBLE_PULSE, SHIFT_DIV_2);
      abort_session(AT_BETWEEN_SLOTS, SHIFT_DIV_2);
      abort_session(AT_TAKE, SHIFT_DIV_2);
    end
    for (int n = 0; n < 4; n++) begin
      abort_session(AT_BETWEEN_PULSES, n[0] ? SHIFT_DIV_4 : SHIFT_DIV_2);
    end
    abort_double_sweep();
    abort_session(AT_SHIFT, SHIFT_DIV_8);
    abort_session(AT_DOUBLE_PULSE, SHIFT_DIV_8);
    abort_session(AT_SHIFT, SHIFT_DIV_4);

    retake_sessions(SHIFT_DIV_2, 1'b1);
    retake_sessions(SHIFT_DIV_2, 1'b0);
    retake_sessions(SHIFT_DIV_8, 1'b1);

    early_start_sessions(SHIFT_DIV_2);
    early_start_sessions(SHIFT_DIV_4);
    early_start_sessions(SHIFT_DIV_8);
    for (int n = 0; n < 3; n++) begin
      release_during_shift(SHIFT_DIV_8, 1'b0);
      release_during_shift(SHIFT_DIV_4, 1'b0);
      release_during_shift(SHIFT_DIV_2, 1'b0);
    end
    for (int n = 0; n < 8; n++) release_during_shift(SHIFT_DIV_8, 1'b1);
    for (int n = 0; n < 3; n++) release_during_shift(SHIFT_DIV_4, 1'b1);

    for (int n = 0; n < 3; n++) func_reset_session(SHIFT_DIV_2);
    func_reset_session(SHIFT_DIV_8);
    for (int n = 0; n < 3; n++) func_reset_at_take();
    func_reset_idle();

    core_reset_session(SHIFT_DIV_2, 1'b0, 1'b1, $urandom_range(8, 20));
    core_reset_session(SHIFT_DIV_2, 1'b1, 1'b0, $urandom_range(8, 20));
    core_reset_session(SHIFT_DIV_8, 1'b0, 1'b1, $urandom_range(8, 20));
    core_reset_session(SHIFT_DIV_4, 1'b1, 1'b0, $urandom_range(8, 20));
    for (int n = 0; n < 3; n++) begin
      core_reset_session(SHIFT_DIV_8, 1'b0, 1'b1, 1);
      core_reset_session(SHIFT_DIV_2, 1'b0, 1'b0, 2);
      core_reset_session(SHIFT_DIV_4, 1'b1, 1'b0, 1);
      core_reset_session(SHIFT_DIV_2, 1'b0, 1'b1, $urandom_range(3, 6));
    end

    reset_retake_sweep(HALF_480, reset_take_480);
    reset_retake_sweep(HALF_50, reset_take_50);
    for (int n = 0; n < 2; n++) begin
      reset_retake_stopped(n[0], 1'b0, 1'b0);
      reset_retake_stopped(n[0], 1'b0, 1'b1);
      reset_retake_stopped(~n[0], 1'b1, n[0]);
    end

    for (int n = 0; n < 2; n++) begin
      stopped_at_take(n[0]);
      stopped_in_session(n[0], 1'b0);
      stopped_in_session(~n[0], 1'b1);
      stopped_in_capture(n[0], 1'b0);
      stopped_in_capture(~n[0], 1'b1);
    end

    if (TESTER) begin
      tester_session(SHIFT_DIV_2);
      tester_session(SHIFT_DIV_8);
      for (int n = 0; n < 2; n++) begin
        tester_clock_stop(n[0], 1'b0);
        tester_clock_stop(~n[0], 1'b1);
        tester_session(SHIFT_DIV_4);
      end
    end

    mixed_sessions(2, SHIFT_DIV_2);
    budget_sessions();

    $display(
        "Capture start to done, 4 slots x 2 pulses at 480 MHz, shift/2: min %0d avg %0.2f max %0d shift cycles over %0d captures",
        budget_min, real'(budget_sum) / real'(budget_count), budget_max, budget_count);
    for (int k = 0; k < 32; k++) begin
      if (budget_hist[k] != 0) $display("  %2d cycles: %0d", k, budget_hist[k]);
    end
    $display(
        "Capture start to done, random programs at 480/200/50/480 MHz: min %0d max %0d shift cycles",
        other_min, other_max);
    $display("Functional clocks back after an abort: at most %0d core cycles (limit %0d)",
             abort_return_max, ABORT_LIMIT);
    $display("Scan enable low after the abort or release edge: %0d to %0d core edges (rule %0d)",
             scan_en_fall_min, scan_en_fall_max, SCAN_EN_DELAY);
    $display("Abort between two slow pulses: %0d aborts, %0d with the second pulse", double_aborts,
             second_pulses);
    $display(
        "Abort swept across a 50 MHz double pulse: %0d before the train, %0d with the second pulse withdrawn, %0d with both pulses",
        double_before, double_withdrawn, double_both);
    $display("Stopped capture clock: %0d scenarios, %0d late capture programs", capture_stops,
             capture_late_seen);
    $display("Abort or release in the hand-over and a new take at once: %0d sessions", retakes);
    $display(
        "Core reset code with one bit skewed across a functional edge: %0d runs, no pulse lost",
        skew_runs);
    $display(
        "Core reset across a withdrawn take and a new take at once: %0d offsets, %0d with a clock stopped",
        reset_sweeps, reset_stops);
    $display(
        "First take possible after the core reset pin release: at most %0d core cycles at 480 MHz, %0d at 50 MHz",
        reset_take_480, reset_take_50);
    $display(
        "Functional clocks back after a core reset, from the pin sampled low: at most %0d core cycles",
        reset_return_max);
    $display("Functional clocks back after a release during shift: at most %0d core cycles",
             release_return_max);
    $display("Internal core reset released at most %0d core cycles after the pin (limit %0d)",
             reset_release_max, RELEASE_LIMIT);
    $display("Stopped functional clock: %0d scenarios, %0d late hand-overs, %0d late returns",
             stopped_sessions, take_late_seen, return_late_seen);
    $display("Tester clock: %0d sessions, %0d stops, %0d losses reported", tester_sessions,
             tester_stops, tester_lost_seen);
        $display("Delivered report: %0d advances checked, %0d of them withheld by the shift gate",
             delivered_checks, delivered_withheld);
    if (delivered_withheld == 0) fail("no advance was withheld, so the report was not checked low");
    if (errors == 0) begin
      $display(
          "PASS wjr_clk_ctrl_tb: %0d sessions, %0d loads, %0d captures, %0d aborts, %0d functional resets, %0d core resets, %0d pulses checked, %0d core cycles",
          sessions, loads, captures, aborts, func_resets, core_resets, pulses_checked, core_cycles);
    end else begin
      $display("FAIL wjr_clk_ctrl_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
