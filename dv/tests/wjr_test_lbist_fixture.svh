// ============================================================================
// wjr_test_lbist_fixture.svh : LBIST of the fixture core on partition 0
// ============================================================================

typedef logic [FIXTURE_CELLS-1:0] fixture_cells_t;

// ============================================================================
// Cell order
// ============================================================================
// A line of loads.hex or captures.hex holds every bank cell, domain 0 first.
// Bit b of domain d is cell b / 128 of chain d * 128 + b % 128.
function automatic int unsigned fixture_domain_base(int unsigned domain);
  int unsigned base = 0;
  for (int d = 0; d < domain; d++) base += FIXTURE_DOMAIN_CELLS[d];
  return base;
endfunction

function automatic int unsigned fixture_chain_length(int unsigned chain);
  int unsigned domain = chain / FIXTURE_CHAINS_PER_DOMAIN;
  int unsigned offset = chain % FIXTURE_CHAINS_PER_DOMAIN;
  return (FIXTURE_DOMAIN_CELLS[domain] - offset + FIXTURE_CHAINS_PER_DOMAIN - 1) /
      FIXTURE_CHAINS_PER_DOMAIN;
endfunction

function automatic fixture_cells_t fixture_from_chains(wjr_ref_pkg::chain_cells_t cells);
  fixture_cells_t state = '0;
  int unsigned    position = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    for (int b = 0; b < FIXTURE_DOMAIN_CELLS[d]; b++) begin
      state[position] = cells[d*FIXTURE_CHAINS_PER_DOMAIN+b%FIXTURE_CHAINS_PER_DOMAIN][b/
          FIXTURE_CHAINS_PER_DOMAIN];
      position++;
    end
  end
  return state;
endfunction

function automatic void fixture_to_chains(fixture_cells_t state,
                                          output wjr_ref_pkg::chain_cells_t cells);
  int unsigned position = 0;
  foreach (cells[c]) cells[c] = '0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    for (int b = 0; b < FIXTURE_DOMAIN_CELLS[d]; b++) begin
      cells[d*FIXTURE_CHAINS_PER_DOMAIN+b%FIXTURE_CHAINS_PER_DOMAIN][b/FIXTURE_CHAINS_PER_DOMAIN] =
          state[position];
      position++;
    end
  end
endfunction

function automatic string fixture_cell_name(int unsigned position);
  for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
    int unsigned base = fixture_domain_base(d);
    if (position >= base) return $sformatf("u_bank%0d.cells_r[%0d]", d, position - base);
  end
  return "";
endfunction

// Mismatching cells of two states, with the name of the first
function automatic int unsigned fixture_compare(fixture_cells_t seen, fixture_cells_t expected,
                                                output string first);
  fixture_cells_t diff = seen ^ expected;
  first = "";
  for (int i = 0; i < FIXTURE_CELLS; i++) begin
    if (diff[i]) begin
      first = $sformatf("%s is %0b, expected %0b", fixture_cell_name(i), seen[i], expected[i]);
      break;
    end
  end
  return $countones(diff);
endfunction

// ============================================================================
// Files of the configuration
// ============================================================================
// One state per line, hex, most significant digit first, every line exactly
// as long as the cell count needs. Returns the first problem, or "".
function automatic string fixture_read_hex(string name, output fixture_cells_t lines[$]);
  int    file;
  string text;
  string problem = "";
  int    digits = (FIXTURE_CELLS + 3) / 4;
  lines.delete();
  file = $fopen(name, "r");
  if (file == 0) return $sformatf("cannot read %s", name);
  while (problem == "" && $fgets(
      text, file
  ) > 0) begin
    fixture_cells_t state = '0;
    int             length = text.len();
    while (length > 0 && (text[length-1] inside {8'h0A, 8'h0D, 8'h20, 8'h09})) length--;
    if (length == 0) continue;
    if (length != digits) begin
      problem = $sformatf("%s line %0d: %0d hex digits, expected %0d", name, lines.size() + 1,
                          length, digits);
      break;
    end
    for (int i = 0; i < length && problem == ""; i++) begin
      byte        character = text[length-1-i];
      logic [3:0] nibble = '0;
      if (character inside {["0" : "9"]}) nibble = 4'(character - "0");
      else if (character inside {["a" : "f"]}) nibble = 4'(character - "a" + 10);
      else if (character inside {["A" : "F"]}) nibble = 4'(character - "A" + 10);
      else problem = $sformatf("%s line %0d: a character is not hex", name, lines.size() + 1);
      for (int j = 0; j < 4; j++) begin
        if (4 * i + j < FIXTURE_CELLS) state[4*i+j] = nibble[j];
        else if (nibble[j])
          problem = $sformatf(
              "%s line %0d: bit %0d is past the last cell", name, lines.size() + 1, 4 * i + j
          );
      end
    end
    lines.push_back(state);
  end
  $fclose(file);
  return problem;
