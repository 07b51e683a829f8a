// ============================================================================
// wjr_ref_selftest.sv : Reference-model trace for the Python cross-check
// ============================================================================

module wjr_ref_selftest;

  import wjr_lbist_pkg::*;
  import wjr_ref_pkg::*;

  localparam int CHAINS = 128;

  int    fd;
  int    records;
  int    care_checks;
  int    care_errors;
  string dump_path;
  string pattern_dir;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic void random_lens(ref int lens[], input int chain_len, input int ragged);
    lens = new[CHAINS];
    foreach (lens[c]) lens[c] = (ragged > 1) ? chain_len - (c % ragged) : chain_len;
  endfunction

  function automatic chain_bits_t random_bits();
    chain_bits_t bits;
    for (int w = 0; w < NUM_CHAINS / 32; w++) bits[w*32+:32] = $urandom;
    return bits;
  endfunction

  function automatic void write_bits(input string tag, input chain_bits_t bits);
    $fdisplay(fd, "%s %032h", tag, bits[CHAINS-1:0]);
  endfunction

  function automatic void write_cells(input chain_cells_t cells, input int chain_len);
    for (int c = 0; c < CHAINS; c++) $fdisplay(fd, "X %0d %064h", c, cells[c]);
  endfunction

  function automatic void write_beats(input beat_queue_t beats);
    foreach (beats[i]) $fdisplay(fd, "Q %0d %016h", beats[i].last, beats[i].data);
  endfunction

  // ==========================================================================
  // Compression loads
  // ==========================================================================
  task automatic compression_case(input int channels, input int warmup, input int chain_len,
                                  input int ragged);
    int                 lens   [];
    logic         [7:0] stim   [$ ];
    chain_bits_t        scan_in[$ ];
    chain_cells_t       cells;
    wjr_ref_slice       slice;
    beat_queue_t        beats;

    random_lens(lens, chain_len, ragged);
    slice = new(3, CHAINS, channels, warmup, chain_len, lens);
    repeat (warmup + chain_len) stim.push_back(8'($urandom_range(255)) & 8'((1 << channels) - 1));
    slice.compress_load(stim, scan_in, cells);

    $fdisplay(fd, "COMPRESS %0d %0d %0d %0d", channels, warmup, chain_len, ragged);
    foreach (stim[t]) $fdisplay(fd, "U %02h", stim[t]);
    foreach (scan_in[j]) write_bits("I", scan_in[j]);
    write_cells(cells, chain_len);

    pattern_packet(3, 17, 1'b1, 32'hA5C3_0F01, stim, channels, beats);
    $fdisplay(fd, "PACKET pattern 3 17 1 a5c30f01 %0d", channels);
    write_beats(beats);
    records++;
  endtask

  // ==========================================================================
  // LBIST loads
  // ==========================================================================
  task automatic lbist_case(input int partition, input int lp_weight, input int reload,
                            input int patterns, input int chain_len);
    int                  lens         [];
    logic         [63:0] seeds        [NUM_SEEDS];
    chain_bits_t         scan_in      [$        ];
    chain_cells_t        cells;
    wjr_ref_slice        slice;
    logic         [63:0] ring_state;
    logic         [15:0] toggle_state;

    random_lens(lens, chain_len, 1);
    foreach (seeds[e]) seeds[e] = {$urandom, $urandom};
    slice = new(partition, CHAINS, 8, 0, chain_len, lens, lp_weight);
    slice.lbist_start(seeds, reload);

    $fdisplay(fd, "LBIST %0d %0d %0d %0d %0d", partition, lp_weight, reload, patterns, chain_len);
    foreach (seeds[e]) $fdisplay(fd, "E %016h", seeds[e]);
    for (int k = 0; k < patterns; k++) begin
      slice.start_state(ring_state, toggle_state);
      $fdisplay(fd, "P %0d %016h %04h %0d", k, ring_state, toggle_state, slice.seed_ptr);
      slice.next_pattern(scan_in, cells);
      foreach (scan_in[j]) write_bits("I", scan_in[j]);
    end
    slice.lbist_final_bits(scan_in);
    write_bits("F", scan_in[0]);
    records++;
  endtask

  // ==========================================================================
  // Unload, observation and MISR
  // ==========================================================================
  task automatic observe_case(input int channels, input int chain_len, input int ragged,
                              input int responses, input int session_len);
    int                  lens         [];
    chain_bits_t         next_bits    [$ ];
    chain_cells_t        value;
    chain_cells_t        unknown;
    logic         [ 7:0] o8           [$ ];
    logic         [ 7:0] folded       [$ ];
    logic         [31:0] pattern_mask;
    logic         [31:0] static_mask;
    wjr_ref_slice        slice;
    beat_queue_t         beats;

    random_lens(lens, chain_len, ragged);
    static_mask = 32'h0000_0021;
    slice       = new(5, CHAINS, channels, 4, chain_len, lens, 0, static_mask, session_len);
    $fdisplay(fd, "OBSERVE %0d %0d %0d %0d %016h %0d", channels, chain_len, ragged, responses,
              slice.misr.value, session_len);
    for (int r = 0; r < responses; r++) begin
      bit first = (r == 0);
      foreach (value[c]) begin
        value[c] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        unknown[c] = '0;
      end
      // Unknown cells only in masked groups, except in the first load
      for (int c = 0; c < CHAINS; c++) begin
        if (first || static_mask[c/16] || c / 16 == 2)
          unknown[c] = {
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          };
      end
      // One unknown cell in an unmasked group, which the model must report
      if (r == 2) unknown[6*16+3][1] = 1'b1;
      next_bits.delete();
      repeat (chain_len) next_bits.push_back(random_bits());
      pattern_mask = 32'h0000_0004 | ($urandom_range(1) ? 32'h0000_0100 : 32'h0);
      slice.unload_observe(value, unknown, next_bits, pattern_mask, first, o8, folded);

      $fdisplay(fd, "R %0d %08h", first, pattern_mask);
      for (int c = 0; c < CHAINS; c++) $fdisplay(fd, "X %0d %064h %064h", c, value[c], unknown[c]);
      foreach (next_bits[j]) write_bits("I", next_bits[j]);
      foreach (o8[i]) $fdisplay(fd, "O %02h %02h", o8[i], folded[i]);
      $fdisplay(fd, "M %016h", slice.misr.value);
      if (!first) begin
        response_packet(5, r - 1, chain_len, channels, folded, beats);
        $fdisplay(fd, "PACKET response 5 %0d %0d", r - 1, channels);
        write_beats(beats);
      end
    end
    $fdisplay(fd, "XCOUNT %0d", slice.x_count);
    records++;
  endtask

  // ==========================================================================
  // Encoded pattern set from encode.py against the model's loads
  // ==========================================================================
  task automatic pattern_file_case(input string path);
    int fd_in, partitions, chains, patterns, channels, warmup, code;
    int lens[][];
    fd_in = $fopen(path, "r");
    if (fd_in == 0) $fatal(1, "FAIL wjr_ref_selftest: cannot read %s", path);
    code = $fscanf(fd_in, "%d %d %d %d %d", partitions, chains, patterns, channels, warmup);
    if (code != 5 || chains != CHAINS) $fatal(1, "FAIL wjr_ref_selftest: %s header", path);
    lens = new[partitions];
    foreach (lens[p]) begin
      lens[p] = new[chains];
      foreach (lens[p][c]) void'($fscanf(fd_in, "%d", lens[p][c]));
    end
    for (int n = 0; n < patterns * partitions; n++) begin
      int k, p, cycles, cares, chain_len;
      logic         [7:0] stim   [$];
      chain_bits_t        scan_in[$];
      chain_cells_t       cells;
      wjr_ref_slice       slice;
      code = $fscanf(fd_in, "%d %d %d %d", k, p, cycles, cares);
      if (code != 4) $fatal(1, "FAIL wjr_ref_selftest: %s record %0d", path, n);
      chain_len = 0;
      foreach (lens[p][c]) if (lens[p][c] > chain_len) chain_len = lens[p][c];
      for (int t = 0; t < cycles; t++) begin
        logic [7:0] word;
        void'($fscanf(fd_in, "%h", word));
        stim.push_back(word);
      end
      slice = new(p, chains, channels, warmup, chain_len, lens[p]);
      slice.compress_load(stim, scan_in, cells);
      for (int i = 0; i < cares; i++) begin
        int chain, position, value;
        void'($fscanf(fd_in, "%d %d %d", chain, position, value));
        care_checks++;
        if (cells[chain][position] !== 1'(value)) begin
          care_errors++;
          if (care_errors <= 10)
            $display(
                "ERROR %s pattern %0d partition %0d: chain %0d cell %0d is %0d, cube has %0d",
                path,
                k,
                p,
                chain,
                position,
                cells[chain][position],
                value
            );
        end
      end
    end
    $fclose(fd_in);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    beat_queue_t beats;
    void'($urandom(32'h5eed_0001));
    if (!$value$plusargs("dump=%s", dump_path)) dump_path = "build/model/selftest.trace";
    fd = $fopen(dump_path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", dump_path);
    records = 0;

    compression_case(8, 8, 40, 1);
    compression_case(4, 16, 33, 5);
    compression_case(2, 32, 21, 3);
    compression_case(8, 0, 7, 1);
    compression_case(2, 63, 256, 7);

    lbist_case(0, 0, 0, 3, 24);
    lbist_case(6, 3, 2, 5, 19);
    lbist_case(7, 7, 1, 4, 9);
    lbist_case(2, 1, 3, 7, 40);

    observe_case(8, 24, 1, 4, 24);
    observe_case(4, 30, 6, 3, 37);
    observe_case(2, 17, 4, 3, 17);

    care_checks = 0;
    care_errors = 0;
    if ($value$plusargs("patterns=%s", pattern_dir)) begin
      pattern_file_case({pattern_dir, "/patterns_c8.txt"});
      pattern_file_case({pattern_dir, "/patterns_c4.txt"});
      pattern_file_case({pattern_dir, "/patterns_c2.txt"});
    end

    end_of_set_packet(12345, beats);
    $fdisplay(fd, "PACKET end 12345");
    write_beats(beats);

    $fdisplay(fd, "END %0d", records);
    $fclose(fd);
    $display("model trace: %0d records in %s", records, dump_path);
    if (care_errors != 0 || care_checks == 0)
      $fatal(1, "FAIL wjr_ref_selftest: %0d of %0d care bits missed", care_errors, care_checks);
    $display("PASS wjr_ref_selftest: %0d care bits of the encoded pattern set met by the model",
             care_checks);
    $finish;
  end

endmodule
