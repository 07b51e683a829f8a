// ============================================================================
// wjr_test_stream_abort_phases.svh : Protocol errors and watchdog by phase
// ============================================================================

localparam int unsigned SWEEP_PATTERNS = 4;
localparam int unsigned SWEEP_SLOW_PERIOD = 20000;
localparam int unsigned SWEEP_CAUSE_PROTOCOL = 3;
localparam int unsigned SWEEP_CAUSE_RUN_TIMEOUT = 5;
localparam int unsigned SWEEP_ERROR_PROTOCOL = 0;
localparam int unsigned SWEEP_ERROR_RUN_TIMEOUT = 3;
localparam int unsigned WATCHDOG_UNIT = 1024;

// The expiry is taken this many core cycles ahead of RUN_WATCHDOG x 1024
// after the CMD.START write, so the clock-return bound is measured from no
// later than the real expiry
localparam int unsigned WATCHDOG_START_SLACK = 2;

// Core cycle in which test mode of the tracked partition was first seen low
longint sweep_mode_fall = -1;
bit     sweep_mode_r = 1'b0;

always @(posedge core_clk) begin
  if (track_on && sweep_mode_r && !test_mode[track_part] && sweep_mode_fall < 0)
    sweep_mode_fall = core_cycle;
  sweep_mode_r = test_mode[track_part];
end

// ============================================================================
// Setup
// ============================================================================
// Two partitions with short chains, and a capture program whose first slot
// is four pulses of a 50 MHz domain, so that every pulse lasts about ten
// core cycles. The other domains run at 240 to 480 MHz.
task automatic sweep_clocks(wjr_tb_random generator, output program_t capture_program);
  int unsigned order[4] = '{0, 1, 2, 3};
  for (int i = 3; i > 0; i--) begin
    int unsigned j = generator.range(0, i);
    int unsigned swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  for (int s = 0; s < 4; s++) capture_program[s] = '{1'b1, order[s], generator.range(1, 2)};
  capture_program[0].pulses = 4;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    int unsigned period = (d == order[0]) ? SWEEP_SLOW_PERIOD : generator.range(2083, 4166);
    u_clk.set_func(d, period, generator.range(1, 2000));
    u_mon.func_high[d] = (period + 1) / 2;
    u_mon.func_low[d]  = period / 2;
  end
  set_shift_ratio(2);
endtask

// A fresh set on the same partitions for every session, so that stimulus
// left over from the session before cannot match the model
function automatic wjr_tb_stream_set sweep_set(wjr_tb_random generator, logic [7:0] active,
                                               program_t capture_program, int unsigned part);
  wjr_tb_stream_set set = new(NUM_PARTITIONS, SWEEP_PATTERNS, 8, 8, active);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!active[p]) continue;
    set.chain_len[p] = (p == part) ? 32 : generator.range(16, 32);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (c % 7 == 3) set.config_state[p].set_length(c, generator.range(8, set.chain_len[p]));
      else set.config_state[p].set_length(c, set.chain_len[p]);
    end
  end
  set.capture_program = capture_program;
  set.draw(generator, 8, 32'h0);
  set.predict();
  return set;
endfunction

task automatic sweep_session(wjr_tb_random generator, wjr_tb_stream_set set, int unsigned part,
                             int unsigned watchdog, bit count_patterns);
  logic [31:0] data;
  stream_prepare(set, generator);
  stream_program(set, 0);
  write_reg(REG_RUN_WATCHDOG, watchdog);
  read_reg(REG_ERROR, data);
  write_reg(REG_ERROR, data);
  sweep_mode_fall = -1;
  track_start(part, set.session_len, count_patterns ? set.patterns : 0, set.capture_program);
  stream_start();
endtask

// Every load and capture that completed before the abort matches the model,
// so the session started clean after the one before
task automatic sweep_check_loads(wjr_tb_stream_set set, int unsigned loads,
                                 int unsigned captures, string run);
  string first;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!set.is_active(p)) continue;
    check(loaded[p].size() >= loads, $sformatf(
          "%s: partition %0d completed %0d loads, expected %0d", run, p, loaded[p].size(),
          loads));
    for (int k = 0; k < loads && k < loaded[p].size(); k++) begin
      int unsigned errors = set.expected_load[p][k].compare(loaded[p][k], first);
      check(errors == 0, $sformatf("%s: partition %0d load %0d: %0d cells differ, first %s", run,
                                   p, k, errors, first));
    end
    check(captured[p].size() >= captures, $sformatf(
          "%s: partition %0d completed %0d captures, expected %0d", run, p, captured[p].size(),
          captures));
    for (int k = 0; k < captures && k < captured[p].size(); k++) begin
      int unsigned errors = set.expected_capture[p][k].compare(captured[p][k], first);
      check(errors == 0, $sformatf("%s: partition %0d capture %0d: %0d cells differ, first %s",
                                   run, p, k, errors, first));
    end
  end
