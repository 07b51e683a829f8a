// ============================================================================
// wjr_decomp_tb.sv : Decompressor of every slice against the reference model
// ============================================================================

module wjr_decomp_tb;

  import wjr_lbist_pkg::*;
  import wjr_ref_pkg::*;

  // One slice per partition index; only the traced one has every chain
  localparam int NUM_DUTS = NUM_PARTITIONS;
  localparam int SMALL_CHAINS = 128;
  localparam int TRACE_DUT = 5;
  localparam int RANDOM_CYCLES = 6000;
  localparam int LINEAR_CYCLES = 96;
  localparam int LINEAR_ROUNDS = 4;
  localparam int CYCLE_LIMIT = 100000;
  localparam int ERROR_PRINT_LIMIT = 10;

  // ==========================================================================
  // Clock, reset and stimulus
  // ==========================================================================
  logic                             clk;
  logic                             rst_n;
  logic                             ring_clear;
  logic                             state_load;
  logic       [     RING_WIDTH-1:0] ring_state_in;
  logic       [   TOGGLE_WIDTH-1:0] toggle_state_in;
  logic                             seed_load;
  logic       [     RING_WIDTH-1:0] seed_entry;
  logic                             ring_advance;
  logic                             inject;
  chan_mode_e                       chan_mode;
  logic       [   MAX_CHANNELS-1:0] channel;
  logic       [LP_WEIGHT_WIDTH-1:0] lp_weight;

  logic       [     NUM_CHAINS-1:0] scan_in         [NUM_DUTS];
  logic       [     RING_WIDTH-1:0] ring_state      [NUM_DUTS];
  logic       [   TOGGLE_WIDTH-1:0] toggle_state    [NUM_DUTS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Slices under test
  // ==========================================================================
  for (genvar p = 0; p < NUM_DUTS; p++) begin : g_dut
    localparam int CHAINS = (p == TRACE_DUT) ? NUM_CHAINS : SMALL_CHAINS;
    localparam int INDEX = p;
    localparam int GROUPS = CHAINS / CHAINS_PER_GROUP;

    logic [CHAINS-1:0] dut_scan_in;

    wjr_partition_slice #(
        .NUM_CHAINS     (CHAINS),
        .PARTITION_INDEX(INDEX)
    ) u_slice (
        .i_clk              (clk),
        .i_rst_n            (rst_n),
        .i_ring_clear       (ring_clear),
        .i_state_load       (state_load),
        .i_ring_state_in    (ring_state_in),
        .i_toggle_state_in  (toggle_state_in),
        .i_seed_load        (seed_load),
        .i_seed_entry       (seed_entry),
        .i_ring_advance     (ring_advance),
        .i_inject           (inject),
        .i_chan_mode        (chan_mode),
        .i_channel          (channel),
        .i_lp_weight        (lp_weight),
        .i_weight_on        (1'b0),
        .i_weight_code      ('0),
        .o_scan_in          (dut_scan_in),
        .o_ring_state       (ring_state[p]),
        .o_toggle_state     (toggle_state[p]),
        .i_obs_capture      (1'b0),
        .i_scan_out         ('0),
        .i_static_mask      ({GROUPS{1'b0}}),
        .i_pattern_mask     ({GROUPS{1'b0}}),
        .i_mask_all         (1'b0),
        .o_compact          (),
        .o_fold             (),
        .i_misr_clear       (1'b0),
        .i_misr_load        (1'b0),
        .i_misr_value       ('0),
        .i_misr_absorb      (1'b0),
        .o_misr             (),
        .i_compare_strobe   (1'b0),
        .i_expected         ('0),
        .o_compare_valid    (),
        .o_compare_match    (),
        .o_compare_signature(),
        .i_cmp_en           (1'b0),
        .i_cmp_expected     ('0),
        .o_cmp_valid        (),
        .o_cmp_diff         ()
    );

    assign scan_in[p] = NUM_CHAINS'(dut_scan_in);
  end

  // ==========================================================================
  // Model state
  // ==========================================================================
  logic  [  RING_WIDTH-1:0] model_ring      [NUM_DUTS];
  logic  [TOGGLE_WIDTH-1:0] model_toggle    [NUM_DUTS];
  bit                       ring_known;
  bit                       toggle_known;

  int                       cycles;
  int                       checks;
  int                       errors;
  int                       linear_checks;
  int                       advances_by_mode[       3];
  int                       holds;
  int                       trace_fd;
  string                    trace_path;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR %s", message);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("ERROR more than %0d errors, later ones are counted but not printed",
               ERROR_PRINT_LIMIT);
    end
  endfunction

  function automatic int partition_of(input int p);
    return p;
  endfunction

  function automatic int chains_of(input int p);
    return (p == TRACE_DUT) ? NUM_CHAINS : SMALL_CHAINS;
  endfunction

  // Ring update table: clear, state load, seed load, step
  function automatic void model_edge();
    for (int p = 0; p < NUM_DUTS; p++) begin
      if (ring_clear) begin
        model_ring[p] = '0;
      end else if (state_load) begin
        model_ring[p]   = ring_state_in;
        model_toggle[p] = toggle_state_in;
      end else if (seed_load) begin
        model_ring[p]   = ring_seed(seed_entry, partition_of(p));
        model_toggle[p] = toggle_seed(seed_entry, partition_of(p));
      end else if (ring_advance) begin
        logic hold = 1'b0;
        // An advance that injects channel data neither holds nor steps the
        // toggle-control LFSR
        if ((lp_weight != 0) && !inject) begin
          hold            = model_toggle[p][2:0] < lp_weight;
          model_toggle[p] = toggle_step(model_toggle[p]);
        end
        if (!hold) begin
          model_ring[p] = ring_step(model_ring[p], channel, inject ? channels_of(chan_mode) : 0);
        end
        if (p == 0 && hold) holds++;
      end
    end
    if (ring_clear) begin
      ring_known   = 1'b1;
      toggle_known = 1'b0;
    end else if (state_load || seed_load) begin
      ring_known   = 1'b1;
      toggle_known = 1'b1;
    end
    if (!ring_clear && !state_load && !seed_load && ring_advance) begin
      advances_by_mode[inject?int'(chan_mode) : 0] += inject ? 1 : 0;
    end
  endfunction

  function automatic void check_outputs();
    if (!ring_known) return;
    for (int p = 0; p < NUM_DUTS; p++) begin
      chain_bits_t expected = phase_shift(model_ring[p], chains_of(p));
      checks++;
      if (scan_in[p] !== expected || ring_state[p] !== model_ring[p]) begin
        fail($sformatf(
             "cycle %0d slice %0d: ring %016h expected %016h, scan-in %s",
             cycles,
             p,
             ring_state[p],
             model_ring[p],
             (scan_in[p] === expected) ? "matches" : "differs"
             ));
      end
      if (toggle_known && toggle_state[p] !== model_toggle[p]) begin
        fail($sformatf(
             "cycle %0d slice %0d: toggle %04h expected %04h",
             cycles,
             p,
             toggle_state[p],
             model_toggle[p]
             ));
      end
    end
  endfunction

  // Inputs applied on the next edge, then the outputs seen after it
  function automatic void trace_inputs();
    if (trace_fd == 0) return;
    $fdisplay(trace_fd, "C %0d %0d %016h %04h %0d %016h %0d %0d %0d %02h %0d", ring_clear,
              state_load, ring_state_in, toggle_state_in, seed_load, seed_entry, ring_advance,
              inject, channels_of(chan_mode), channel, lp_weight);
  endfunction

  function automatic void trace_outputs();
    if (trace_fd == 0) return;
    $fdisplay(trace_fd, "O %0128h %016h %04h", scan_in[TRACE_DUT], ring_state[TRACE_DUT],
              toggle_state[TRACE_DUT]);
  endfunction

  function automatic void idle_inputs();
    ring_clear      = 1'b0;
    state_load      = 1'b0;
    seed_load       = 1'b0;
    ring_advance    = 1'b0;
    ring_state_in   = {$urandom, $urandom};
    toggle_state_in = 16'($urandom);
    seed_entry      = {$urandom, $urandom};
    channel         = 8'($urandom);
  endfunction

  // Inputs change 2 ns after the edge, the model follows on the edge and the
  // outputs are checked on the falling edge
  task automatic tick();
    @(posedge clk);
    #2;
  endtask

  bit running = 1'b0;
  bit stepped = 1'b0;

  always @(posedge clk) begin
    if (running) begin
      trace_inputs();
      model_edge();
      stepped = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (running && stepped) begin
      cycles++;
      check_outputs();
      trace_outputs();
    end
  end

  // ==========================================================================
  // Random phase
  // ==========================================================================
  task automatic random_phase();
    int                         segment_left = 0;
    bit                         compression = 1'b0;
    logic [LP_WEIGHT_WIDTH-1:0] segment_weight = '0;
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      if (segment_left == 0) begin
        segment_left   = 20 + $urandom_range(180);
        compression    = 1'($urandom_range(1));
        chan_mode      = chan_mode_e'($urandom_range(2));
        segment_weight = compression ? '0 : 3'($urandom_range(7));
      end
      idle_inputs();
      // A PRPG segment never runs from a cleared ring
      if (!compression && model_ring[0] == '0) begin
        seed_load = 1'b1;
      end
      segment_left--;
      ring_advance = ($urandom_range(99) < 80);
      // Inject without an advance must change nothing
      if (!compression && $urandom_range(99) < 5) inject = 1'b1;
      else inject = compression;

      case ($urandom_range(
          99
      ))
        0, 1:    ring_clear = compression;
        2, 3:    seed_load = 1'b1;
        4, 5:    state_load = 1'b1;
        // Events that meet on one edge
        6: begin
          ring_clear = compression;
          seed_load  = 1'b1;
          state_load = 1'($urandom_range(1));
        end
        7: begin
          seed_load  = 1'b1;
          state_load = 1'b1;
        end
        default: ;
      endcase

      // Hold decisions need a known toggle-control state
      lp_weight = segment_weight;
      if (ring_clear) lp_weight = '0;
      if (!toggle_known && !seed_load && !state_load) lp_weight = '0;
      tick();
    end
  endtask

  // ==========================================================================
  // Linearity: f(a^b) = f(a) ^ f(b) ^ f(0) from one start state
  // ==========================================================================
  task automatic run_sequence(input logic [63:0] start_ring, input logic [7:0] stimulus[],
                              input chan_mode_e mode, ref chain_bits_t outputs[]);
    idle_inputs();
    lp_weight       = '0;
    inject          = 1'b0;
    state_load      = 1'b1;
    ring_state_in   = start_ring;
    toggle_state_in = 16'h1;
    tick();
    outputs = new[stimulus.size() * NUM_DUTS];
    for (int t = 0; t < stimulus.size(); t++) begin
      idle_inputs();
      chan_mode    = mode;
      inject       = 1'b1;
      ring_advance = 1'b1;
      channel      = stimulus[t];
      tick();
      for (int p = 0; p < NUM_DUTS; p++) outputs[t*NUM_DUTS+p] = scan_in[p];
    end
  endtask

  task automatic linearity_phase();
    for (int m = 0; m < 3; m++) begin
      chan_mode_e mode = chan_mode_e'(m);
      int         width = channels_of(mode);
      for (int round = 0; round < LINEAR_ROUNDS; round++) begin
        logic [63:0] start = {$urandom, $urandom};
        logic [7:0] seq_a[], seq_b[], seq_ab[], seq_zero[];
        chain_bits_t out_a[], out_b[], out_ab[], out_zero[];
        seq_a    = new[LINEAR_CYCLES];
        seq_b    = new[LINEAR_CYCLES];
        seq_ab   = new[LINEAR_CYCLES];
        seq_zero = new[LINEAR_CYCLES];
        foreach (seq_a[t]) begin
          seq_a[t]    = 8'($urandom);
          seq_b[t]    = 8'($urandom);
          seq_ab[t]   = seq_a[t] ^ seq_b[t];
          // Channel bits above C are ignored, so they may differ freely
          seq_zero[t] = 8'($urandom) & ~8'((1 << width) - 1);
        end
        run_sequence(start, seq_a, mode, out_a);
        run_sequence(start, seq_b, mode, out_b);
        run_sequence(start, seq_ab, mode, out_ab);
        run_sequence(start, seq_zero, mode, out_zero);
        for (int t = 0; t < LINEAR_CYCLES; t++) begin
          for (int p = 0; p < NUM_DUTS; p++) begin
            int i = t * NUM_DUTS + p;
            linear_checks++;
            if (out_ab[i] !== (out_a[i] ^ out_b[i] ^ out_zero[i])) begin
              fail($sformatf("linearity, %0d channels, slice %0d, advance %0d", width, p, t));
            end
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    trace_fd = 0;
    if ($value$plusargs("trace=%s", trace_path)) begin
      trace_fd = $fopen(trace_path, "w");
      if (trace_fd == 0) $fatal(1, "FAIL wjr_decomp_tb: cannot write %s", trace_path);
      $fdisplay(trace_fd, "P %0d %0d", TRACE_DUT, NUM_CHAINS);
    end
    cycles           = 0;
    checks           = 0;
    errors           = 0;
    linear_checks    = 0;
    holds            = 0;
    ring_known       = 1'b0;
    toggle_known     = 1'b0;
    advances_by_mode = '{0, 0, 0};
    idle_inputs();
    inject    = 1'b0;
    chan_mode = CHAN_8;
    lp_weight = '0;

    rst_n     = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;

    // First defined state
    idle_inputs();
    seed_load = 1'b1;
    running   = 1'b1;
    tick();

    random_phase();
    linearity_phase();
    idle_inputs();
    tick();
    @(negedge clk);
    #1;
    running = 1'b0;

    if (trace_fd != 0) $fclose(trace_fd);
    if (errors != 0 || checks == 0 || linear_checks == 0 || holds == 0
        || advances_by_mode[0] == 0 || advances_by_mode[1] == 0 || advances_by_mode[2] == 0) begin
      $display("FAIL wjr_decomp_tb: %0d errors, %0d checks, %0d linearity checks, %0d holds",
               errors, checks, linear_checks, holds);
      $fatal(1);
    end
    $display(
        "PASS wjr_decomp_tb: %0d cycles, %0d slice checks, %0d linearity checks, injected advances 2/4/8 ch %0d/%0d/%0d, %0d low-power holds",
        cycles, checks, linear_checks, advances_by_mode[0], advances_by_mode[1],
        advances_by_mode[2], holds);
    $finish;
  end

  // ==========================================================================
  // Cycle watchdog
  // ==========================================================================
  int watchdog_cycles = 0;
  always @(posedge clk) begin
    watchdog_cycles++;
    if (watchdog_cycles > CYCLE_LIMIT) $fatal(1, "FAIL wjr_decomp_tb: cycle watchdog expired");
  end

endmodule
