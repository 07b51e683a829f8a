// ============================================================================
// wjr_tb_predict_pkg.sv : Session prediction on top of the reference model
// ============================================================================

package wjr_tb_predict_pkg;

  import wjr_lbist_pkg::MAX_CHAIN_LEN;
  import wjr_lbist_pkg::NUM_CHAINS;
  import wjr_lbist_pkg::NUM_SEEDS;
  import wjr_tb_pkg::*;
  import wjr_ref_pkg::wjr_ref_slice;
  import wjr_ref_pkg::chain_cells_t;
  import wjr_ref_pkg::beat_queue_t;
  import wjr_ref_pkg::wjr_ref_compare;

  // Loads, captures and observed compactor outputs of one partition, for a
  // good run (0) and a run with a defect (1)
  class wjr_tb_predictor;
    int unsigned             partition;
    int unsigned             num_chains;
    int unsigned             channels;
    int unsigned             warmup;
    int unsigned             chain_len;
    logic             [31:0] static_mask;
    int                      length      [];
    wjr_ref_slice            slice;

    wjr_tb_part_state        run_load    [2 ] [$];
    wjr_tb_part_state        run_capture [2 ] [$];
    logic             [ 7:0] run_steps   [2 ] [$];
    logic             [63:0] run_start   [2 ];
    int unsigned             run_index             = 0;
    int unsigned             x_unloads             = 0;

    function new(int unsigned partition, int unsigned num_chains);
      this.partition  = partition;
      this.num_chains = num_chains;
      length          = new[num_chains];
    endfunction

    // ========================================================================
    // Configuration
    // ========================================================================
    function void take_lengths(wjr_tb_part_state config_state);
      for (int unsigned c = 0; c < num_chains; c++) length[c] = config_state.length[c];
    endfunction

    // session_len is L, the longest chain of the active partitions, when it
    // exceeds chain_len (padding)
    function void configure_stream(int unsigned channels, int unsigned warmup,
                                   int unsigned chain_len, wjr_tb_part_state config_state,
                                   logic [31:0] static_mask, int unsigned session_len = 0);
      this.channels    = channels;
      this.warmup      = warmup;
      this.chain_len   = chain_len;
      this.static_mask = static_mask;
      take_lengths(config_state);
      slice = new(partition, num_chains, channels, warmup, chain_len, length, 0, static_mask,
                  session_len);
    endfunction

    function void configure_lbist(logic [63:0] seeds[16], int unsigned reload_interval,
                                  int unsigned lp_weight, int unsigned chain_len,
                                  wjr_tb_part_state config_state, logic [31:0] static_mask);
      logic [63:0] table_copy[NUM_SEEDS];
      this.channels    = 8;
      this.warmup      = 0;
      this.chain_len   = chain_len;
      this.static_mask = static_mask;
      take_lengths(config_state);
      slice = new(partition, num_chains, 8, 0, chain_len, length, lp_weight, static_mask, 0);
      foreach (table_copy[e]) table_copy[e] = seeds[e];
      slice.lbist_start(table_copy, reload_interval);
    endfunction

    // ========================================================================
    // Runs
    // ========================================================================
    // A run restarts the PRPG from seed entry 0 with a cleared MISR
    function void start_run(bit defect_run);
      run_index = defect_run;
      run_load[run_index].delete();
      run_capture[run_index].delete();
      slice.lbist_start(slice.seeds, slice.reload_interval);
    endfunction

    function void select_run(int unsigned run);
      run_index = run;
    endfunction

    function void record_load(int unsigned pattern, wjr_tb_part_state state);
      run_load[run_index].push_back(state);
    endfunction

    function void record_capture(int unsigned pattern, wjr_tb_part_state state);
      run_capture[run_index].push_back(state);
    endfunction

    function wjr_tb_part_state expected_load(int unsigned pattern);
      return run_load[run_index][pattern];
    endfunction

    function wjr_tb_part_state expected_capture(int unsigned pattern);
      return run_capture[run_index][pattern];
    endfunction

    function wjr_tb_part_state good_capture(int unsigned pattern);
      return run_capture[0][pattern];
    endfunction

    // ========================================================================
    // Loads
    // ========================================================================
    function void take_cells(wjr_tb_part_state state, chain_cells_t cells);
      for (int unsigned c = 0; c < num_chains; c++) begin
        state.value[c]   = cells[c] & length_mask(state.length[c]);
        state.unknown[c] = '0;
      end
    endfunction

    function void load_stream(logic [7:0] stimulus[$], wjr_tb_part_state state,
                              ref chain_bits_t scan_in[$]);
      chain_cells_t cells;
      slice.compress_load(stimulus, scan_in, cells);
      take_cells(state, cells);
    endfunction

    function void load_lbist(wjr_tb_part_state state, ref chain_bits_t scan_in[$]);
      chain_cells_t cells;
      slice.next_pattern(scan_in, cells);
      take_cells(state, cells);
    endfunction

    function void final_pass_lbist(ref chain_bits_t scan_in[$]);
      slice.lbist_final_bits(scan_in);
    endfunction

    // ========================================================================
    // Observation
    // ========================================================================
    function void misr_clear();
      slice.misr.clear();
    endfunction

    // The model keeps the observed compactor outputs of the run for the
    // polynomial division.
    function logic [63:0] signature();
      run_start[run_index] = slice.misr.start_value;
      run_steps[run_index] = slice.misr.steps;
      return slice.misr.value;
    endfunction

    // Unloads one response through the model and returns the number of
    // unknown bits that reach an unmasked compactor input
    function int unsigned observe(wjr_tb_part_state captured, chain_bits_t next_scan_in[$],
                                  logic [31:0] pattern_mask, ref logic [7:0] folded[$],
                                  ref logic [7:0] o8[$]);
      chain_cells_t value;
      chain_cells_t unknown;
      int           x_before = slice.x_count;
      foreach (value[c]) begin
        value[c]   = (c < num_chains) ? captured.value[c] : '0;
        unknown[c] = (c < num_chains) ? captured.unknown[c] : '0;
      end
      slice.unload_observe(value, unknown, next_scan_in, pattern_mask, 1'b0, o8, folded);
      if (slice.x_count != x_before) begin
        x_unloads++;
        if (x_unloads <= ERROR_PRINT_LIMIT) begin
          $display("INFO predictor: partition %0d, first unknown observed at step %0d, chain %0d",
                   partition, slice.x_first_step, slice.x_first_chain);
        end else if (x_unloads == ERROR_PRINT_LIMIT + 1) begin
          $display(
              "INFO predictor: partition %0d, more than %0d unloads with unknown bits, later ones are counted but not printed",
              partition, ERROR_PRINT_LIMIT);
        end
      end
      return slice.x_count - x_before;
    endfunction

    // Dump for misr_div.py with the signature read from the design
    function void write_dump(string file_name, int unsigned run, logic [63:0] observed);
      int file = $fopen(file_name, "w");
      if (file == 0) begin
        $display("ERROR predictor: cannot write %s", file_name);
        return;
      end
      $fdisplay(file, "B partition%0d_run%0d %016h", partition, run, run_start[run]);
      foreach (run_steps[run][i]) $fdisplay(file, "S %02h", run_steps[run][i]);
      $fdisplay(file, "E %016h", observed);
      $fclose(file);
    endfunction

    // ========================================================================
    // Stream packets
    // ========================================================================
    function void words_of(beat_queue_t beats, ref logic [63:0] words[$]);
      words.delete();
      foreach (beats[i]) words.push_back(beats[i].data);
    endfunction

    function void pattern_packet(int unsigned pattern, logic [7:0] stimulus[$], logic [31:0] mask,
                                 bit last, ref logic [63:0] words[$]);
      beat_queue_t beats;
      wjr_ref_pkg::pattern_packet(partition, pattern, last, mask, stimulus, channels, beats);
      words_of(beats, words);
    endfunction

    function void end_packet(int unsigned patterns, ref logic [63:0] words[$]);
      beat_queue_t beats;
      wjr_ref_pkg::end_of_set_packet(patterns, beats);
      words_of(beats, words);
    endfunction

    function void response_packet(int unsigned pattern, logic [7:0] folded[$],
                                  ref logic [63:0] words[$]);
      beat_queue_t beats;
      wjr_ref_pkg::response_packet(partition, pattern, chain_len, channels, folded, beats);
      words_of(beats, words);
    endfunction
  endclass

  // ==========================================================================
  // Stream pattern set of several partitions
  // ==========================================================================
  typedef logic [7:0] cycles_t[$];
  typedef logic [63:0] words_t[$];
  typedef chain_bits_t scan_in_t[$];

  typedef struct {
    int unsigned partition;
    int unsigned pattern;
    int unsigned chain;
    int unsigned position;
  } x_cell_t;

  // Stimulus, masks and every expected load, capture, response packet and
  // signature of one stream session. Cells listed in x_extra are X sources
  // only in the capture of their own pattern.
  class wjr_tb_stream_set;
    int unsigned             num_partitions;
    int unsigned             patterns;
    int unsigned             channels;
    int unsigned             warmup;
    logic             [ 7:0] active;
    int unsigned             session_len;
    int unsigned             chain_len       [];
    logic             [31:0] static_mask     [];
    program_t                capture_program;
    wjr_tb_part_state        config_state    [];
    wjr_tb_predictor         predictor       [];
    x_cell_t                 x_extra         [$ ];

    cycles_t                 stimulus        []   [$];
    logic             [31:0] mask            []   [$];
    wjr_tb_part_state        expected_load   []   [$];
    wjr_tb_part_state        expected_capture[]   [$];
    words_t                  expected_packet []   [$];
    cycles_t                 response        []   [$];
    scan_in_t                load_bits       []   [$];
    logic             [63:0] expected_misr   [];
    int unsigned             unknown_bits;

    function new(int unsigned num_partitions, int unsigned patterns, int unsigned channels,
                 int unsigned warmup, logic [7:0] active);
      this.num_partitions = num_partitions;
      this.patterns       = patterns;
      this.channels       = channels;
      this.warmup         = warmup;
      this.active         = active;
      chain_len           = new[num_partitions];
      static_mask         = new[num_partitions];
      config_state        = new[num_partitions];
      predictor           = new[num_partitions];
      stimulus            = new[num_partitions];
      mask                = new[num_partitions];
      expected_load       = new[num_partitions];
      expected_capture    = new[num_partitions];
      expected_packet     = new[num_partitions];
      response            = new[num_partitions];
      load_bits           = new[num_partitions];
      expected_misr       = new[num_partitions];
      for (int p = 0; p < num_partitions; p++) begin
        chain_len[p]    = MAX_CHAIN_LEN;
        static_mask[p]  = '0;
        config_state[p] = new(NUM_CHAINS);
      end
    endfunction

    function bit is_active(int unsigned p);
      return active[p];
    endfunction

    // Random stimulus and pattern masks. Each group is masked with
    // mask_percent chance, except the groups of keep_clear.
    function void draw(wjr_tb_random generator, int unsigned mask_percent, logic [31:0] keep_clear);
      for (int p = 0; p < num_partitions; p++) begin
        stimulus[p].delete();
        mask[p].delete();
        if (!active[p]) continue;
        for (int k = 0; k < patterns; k++) begin
          cycles_t        cycles;
          logic    [31:0] word = '0;
          for (int t = 0; t < warmup + chain_len[p]; t++) cycles.push_back(8'(generator.next()));
          stimulus[p].push_back(cycles);
          for (int g = 0; g < 32; g++) word[g] = generator.percent(mask_percent);
          mask[p].push_back(word & ~keep_clear);
        end
      end
    endfunction

    function void add_x(int unsigned p, int unsigned k, int unsigned chain, int unsigned position);
      x_extra.push_back('{p, k, chain, position});
    endfunction

    // X sources of window k of partition p
    function void window_x(int unsigned p, int unsigned k, wjr_tb_part_state state);
      for (int unsigned c = 0; c < NUM_CHAINS; c++) state.x_source[c] = config_state[p].x_source[c];
      foreach (x_extra[i]) begin
        if (x_extra[i].partition == p && x_extra[i].pattern == k)
          state.x_source[x_extra[i].chain][x_extra[i].position] = 1'b1;
      end
    endfunction

    function void predict();
      session_len  = 0;
      unknown_bits = 0;
      for (int p = 0; p < num_partitions; p++) begin
        if (active[p] && chain_len[p] > session_len) session_len = chain_len[p];
      end
      for (int p = 0; p < num_partitions; p++) begin
        expected_load[p].delete();
        expected_capture[p].delete();
        expected_packet[p].delete();
        response[p].delete();
        load_bits[p].delete();
        if (!active[p]) continue;
        predict_loads(p);
        predict_unloads(p, config_state[p]);
      end
    endfunction

    // Loads of partition p from its stimulus, which no defect changes
    function void predict_loads(int unsigned p);
      expected_load[p].delete();
      load_bits[p].delete();
      predictor[p] = new(p, NUM_CHAINS);
      predictor[p].configure_stream(channels, warmup, chain_len[p], config_state[p],
                                    static_mask[p], session_len);
      for (int k = 0; k < patterns; k++) begin
        wjr_tb_part_state load_state = new(NUM_CHAINS);
        chain_bits_t      bits                         [$];
        load_state.copy_from(config_state[p]);
        predictor[p].load_stream(stimulus[p][k], load_state, bits);
        load_bits[p].push_back(bits);
        expected_load[p].push_back(load_state);
      end
    endfunction

    // Captures, responses and signature of partition p with the X sources
    // and stuck-at cells of device
    function void predict_unloads(int unsigned p, wjr_tb_part_state device);
      expected_capture[p].delete();
      expected_packet[p].delete();
      response[p].delete();
      for (int k = 0; k < patterns; k++) begin
        wjr_tb_part_state capture_state = new(NUM_CHAINS);
        capture_state.copy_from(expected_load[p][k]);
        for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
          capture_state.stuck_mask[c]  = device.stuck_mask[c];
          capture_state.stuck_value[c] = device.stuck_value[c];
        end
        window_x(p, k, capture_state);
        capture_state.capture(capture_program);
        expected_capture[p].push_back(capture_state);
      end
      predictor[p].misr_clear();
      for (int k = 0; k < patterns; k++) begin
        logic        [ 7:0] folded[$];
        logic        [ 7:0] o8    [$];
        chain_bits_t        next  [$];
        logic        [63:0] words [$];
        if (k == patterns - 1) begin
          for (int j = 0; j < chain_len[p]; j++) next.push_back('0);
        end else begin
          next = load_bits[p][k+1];
        end
        unknown_bits += predictor[p].observe(
            expected_capture[p][k], next, mask[p][k], folded, o8
        );
        predictor[p].response_packet(k, folded, words);
        expected_packet[p].push_back(words);
        response[p].push_back(folded);
      end
      expected_misr[p] = predictor[p].signature();
    endfunction

    // Pattern packet k of partition p, with the last-pattern flag on N-1
    function void packet(int unsigned p, int unsigned k, ref logic [63:0] words[$]);
      predictor[p].pattern_packet(k, stimulus[p][k], mask[p][k], k == patterns - 1, words);
    endfunction

    function void end_packet(int unsigned count, ref logic [63:0] words[$]);
      beat_queue_t beats;
      wjr_ref_pkg::end_of_set_packet(count, beats);
      words.delete();
      foreach (beats[i]) words.push_back(beats[i].data);
    endfunction
  endclass

  // ==========================================================================
  // Compare session
  // ==========================================================================
  // The stimulus and masks of a stream set, with the expected response of a
  // good device in the packets. Stuck-at cells added to config_state are
  // defects of the device: the expected bits come from the same partitions
  // without them, and the loads, captures, signatures and mismatches
  // predicted for the device include them.
  class wjr_tb_compare_set extends wjr_tb_stream_set;
    cycles_t                 expected     [][$];
    wjr_tb_part_state        good_capture [][$];
    logic             [63:0] good_misr    [];
    wjr_ref_compare          compare;

    function new(int unsigned num_partitions, int unsigned patterns, int unsigned channels,
                 int unsigned warmup, logic [7:0] active);
      super.new(num_partitions, patterns, channels, warmup, active);
      expected     = new[num_partitions];
      good_capture = new[num_partitions];
      good_misr    = new[num_partitions];
      compare      = new();
    endfunction

    function bit has_defect(int unsigned p);
      for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
        if (config_state[p].stuck_mask[c] != '0) return 1'b1;
      end
      return 1'b0;
    endfunction

    function wjr_tb_part_state good_state(int unsigned p);
      wjr_tb_part_state good = new(NUM_CHAINS);
      good.copy_from(config_state[p]);
      for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
        good.stuck_mask[c]  = '0;
        good.stuck_value[c] = '0;
      end
      return good;
    endfunction

    // Good device first, then the device with its defects
    function void predict_compare();
      predict();
      for (int p = 0; p < num_partitions; p++) begin
        expected[p].delete();
        good_capture[p].delete();
        if (!active[p]) continue;
        if (has_defect(p)) predict_unloads(p, good_state(p));
        expected[p]     = response[p];
        good_capture[p] = expected_capture[p];
        good_misr[p]    = expected_misr[p];
        if (has_defect(p)) predict_unloads(p, config_state[p]);
      end
      find_mismatches();
    endfunction

    // Partition p again after a change of its masks or stuck-at cells. Its
    // stimulus and chains must be those of the last prediction.
    function void repredict(int unsigned p);
      predict_unloads(p, good_state(p));
      expected[p]     = response[p];
      good_capture[p] = expected_capture[p];
      good_misr[p]    = expected_misr[p];
      if (has_defect(p)) predict_unloads(p, config_state[p]);
      find_mismatches();
    endfunction

    // Device of partition p again after a change of its stuck-at cells
    function void predict_device(int unsigned p);
      predict_unloads(p, config_state[p]);
      find_mismatches();
    endfunction

    function void find_mismatches();
      compare.clear();
      for (int p = 0; p < num_partitions; p++) begin
        if (!active[p]) continue;
        for (int k = 0; k < patterns; k++) compare.response(p, k, response[p][k], expected[p][k],
                                                             channels);
      end
    endfunction

    // Mismatches of partition p, and the least distance between two of
    // them in observation steps, counted across patterns
    function int unsigned partition_mismatches(int unsigned p, output int unsigned spacing);
      int unsigned count = 0;
      longint      previous = -1;
      spacing = '1;
      foreach (compare.records[n]) begin
        longint position;
        if (compare.records[n].partition != p) continue;
        position = longint'(compare.records[n].pattern) * chain_len[p] + compare.records[n].step;
        if (previous >= 0 && position - previous < spacing) spacing = int'(position - previous);
        previous = position;
        count++;
      end
      return count;
    endfunction

    // Packets of the session
    function void compare_packet(int unsigned p, int unsigned k, ref logic [63:0] words[$]);
      beat_queue_t beats;
      cycles_t     unloaded;
      if (k != 0) unloaded = expected[p][k-1];
      wjr_ref_pkg::compare_pattern_packet(p, k, k == patterns - 1, mask[p][k], stimulus[p][k],
                                          unloaded, channels, warmup, session_len, beats);
      words.delete();
      foreach (beats[i]) words.push_back(beats[i].data);
    endfunction

    function void unload_packet(int unsigned p, ref logic [63:0] words[$]);
      beat_queue_t beats;
      wjr_ref_pkg::unload_packet(p, patterns - 1, expected[p][patterns-1], channels, beats);
      words.delete();
      foreach (beats[i]) words.push_back(beats[i].data);
    endfunction

    // Payload beat count of a packet for the session, as the parser checks it
    function int unsigned packet_beats(int unsigned p, int unsigned k, bit unload);
      int unsigned cycles;
      if (unload) cycles = chain_len[p];
      else if (k == 0) cycles = warmup + chain_len[p];
      else cycles = warmup + 2 * chain_len[p];
      return (cycles * channels + 63) / 64;
    endfunction
  endclass

endpackage
