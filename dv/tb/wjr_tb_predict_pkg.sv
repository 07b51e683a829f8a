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

    function void configure_stream(int unsigned channels, int unsigned warmup,
                                   int unsigned chain_len, wjr_tb_part_state config_state,
                                   logic [31:0] static_mask);
      this.channels    = channels;
      this.warmup      = warmup;
      this.chain_len   = chain_len;
      this.static_mask = static_mask;
      take_lengths(config_state);
      slice = new(partition, num_chains, channels, warmup, chain_len, length, 0, static_mask, 0);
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
        $display("INFO predictor: partition %0d, first unknown observed at step %0d, chain %0d",
                 partition, slice.x_first_step, slice.x_first_chain);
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

endpackage
