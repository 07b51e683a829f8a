// ============================================================================
// wjr_faultcov_loads.sv : Fixture-core LBIST loads from the reference model
// ============================================================================

// Writes the load of every fixture cell, one line per pattern, with bit 0 of
// domain 0 in the least significant position
class wjr_faultcov_writer extends wjr_ref_pkg::wjr_ref_capture;
  localparam int unsigned NUM_DOMAINS = wjr_lbist_pkg::NUM_DOMAINS;
  localparam int unsigned DOMAIN_CHAINS = wjr_lbist_pkg::NUM_CHAINS / NUM_DOMAINS;
  localparam int unsigned TOTAL_CELLS = wjr_fixture_pkg::DOMAIN_CELLS[0] +
      wjr_fixture_pkg::DOMAIN_CELLS[1] + wjr_fixture_pkg::DOMAIN_CELLS[2] +
      wjr_fixture_pkg::DOMAIN_CELLS[3];

  wjr_ref_pkg::wjr_ref_lbist model;
  int                        fd;
  int                        scan_in_fd;
  int                        shift_fd;
  int unsigned               shift_loads;
  int unsigned               lines;

  function new(wjr_ref_pkg::wjr_ref_lbist model, int fd, int scan_in_fd, int shift_fd,
               int unsigned shift_loads);
    this.model       = model;
    this.fd          = fd;
    this.scan_in_fd  = scan_in_fd;
    this.shift_fd    = shift_fd;
    this.shift_loads = shift_loads;
    lines            = 0;
  endfunction

  virtual function void capture(
      input int p, input int unsigned k, input wjr_ref_pkg::chain_cells_t load,
      output wjr_ref_pkg::chain_cells_t value, output wjr_ref_pkg::chain_cells_t unknown);
    logic        [TOTAL_CELLS-1:0] cells = '0;
    int unsigned                   offset = 0;
    bit                            next_weighted;

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int b = 0; b < wjr_fixture_pkg::DOMAIN_CELLS[d]; b++) begin
        cells[offset+b] = load[d*DOMAIN_CHAINS+b%DOMAIN_CHAINS][b/DOMAIN_CHAINS];
      end
      offset += wjr_fixture_pkg::DOMAIN_CELLS[d];
    end
    $fdisplay(fd, "%h", cells);
    lines++;

    // The ring holds through the window after any reload at its first cycle,
    // so the scan inputs of the capture are those of the next load's first
    // advance. No reload precedes the final pass, which keeps the weighting
    // of the last pattern.
    next_weighted = model.pattern_weighted(k + 1 < model.patterns ? k + 1 : k);
    if (scan_in_fd != 0) begin
      logic [  wjr_lbist_pkg::RING_WIDTH-1:0] ring;
      logic [wjr_lbist_pkg::TOGGLE_WIDTH-1:0] toggle;
      if (k + 1 < model.patterns) model.slices[p].start_state(ring, toggle);
      else ring = model.slices[p].ring;
      $fdisplay(scan_in_fd, "%h", wjr_ref_pkg::weight_shift(
                ring, model.slices[p].weight_codes, next_weighted, wjr_lbist_pkg::NUM_CHAINS));
    end

    // Scan inputs of every advance of load k + 1, pad advances of the
    // shorter chains included. The ring steps once per advance as in the
    // model's own load, which holds only with low-power fill off.
    if (shift_fd != 0 && k < shift_loads) begin
      logic [  wjr_lbist_pkg::RING_WIDTH-1:0] ring;
      logic [wjr_lbist_pkg::TOGGLE_WIDTH-1:0] toggle;
      if (model.slices[p].lp_weight != 0)
        $fatal(1, "wjr_faultcov_loads: shift inputs need low-power fill off");
      if (k + 1 < model.patterns) model.slices[p].start_state(ring, toggle);
      else ring = model.slices[p].ring;
      for (int j = 0; j < model.chain_len[p]; j++) begin
        $fdisplay(shift_fd, "%h", wjr_ref_pkg::weight_shift(
                  ring, model.slices[p].weight_codes, next_weighted, wjr_lbist_pkg::NUM_CHAINS));
        if (k + 1 < model.patterns) ring = wjr_ref_pkg::ring_step(ring, '0, 0);
      end
    end

    // The response is not used, so the load is returned unchanged
    value = load;
    foreach (unknown[c]) unknown[c] = '0;
  endfunction
endclass

module wjr_faultcov_loads;
  import wjr_lbist_pkg::*;
  import wjr_ref_pkg::*;

  localparam int unsigned DOMAIN_CHAINS = NUM_CHAINS / NUM_DOMAINS;

  // ==========================================================================
  // Plusargs
  // ==========================================================================
  function automatic void parse_seeds(input string text, ref logic [63:0] seeds[NUM_SEEDS]);
    int start = 0;
    int entry = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (entry >= NUM_SEEDS || i == start || $sscanf(
                text.substr(start, i - 1), "%h", seeds[entry]
            ) != 1)
          $fatal(1, "wjr_faultcov_loads: bad +SEEDS entry %0d in '%s'", entry, text);
        entry++;
        start = i + 1;
      end
    end
    if (entry != NUM_SEEDS)
      $fatal(1, "wjr_faultcov_loads: +SEEDS has %0d entries, %0d expected", entry, NUM_SEEDS);
  endfunction

  // Slots "d:n,d:n": each domain at most once, 1 to 4 pulses
  function automatic void check_program(input string text);
    bit [NUM_DOMAINS-1:0] seen = '0;
    int                   slots = 0;
    int                   start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        int domain;
        int pulses;
        if (i == start || $sscanf(
                text.substr(start, i - 1), "%d:%d", domain, pulses
            ) != 2 || domain < 0 || domain >= NUM_DOMAINS || pulses < 1 || pulses > 4 ||
                seen[domain])
          $fatal(1, "wjr_faultcov_loads: bad +PROGRAM slot %0d in '%s'", slots, text);
        seen[domain] = 1'b1;
        slots++;
        start = i + 1;
      end
    end
  endfunction

  // Lines "group code", each of the 32 groups once, '#' starts a comment line
  function automatic void read_weights(input string name,
                                       output logic [MAX_GROUPS-1:0][WEIGHT_CODE_WIDTH-1:0] codes);
    bit    [MAX_GROUPS-1:0] seen = '0;
    string                  line;
    int                     number = 0;
    int                     fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "wjr_faultcov_loads: cannot read %s", name);
    codes = '0;
    while ($fgets(
        line, fd
    ) != 0) begin
      int group;
      int code;
      number++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      if ($sscanf(
              line, "%d %d", group, code
          ) != 2 || group < 0 || group >= MAX_GROUPS || code < 0 || code > WEIGHT_SEVEN_EIGHTH ||
              seen[group])
        $fatal(1, "wjr_faultcov_loads: %s:%0d: bad weight line '%s'", name, number, line);
      seen[group]  = 1'b1;
      codes[group] = WEIGHT_CODE_WIDTH'(code);
    end
    $fclose(fd);
    if (seen != '1) $fatal(1, "wjr_faultcov_loads: %s lacks groups %h", name, ~seen);
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    wjr_ref_lbist                                               model;
    wjr_faultcov_writer                                         writer;
    int unsigned                                                patterns;
    int unsigned                                                reload;
    string                                                      seeds_text;
    string                                                      program_text;
    string                                                      loads_name;
    string                                                      layout_name;
    string                                                      scan_in_name;
    int                                                         scan_in_fd;
    string                                                      shift_name;
    int                                                         shift_fd;
    int unsigned                                                shift_loads;
    logic               [          63:0]                        seeds         [NUM_SEEDS];
    string                                                      weights_name;
    logic               [MAX_GROUPS-1:0][WEIGHT_CODE_WIDTH-1:0] weight_codes;
    logic               [ NUM_SEEDS-1:0]                        weight_enable;
    string                                                      enable_text;
    int                                                         lens          [       ];
    int                                                         fd;

    if (!$value$plusargs("PATTERNS=%d", patterns) || patterns == 0)
      $fatal(1, "wjr_faultcov_loads: +PATTERNS missing or zero");
    if (!$value$plusargs("RELOAD=%d", reload)) $fatal(1, "wjr_faultcov_loads: +RELOAD missing");
    if (!$value$plusargs("SEEDS=%s", seeds_text)) $fatal(1, "wjr_faultcov_loads: +SEEDS missing");
    if (!$value$plusargs("PROGRAM=%s", program_text))
      $fatal(1, "wjr_faultcov_loads: +PROGRAM missing");
    if (!$value$plusargs("LOADS=%s", loads_name)) $fatal(1, "wjr_faultcov_loads: +LOADS missing");
    if (!$value$plusargs("LAYOUT=%s", layout_name))
      $fatal(1, "wjr_faultcov_loads: +LAYOUT missing");
    parse_seeds(seeds_text, seeds);
    check_program(program_text);

    // Weighted fill
    weight_codes = '0;
    if ($value$plusargs("WEIGHTS=%s", weights_name)) read_weights(weights_name, weight_codes);
    weight_enable = '0;
    if ($value$plusargs("WEIGHT_ENABLE=%s", enable_text)) begin
      if (enable_text.len() == 0 || enable_text.len() > NUM_SEEDS / 4)
        $fatal(1, "wjr_faultcov_loads: bad +WEIGHT_ENABLE '%s'", enable_text);
      for (int i = 0; i < enable_text.len(); i++) begin
        if (!(enable_text[i] inside {["0" : "9"], ["a" : "f"], ["A" : "F"]}))
          $fatal(1, "wjr_faultcov_loads: bad +WEIGHT_ENABLE '%s'", enable_text);
      end
      void'($sscanf(enable_text, "%h", weight_enable));
    end
    if (weight_enable != '0 && weights_name == "")
      $fatal(1, "wjr_faultcov_loads: +WEIGHT_ENABLE without +WEIGHTS");

    // Chain d*128+m holds the bits m, m+128, ... of domain d
    lens = new[NUM_CHAINS];
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int m = 0; m < DOMAIN_CHAINS; m++) begin
        lens[d*DOMAIN_CHAINS+m] =
            (wjr_fixture_pkg::DOMAIN_CELLS[d] - m + DOMAIN_CHAINS - 1) / DOMAIN_CHAINS;
      end
    end

    model        = new(NUM_CHAINS);
    model.active = 1;
    model.set_lengths(0, lens);
    model.seeds           = seeds;
    model.reload_interval = reload;
    model.patterns        = patterns;
    model.weight_enable   = weight_enable;
    model.weight_codes[0] = weight_codes;

    fd                    = $fopen(layout_name, "w");
    if (fd == 0) $fatal(1, "wjr_faultcov_loads: cannot write %s", layout_name);
    $fdisplay(fd, "DOMAIN_CELLS %0d %0d %0d %0d", wjr_fixture_pkg::DOMAIN_CELLS[0],
              wjr_fixture_pkg::DOMAIN_CELLS[1], wjr_fixture_pkg::DOMAIN_CELLS[2],
              wjr_fixture_pkg::DOMAIN_CELLS[3]);
    $fdisplay(fd, "CHAIN_LEN %0d", model.chain_len[0]);
    $fclose(fd);

    scan_in_fd = 0;
    if ($value$plusargs("SCAN_IN=%s", scan_in_name)) begin
      scan_in_fd = $fopen(scan_in_name, "w");
      if (scan_in_fd == 0) $fatal(1, "wjr_faultcov_loads: cannot write %s", scan_in_name);
    end
    shift_fd    = 0;
    shift_loads = 0;
    if ($value$plusargs("SHIFT=%s", shift_name)) begin
      if (!$value$plusargs(
              "SHIFT_LOADS=%d", shift_loads
          ) || shift_loads == 0 || shift_loads > patterns)
        $fatal(1, "wjr_faultcov_loads: +SHIFT_LOADS missing or not 1 to %0d", patterns);
      shift_fd = $fopen(shift_name, "w");
      if (shift_fd == 0) $fatal(1, "wjr_faultcov_loads: cannot write %s", shift_name);
    end
    fd = $fopen(loads_name, "w");
    if (fd == 0) $fatal(1, "wjr_faultcov_loads: cannot write %s", loads_name);
    writer = new(model, fd, scan_in_fd, shift_fd, shift_loads);
    model.run(writer);
    $fclose(fd);
    if (scan_in_fd != 0) $fclose(scan_in_fd);
    if (shift_fd != 0) $fclose(shift_fd);

    if (writer.lines != patterns)
      $fatal(1, "wjr_faultcov_loads: %0d loads written for %0d patterns", writer.lines, patterns);
    $display("PASS wjr_faultcov_loads: %0d patterns, L_p %0d, reload %0d, weight enable %h",
             patterns, model.chain_len[0], reload, weight_enable);
    $finish;
  end
endmodule
