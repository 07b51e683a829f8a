// ============================================================================
// wjr_misr_tb.sv : Slice compactor and MISR against the reference model
// ============================================================================

module wjr_misr_tb;

  import wjr_lbist_pkg::*;
  import wjr_ref_pkg::*;

  localparam int NUM_DUTS = 2;
  localparam int CHAINS_OF[NUM_DUTS] = '{NUM_CHAINS, 128};
  localparam int RANDOM_CYCLES = 12000;
  localparam int COMPARE_WAIT = 4;
  localparam int CYCLE_LIMIT = 100000;
  localparam int ERROR_PRINT_LIMIT = 10;

  // ==========================================================================
  // Clock, reset and stimulus
  // ==========================================================================
  logic                           clk;
  logic                           rst_n;
  chan_mode_e                     chan_mode;
  logic                           obs_capture;
  logic       [   NUM_CHAINS-1:0] scan_out;
  logic       [   MAX_GROUPS-1:0] static_mask;
  logic       [   MAX_GROUPS-1:0] pattern_mask;
  logic                           mask_all;
  logic                           misr_clear;
  logic                           misr_load;
  logic       [   MISR_WIDTH-1:0] misr_value;
  logic                           misr_absorb;
  logic                           compare_strobe;
  logic       [   MISR_WIDTH-1:0] expected;

  logic       [COMPACT_WIDTH-1:0] dut_compact    [NUM_DUTS];
  logic       [COMPACT_WIDTH-1:0] folded         [NUM_DUTS];
  logic       [   MISR_WIDTH-1:0] misr           [NUM_DUTS];
  logic                           compare_valid  [NUM_DUTS];
  logic                           compare_match  [NUM_DUTS];
  logic       [   MISR_WIDTH-1:0] compare_sig    [NUM_DUTS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Slices under test
  // ==========================================================================
  for (genvar p = 0; p < NUM_DUTS; p++) begin : g_dut
    localparam int CHAINS = CHAINS_OF[p];
    localparam int GROUPS = CHAINS / CHAINS_PER_GROUP;

    wjr_partition_slice #(
        .NUM_CHAINS     (CHAINS),
        .PARTITION_INDEX(p * 7)
    ) u_slice (
        .i_clk              (clk),
        .i_rst_n            (rst_n),
        .i_ring_clear       (1'b0),
        .i_state_load       (1'b0),
        .i_ring_state_in    ('0),
        .i_toggle_state_in  ('0),
        .i_seed_load        (1'b0),
        .i_seed_entry       ('0),
        .i_ring_advance     (1'b0),
        .i_inject           (1'b0),
        .i_chan_mode        (chan_mode),
        .i_channel          ('0),
        .i_lp_weight        ('0),
        .i_weight_on        (1'b0),
        .i_weight_code      ('0),
        .o_scan_in          (),
        .o_ring_state       (),
        .o_toggle_state     (),
        .i_obs_capture      (obs_capture),
        .i_scan_out         (scan_out[CHAINS-1:0]),
        .i_static_mask      (static_mask[GROUPS-1:0]),
        .i_pattern_mask     (pattern_mask[GROUPS-1:0]),
        .i_mask_all         (mask_all),
        .o_compact          (dut_compact[p]),
        .o_fold             (folded[p]),
        .i_misr_clear       (misr_clear),
        .i_misr_load        (misr_load),
        .i_misr_value       (misr_value),
        .i_misr_absorb      (misr_absorb),
        .o_misr             (misr[p]),
        .i_compare_strobe   (compare_strobe),
        .i_expected         (expected),
        .o_compare_valid    (compare_valid[p]),
        .o_compare_match    (compare_match[p]),
        .o_compare_signature(compare_sig[p]),
        .i_cmp_en           (1'b0),
        .i_cmp_expected     ('0),
        .o_cmp_valid        (),
        .o_cmp_diff         ()
    );
  end

  // ==========================================================================
  // Model state
  // ==========================================================================
  chain_bits_t                  model_scan_out;
  logic        [MISR_WIDTH-1:0] model_misr     [NUM_DUTS];
  bit                           scan_out_known;
  bit                           misr_known;

  int                           cycles;
  int                           checks;
  int                           errors;
  int                           compares;
  int                           agreeing;
  int                           segments;
  int                           dump_fd;
  string                        dump_path;

  function automatic logic [7:0] model_compact(input int p);
    logic        x_hit;
    logic [31:0] mask = mask_all ? '1 : 32'(static_mask | pattern_mask);
    return wjr_ref_pkg::compact(model_scan_out, '0, group_keep(mask, CHAINS_OF[p]), x_hit);
  endfunction

  function automatic void report(input string text);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR cycle %0d: %s", cycles, text);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("ERROR cycle %0d: more than %0d errors, later ones are counted but not printed",
               cycles, ERROR_PRINT_LIMIT);
    end
  endfunction

  function automatic void check_outputs();
    for (int p = 0; p < NUM_DUTS; p++) begin
      if (scan_out_known) begin
        logic [7:0] o8 = model_compact(p);
        checks++;
        if (dut_compact[p] !== o8)
          report($sformatf("slice %0d o_compact %02h, model %02h", p, dut_compact[p], o8));
        if (folded[p] !== fold(o8, channels_of(chan_mode)))
          report($sformatf(
                 "slice %0d o_fold %02h, model %02h", p, folded[p], fold(o8, channels_of(chan_mode))
                 ));
      end
      if (misr_known) begin
        checks++;
        if (misr[p] !== model_misr[p])
          report($sformatf("slice %0d o_misr %016h, model %016h", p, misr[p], model_misr[p]));
      end
    end
  endfunction

  // The MISR takes the compaction of the registered bits before the edge
  function automatic void model_edge();
    for (int p = 0; p < NUM_DUTS; p++) begin
      if (misr_clear) model_misr[p] = '0;
      else if (misr_load) model_misr[p] = misr_value;
      else if (misr_absorb) model_misr[p] = misr_step(model_misr[p], model_compact(p));
    end
    if (misr_clear || misr_load) misr_known = 1'b1;
    if (obs_capture) begin
      model_scan_out = scan_out;
      scan_out_known = 1'b1;
    end
  endfunction

  // Dump of slice 0 for misr_div.py
  function automatic void dump_edge();
    if (dump_fd == 0) return;
    if (misr_clear || misr_load) begin
      if (segments > 0) $fdisplay(dump_fd, "E %016h", misr[0]);
      segments++;
      $fdisplay(dump_fd, "B segment%0d %016h", segments, misr_clear ? '0 : misr_value);
    end else if (misr_absorb && segments > 0) begin
      $fdisplay(dump_fd, "S %02h", dut_compact[0]);
    end
  endfunction

  function automatic void idle_inputs();
    obs_capture    = 1'b0;
    misr_clear     = 1'b0;
    misr_load      = 1'b0;
    misr_absorb    = 1'b0;
    compare_strobe = 1'b0;
    misr_value     = {$urandom, $urandom};
    for (int w = 0; w < NUM_CHAINS / 32; w++) scan_out[w*32+:32] = $urandom;
  endfunction

  // Inputs change 2 ns after the edge, the model follows on the edge, and the
  // outputs are checked and dumped on the falling edge once the masks settled
  task automatic tick();
    @(posedge clk);
    #2;
  endtask

  bit running = 1'b0;

  always @(posedge clk) begin
    if (running) model_edge();
  end

  always @(negedge clk) begin
    if (running) begin
      cycles++;
      check_outputs();
      dump_edge();
    end
  end

  // ==========================================================================
  // Golden compare with the MISR held
  // ==========================================================================
  task automatic compare_window();
    logic [MISR_WIDTH-1:0] signature               [NUM_DUTS];
    bit                    seen                    [NUM_DUTS];
    bit                    hit = 1'($urandom_range(1));
    for (int p = 0; p < NUM_DUTS; p++) begin
      signature[p] = model_misr[p];
      seen[p]      = 1'b0;
    end
    expected = hit ? model_misr[0] : model_misr[0] ^ (64'd1 << $urandom_range(63));
    idle_inputs();
    compare_strobe = 1'b1;
    tick();
    for (int n = 0; n < COMPARE_WAIT; n++) begin
      for (int p = 0; p < NUM_DUTS; p++) begin
        if (compare_valid[p]) begin
          bit want = (signature[p] == expected);
          if (seen[p]) report($sformatf("slice %0d second compare result", p));
          seen[p] = 1'b1;
          compares++;
          if (want) agreeing++;
          if (compare_match[p] !== want || compare_sig[p] !== signature[p])
            report($sformatf(
                   "slice %0d compare match %0d sig %016h, expected %0d %016h",
                   p,
                   compare_match[p],
                   compare_sig[p],
                   want,
                   signature[p]
                   ));
        end
      end
      idle_inputs();
      tick();
    end
    for (int p = 0; p < NUM_DUTS; p++) begin
      if (!seen[p])
        report($sformatf("slice %0d no compare result within %0d cycles", p, COMPARE_WAIT));
    end
  endtask

  // ==========================================================================
  // Random phase
  // ==========================================================================
  task automatic random_phase();
    int segment_left = 0;
    int event_pick;
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      if (segment_left == 0) begin
        segment_left = 10 + $urandom_range(300);
        chan_mode    = chan_mode_e'($urandom_range(2));
        static_mask  = ($urandom_range(3) == 0) ? '0 : MAX_GROUPS'($urandom & $urandom);
        mask_all     = ($urandom_range(9) == 0);
      end
      segment_left--;
      idle_inputs();
      if ($urandom_range(19) == 0) pattern_mask = MAX_GROUPS'($urandom & $urandom & $urandom);
      obs_capture = ($urandom_range(99) < 75);
      misr_absorb = ($urandom_range(99) < 70);
      event_pick  = $urandom_range(199);
      case (event_pick)
        0:       misr_clear = 1'b1;
        1:       misr_load = 1'b1;
        2: begin
          tick();
          compare_window();
          continue;
        end
        default: ;
      endcase
      if (misr_clear || misr_load) misr_absorb = 1'b0;
      tick();
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    dump_fd = 0;
    if ($value$plusargs("dump=%s", dump_path)) begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "FAIL wjr_misr_tb: cannot write %s", dump_path);
    end
    cycles         = 0;
    checks         = 0;
    errors         = 0;
    compares       = 0;
    agreeing       = 0;
    segments       = 0;
    scan_out_known = 1'b0;
    misr_known     = 1'b0;
    chan_mode      = CHAN_8;
    static_mask    = '0;
    pattern_mask   = '0;
    mask_all       = 1'b0;
    expected       = '0;
    idle_inputs();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;

    idle_inputs();
    misr_clear  = 1'b1;
    obs_capture = 1'b1;
    running     = 1'b1;
    tick();

    random_phase();
    idle_inputs();
    tick();
    @(negedge clk);
    #1;
    running = 1'b0;
    if (dump_fd != 0) begin
      $fdisplay(dump_fd, "E %016h", misr[0]);
      $fclose(dump_fd);
    end

    if (errors != 0 || checks == 0 || compares == 0 || agreeing == 0 || agreeing == compares) begin
      $display("FAIL wjr_misr_tb: %0d errors, %0d checks, %0d compares (%0d matching)", errors,
               checks, compares, agreeing);
      $fatal(1);
    end
    $display(
        "PASS wjr_misr_tb: %0d cycles, %0d checks, %0d MISR segments, %0d compares (%0d matching)",
        cycles, checks, segments, compares, agreeing);
    $finish;
  end

  // ==========================================================================
  // Cycle watchdog
  // ==========================================================================
  int watchdog_cycles = 0;
  always @(posedge clk) begin
    watchdog_cycles++;
    if (watchdog_cycles > CYCLE_LIMIT) $fatal(1, "FAIL wjr_misr_tb: cycle watchdog expired");
  end

endmodule
