// ============================================================================
// wjr_slice_tb.sv : Partition slice designer smoke test
// ============================================================================

`timescale 1ns / 1ps

module wjr_slice_tb;
  import wjr_lbist_pkg::RING_WIDTH, wjr_lbist_pkg::TOGGLE_WIDTH, wjr_lbist_pkg::MISR_WIDTH;
  import wjr_lbist_pkg::COMPACT_WIDTH, wjr_lbist_pkg::CHAINS_PER_GROUP, wjr_lbist_pkg::MAX_CHANNELS;
  import wjr_lbist_pkg::LP_WEIGHT_WIDTH, wjr_lbist_pkg::chan_mode_e;
  import wjr_lbist_pkg::CHAN_2, wjr_lbist_pkg::CHAN_4, wjr_lbist_pkg::CHAN_8;
  import wjr_lbist_pkg::WEIGHT_CODE_WIDTH, wjr_lbist_pkg::MAX_GROUPS, wjr_lbist_pkg::weight_code_e;
  import wjr_lbist_tables_pkg::*;

  parameter int unsigned NUM_CHAINS = 512;
  parameter int unsigned PARTITION_INDEX = 3;
  parameter int unsigned RANDOM_CYCLES = 6000;

  localparam int unsigned NUM_GROUPS = NUM_CHAINS / CHAINS_PER_GROUP;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned ERROR_PRINT_LIMIT = 20;

  // ==========================================================================
  // DUT signals
  // ==========================================================================
  logic                               clk = 1'b0;
  logic                               rst_n;
  logic                               ring_clear;
  logic                               state_load;
  logic         [     RING_WIDTH-1:0] ring_state_in;
  logic         [   TOGGLE_WIDTH-1:0] toggle_state_in;
  logic                               seed_load;
  logic         [     RING_WIDTH-1:0] seed_entry;
  logic                               ring_advance;
  logic                               inject;
  chan_mode_e                         chan_mode;
  logic         [   MAX_CHANNELS-1:0] channel;
  logic         [LP_WEIGHT_WIDTH-1:0] lp_weight;
  logic                               weight_on = 1'b0;
  weight_code_e [     NUM_GROUPS-1:0] weight_code = '{default: wjr_lbist_pkg::WEIGHT_HALF};
  logic         [     NUM_CHAINS-1:0] scan_in;
  logic         [     RING_WIDTH-1:0] ring_state;
  logic         [   TOGGLE_WIDTH-1:0] toggle_state;
  logic                               obs_capture;
  logic         [     NUM_CHAINS-1:0] scan_out;
  logic         [     NUM_GROUPS-1:0] static_mask;
  logic         [     NUM_GROUPS-1:0] pattern_mask;
  logic                               mask_all;
  logic         [  COMPACT_WIDTH-1:0] compact;
  logic         [  COMPACT_WIDTH-1:0] fold;
  logic                               misr_clear;
  logic                               misr_load;
  logic         [     MISR_WIDTH-1:0] misr_value;
  logic                               misr_absorb;
  logic         [     MISR_WIDTH-1:0] misr;
  logic                               compare_strobe;
  logic         [     MISR_WIDTH-1:0] expected;
  logic                               compare_valid;
  logic                               compare_match;
  logic         [     MISR_WIDTH-1:0] compare_signature;
  logic                               cmp_en;
  logic         [  COMPACT_WIDTH-1:0] cmp_expected;
  logic                               cmp_valid;
  logic         [  COMPACT_WIDTH-1:0] cmp_diff;

  always #5 clk = ~clk;

  wjr_partition_slice #(
      .NUM_CHAINS     (NUM_CHAINS),
      .PARTITION_INDEX(PARTITION_INDEX)
  ) u_dut (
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
      .i_weight_on        (weight_on),
      .i_weight_code      (weight_code),
      .o_scan_in          (scan_in),
      .o_ring_state       (ring_state),
      .o_toggle_state     (toggle_state),
      .i_obs_capture      (obs_capture),
      .i_scan_out         (scan_out),
      .i_static_mask      (static_mask),
      .i_pattern_mask     (pattern_mask),
      .i_mask_all         (mask_all),
      .o_compact          (compact),
      .o_fold             (fold),
      .i_misr_clear       (misr_clear),
      .i_misr_load        (misr_load),
      .i_misr_value       (misr_value),
      .i_misr_absorb      (misr_absorb),
      .o_misr             (misr),
      .i_compare_strobe   (compare_strobe),
      .i_expected         (expected),
      .o_compare_valid    (compare_valid),
      .o_compare_match    (compare_match),
      .o_compare_signature(compare_signature),
      .i_cmp_en           (cmp_en),
      .i_cmp_expected     (cmp_expected),
      .o_cmp_valid        (cmp_valid),
      .o_cmp_diff         (cmp_diff)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL wjr_slice_tb: cycle watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= ERROR_PRINT_LIMIT) begin
        $display("ERROR %0t: %s", $time, what);
      end else if (errors == ERROR_PRINT_LIMIT + 1) begin
        $display("ERROR %0t: more than %0d errors, later ones are counted but not printed", $time,
                 ERROR_PRINT_LIMIT);
      end
    end
  endtask

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  task automatic idle_inputs();
    ring_clear      = 1'b0;
    state_load      = 1'b0;
    ring_state_in   = '0;
    toggle_state_in = '0;
    seed_load       = 1'b0;
    seed_entry      = '0;
    ring_advance    = 1'b0;
    inject          = 1'b0;
    chan_mode       = CHAN_8;
    channel         = '0;
    lp_weight       = '0;
    obs_capture     = 1'b0;
    scan_out        = '0;
    static_mask     = '0;
    pattern_mask    = '0;
    mask_all        = 1'b0;
    misr_clear      = 1'b0;
    misr_load       = 1'b0;
    misr_value      = '0;
    misr_absorb     = 1'b0;
    compare_strobe  = 1'b0;
    expected        = '0;
    cmp_en          = 1'b0;
    cmp_expected    = '0;
  endtask

  // One clock edge; inputs change and outputs are checked at the falling edge
  task automatic tick();
    @(posedge clk);
    @(negedge clk);
  endtask

  // ==========================================================================
  // Behavioural references
  // ==========================================================================
  // Compactor output from the rules: each unmasked chain c feeds output c mod 8
  function automatic logic [7:0] expected_compact(input logic [NUM_CHAINS-1:0] bits,
                                                  input logic [NUM_GROUPS-1:0] masked);
    logic [7:0] result = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (!masked[c/CHAINS_PER_GROUP] && bits[c]) result[c%8] = !result[c%8];
    end
    return result;
  endfunction

  function automatic logic [7:0] expected_fold(input logic [7:0] outputs, input chan_mode_e mode);
    logic [3:0] four;
    logic [1:0] two;
    for (int j = 0; j < 4; j++) four[j] = outputs[j] ^ outputs[j+4];
    for (int j = 0; j < 2; j++) two[j] = four[j] ^ four[j+2];
    case (mode)
      CHAN_8:  return outputs;
      CHAN_4:  return {4'b0, four};
      default: return {6'b0, two};
    endcase
  endfunction

  // MISR as polynomial division: (x^T M0(x) + sum_j x^s_j D_j(x)) mod P(x)
  function automatic logic [63:0] signature_by_division(input logic [63:0] start,
                                                        input logic [7:0] words[$]);
    int count = words.size();
    int top = 64 + count;
    bit dividend[] = new[top + 1];
    logic [63:0] remainder;
    for (int i = 0; i < 64; i++) if (start[i]) dividend[i+count] = 1'b1;
    for (int t = 0; t < count; t++) begin
      for (int j = 0; j < 8; j++) begin
        if (words[t][j]) dividend[MISR_INJ_STAGES[j]+count-1-t] ^= 1'b1;
      end
    end
    for (int k = top; k >= 64; k--) begin
      if (dividend[k]) begin
        dividend[k] = 1'b0;
        for (int i = 0; i < 64; i++) if (MISR_POLY_LOW[i]) dividend[k-64+i] ^= 1'b1;
      end
    end
    for (int i = 0; i < 64; i++) remainder[i] = dividend[i];
    return remainder;
  endfunction

  function automatic logic [63:0] injected_stages(input chan_mode_e mode, input logic [7:0] bits);
    logic [63:0] result = '0;
    case (mode)
      CHAN_8:  for (int k = 0; k < 8; k++) result[INJ_STAGES_8[k]] = bits[k];
      CHAN_4:  for (int k = 0; k < 4; k++) result[INJ_STAGES_4[k]] = bits[k];
      default: for (int k = 0; k < 2; k++) result[INJ_STAGES_2[k]] = bits[k];
    endcase
    return result;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] expected_scan_in(input logic [63:0] ring);
    logic [NUM_CHAINS-1:0] result;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      result[c] = ring[PS_TAPS[c][0]] ^ ring[PS_TAPS[c][1]] ^ ring[PS_TAPS[c][2]];
    end
    return result;
  endfunction

  // Load a ring and toggle state, then one advance with the given channel input
  task automatic step_from(input logic [63:0] start, input logic do_inject, input chan_mode_e mode,
                           input logic [7:0] bits, output logic [63:0] result);
    idle_inputs();
    state_load      = 1'b1;
    ring_state_in   = start;
    toggle_state_in = 16'h1;
    tick();
    idle_inputs();
    ring_advance = 1'b1;
    inject       = do_inject;
    chan_mode    = mode;
    channel      = bits;
    tick();
    idle_inputs();
    result = ring_state;
  endtask

  // ==========================================================================
  // Decompressor smoke checks
  // ==========================================================================
  task automatic decompressor_checks();
    logic [63:0] a, b, ra, rb, rab, r0, r1, entry, previous;
    logic [15:0] toggle_model;
    logic [7:0] bits;
    chan_mode_e mode;
    int unsigned holds, advances;
    logic [LP_WEIGHT_WIDTH-1:0] weight;

    // Seed derivation, including the entry that salts to zero
    for (int trial = 0; trial < 8; trial++) begin
      entry = (trial == 0) ? PART_SALT[PARTITION_INDEX] : random64();
      if (trial % 2 == 1) entry[0] = PART_SALT[PARTITION_INDEX][0];
      idle_inputs();
      seed_load  = 1'b1;
      seed_entry = entry;
      tick();
      check(ring_state == ((entry ^ PART_SALT[PARTITION_INDEX]) | 64'h1), "seed load: ring seed");
      check(toggle_state == ((entry[63:48] ^ PART_SALT[PARTITION_INDEX][63:48]) | 16'h1),
            "seed load: toggle seed");
      check(scan_in == expected_scan_in(ring_state), "phase shifter after seed load");
    end

    // Load priority

    a               = random64();
    seed_load       = 1'b1;
    seed_entry      = random64();
    state_load      = 1'b1;
    ring_state_in   = a;
    toggle_state_in = 16'h5a5a;
    ring_advance    = 1'b1;
    tick();
    check(ring_state == a && toggle_state == 16'h5a5a, "state load wins over seed load");

    ring_clear = 1'b1;
    tick();
    check(ring_state == '0 && toggle_state == 16'h5a5a, "clear wins and leaves the toggle LFSR");
    idle_inputs();

    // Injector positions, every mode
    for (int trial = 0; trial < 24; trial++) begin
      a    = random64();
      bits = 8'($urandom());
      mode = chan_mode_e'(trial % 3);
      step_from(a, 1'b0, mode, bits, r0);
      step_from(a, 1'b1, mode, bits, r1);
      check((r0 ^ r1) == injected_stages(mode, bits), $sformatf("injection, mode %0d", mode));
    end

    // Linearity of one step
    for (int trial = 0; trial < 16; trial++) begin
      a = random64();
      b = random64();
      step_from(a, 1'b0, CHAN_8, 8'h0, ra);
      step_from(b, 1'b0, CHAN_8, 8'h0, rb);
      step_from(a ^ b, 1'b0, CHAN_8, 8'h0, rab);
      check(rab == (ra ^ rb), "ring step is linear");
    end

    // Low-power fill: hold exactly when t[2:0] < w, toggle LFSR steps on every advance
    for (int pass = 0; pass < 3; pass++) begin
      weight = LP_WEIGHT_WIDTH'(pass * 3 + 1);
      idle_inputs();
      seed_load  = 1'b1;
      seed_entry = random64();
      tick();
      toggle_model = toggle_state;
      holds        = 0;
      advances     = 0;
      for (int cycle = 0; cycle < 800; cycle++) begin
        idle_inputs();
        lp_weight    = weight;
        ring_advance = ($urandom_range(0, 3) != 0);
        previous     = ring_state;
        if (ring_advance) begin
          advances++;
          if (toggle_model[2:0] < weight) holds++;
        end
        tick();
        if (ring_advance) begin
          check((ring_state == previous) == (toggle_model[2:0] < weight), "fill hold decision");
          toggle_model = {toggle_model[14:0], 1'b0} ^ (toggle_model[15] ? TOGGLE_POLY_LOW : 16'h0);
        end else begin
          check(ring_state == previous, "ring still without advance");
        end
        check(toggle_state == toggle_model, "toggle LFSR sequence");
        check(ring_state != '0, "ring nonzero in fill");
        check(scan_in == expected_scan_in(ring_state), "phase shifter in fill");
      end
      check(holds * 8 > advances * weight - advances && holds * 8 < advances * weight + advances,
            $sformatf("hold rate %0d of %0d at weight %0d", holds, advances, weight));
    end

    // The fill has no effect on advances that inject
    idle_inputs();
    lp_weight    = 3'd7;
    ring_advance = 1'b1;
    inject       = 1'b1;
    for (int cycle = 0; cycle < 32; cycle++) begin
      previous     = ring_state;
      toggle_model = toggle_state;
      channel      = 8'($urandom());
      tick();
      check(toggle_state == toggle_model, "no toggle step while injecting");
    end
    idle_inputs();
  endtask

  // ==========================================================================
  // Weighted fill against the reference model
  // ==========================================================================
  localparam int unsigned NUM_CODES = 5;
  localparam int unsigned WEIGHT_RUN_CYCLES = 64;
  localparam int unsigned DENSITY_CYCLES = 1500;
  localparam real DENSITY_TOLERANCE = 0.02;

  logic [RING_WIDTH-1:0] ring_model;
  logic [TOGGLE_WIDTH-1:0] fill_model;
  int unsigned ones[NUM_CODES];
  int unsigned samples[NUM_CODES];
  int unsigned biased[NUM_CODES];
  int unsigned weighted_holds;

  function automatic logic [MAX_GROUPS-1:0][WEIGHT_CODE_WIDTH-1:0] model_codes();
    logic [MAX_GROUPS-1:0][WEIGHT_CODE_WIDTH-1:0] codes = '0;
    for (int group = 0; group < NUM_GROUPS; group++) codes[group] = weight_code[group];
    return codes;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] model_scan_in(input logic [RING_WIDTH-1:0] ring,
                                                          input bit weighted);
    wjr_ref_pkg::chain_bits_t bits;
    bits = wjr_ref_pkg::weight_shift(ring, model_codes(), weighted, NUM_CHAINS);
    return bits[NUM_CHAINS-1:0];
  endfunction

  // Codes and enable change one cycle ahead of any advance, as the core keeps them
  task automatic set_weights(input int unsigned rotation, input bit enable);
    idle_inputs();
    for (int group = 0; group < NUM_GROUPS; group++) begin
      weight_code[group] = weight_code_e'((group + rotation) % NUM_CODES);
    end
    weight_on = enable;
    tick();
  endtask

  task automatic weighted_run(input int unsigned run_cycles, input logic [LP_WEIGHT_WIDTH-1:0] lp,
                              input bit count_density);
    logic [RING_WIDTH-1:0] entry;
    logic [NUM_CHAINS-1:0] expected_bits;
    logic [NUM_CHAINS-1:0] plain_bits;
    logic [NUM_CHAINS-1:0] previous_bits;
    logic hold;
    int unsigned code;
    int mismatch;
    int unsigned mismatch_code;

    idle_inputs();
    entry      = random64();
    seed_load  = 1'b1;
    seed_entry = entry;
    tick();
    ring_model = wjr_ref_pkg::ring_seed(entry, PARTITION_INDEX);
    fill_model = wjr_ref_pkg::toggle_seed(entry, PARTITION_INDEX);

    for (int cycle = 0; cycle < run_cycles; cycle++) begin
      idle_inputs();
      lp_weight    = lp;
      ring_advance = ($urandom_range(0, 3) != 0);
      #1;

      expected_bits = model_scan_in(ring_model, weight_on);
      plain_bits    = model_scan_in(ring_model, 1'b0);
      mismatch = -1;
      for (int chain = NUM_CHAINS - 1; chain >= 0; chain--) begin
        if (scan_in[chain] != expected_bits[chain]) mismatch = chain;
      end
      mismatch_code = (mismatch < 0) ? 0 : 32'(weight_code[mismatch/int'(CHAINS_PER_GROUP)]);
      check(mismatch < 0, $sformatf(
            "weighted scan-in of chain %0d, code %0d, enable %0d, hold weight %0d",
            mismatch,
            weight_code[mismatch/CHAINS_PER_GROUP],
            weight_on,
            lp
            ));

      if (weight_on) begin
        for (int chain = 0; chain < NUM_CHAINS; chain++) begin
          code = 32'(weight_code[chain/CHAINS_PER_GROUP]);
          if (expected_bits[chain] != plain_bits[chain]) biased[code]++;
          if (count_density && ring_advance) begin
            samples[code]++;
            ones[code] += expected_bits[chain];
          end
        end
      end

      hold = 1'b0;
      previous_bits = scan_in;
      if (ring_advance) begin
        hold = (lp != '0) && (fill_model[LP_WEIGHT_WIDTH-1:0] < lp);
        if (lp != '0) fill_model = wjr_ref_pkg::toggle_step(fill_model);
        if (!hold) ring_model = wjr_ref_pkg::ring_step(ring_model, 8'h0, 0);
      end
      tick();

      check(ring_state == ring_model, "ring state in a weighted run");
      if (hold) begin
        check(scan_in == previous_bits, "held advance repeats the scan-in bits");
        if (weight_on) weighted_holds++;
      end
    end
  endtask

  task automatic weight_checks();
    logic [RING_WIDTH-1:0] start;
    real density;
    real target;

    for (int code = 0; code < NUM_CODES; code++) begin
      ones[code]    = 0;
      samples[code] = 0;
      biased[code]  = 0;
    end
    weighted_holds = 0;

    // Every code in every group position, enable off and on, fill off and on
    for (int rotation = 0; rotation < NUM_CODES; rotation++) begin
      for (int enable = 0; enable < 2; enable++) begin
        for (int fill = 0; fill < 2; fill++) begin
          set_weights(rotation, enable[0]);
          weighted_run(WEIGHT_RUN_CYCLES, (fill != 0) ? LP_WEIGHT_WIDTH'(6) : '0, 1'b0);
        end
      end
    end

    // Enable dropped between runs takes effect after its settle cycle
    set_weights(1, 1'b1);
    weighted_run(8, '0, 1'b0);
    set_weights(1, 1'b0);
    check(scan_in == model_scan_in(ring_model, 1'b0),
          "plain fill one cycle after the enable drops");

    // One-density of each code
    set_weights(0, 1'b1);
    weighted_run(DENSITY_CYCLES, '0, 1'b1);
    for (int code = 0; code < NUM_CODES; code++) begin
      target  = wjr_ref_pkg::weight_probability(WEIGHT_CODE_WIDTH'(code));
      density = (samples[code] == 0) ? -1.0 : real'(ones[code]) / real'(samples[code]);
      check(
          samples[code] > 10000 && density > target - DENSITY_TOLERANCE
            && density < target + DENSITY_TOLERANCE,
          $sformatf(
          "one-density of code %0d: %0.4f over %0d bits, expected %0.4f",
          code,
          density,
          samples[code],
          target
          ));
      $display("INFO wjr_slice_tb: code %0d density %0.4f over %0d bits (expected %0.4f)", code,
               density, samples[code], target);
      if (code != 0) check(biased[code] > 0, $sformatf("code %0d never changed a bit", code));
    end
    check(biased[0] == 0, "code 0 changed a bit");
    check(weighted_holds > 0, "no held advance in a weighted run");

    // Reset with the enable high, then a state load in the first cycle after it
    set_weights(3, 1'b1);
    rst_n = 1'b0;
    tick();
    tick();
    check(scan_in == '0, "scan-in bits in reset");
    rst_n           = 1'b1;
    start           = random64() | 64'h1;
    state_load      = 1'b1;
    ring_state_in   = start;
    toggle_state_in = 16'h1;
    tick();
    idle_inputs();
    check(scan_in == model_scan_in(start, 1'b1), "weighted scan-in in the first cycle after reset");

    set_weights(0, 1'b0);
  endtask

  // ==========================================================================
  // Compactor, MISR and compare against the references
  // ==========================================================================
  logic [NUM_CHAINS-1:0] scan_out_model;
  logic [63:0] misr_start;
  logic [7:0] misr_words[$];
  logic [63:0] signature_model;
  logic compare_match_model;
  logic [63:0] compare_signature_model;
  logic compare_valid_model;
  logic cmp_valid_model;
  logic [7:0] cmp_diff_model;
  int unsigned cmp_mismatches;

  function automatic logic [7:0] used_bits(input chan_mode_e mode);
    case (mode)
      CHAN_8:  return 8'hFF;
      CHAN_4:  return 8'h0F;
      default: return 8'h03;
    endcase
  endfunction

  task automatic reset_models();
    scan_out_model = '0;
    misr_start = '0;
    misr_words.delete();
    signature_model = '0;
    compare_match_model = 1'b0;
    compare_signature_model = '0;
    compare_valid_model = 1'b0;
    cmp_valid_model = 1'b0;
    cmp_diff_model = '0;
  endtask

  task automatic random_traffic(input int unsigned count, input bit reset_inside);
    logic [NUM_GROUPS-1:0] masked;
    logic [7:0] compact_model;
    logic [7:0] cmp_error;
    for (int cycle = 0; cycle < count; cycle++) begin
      // Registered outputs after the last edge
      check(misr == signature_model, "MISR against polynomial division");
      check(compare_valid == compare_valid_model, "compare valid");
      check(compare_match == compare_match_model, "compare match, held between strobes");
      check(compare_signature == compare_signature_model,
            "compare signature, held between strobes");
      check(cmp_valid == cmp_valid_model, "expected-response compare valid");
      check(cmp_diff == cmp_diff_model, "expected-response difference");

      // New inputs
      idle_inputs();
      chan_mode   = chan_mode_e'($urandom_range(0, 2));
      obs_capture = ($urandom_range(0, 3) != 0);
      for (int word = 0; word < NUM_CHAINS / 32; word++) scan_out[word*32+:32] = $urandom();
      static_mask  = ($urandom_range(0, 3) == 0) ? NUM_GROUPS'(random64()) : '0;
      pattern_mask = ($urandom_range(0, 3) == 0) ? NUM_GROUPS'(random64()) : '0;
      if ($urandom_range(0, 40) == 0) pattern_mask = '1;
      mask_all       = ($urandom_range(0, 15) == 0);
      misr_absorb    = ($urandom_range(0, 7) != 0);
      misr_clear     = ($urandom_range(0, 199) == 0);
      misr_load      = ($urandom_range(0, 149) == 0);
      misr_value     = random64();
      compare_strobe = ($urandom_range(0, 5) == 0);
      case ($urandom_range(
          0, 2
      ))
        0:       expected = signature_model;
        1:       expected = signature_model ^ (64'h1 << $urandom_range(0, 63));
        default: expected = random64();
      endcase
      #1;

      // Combinational outputs with the new masks
      masked        = static_mask | pattern_mask | {NUM_GROUPS{mask_all}};
      compact_model = expected_compact(scan_out_model, masked);
      check(compact == compact_model, "compactor outputs");
      check(fold == expected_fold(compact_model, chan_mode), "folded outputs");

      // Expected bits: the folded model with a random error, and noise above C
      cmp_en = misr_absorb && ($urandom_range(0, 1) == 0);
      cmp_error = ($urandom_range(0, 2) == 0) ? 8'($urandom) : 8'h00;
      cmp_expected = expected_fold(compact_model, chan_mode) ^ cmp_error
          ^ (8'($urandom) & ~used_bits(chan_mode));
      cmp_valid_model = cmp_en;
      cmp_diff_model = cmp_en ? (cmp_error & used_bits(chan_mode)) : 8'h00;
      if (cmp_diff_model != 0) cmp_mismatches++;

      // Model of the coming edge
      compare_valid_model = compare_strobe;
      if (compare_strobe) begin
        compare_match_model     = (signature_model == expected);
        compare_signature_model = signature_model;
      end
      if (misr_clear) begin
        misr_start = '0;
        misr_words.delete();
      end else if (misr_load) begin
        misr_start = misr_value;
        misr_words.delete();
      end else if (misr_absorb) begin
        misr_words.push_back(compact_model);
      end
      signature_model = signature_by_division(misr_start, misr_words);
      if (obs_capture) scan_out_model = scan_out;

      // Reset in mid-traffic, then an access in the first cycle after it
      if (reset_inside && cycle == count / 2) begin
        rst_n = 1'b0;
        tick();
        tick();
        check(misr == '0 && ring_state == '0 && toggle_state == '0 && !compare_valid,
              "state after reset");
        check(!cmp_valid && cmp_diff == '0, "expected-response compare after reset");
        check(compact == '0, "compactor after reset");
        rst_n = 1'b1;
        reset_models();
        continue;
      end
      tick();

      // Bound the division cost
      if (misr_words.size() > 600) begin
        idle_inputs();
        misr_clear = 1'b1;
        tick();
        misr_start = '0;
        misr_words.delete();
        signature_model = '0;
        compare_valid_model = 1'b0;
        cmp_valid_model = 1'b0;
        cmp_diff_model = '0;
      end
    end
  endtask

  // ==========================================================================
  // Expected-response compare over whole unloads
  // ==========================================================================
  // One unload of steps observation steps in mode C. The expected bits come
  // from the compactor and fold model, with an error on the first and the
  // last step only. A cycle without i_cmp_en follows, as in the clear step.
  task automatic compare_unload(input chan_mode_e mode, input int steps);
    logic [NUM_GROUPS-1:0] masked;
    logic [NUM_CHAINS-1:0] captured;
    logic [7:0] fold_model;
    logic [7:0] error;
    logic [7:0] want;
    logic [NUM_GROUPS-1:0] unload_static;
    logic [NUM_GROUPS-1:0] unload_pattern;

    unload_static  = ($urandom_range(0, 1) == 0) ? NUM_GROUPS'(random64()) : '0;
    unload_pattern = ($urandom_range(0, 1) == 0) ? NUM_GROUPS'(random64()) : '0;

    // First advance fills the scan-out register
    idle_inputs();
    chan_mode   = mode;
    obs_capture = 1'b1;
    for (int word = 0; word < NUM_CHAINS / 32; word++) scan_out[word*32+:32] = $urandom();
    captured = scan_out;
    tick();

    for (int step = 0; step < steps; step++) begin
      idle_inputs();
      chan_mode    = mode;
      static_mask  = unload_static;
      pattern_mask = unload_pattern;
      misr_absorb  = 1'b1;
      cmp_en       = 1'b1;
      masked       = static_mask | pattern_mask;
      fold_model   = expected_fold(expected_compact(captured, masked), mode);
      error        = 8'h00;
      if ((step == 0) || (step == steps - 1)) begin
        while ((error & used_bits(mode)) == 0) error = 8'($urandom);
      end
      cmp_expected = fold_model ^ error ^ (8'($urandom) & ~used_bits(mode));
      want         = error & used_bits(mode);
      obs_capture  = 1'b1;
      for (int word = 0; word < NUM_CHAINS / 32; word++) scan_out[word*32+:32] = $urandom();
      captured = scan_out;
      tick();
      check(cmp_valid, $sformatf("compare valid on step %0d, mode %0d", step, mode));
      check(cmp_diff == want, $sformatf(
            "difference %h on step %0d of %0d, mode %0d, want %h", cmp_diff, step, steps, mode,
            want));
      if (want != 0) cmp_mismatches++;
    end

    // No observation step in the clear step, so both registers empty. The
    // scan-out register is left at zero for the traffic that follows.
    idle_inputs();
    chan_mode   = mode;
    obs_capture = 1'b1;
    tick();
    check(!cmp_valid && cmp_diff == '0, $sformatf("compare registers after the unload, mode %0d",
                                                   mode));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_inputs();
    rst_n = 1'b0;
    reset_models();
    repeat (3) tick();
    rst_n = 1'b1;

    decompressor_checks();
    weight_checks();

    cmp_mismatches = 0;
    for (int round = 0; round < 4; round++) begin
      compare_unload(CHAN_2, 3 + round);
      compare_unload(CHAN_4, 16 + round);
      compare_unload(CHAN_8, 40 + round);
    end
    check(cmp_mismatches == 24, "mismatches of the directed unloads");

    idle_inputs();
    misr_clear = 1'b1;
    tick();
    reset_models();
    random_traffic(RANDOM_CYCLES, 1'b1);
    check(cmp_mismatches > 24 + RANDOM_CYCLES / 10, "random compare mismatches");

    if (errors == 0 && checks > 10000) begin
      $display("PASS wjr_slice_tb: %0d chains, %0d checks", NUM_CHAINS, checks);
    end else begin
      $display("FAIL wjr_slice_tb: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
