// ============================================================================
// wjr_test_lbist_abort_phases.svh : Every abort source in every session phase
// ============================================================================

// Points of a run at which an abort is applied
typedef enum int {
  AT_HANDOVER,
  AT_SHIFT,
  AT_SETTLE,
  AT_PULSE_1,
  AT_PULSE_2,
  AT_PULSE_3,
  AT_PULSE_4,
  AT_RETURN,
  AT_CLEAR
} abort_point_e;

typedef enum int {
  BY_SOFTWARE,
  BY_REVOKE,
  BY_FUNC_RESET
} abort_source_e;

localparam int unsigned NUM_ABORT_POINTS = 9;
localparam int unsigned NUM_ABORT_SOURCES = 3;
localparam int unsigned PHASE_CAUSE_SW_ABORT = 1;
localparam int unsigned PHASE_ERROR_SW_ABORT = 4;
localparam int unsigned PHASE_ERROR_GRANT_REVOKED = 1;
localparam int unsigned PHASE_ERROR_FUNC_RESET = 5;

// Core edges of the software-abort sweep before and after the rise of
// o_sm_done
localparam int unsigned PHASE_SWEEP_BEFORE = 6;
localparam int unsigned PHASE_SWEEP_AFTER = 2;

// Capture pulses of one domain of one partition
int unsigned phase_pulses = 0;
int unsigned phase_part = 0;
int unsigned phase_domain = 0;

for (genvar phase_d = 0; phase_d < NUM_DOMAINS; phase_d++) begin : g_phase_pulse
  for (genvar phase_p = 0; phase_p < NUM_PARTITIONS; phase_p++) begin : g_part
    always @(posedge part_clk[phase_p][phase_d]) begin
      if (phase_p == phase_part && phase_d == phase_domain && test_mode[phase_p]
          && !scan_en[phase_p])
        phase_pulses++;
    end
  end
end

// o_sm_done at the core edge that performs each CMD.ABORT write
bit   phase_cmd_armed = 1'b0;
bit   phase_cmd_seen = 1'b0;
logic phase_cmd_done = 1'b0;

always @(posedge core_clk) begin
  if (phase_cmd_armed && apb_psel && apb_penable && apb_pready && apb_pwrite
      && apb_paddr == REG_CMD && apb_pwdata[1]) begin
    phase_cmd_seen  = 1'b1;
    phase_cmd_done  = sm_done;
    phase_cmd_armed = 1'b0;
  end
end

// Core edges of the fall of test mode and the rise of o_sm_done
longint phase_mode_fall = -1;
longint phase_done_rise = -1;

for (genvar phase_p = 0; phase_p < NUM_PARTITIONS; phase_p++) begin : g_phase_mode
  always @(negedge test_mode[phase_p]) begin
    if (phase_p == phase_part) phase_mode_fall = core_cycle;
  end
end

always @(posedge sm_done) phase_done_rise = core_cycle;

// Waits for the point of the run in partition part, whose capture program
// starts with a four-pulse train in domain phase_domain
task automatic phase_wait(abort_point_e point, int unsigned part, int unsigned patterns,
                          int unsigned chain_len, wjr_tb_random generator);
  case (point)
    AT_HANDOVER: begin
      wait (sm_gnt);
      repeat (2) @(posedge core_clk);
    end
    AT_SHIFT: begin
      wait (captured[part].size() >= 1 && scan_en[part] && test_mode[part]);
      repeat (generator.range(1, chain_len - 2)) @(posedge part_clk[part][0]);
    end
    AT_SETTLE: begin
      wait (loaded[part].size() >= 2);
      @(posedge core_clk);
    end
    AT_RETURN: begin
      wait (loaded[part].size() == patterns + 1);
    end
    AT_CLEAR: begin
      wait (loaded[part].size() == patterns + 1);
      wait (!test_mode[part]);
      @(posedge core_clk);
    end
    default: begin
      int unsigned pulses = int'(point) - int'(AT_PULSE_1) + 1;
      int unsigned first_count;
      wait (loaded[part].size() >= 2);
      first_count = phase_pulses;
      wait (phase_pulses == first_count + pulses);
    end
  endcase
endtask