endtask

task automatic sweep_check_error(int unsigned error_bit, string run);
  logic [31:0] data;
  read_reg(REG_ERROR, data);
  check(data[error_bit], $sformatf("%s: ERROR 0x%08h without bit %0d", run, data, error_bit));
  write_reg(REG_ERROR, data);
endtask

// ============================================================================
// Protocol errors
// ============================================================================
// The faulty packet in place of pattern 3 of partition part: an unknown
// type, a wrong pattern index, a wrong beat count or tlast on header beat 0
function automatic void sweep_bad_packet(wjr_tb_stream_set set, int unsigned part,
                                         int unsigned code, ref logic [63:0] words[$],
                                         ref bit lasts[$]);
  set.packet(part, 3, words);
  lasts.delete();
  foreach (words[i]) lasts.push_back(i == words.size() - 1);
  case (code)
    1: begin
      words = '{64'h0000_0000_0000_0005, 64'h0};
      lasts = '{1'b0, 1'b1};
    end
    3:       words[0][63:32] = 32'd4;
    4:       words[0][27:16] = words[0][27:16] + 12'd1;
    default: lasts[0] = 1'b1;
  endcase
endfunction

function automatic int unsigned sweep_code(int unsigned session);
  case (session % 4)
    0:       return 1;
    1:       return 3;
    2:       return 4;
    default: return 5;
  endcase
endfunction

task automatic sweep_proto_end(wjr_tb_stream_set set, int unsigned code, int unsigned loads,
                               int unsigned captures, string run, output port_phase_e phase);
  logic [31:0] data;
  int unsigned delivered;
  stream_check_aborted(set, SWEEP_CAUSE_PROTOCOL, delivered);
  phase = track_phase;
  track_tally(phase);
  sweep_check_error(SWEEP_ERROR_PROTOCOL, run);
  read_reg(REG_PROTO_INFO, data);
  check(data[3:0] == code, $sformatf("%s: PROTO_INFO 0x%08h, expected code %0d", run, data, code));
  sweep_check_loads(set, loads, captures, run);
  check_func_clocks_running(run);
  $display("INFO %s: %s landed in %s, %0d response packets left", test_name, run, phase.name(),
           delivered);
endtask