endfunction

function automatic void fixture_split(string text, output string parts[$]);
  int start = 0;
  parts.delete();
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || text[i] == ",") begin
      parts.push_back(text.substr(start, i - 1));
      start = i + 1;
    end
  end
endfunction

// Patterns, seed table, reload interval and capture program from the
// plusargs of the configuration file. Returns the first problem, or "".
function automatic string fixture_read_config(wjr_ref_lbist model,
                                              output program_t capture_program);
  string       text;
  string       parts [$];
  int unsigned value;
  foreach (capture_program[s]) capture_program[s] = '{1'b0, 0, 1};

  if (!$value$plusargs("PATTERNS=%d", value) || value == 0) return "+PATTERNS missing or zero";
  model.patterns = value;
  if (!$value$plusargs("RELOAD=%d", value)) return "+RELOAD missing";
  model.reload_interval = value;

  if (!$value$plusargs("SEEDS=%s", text)) text = "";
  fixture_split(text, parts);
  if (parts.size() != 16) return $sformatf("+SEEDS has %0d entries, expected 16", parts.size());
  foreach (parts[e]) begin
    logic [63:0] seed;
    if ($sscanf(parts[e], "%h", seed) != 1) return $sformatf("seed entry %0d '%s'", e, parts[e]);
    model.seeds[e] = seed;
  end

  if (!$value$plusargs("PROGRAM=%s", text)) text = "";
  fixture_split(text, parts);
  if (parts.size() == 0 || parts.size() > 4) return $sformatf("+PROGRAM '%s'", text);
  foreach (parts[s]) begin
    int unsigned domain;
    int unsigned pulses;
    if ($sscanf(
            parts[s], "%d:%d", domain, pulses
        ) != 2 || domain >= NUM_DOMAINS || pulses < 1 || pulses > 4)
      return $sformatf("program slot %0d '%s'", s, parts[s]);
    capture_program[s] = '{1'b1, domain, pulses};
  end
  return "";
endfunction