// The abort itself, returning the cause and the ERROR bit it must leave
task automatic phase_abort(abort_source_e source, int unsigned domain, output int unsigned cause,
                           output int unsigned error_bit);
  case (source)
    BY_SOFTWARE: begin
      phase_cmd_seen  = 1'b0;
      phase_cmd_armed = 1'b1;
      write_reg(REG_CMD, CMD_ABORT);
      cause     = PHASE_CAUSE_SW_ABORT;
      error_bit = PHASE_ERROR_SW_ABORT;
    end
    BY_REVOKE: begin
      u_sm.revoke_after = 1;
      wait (!sm_gnt);
      u_sm.revoke_after = 0;
      cause     = LB_CAUSE_GRANT_REVOKED;
      error_bit = PHASE_ERROR_GRANT_REVOKED;
    end
    default: begin
      // The reset is synchronous in its own domain, so it is held for three
      // edges of that clock. Both of its edges fall between core edges, and
      // never on an edge of its own clock.
      @(negedge core_clk);
      func_rst_n[domain] = 1'b0;
      repeat (3) @(posedge func_clk[domain]);
      @(negedge core_clk);
      func_rst_n[domain] = 1'b1;
      cause     = LB_CAUSE_FUNC_RESET;
      error_bit = PHASE_ERROR_FUNC_RESET;
    end
  endcase
endtask

// A software abort seen while o_sm_done is still low ends the run
// incomplete, and o_sm_done then rises once with o_sm_pass low, because the
// grant is still high. One seen later has no effect.
task automatic phase_check_software(wjr_ref_lbist model, string run, int unsigned dones_before,
                                    logic [31:0] status, inout int unsigned aborted,
                                    inout int unsigned kept);
  logic [31:0] data;
  check(phase_cmd_seen, {run, ": the CMD.ABORT write was never performed"});
  read_reg(REG_ERROR, data);
  if (!phase_cmd_done) begin
    aborted++;
    check(status[2] && status[6:4] == RESULT_INCOMPL && status[11:8] == PHASE_CAUSE_SW_ABORT,
          $sformatf("%s: o_sm_done low at the abort, STATUS 0x%08h, expected done, incomplete, cause %0d",
                    run, status, PHASE_CAUSE_SW_ABORT));
    check(u_sm.dones == dones_before + 1 && !u_sm.last_pass, $sformatf(
          "%s: %0d o_sm_done after the abort with o_sm_pass %0b, expected one with o_sm_pass low",
          run, u_sm.dones - dones_before, u_sm.last_pass));
    check(data[PHASE_ERROR_SW_ABORT], $sformatf("%s: ERROR 0x%08h without bit %0d", run, data,
                                                PHASE_ERROR_SW_ABORT));
  end else begin
    kept++;
    check(u_sm.dones == dones_before + 1, $sformatf("%s: %0d o_sm_done, expected one", run,
                                                    u_sm.dones - dones_before));
    check(!data[PHASE_ERROR_SW_ABORT] && status[11:8] == 0, $sformatf(
          "%s: o_sm_done high at the abort, yet ERROR 0x%08h and STATUS 0x%08h", run, data,
          status));
    lbist_check_run(model, run, u_sm.last_pass, status);
  end
endtask