// A protocol error at the hand-over, at every offset of window 1 in steps
// of three core cycles, and twice after the final pass while the session
// waits for a sink that is held off. Patterns 0 to 2 are accepted ahead of
// the window by credit, and the faulty packet follows once the window has
// opened. Each session must read incomplete with cause PROTOCOL and its code,
// give the functional clocks back, and match the model in every load it
// completed. The sweep must place an abort in every phase of the session.
task automatic test_stream_proto_phases();
  localparam int unsigned DELAY_STEP = 3;
  localparam int unsigned DELAY_LAST = 111;
  wjr_tb_random     generator = new(seed_of(32'h9A5E_0001));
  wjr_tb_stream_set set;
  program_t         capture_program;
  logic      [ 7:0] active = '0;
  logic      [31:0] data;
  logic      [63:0] words[$];
  bit               lasts[$];
  int unsigned      part;
  int unsigned      sessions = 0;
  port_phase_e      phase;
  port_phase_e      targets[$] = '{PORT_HANDOVER, PORT_SHIFT, PORT_SETTLE, PORT_PULSE_1,
                                   PORT_PULSE_2, PORT_PULSE_3, PORT_PULSE_4, PORT_CLEAR};

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 600000;
  sweep_clocks(generator, capture_program);
  u_src.seed(seed_of(32'h9A5E_0101));
  u_sink.seed(seed_of(32'h9A5E_0102));
  u_src.valid_percent  = 100;
  u_sink.ready_percent = 100;
  part                 = generator.range(0, NUM_PARTITIONS - 2);
  active[part]         = 1'b1;
  active[generator.range(part + 1, NUM_PARTITIONS - 1)] = 1'b1;
  track_tally_clear();
  apply_reset(20);
  read_reg(REG_ID, data);

  // ==========================================================================
  // Hand-over
  // ==========================================================================
  set = sweep_set(generator, active, capture_program, part);
  sweep_session(generator, set, part, 0, 1'b0);
  sweep_bad_packet(set, part, 1, words, lasts);
  u_src.send_framed(words, lasts);
  sweep_proto_end(set, 1, 0, 0, "code 1 at the start", phase);
  sessions++;

  // ==========================================================================
  // Window 1
  // ==========================================================================
  for (int delay = generator.range(0, DELAY_STEP - 1); delay <= DELAY_LAST;
       delay += DELAY_STEP) begin
    int unsigned code = sweep_code(sessions);
    string       run = $sformatf("code %0d %0d core cycles into window 1", code, delay);
    set = sweep_set(generator, active, capture_program, part);
    sweep_session(generator, set, part, 0, 1'b0);
    for (int k = 0; k < 3; k++) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) if (active[p]) stream_send(set, p, k);
    end
    wait_window_open(set, 1);
    repeat (delay) @(posedge core_clk);
    sweep_bad_packet(set, part, code, words, lasts);
    u_src.send_framed(words, lasts);
    sweep_proto_end(set, code, 2, 1, run, phase);
    sessions++;
  end

  // ==========================================================================
  // After the final pass
  // ==========================================================================
  // A pattern packet after the last-pattern packet, once when scan enable
  // falls at the end of the final pass and once after test mode has fallen.
  // The sink is released only after the abort, because a packet already
  // offered must leave before the session ends.
  for (int late = 0; late < 2; late++) begin
    string run = (late != 0) ? "code 6 after test mode fell" : "code 6 as the final pass ended";
    set = sweep_set(generator, active, capture_program, part);
    u_sink.hold_off = 1'b1;
    sweep_session(generator, set, part, 0, 1'b1);
    stream_send_all(set);
    wait_window_open(set, SWEEP_PATTERNS, 20000);
    if (late != 0) begin
      wait (!test_mode[part]);
      repeat (generator.range(1, 20)) @(posedge core_clk);
    end
    set.packet(part, SWEEP_PATTERNS - 1, words);
    words[0][63:32] = SWEEP_PATTERNS;
    words[0][28]    = 1'b0;
    u_src.send(words);
    repeat (300) @(posedge core_clk);
    u_sink.hold_off = 1'b0;
    sweep_proto_end(set, 6, SWEEP_PATTERNS, SWEEP_PATTERNS, run, phase);
    sessions++;
  end

  track_require(targets, "protocol sweep");
  track_on = 1'b0;
  stream_follow_up(generator, active, "after the protocol sweep");
  finish_test($sformatf(", %0d sessions, phases:%s", sessions, track_tally_text()));
endtask

// ============================================================================
// Run watchdog
// ============================================================================
// RUN_WATCHDOG = 1 with patterns 0 and 1 sent at the start, so that the
// session waits at the last advance of load 1. Pattern 2 is released at a
// swept lead ahead of the expiry, in steps of three core cycles, which
// moves window 1 across the expiry. A last session holds the sink off with
// the whole set sent and RUN_WATCHDOG = 2, so that the watchdog expires
// while the session waits for the egress after its final pass. Each session
// must read incomplete with cause RUN_TIMEOUT after at least RUN_WATCHDOG x
// 1024 core cycles, with the functional clocks back within 64 core cycles of
// the earliest expiry, and match the model in every load it completed. The
// hand-over is not a target, because it ends within FUNC_CLOCK_LIMIT (512
// core cycles) of its take.
task automatic test_stream_timeout_phases();
  localparam int unsigned LEAD_STEP = 3;
  localparam int unsigned LEAD_LAST = 150;
  wjr_tb_random     generator = new(seed_of(32'h7D06_0001));
  wjr_tb_stream_set set;
  program_t         capture_program;
  logic      [ 7:0] active = '0;
  logic      [31:0] data;
  int unsigned      part;
  int unsigned      sessions = 0;
  real              latest = 0.0;
  port_phase_e      targets[$] = '{PORT_SHIFT, PORT_SETTLE, PORT_PULSE_1, PORT_PULSE_2,
                                   PORT_PULSE_3, PORT_PULSE_4, PORT_CLEAR};

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 600000;
  sweep_clocks(generator, capture_program);
  u_src.seed(seed_of(32'h7D06_0101));
  u_sink.seed(seed_of(32'h7D06_0102));
  u_src.valid_percent  = 100;
  u_sink.ready_percent = 100;
  part                 = generator.range(0, NUM_PARTITIONS - 2);
  active[part]         = 1'b1;
  active[generator.range(part + 1, NUM_PARTITIONS - 1)] = 1'b1;
  track_tally_clear();
  apply_reset(20);
  read_reg(REG_ID, data);

  for (int lead = generator.range(0, LEAD_STEP - 1); lead <= LEAD_LAST + LEAD_STEP;
       lead += LEAD_STEP) begin
    bit          final_wait = lead > LEAD_LAST;
    int unsigned watchdog = final_wait ? 2 : 1;
    int unsigned loads = final_wait ? SWEEP_PATTERNS : 1;
    string       run;
    longint      start;
    longint      start_time;
    longint      expiry_time;
    int unsigned delivered;
    real         back;
    port_phase_e phase;

    run = final_wait ? "expiry after the final pass" :
        $sformatf("pattern 2 released %0d core cycles ahead of the expiry", lead);
    set = sweep_set(generator, active, capture_program, part);
    if (final_wait) u_sink.hold_off = 1'b1;
    sweep_session(generator, set, part, watchdog, final_wait);
    start       = core_cycle;
    start_time  = $time;
    expiry_time = start_time + (WATCHDOG_UNIT * watchdog - WATCHDOG_START_SLACK) *
        (u_clk.core_high + u_clk.core_low);

    if (final_wait) begin
      stream_send_all(set);
    end else begin
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < NUM_PARTITIONS; p++) if (active[p]) stream_send(set, p, k);
      end
      while (core_cycle < start + WATCHDOG_UNIT - lead) @(posedge core_clk);
      check(loaded[part].size() == 1 && load_advances[part] == set.session_len - 1, $sformatf(
            "%s: not waiting at the last advance of load 1 (load %0d, advance %0d)", run,
            loaded[part].size(), load_advances[part]));
      for (int p = 0; p < NUM_PARTITIONS; p++) if (active[p]) stream_send(set, p, 2);
    end

    while (core_cycle < start + WATCHDOG_UNIT * watchdog - 12) @(posedge core_clk);
    read_reg(REG_STATUS, data);
    check(data[0], $sformatf("%s: STATUS 0x%08h idle ahead of the expiry", run, data));
    edge_log_start();
    check_clock_return(set.active, expiry_time, run, back);
    if (back > latest) latest = back;
    u_sink.hold_off = 1'b0;
    stream_check_aborted(set, SWEEP_CAUSE_RUN_TIMEOUT, delivered);
    phase = track_phase;
    track_tally(phase);
    check(final_wait || sweep_mode_fall >= start + WATCHDOG_UNIT * watchdog, $sformatf(
          "%s: test mode fell %0d core cycles after the start, watchdog %0d", run,
          sweep_mode_fall - start, watchdog));
    sweep_check_error(SWEEP_ERROR_RUN_TIMEOUT, run);
    sweep_check_loads(set, loads, loads, run);
    check_func_clocks_running(run);
    $display("INFO %s: %s landed in %s, test mode fell after %0d core cycles", test_name, run,
             phase.name(), sweep_mode_fall - start);
    sessions++;
  end

  track_require(targets, "watchdog sweep");
  track_on = 1'b0;
  stream_follow_up(generator, active, "after the watchdog sweep");
  finish_test($sformatf(", %0d sessions, clocks back within %.1f core cycles, phases:%s",
                        sessions, latest, track_tally_text()));
endtask
