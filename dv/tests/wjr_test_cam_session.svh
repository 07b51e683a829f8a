// ============================================================================
// wjr_test_cam_session.svh : Encoded cube sets and tester sessions
// ============================================================================

// ============================================================================
// Encoded cube set
// ============================================================================
// One file of the shared pattern set, encoded for one channel count: chain
// lengths of every partition, then for every pattern and partition the
// W + L_p stimulus cycles and the care bits of the cube.
typedef struct {
  int unsigned chain;
  int unsigned position;
  logic        value;
} care_bit_t;

int unsigned cube_partitions;
int unsigned cube_patterns;
int unsigned cube_channels;
int unsigned cube_warmup;
int unsigned cube_lens       [NUM_PARTITIONS] [    NUM_CHAINS];
int unsigned cube_chain_len  [NUM_PARTITIONS];
cycles_t     cube_stimulus   [             $] [NUM_PARTITIONS];
care_bit_t   cube_cares      [             $] [NUM_PARTITIONS] [$];

task automatic read_cube_file(string path);
  int file;
  int code;
  int chains;
  file = $fopen(path, "r");
  if (file == 0) begin
    check(1'b0, $sformatf("cannot read the pattern set %s", path));
    finish_test("");
  end
  code = $fscanf(file, "%d %d %d %d %d", cube_partitions, chains, cube_patterns, cube_channels,
                 cube_warmup);
  if (code != 5 || chains != NUM_CHAINS || cube_partitions != NUM_PARTITIONS) begin
    check(1'b0, $sformatf(
          "%s: header gives %0d partitions of %0d chains", path, cube_partitions, chains));
    finish_test("");
  end
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    cube_chain_len[p] = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      code = $fscanf(file, "%d", cube_lens[p][c]);
      if (cube_lens[p][c] > cube_chain_len[p]) cube_chain_len[p] = cube_lens[p][c];
    end
  end
  cube_stimulus.delete();
  cube_cares.delete();
  for (int k = 0; k < cube_patterns; k++) begin
    cycles_t   stimulus_row[NUM_PARTITIONS];
    care_bit_t cares_row   [NUM_PARTITIONS] [$];
    cube_stimulus.push_back(stimulus_row);
    cube_cares.push_back(cares_row);
  end
  for (int n = 0; n < cube_patterns * NUM_PARTITIONS; n++) begin
    int unsigned k, p, cycles, cares;
    code = $fscanf(file, "%d %d %d %d", k, p, cycles, cares);
    if (code != 4 || k >= cube_patterns || p >= NUM_PARTITIONS
        || cycles != cube_warmup + cube_chain_len[p]) begin
      check(1'b0, $sformatf("%s: record %0d unreadable", path, n));
      finish_test("");
    end
    for (int t = 0; t < cycles; t++) begin
      logic [7:0] word;
      code = $fscanf(file, "%h", word);
      cube_stimulus[k][p].push_back(word);
    end
    for (int i = 0; i < cares; i++) begin
      care_bit_t care;
      int        value;
      code       = $fscanf(file, "%d %d %d", care.chain, care.position, value);
      care.value = 1'(value);
      cube_cares[k][p].push_back(care);
    end
  end
  $fclose(file);
endtask

// The loaded cells of partition p must meet the care bits of cube k, which
// come from the encoder and not from the reference model.
function automatic void check_cares(int unsigned p, int unsigned k, wjr_tb_part_state load);
  int unsigned missed = 0;
  string       first = "";
  foreach (cube_cares[k][p][i]) begin
    care_bit_t care = cube_cares[k][p][i];
    if (load.unknown[care.chain][care.position] || load.value[care.chain][care.position] != care.value)
    begin
      if (missed == 0) first = $sformatf("chain %0d cell %0d", care.chain, care.position);
      missed++;
    end
  end
  check(missed == 0, $sformatf(
        "partition %0d load %0d: %0d of %0d care bits of the cube missed, first %s",
        p,
        k,
        missed,
        cube_cares[k][p].size(),
        first
        ));
endfunction

// ============================================================================
// Capture of the partition models for the LBIST session model
// ============================================================================
class cam_capture extends wjr_ref_pkg::wjr_ref_capture;
  wjr_tb_part_state config_state    [NUM_PARTITIONS];
  program_t         capture_program;

  function new(program_t capture_program);
    this.capture_program = capture_program;
  endfunction

  virtual function void capture(
      input int p, input int unsigned k, input wjr_ref_pkg::chain_cells_t load,
      output wjr_ref_pkg::chain_cells_t value, output wjr_ref_pkg::chain_cells_t unknown);
    wjr_tb_part_state state = new(NUM_CHAINS);
    state.copy_from(config_state[p]);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      state.value[c]   = load[c] & length_mask(state.length[c]);
      state.unknown[c] = '0;
    end
    state.capture(capture_program);
    foreach (value[c]) begin
      value[c]   = (c < NUM_CHAINS) ? state.value[c] : '0;
      unknown[c] = (c < NUM_CHAINS) ? state.unknown[c] : '0;
    end
  endfunction
endclass

// ============================================================================
// Tester session configuration
// ============================================================================
program_t                            session_program;
logic                         [31:0] session_static_mask [NUM_PARTITIONS];
wjr_ref_pkg::ref_mask_entry_t        session_mask_table  [            16];
int unsigned                         session_window_min;
int unsigned                         session_base        [NUM_PARTITIONS];
int unsigned                         pin_delay           [      NUM_PINS];
longint                              session_marker = -1;

// Pin trace around the marker with +TRACE_PINS
bit                                  trace_pins = 1'b0;

initial trace_pins = $test$plusargs("TRACE_PINS");

always @(posedge tester_clk) begin
  if (trace_pins && session_marker > 0 && u_tester.cycle >= session_marker - 4
      && u_tester.cycle <= session_marker + 24) begin
    $display("INFO pins: cycle %0d (marker %0d): si 0x%04h so 0x%04h scan_en 0x%02h",
             u_tester.cycle, session_marker, tester_si, tester_so, scan_en);
  end
end

wjr_tb_stream_set session_set;

function automatic logic [31:0] pin_map_word();
  logic [31:0] word = '0;
  for (int p = 0; p < NUM_PARTITIONS; p++) word[4*p+:4] = 4'(session_base[p]);
  return word;
endfunction

function automatic logic [31:0] deskew_word(int unsigned half);
  logic [31:0] word = '0;
  for (int n = 0; n < 8; n++) word[4*n+:3] = 3'(pin_delay[8*half+n]);
  return word;
endfunction

// Chains of every partition from the cube set, an X source group under the
// static mask, and the partition models set up to match
function automatic void prepare_partitions();
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned group = generator.range(0, NUM_CHAINS / 16 - 1);
    session_static_mask[p] = 32'(1) << group;
    part_state[p].clear_defects();
    for (int c = 0; c < NUM_CHAINS; c++) part_state[p].set_length(c, cube_lens[p][c]);
    for (int c = group * 16; c < group * 16 + 16; c += 4) begin
      part_state[p].add_x_source(c, generator.range(0, cube_lens[p][c] - 1));
    end
    part_state[p].scramble(generator);
  end
endfunction

// A stream set of the active partitions from the cube set, with the
// per-pattern masks that the mask table gives them
function automatic wjr_tb_stream_set cube_session_set(logic [NUM_PARTITIONS-1:0] active);
  wjr_tb_stream_set set = new(NUM_PARTITIONS, cube_patterns, cube_channels, cube_warmup, active);
  set.capture_program = session_program;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    set.chain_len[p]   = cube_chain_len[p];
    set.static_mask[p] = session_static_mask[p];
    set.config_state[p].copy_from(part_state[p]);
    set.stimulus[p].delete();
    set.mask[p].delete();
    if (!active[p]) continue;
    for (int k = 0; k < cube_patterns; k++) begin
      set.stimulus[p].push_back(cube_stimulus[k][p]);
      set.mask[p].push_back(wjr_ref_pkg::lbist_pattern_mask(session_mask_table, k, p));
    end
  end
  set.predict();
  return set;
endfunction

// Mask table of up to max_entries entries in pattern order, at most one per
// pattern and partition
function automatic void draw_mask_table(int unsigned patterns, int unsigned max_entries);
  int unsigned entries = 0;
  foreach (session_mask_table[e]) session_mask_table[e] = '0;
  for (int k = 0; k < patterns && entries < max_entries; k++) begin
    for (int p = 0; p < NUM_PARTITIONS && entries < max_entries; p++) begin
      if (!generator.percent(20)) continue;
      session_mask_table[entries].valid     = 1'b1;
      session_mask_table[entries].pattern   = k;
      session_mask_table[entries].partition = 3'(p);
      session_mask_table[entries].mask      = 32'(1) << generator.range(0, 31);
      entries++;
    end
  end
endfunction

task automatic tap_write_mask_table();
  for (int e = 0; e < 16; e++) begin
    if (!session_mask_table[e].valid) begin
      tap_write(REG_MASK_TABLE + 12'(16 * e + 4), 32'h0);
      break;
    end
    tap_write(REG_MASK_TABLE + 12'(16 * e), session_mask_table[e].pattern);
    tap_write(REG_MASK_TABLE + 12'(16 * e + 4),
              32'h8000_0000 | 32'(session_mask_table[e].partition));
    tap_write(REG_MASK_TABLE + 12'(16 * e + 8), session_mask_table[e].mask);
  end
endtask

// ============================================================================
// Pin cycles
// ============================================================================
// Cycle of stimulus cycle t of pattern k of partition p on pin n, and of
// observation step i of the response of pattern k, both from the marker
function automatic longint stimulus_cycle(int unsigned p, int unsigned k, int unsigned t,
                                          int unsigned pin);
  longint period = session_set.session_len + session_window_min;
  longint cycle = session_marker + 7 + session_window_min - session_set.warmup - pin_delay[pin]
                  + k * period + t;
  if (t >= session_set.warmup) cycle += session_set.session_len - session_set.chain_len[p];
  return cycle;
endfunction

function automatic longint response_cycle(int unsigned k, int unsigned i);
  longint period = session_set.session_len + session_window_min;
  return session_marker + 10 + session_window_min + (k + 1) * period + i;
endfunction

function automatic longint last_response_cycle();
  longint period = session_set.session_len + session_window_min;
  return session_marker + 9 + session_window_min + session_set.patterns * period
         + session_set.session_len;
endfunction

// Puts the marker four cycles ahead and every stimulus bit of the set on
// its pin. With +FLIP_STIMULUS one bit of pattern 1 goes on its pin
// inverted, after the prediction, which the scoreboards must report.
function automatic void program_session();
  bit flip = $test$plusargs("FLIP_STIMULUS");
  session_marker = u_tester.cycle + 4;
  u_tester.place_marker(session_marker);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!session_set.active[p]) continue;
    for (int k = 0; k < session_set.patterns; k++) begin
      foreach (session_set.stimulus[p][k][t]) begin
        for (int b = 0; b < session_set.channels; b++) begin
          int unsigned pin = session_base[p] + b;
          logic        value = session_set.stimulus[p][k][t][b];
          if (flip && k == 1 && t == session_set.warmup + 2 && b == 0) begin
            value = ~value;
            flip  = 1'b0;
          end
          u_tester.set_bit(stimulus_cycle(p, k, t, pin), pin, value);
        end
      end
    end
  end
endfunction

// ============================================================================
// One tester session
// ============================================================================
// Starts the session through the TAP and places the marker once START_READY
// reads one.
task automatic job_begin_session();
  logic [STATUS_BITS-1:0] status;
  clear_records();
  u_tester.clear();
  tap_write(REG_CMD, CMD_START);
  tap_wait_status(ST_START_READY, 1'b1, 200, status);
  check(status[ST_BUSY] && !status[ST_STARTED], $sformatf(
        "status segment 0x%02h while waiting for the marker", status));
  program_session();
  note($sformatf("marker in tester cycle %0d", session_marker));
endtask

// Waits past the last response and until the block is idle again
task automatic job_end_session();
  logic [STATUS_BITS-1:0] status;
  u_tester.wait_cycle(session_marker + 20);
  tap_status(status);
  check(status[ST_STARTED] && !status[ST_START_READY], $sformatf(
        "status segment 0x%02h after the marker", status));
  u_tester.wait_cycle(last_response_cycle() + 2);
  tap_wait_status(ST_BUSY, 1'b0, 400, status);
  u_tester.wait_cycle(u_tester.cycle + 40);
  tap_status(status);
  check(!status[ST_STARTED], $sformatf("status segment 0x%02h after the session", status));
  u_tester.hold_marker_low();
endtask


// Session of the given partitions of the cube set on their own pin slots
task automatic job_prepare_session(logic [NUM_PARTITIONS-1:0] active);
  assign_pins(active, cube_channels);
  session_set = cube_session_set(active);
  check(session_set.unknown_bits == 0, $sformatf(
        "model: %0d unknown bits reach an unmasked compactor input", session_set.unknown_bits));
  tap_write(REG_PART_ENABLE, 32'(active));
  tap_write(REG_PIN_MAP, pin_map_word());
endtask

// ============================================================================
// Checks of one session
// ============================================================================
// Every active partition: the loads against the model and the cube, the
// captures, the pulses of every window, the response on the pins against
// the response packets that the stream build is predicted to send, and the
// signature. Every pin that carries no response bit must read zero.
task automatic job_check_session(string label);
  string        first;
  logic  [63:0] misr;
  logic  [31:0] data;

  // Status
  tap_read(REG_STATUS, data);
  check(data[0] == 1'b0 && data[2] && data[6:4] == RESULT_COMPLETE && data[11:8] == 0, $sformatf(
        "%s: STATUS 0x%08h, expected done with result COMPLETE", label, data));
  tap_read(REG_ERROR, data);
  check(data == 0, $sformatf("%s: ERROR 0x%08h", label, data));

  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!session_set.active[p]) continue;

    // Loads and captures
    check(
        loaded[p].size() == session_set.patterns + 1 && captured[p].size() == session_set.patterns,
        $sformatf(
        "%s: partition %0d: %0d loads and %0d captures seen",
        label,
        p,
        loaded[p].size(),
        captured[p].size()
        ));
    for (int k = 0; k < session_set.patterns && k < loaded[p].size(); k++) begin
      int unsigned errors = session_set.expected_load[p][k].compare(loaded[p][k], first);
      check(errors == 0, $sformatf(
            "%s: partition %0d load %0d: %0d cells differ, first %s", label, p, k, errors, first));
      check_cares(p, k, loaded[p][k]);
    end
    for (int k = 0; k < session_set.patterns && k < captured[p].size(); k++) begin
      int unsigned errors = session_set.expected_capture[p][k].compare(captured[p][k], first);
      check(errors == 0, $sformatf(
            "%s: partition %0d capture %0d: %0d cells differ, first %s", label, p, k, errors, first
            ));
    end
    check(u_mon.window_counts[p].size() == session_set.patterns, $sformatf(
          "%s: partition %0d: %0d capture windows", label, p, u_mon.window_counts[p].size()));
    for (int k = 0; k < u_mon.window_counts[p].size(); k++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        check(u_mon.window_counts[p][k][d] == program_pulses(session_set.capture_program, d),
              $sformatf(
              "%s: partition %0d window %0d domain %0d: %0d pulses",
              label,
              p,
              k,
              d,
              u_mon.window_counts[p][k][d]
              ));
      end
    end

    // Responses, assembled into the packets of the stream build
    for (int k = 0; k < session_set.patterns; k++) begin
      logic                     [7:0] folded          [$];
      wjr_ref_pkg::beat_queue_t       beats;
      int unsigned                    differ = 0;
      int                             first_word = -1;
      for (int i = 0; i < session_set.chain_len[p]; i++) begin
        logic [NUM_PINS-1:0] word = u_tester.strobe_word(response_cycle(k, i));
        folded.push_back(8'(word >> session_base[p]) & 8'((1 << session_set.channels) - 1));
      end
      wjr_ref_pkg::response_packet(p, k, session_set.chain_len[p], session_set.channels, folded,
                                   beats);
      if (beats.size() != session_set.expected_packet[p][k].size()) differ = 1;
      foreach (beats[i]) begin
        if (i < session_set.expected_packet[p][k].size()
            && beats[i].data !== session_set.expected_packet[p][k][i]) begin
          differ++;
          if (first_word < 0) first_word = i;
        end
      end
      check(differ == 0, $sformatf(
            "%s: partition %0d response %0d on the pins: %0d packet words differ, first word %0d",
            label,
            p,
            k,
            differ,
            first_word
            ));
    end

    // Signature
    tap_read64(REG_MISR + 12'(8 * p), misr);
    check(misr == session_set.expected_misr[p], $sformatf(
          "%s: partition %0d MISR 0x%016h, expected 0x%016h",
          label,
          p,
          misr,
          session_set.expected_misr[p]
          ));
  end

  // Pins without a response bit read zero, from before the marker to after
  // the last response
  begin
    logic        [NUM_PINS-1:0] carrying         [longint];
    int unsigned                stray = 0;
    longint                     first_stray = -1;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (!session_set.active[p]) continue;
      for (int k = 0; k < session_set.patterns; k++) begin
        for (int i = 0; i < session_set.chain_len[p]; i++) begin
          longint c = response_cycle(k, i);
          if (!carrying.exists(c)) carrying[c] = '0;
          for (int b = 0; b < session_set.channels; b++) carrying[c][session_base[p]+b] = 1'b1;
        end
      end
    end
    for (longint c = session_marker - 16; c <= last_response_cycle() + 24; c++) begin
      logic [NUM_PINS-1:0] allowed = carrying.exists(c) ? carrying[c] : '0;
      if ((u_tester.strobe_word(c) & ~allowed) != 0) begin
        stray++;
        if (first_stray < 0) first_stray = c;
      end
    end
    check(stray == 0, $sformatf(
          "%s: %0d cycles with a nonzero scan-out pin outside the responses, first cycle %0d (marker %0d)",
          label,
          stray,
          first_stray,
          session_marker
          ));
  end

  // Inactive partitions are not clocked
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (session_set.active[p]) continue;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check(u_mon.idle_pulses[p][d] == 0 && u_mon.shift_pulses[p][d] == 0, $sformatf(
            "%s: inactive partition %0d domain %0d clocked %0d times",
            label,
            p,
            d,
            u_mon.idle_pulses[p][d] + u_mon.shift_pulses[p][d]
            ));
    end
  end
endtask

// ============================================================================
// Common configuration of the cube tests
// ============================================================================
// Reads the cube file of the seed for the given channel count, resets, reads
// IDCODE and writes every register that does not change between sessions.
task automatic job_setup_tester(int unsigned channels);
  string                   root;
  logic  [           31:0] data;
  scan_t                   tap_out;
  logic  [STATUS_BITS-1:0] status;

  if (!$value$plusargs("PATTERN_ROOT=%s", root)) root = "build/cam/patterns";
  read_cube_file($sformatf("%s/seed%0d/patterns_c%0d.txt", root, seed, channels));
  check(cube_channels == channels, $sformatf("pattern file for %0d channels", cube_channels));

  // Configuration drawn from the seed
  session_window_min = generator.range(cube_warmup + 24, 63);
  for (int n = 0; n < NUM_PINS; n++) pin_delay[n] = generator.range(0, 7);
  session_program = random_program();
  draw_mask_table(cube_patterns, 8);
  prepare_partitions();
  set_func_clocks(2083);
  set_shift_ratio(0);
  u_tester.draw_skews();

  // Reset, IDCODE and the status segment
  clear_records();
  apply_reset(20);
  tap_forget();
  tap_go_idle();
  tap_dr(32, '0, tap_out);
  check(tap_out[31:0] == IDCODE_VALUE, $sformatf(
        "first DR scan after reset shifted out 0x%08h, expected IDCODE 0x%08h",
        tap_out[31:0],
        IDCODE_VALUE
        ));
  tap_wait_status(ST_CORE_READY, 1'b1, 20, status);
  check(!status[ST_BUSY] && !status[ST_START_READY] && !status[ST_STARTED], $sformatf(
        "status segment 0x%02h after reset", status));

  // Registers common to every session
  tap_read(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID reads 0x%08h through the TAP", data));
  tap_write(REG_WINDOW_CFG, (32'(session_window_min) << 8) | (32'(generator.range(0, 2
            )) << 4) | 32'(generator.range(0, 2)));
  write_common_config();
endtask

// Every register of the tester tests that does not change between sessions,
// except WINDOW_CFG
task automatic write_common_config();
  tap_write(REG_CTRL, 32'd3);
  tap_write(REG_SHIFT_CFG, (32'(cube_warmup) << 16) | (32'(cube_channels / 4) << 4));
  tap_write(REG_CAPTURE_CFG, capture_cfg_word(session_program));
  tap_write(REG_PATTERN_COUNT, cube_patterns);
  tap_write(REG_RUN_WATCHDOG, 32'd0);
  tap_write(REG_DESKEW, deskew_word(0));
  tap_write(REG_DESKEW + 12'h4, deskew_word(1));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    tap_write(REG_CHAIN_LEN + 12'(4 * p), cube_chain_len[p]);
    tap_write(REG_STATIC_MASK + 12'(4 * p), session_static_mask[p]);
  end
  tap_write_mask_table();
endtask

// Partitions of one session on pin slots of C pins, in random slot order
function automatic void assign_pins(logic [NUM_PARTITIONS-1:0] active, int unsigned channels);
  int unsigned slot[$];
  for (int s = 0; s < NUM_PINS / channels; s++) slot.push_back(s);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    session_base[p] = generator.range(0, 15);
    if (active[p]) begin
      int unsigned pick = generator.range(0, slot.size() - 1);
      session_base[p] = slot[pick] * channels;
      slot.delete(pick);
    end
  end
endfunction

// ============================================================================
// Session steps
// ============================================================================
// The session steps run in one job process and the tests only post them,
// because Verilator inlines a task at every call site.
typedef enum int {
  JOB_SETUP,
  JOB_PREPARE,
  JOB_BEGIN,
  JOB_END,
  JOB_CHECK
} job_e;

job_e                             job_kind;
int unsigned                      job_channels;
logic        [NUM_PARTITIONS-1:0] job_active;
string                            job_label;
longint                           jobs_posted = 0;
longint                           jobs_done = 0;

initial begin
  forever begin
    wait (jobs_done != jobs_posted);
    case (job_kind)
      JOB_SETUP:   job_setup_tester(job_channels);
      JOB_PREPARE: job_prepare_session(job_active);
      JOB_BEGIN:   job_begin_session();
      JOB_END:     job_end_session();
      JOB_CHECK:   job_check_session(job_label);
      default:     ;
    endcase
    jobs_done++;
  end
end

task automatic run_job(job_e kind);
  job_kind = kind;
  jobs_posted++;
  wait (jobs_done == jobs_posted);
endtask

// Reads the cube file of the seed for C channels, resets, and writes the
// configuration common to every session
task automatic setup_tester(int unsigned channels);
  job_channels = channels;
  run_job(JOB_SETUP);
endtask

// Session of the given partitions of the cube set on their own pin slots
task automatic prepare_session(logic [NUM_PARTITIONS-1:0] active);
  job_active = active;
  run_job(JOB_PREPARE);
endtask

task automatic begin_tester_session();
  run_job(JOB_BEGIN);
endtask

task automatic end_tester_session();
  run_job(JOB_END);
endtask

task automatic run_tester_session();
  run_job(JOB_BEGIN);
  run_job(JOB_END);
endtask

task automatic check_tester_session(string label);
  job_label = label;
  run_job(JOB_CHECK);
endtask