// Two partitions, a program whose first slot is four pulses of a 50 MHz
// domain, so that every pulse lasts ten core cycles, and every source of a
// port-level abort applied at every point of a run. Each run must read
// incomplete with its cause, drop scan enable and test mode and give the
// functional clocks back. The return point is the fall of scan enable at
// the end of the final pass, while the session still holds the clocks.
// After test mode has fallen a functional reset is ignored, so that run must
// pass against the reference model, and a revocation must still end it
// incomplete. A software abort is judged by o_sm_done at the core edge that
// performs the write. A sweep then places the software abort on every core
// edge around the rise of o_sm_done and once after it, and a full run
// against the reference model follows.
task automatic test_lbist_abort_phases();
  wjr_tb_random            generator = new(seed_of(32'h4B0A_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  logic             [63:0] signature        [];
  logic             [31:0] status;
  logic             [31:0] data;
  logic             [ 7:0] active = '0;
  bit                      pass_seen;
  int unsigned             part;
  int unsigned             patterns = 5;
  int unsigned             passed_at_end = 0;
  int unsigned             slow;
  int unsigned             session_len = 0;
  int unsigned             software_aborted = 0;
  int unsigned             software_kept = 0;
  int unsigned             swept_aborted = 0;
  int unsigned             swept_kept = 0;
  int unsigned             late_aborted = 0;
  int unsigned             late_kept = 0;
  longint                  done_delay;
  port_phase_e             phase_at;

  watchdog_limit = 400000;

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  capture_program    = lbist_draw_program(generator, 3);
  slow               = capture_program[0].domain;
  capture_program[0].pulses = 4;
  for (int s = 1; s < 3; s++) capture_program[s].pulses = generator.range(1, 2);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    int unsigned period = (d == slow) ? 20000 : generator.range(2083, 4000);
    u_clk.set_func(d, period, generator.range(1, 2000));
    u_mon.func_high[d] = (period + 1) / 2;
    u_mon.func_low[d]  = period / 2;
  end
  set_shift_ratio(2);
  u_sm.grant_delay   = generator.range(2, 20);
  u_sm.release_delay = generator.range(1, 6);

  part = generator.range(0, NUM_PARTITIONS - 1);
  active[part] = 1'b1;
  active[(part + generator.range(1, NUM_PARTITIONS - 1)) % NUM_PARTITIONS] = 1'b1;
  for (int p = 0; p < part; p++) if (active[p]) part = p;
  phase_part   = part;
  phase_domain = slow;

  capture_fn = new(capture_program);
  model = lbist_draw_model(generator, active, 24, 32, patterns, 0, 0, 0, capture_fn);
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.clear();
  capture_fn.keep = 1'b0;
  model.run(capture_fn);

  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (active[p] && model.chain_len[p] > session_len) session_len = model.chain_len[p];
  end

  clear_records();
  apply_reset(20);
  lbist_program(model, capture_program, 0, 32'h0000_0011);

  // ==========================================================================
  // Aborts
  // ==========================================================================
  for (int s = 0; s < NUM_ABORT_SOURCES; s++) begin
    for (int n = 0; n < NUM_ABORT_POINTS; n++) begin
      abort_source_e source = abort_source_e'(s);
      abort_point_e  point = abort_point_e'(n);
      int unsigned   cause;
      int unsigned   error_bit;
      int unsigned   dones_before = u_sm.dones;
      int unsigned   revocations_before = u_sm.revocations;
      bit            revoked;
      string         run = $sformatf("%s at %s", source.name(), point.name());

      clear_records();
      track_start(part, session_len, patterns, capture_program);
      write_reg(REG_CMD, CMD_START);
      phase_wait(point, part, patterns, model.chain_len[part], generator);
      phase_at = track_phase;
      phase_abort(source, generator.range(0, NUM_DOMAINS - 1), cause, error_bit);
      wait (!sm_req);
      wait_idle(16, status);
      revoked = source != BY_REVOKE || u_sm.revocations != revocations_before;
      check(revoked || point == AT_CLEAR, $sformatf("%s: the grant was not revoked", run));
      check(point != AT_RETURN || phase_at == PORT_CLEAR, $sformatf(
            "%s: the ports show phase %s at the abort", run, phase_at.name()));

      if (source == BY_SOFTWARE) begin
        phase_check_software(model, run, dones_before, status, software_aborted, software_kept);
      end else if (point == AT_CLEAR && source == BY_FUNC_RESET) begin
        pass_seen = u_sm.dones == dones_before + 1 && u_sm.last_pass;
        lbist_check_run(model, run, pass_seen, status);
      end else if (point == AT_CLEAR && !revoked && status[6:4] == RESULT_PASS) begin
        passed_at_end++;
        check(u_sm.dones == dones_before + 1 && u_sm.last_pass, $sformatf(
              "%s: STATUS reads pass without o_sm_done and o_sm_pass", run));
      end else begin
        check(status[2] && status[6:4] == RESULT_INCOMPL && status[11:8] == cause, $sformatf(
              "%s: STATUS 0x%08h, expected done, incomplete, cause %0d", run, status, cause));
        check(u_sm.dones == dones_before || !u_sm.last_pass, $sformatf(
              "%s: o_sm_pass high with o_sm_done after an abort", run));
        read_reg(REG_ERROR, data);
        check(data[error_bit], $sformatf("%s: ERROR 0x%08h without bit %0d", run, data,
                                         error_bit));
      end
      check(scan_en == '0 && test_mode == '0, $sformatf(
            "%s: scan enable 0x%02h and test mode 0x%02h after the run", run, scan_en,
            test_mode));
      write_reg(REG_ERROR, 32'hFFFF_FFFF);
      check_func_clocks_running(run);
    end
  end

  // ==========================================================================
  // Software abort around the rise of o_sm_done
  // ==========================================================================
  // A clean run gives the core edges from the fall of test mode to the rise
  // of o_sm_done. The functional-clock synchronizers of the return move that
  // rise by a cycle or two between runs, so each point is judged by
  // o_sm_done at the edge that performed its write.
  track_on = 1'b0;
  clear_records();
  lbist_go(1'b0, "clean run", pass_seen, status);
  lbist_check_run(model, "clean run", pass_seen, status);
  done_delay = phase_done_rise - phase_mode_fall;
  check(done_delay >= PHASE_SWEEP_BEFORE + 2, $sformatf(
        "o_sm_done rose %0d core edges after test mode fell, too close for the sweep",
        done_delay));

  for (int offset = -int'(PHASE_SWEEP_BEFORE); offset <= int'(PHASE_SWEEP_AFTER); offset++) begin
    int unsigned dones_before = u_sm.dones;
    longint      lead = done_delay + offset - 2;
    string       run = $sformatf("SW abort %0d core edges from the rise of o_sm_done", offset);

    clear_records();
    write_reg(REG_CMD, CMD_START);
    wait (loaded[part].size() == patterns + 1);
    wait (!test_mode[part]);
    repeat (32'(lead > 0 ? lead : 0)) @(posedge core_clk);
    phase_cmd_seen  = 1'b0;
    phase_cmd_armed = 1'b1;
    write_reg(REG_CMD, CMD_ABORT);
    wait (!sm_req);
    wait_idle(16, status);
    phase_check_software(model, run, dones_before, status, swept_aborted, swept_kept);
    check(scan_en == '0 && test_mode == '0, $sformatf(
          "%s: scan enable 0x%02h and test mode 0x%02h after the run", run, scan_en, test_mode));
    write_reg(REG_ERROR, 32'hFFFF_FFFF);
  end
  check(swept_aborted != 0 && swept_kept != 0, $sformatf(
        "the sweep landed %0d aborts before o_sm_done and %0d after it, expected both",
        swept_aborted, swept_kept));

  // Written while o_sm_done is high, at most the release delay after its rise
  begin
    int unsigned dones_before = u_sm.dones;
    string       run = "SW abort after the rise of o_sm_done";
    clear_records();
    write_reg(REG_CMD, CMD_START);
    wait (sm_done);
    repeat (generator.range(0, u_sm.release_delay - 1)) @(posedge core_clk);
    phase_cmd_seen  = 1'b0;
    phase_cmd_armed = 1'b1;
    write_reg(REG_CMD, CMD_ABORT);
    wait (!sm_req);
    wait_idle(16, status);
    check(phase_cmd_done, {run, ": the write was performed before o_sm_done rose"});
    phase_check_software(model, run, dones_before, status, late_aborted, late_kept);
  end

  // ==========================================================================
  // A full run passes
  // ==========================================================================
  clear_records();
  lbist_go(1'b0, "run after the aborts", pass_seen, status);
  lbist_check_run(model, "run after the aborts", pass_seen, status);
  finish_test($sformatf(
              ", %0d sources at %0d points, four pulses of domain %0d at 50 MHz, %0d end aborts let the run pass, software aborts %0d before and %0d after o_sm_done, sweep of %0d edges around o_sm_done (done %0d edges after test mode) %0d before, %0d after, abort after o_sm_done kept the result %0d of %0d",
              NUM_ABORT_SOURCES, NUM_ABORT_POINTS, slow, passed_at_end, software_aborted,
              software_kept, PHASE_SWEEP_BEFORE + PHASE_SWEEP_AFTER + 1, done_delay,
              swept_aborted, swept_kept, late_kept, late_aborted + late_kept));
endtask
