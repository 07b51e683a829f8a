// ============================================================================
// wjr_faultcov_rtl_check.sv : Fixture RTL against the netlist captures
// ============================================================================

module wjr_faultcov_rtl_check;
  import wjr_lbist_pkg::NUM_CHAINS;
  import wjr_lbist_pkg::NUM_DOMAINS;

  localparam int unsigned DOMAIN_CHAINS = NUM_CHAINS / NUM_DOMAINS;
  localparam int unsigned TOTAL_CELLS = wjr_fixture_pkg::DOMAIN_CELLS[0] +
      wjr_fixture_pkg::DOMAIN_CELLS[1] + wjr_fixture_pkg::DOMAIN_CELLS[2] +
      wjr_fixture_pkg::DOMAIN_CELLS[3];
  localparam int unsigned MAX_SLOTS = 4;
  localparam int unsigned ERROR_PRINT_LIMIT = 5;

  typedef logic [TOTAL_CELLS-1:0] cells_t;

  // ==========================================================================
  // Fixture core
  // ==========================================================================
  logic [NUM_DOMAINS-1:0] clk;
  logic                   rst_n;
  logic                   test_mode;
  logic                   scan_en;
  logic [ NUM_CHAINS-1:0] scan_in;
  logic [ NUM_CHAINS-1:0] scan_out;

  wjr_fixture_core u_core (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_test_mode    (test_mode),
    .i_scan_en      (scan_en),
    .i_scan_in      (scan_in),
    .o_scan_out     (scan_out),
    .i_req_valid    ('0),
    .i_req_id       ('0),
    .i_req_negate   ('0),
    .i_req_load     ('0),
    .i_req_tag      ('0),
    .i_req_a        ('0),
    .i_req_b        ('0),
    .o_req_ready    (),
    .o_res_valid    (),
    .o_res_id       (),
    .o_res_tag      (),
    .o_res_value    (),
    .o_res_saturated()
  );

  // ==========================================================================
  // Cell map
  // ==========================================================================
  function automatic int unsigned offset_of(input int unsigned domain);
    int unsigned offset = 0;
    for (int d = 0; d < domain; d++) offset += wjr_fixture_pkg::DOMAIN_CELLS[d];
    return offset;
  endfunction

  function automatic int unsigned chain_length(input int unsigned domain, input int unsigned m);
    return (wjr_fixture_pkg::DOMAIN_CELLS[domain] - m + DOMAIN_CHAINS - 1) / DOMAIN_CHAINS;
  endfunction

  function automatic int unsigned longest_chain();
    int unsigned longest = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (chain_length(d, 0) > longest) longest = chain_length(d, 0);
    end
    return longest;
  endfunction

  // ==========================================================================
  // Clocking
  // ==========================================================================
  task automatic pulse(input logic [NUM_DOMAINS-1:0] domains);
    #1 clk = domains;
    #1 clk = '0;
  endtask

  // A bit enters the chain at its far end, so the bit of step s ends in cell
  // len-shifts+s, and the earlier steps of a shorter chain only pad
  task automatic load(input cells_t cells);
    int unsigned shifts = longest_chain();
    scan_en = 1'b1;
    for (int unsigned step = 0; step < shifts; step++) begin
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        for (int unsigned m = 0; m < DOMAIN_CHAINS; m++) begin
          int position = int'(chain_length(d, m)) - int'(shifts) + int'(step);
          scan_in[d*DOMAIN_CHAINS+m] = (position >= 0) ?
              cells[offset_of(d)+position*DOMAIN_CHAINS+m] : 1'b0;
        end
      end
      pulse('1);
    end
    scan_in = '0;
  endtask

  task automatic unload(output cells_t cells);
    int unsigned shifts = longest_chain();
    cells   = '0;
    scan_en = 1'b1;
    for (int unsigned step = 0; step < shifts; step++) begin
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        for (int unsigned m = 0; m < DOMAIN_CHAINS; m++) begin
          if (step < chain_length(d, m))
            cells[offset_of(d)+step*DOMAIN_CHAINS+m] = scan_out[d*DOMAIN_CHAINS+m];
        end
      end
      pulse('1);
    end
  endtask

  // ==========================================================================
  // Capture program
  // ==========================================================================
  int unsigned slot_domain[MAX_SLOTS];
  int unsigned slot_pulses[MAX_SLOTS];
  int unsigned slots;

  function automatic void parse_program(input string text);
    int start = 0;
    slots = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        int domain;
        int pulses;
        if (slots >= MAX_SLOTS || i == start || $sscanf(
                text.substr(start, i - 1), "%d:%d", domain, pulses
            ) != 2 || domain < 0 || domain >= NUM_DOMAINS || pulses < 1 || pulses > 4)
          $fatal(1, "wjr_faultcov_rtl_check: bad +PROGRAM '%s'", text);
        slot_domain[slots] = domain;
        slot_pulses[slots] = pulses;
        slots++;
        start = i + 1;
      end
    end
  endfunction

  task automatic capture();
    scan_en = 1'b0;
    for (int unsigned slot = 0; slot < slots; slot++) begin
      repeat (slot_pulses[slot]) pulse(NUM_DOMAINS'(1) << slot_domain[slot]);
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    string       loads_name;
    string       captures_name;
    string       program_text;
    int unsigned patterns;
    int          loads_fd;
    int          captures_fd;
    int unsigned failures = 0;

    clk       = '0;
    rst_n     = 1'b0;
    test_mode = 1'b1;
    scan_en   = 1'b0;
    scan_in   = '0;
    if (!$value$plusargs("LOADS=%s", loads_name)) $fatal(1, "wjr_faultcov_rtl_check: +LOADS");
    if (!$value$plusargs("CAPTURES=%s", captures_name))
      $fatal(1, "wjr_faultcov_rtl_check: +CAPTURES");
    if (!$value$plusargs("PROGRAM=%s", program_text)) $fatal(1, "wjr_faultcov_rtl_check: +PROGRAM");
    if (!$value$plusargs("PATTERNS=%d", patterns) || patterns == 0)
      $fatal(1, "wjr_faultcov_rtl_check: +PATTERNS");
    parse_program(program_text);
    loads_fd    = $fopen(loads_name, "r");
    captures_fd = $fopen(captures_name, "r");
    if (loads_fd == 0 || captures_fd == 0) $fatal(1, "wjr_faultcov_rtl_check: cannot read files");

    // Reset, then the test session with the reset released
    repeat (4) pulse('1);
    rst_n = 1'b1;

    for (int unsigned k = 0; k < patterns; k++) begin
      cells_t loaded;
      cells_t expected;
      cells_t observed;
      if ($fscanf(loads_fd, "%h\n", loaded) != 1 || $fscanf(captures_fd, "%h\n", expected) != 1)
        $fatal(1, "wjr_faultcov_rtl_check: no line for pattern %0d", k);
      load(loaded);
      capture();
      unload(observed);
      if (observed != expected) begin
        if (failures < ERROR_PRINT_LIMIT) begin
          for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
            for (int unsigned b = 0; b < wjr_fixture_pkg::DOMAIN_CELLS[d]; b++) begin
              if (observed[offset_of(d)+b] != expected[offset_of(d)+b]) begin
                $display("ERROR pattern %0d: u_bank%0d.cells_r[%0d] is %0b, captures file %0b", k,
                         d, b, observed[offset_of(d)+b], expected[offset_of(d)+b]);
                break;
              end
            end
          end
        end else if (failures == ERROR_PRINT_LIMIT) begin
          $display("ERROR more than %0d patterns differ, later ones are counted but not printed",
                   ERROR_PRINT_LIMIT);
        end
        failures++;
      end
    end
    $fclose(loads_fd);
    $fclose(captures_fd);

    if (failures != 0)
      $display("FAIL wjr_faultcov_rtl_check: %0d of %0d patterns differ", failures, patterns);
    else $display("PASS wjr_faultcov_rtl_check: %0d patterns, program %s", patterns, program_text);
    $finish;
  end
endmodule