// ============================================================================
// Capture hook
// ============================================================================
// The model's load of pattern k must equal line k of loads.hex, and its
// capture is line k of captures.hex, which the gate-level netlist computed
// from that load.
class wjr_fixture_capture extends wjr_ref_capture;
  fixture_cells_t loads       [$];
  fixture_cells_t captures    [$];
  int unsigned    load_errors;
  string          first_error;

  function new();
    clear();
  endfunction

  function void clear();
    load_errors = 0;
    first_error = "";
  endfunction

  virtual function void capture(
      input int p, input int unsigned k, input wjr_ref_pkg::chain_cells_t load,
      output wjr_ref_pkg::chain_cells_t value, output wjr_ref_pkg::chain_cells_t unknown);
    fixture_cells_t state = fixture_from_chains(load);
    string          first;
    foreach (unknown[c]) unknown[c] = '0;
    if (p != 0 || k >= loads.size() || k >= captures.size()) begin
      load_errors++;
      if (first_error == "")
        first_error = $sformatf("partition %0d pattern %0d has no line in the files", p, k);
      fixture_to_chains('0, value);
      return;
    end
    if (fixture_compare(state, loads[k], first) != 0) begin
      load_errors++;
      if (first_error == "") first_error = $sformatf("pattern %0d: %s", k, first);
    end
    fixture_to_chains(captures[k], value);
  endfunction
endclass

// ============================================================================
// Test
// ============================================================================
task automatic test_lbist_fixture();
  wjr_tb_random              generator = new(seed_of(32'h4B06_0001));
  wjr_fixture_capture        capture_fn = new();
  wjr_ref_lbist              model = new(NUM_CHAINS);
  program_t                  capture_program;
  logic               [63:0] signature                               [];
  logic               [31:0] status;
  logic               [31:0] data;
  logic               [63:0] misr;
  logic               [63:0] good_misr;
  string                     loads_name;
  string                     captures_name;
  string                     first;
  string                     problem = "";
  bit                        pass_seen;
  int unsigned               shift_div;
  int                        lens                                    [];
  int unsigned               stuck_domain;
  int unsigned               stuck_choice;
  int unsigned               stuck_pattern;
  int unsigned               stuck_position;
  logic                      stuck_level;
  int unsigned               stuck_loads = 0;
  int unsigned               stuck_differs = 0;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  watchdog_limit = 100000;
  check(fixture_on, "the test needs +FIXTURE");
  if (!$value$plusargs("LOADS=%s", loads_name)) loads_name = "";
  if (!$value$plusargs("CAPTURES=%s", captures_name)) captures_name = "";
  check(loads_name != "" && captures_name != "", "+LOADS and +CAPTURES must name the files");
  if (fixture_on && loads_name != "" && captures_name != "") begin
    problem = fixture_read_config(model, capture_program);
    if (problem == "") problem = fixture_read_hex(loads_name, capture_fn.loads);
    if (problem == "") problem = fixture_read_hex(captures_name, capture_fn.captures);
    check(problem == "", {"configuration: ", problem});
  end
  if (!fixture_on || loads_name == "" || captures_name == "" || problem != "") begin
    finish_test("");
    return;
  end
  if (capture_fn.loads.size() != model.patterns || capture_fn.captures.size() != model.patterns)
  begin
    check(1'b0, $sformatf(
          "%0d loads and %0d captures in the files, %0d patterns configured",
          capture_fn.loads.size(),
          capture_fn.captures.size(),
          model.patterns
          ));
    finish_test("");
    return;
  end
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    check(program_pulses(capture_program, d) >= 1, $sformatf(
          "configuration: domain %0d has no slot in the capture program", d));
  end

  for (int d = 0; d < NUM_DOMAINS; d++) begin
    int unsigned period = generator.range(2083, 4000);
    u_clk.set_func(d, period, generator.range(1, 2000));
    u_mon.func_high[d] = (period + 1) / 2;
    u_mon.func_low[d]  = period / 2;
  end
  shift_div = generator.range(0, 1);
  set_shift_ratio(2 << shift_div);
  u_sm.grant_delay        = generator.range(2, 40);
  u_sm.release_delay      = generator.range(1, 8);

  // Partition 0 alone, with the chain lengths of the fixture
  model.active            = 1;
  model.snapshot_interval = 0;
  model.lp_weight         = 0;
  model.keep_states       = 1'b1;
  lens                    = new[NUM_CHAINS];
  foreach (lens[c]) lens[c] = fixture_chain_length(c);
  model.set_lengths(0, lens);

  // Golden of partition 0 from the model's run
  model.run(capture_fn);
  check(capture_fn.load_errors == 0, $sformatf(
        "model loads differ from loads.hex in %0d patterns, first %s",
        capture_fn.load_errors,
        capture_fn.first_error
        ));
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.clear();
  model.run(capture_fn);

  // ==========================================================================
  // Good run
  // ==========================================================================
  clear_records();
  fixture_clear_records();
  apply_reset(20);
  lbist_program(model, capture_program, shift_div, {
                18'd0, 6'd0, 1'b0, 3'(generator.range(0, 2)), 1'b0, 3'(generator.range(0, 2))});
  lbist_go(1'b0, "good run", pass_seen, status);
  lbist_check_run(model, "good run", pass_seen, status);
  lbist_write_dumps(model, "fixture_good");
  u_apb.read64(REG_MISR, good_misr);

  // Every load against loads.hex, every capture against captures.hex. Scan
  // enable also falls after the final pass, which adds one state to the loads.
  check(fixture_loaded.size() == model.patterns + 1 && fixture_captured.size() == model.patterns,
        $sformatf(
        "good run: %0d scan-enable falls and %0d captures seen, %0d patterns",
        fixture_loaded.size(),
        fixture_captured.size(),
        model.patterns
        ));
  for (int k = 0; k < model.patterns && k < fixture_loaded.size(); k++) begin
    int unsigned errors = fixture_compare(fixture_loaded[k], capture_fn.loads[k], first);
    check(errors == 0, $sformatf("good run: load %0d: %0d cells differ, first %s", k, errors, first
          ));
  end
  for (int k = 0; k < model.patterns && k < fixture_captured.size(); k++) begin
    int unsigned errors = fixture_compare(fixture_captured[k], capture_fn.captures[k], first);
    check(errors == 0, $sformatf(
          "good run: capture %0d: %0d cells differ, first %s", k, errors, first));
  end
  for (int n = 0; n < model.patterns && n < u_mon.window_counts[0].size(); n++) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check(u_mon.window_counts[0][n][d] == program_pulses(capture_program, d), $sformatf(
            "good run: window %0d domain %0d: %0d pulses, programmed %0d",
            n,
            d,
            u_mon.window_counts[0][n][d],
            program_pulses(
                capture_program, d
            )
            ));
    end
  end
  check(model.x_count == 0, $sformatf("model reports %0d unknown compactor inputs", model.x_count));

  // ==========================================================================
  // Run with one bank cell stuck
  // ==========================================================================
  // The level opposes the good capture of one pattern, so the cell unloads
  // a wrong bit at least there.
  stuck_domain = generator.range(0, NUM_DOMAINS - 1);
  stuck_choice = generator.range(0, FIXTURE_STUCK_CHOICES - 1);
  stuck_pattern = generator.range(0, model.patterns - 1);
  stuck_position = fixture_domain_base(stuck_domain) +
      fixture_stuck_cell(stuck_domain, stuck_choice);
  stuck_level = ~capture_fn.captures[stuck_pattern][stuck_position];
  foreach (capture_fn.captures[k]) begin
    if (capture_fn.captures[k][stuck_position] != stuck_level) stuck_differs++;
  end

  clear_records();
  fixture_clear_records();
  fixture_stuck_set(stuck_domain, stuck_choice, stuck_level);
  lbist_go(1'b0, "stuck run", pass_seen, status);
  fixture_stuck_clear();

  // Every load shows the stuck level
  foreach (fixture_loaded[k]) begin
    if (fixture_loaded[k][stuck_position] == stuck_level) stuck_loads++;
  end
  check(fixture_loaded.size() == model.patterns + 1 && stuck_loads == fixture_loaded.size(),
        $sformatf(
        "stuck run: %0d of %0d loads hold %s at %0b",
        stuck_loads,
        fixture_loaded.size(),
        fixture_cell_name(
            stuck_position
        ),
        stuck_level
        ));

  // Partition 0 fails alone, and its golden record holds the MISR it reads
  u_apb.read64(REG_MISR, misr);
  check(status[2] && status[6:4] == RESULT_FAIL, $sformatf(
        "stuck run: STATUS 0x%08h, expected done with result FAIL", status));
  check(!pass_seen, "stuck run: o_sm_pass high with o_sm_done");
  read_reg(REG_RESULT, data);
  check(data[15:0] == 16'h0100, $sformatf("stuck run: RESULT 0x%08h, expected 0x0100", data));
  check(misr != good_misr, $sformatf("stuck run: MISR 0x%016h equals the good signature", misr));
  read_reg(REG_FAIL_COUNT, data);
  check(data == 1, $sformatf("stuck run: FAIL_COUNT %0d, expected 1", data));
  if (data != 0) begin
    logic [31:0] word0;
    logic [31:0] word1;
    logic [63:0] observed;
    write_reg(LB_REG_FAIL_SELECT, 0);
    read_reg(LB_REG_FAIL_DATA, word0);
    read_reg(LB_REG_FAIL_DATA + 12'h4, word1);
    u_apb.read64(LB_REG_FAIL_DATA + 12'h8, observed);
    check(
        word0[2:0] == 0 && word0[5:4] == 2 && word0[23:16] == model.chain_len[0] - 1
          && word1 == model.patterns - 1 && observed == misr,
        $sformatf(
        "stuck run: record partition %0d kind %0d step %0d pattern %0d signature 0x%016h, expected 0/2/%0d/%0d/0x%016h",
        word0[2:0],
        word0[5:4],
        word0[23:16],
        word1,
        observed,
        model.chain_len[0] - 1,
        model.patterns - 1,
        misr
        ));
  end

  finish_test($sformatf(
              ", %0d patterns, L_p=%0d, signature 0x%016h; %s stuck at %0b, good capture differs in %0d patterns",
              model.patterns,
              model.chain_len[0],
              model.signature[0],
              fixture_cell_name(
                  stuck_position
              ),
              stuck_level,
              stuck_differs
              ));
endtask
