// ============================================================================
// wjr_ref_selftest.sv : Reference-model trace for the Python cross-check
// ============================================================================

// Capture of the self-test partitions. Every cell takes
// own ^ (next cell & partner cell) ^ ~(neighbour cell), with partner and
// neighbour chains 1 and 5 further on inside the group of 16, one stuck-at
// cell and X sources. dv/py/check_model.py computes the same function.
class wjr_ref_selftest_capture extends wjr_ref_pkg::wjr_ref_capture;
  int                                      chains;
  int                                      lens         [wjr_lbist_pkg::NUM_PARTITIONS][];
  int                                      defect_part;
  int                                      defect_chain;
  int                                      defect_cell;
  logic                                    defect_level;
  logic [wjr_lbist_pkg::MAX_CHAIN_LEN-1:0] x_source     [wjr_lbist_pkg::NUM_PARTITIONS][];

  function new(int chains);
    this.chains = chains;
    defect_part = -1;
  endfunction

  function logic [wjr_lbist_pkg::MAX_CHAIN_LEN-1:0] length_mask(int length);
    logic [wjr_lbist_pkg::MAX_CHAIN_LEN-1:0] ones = '1;
    return ones >> (wjr_lbist_pkg::MAX_CHAIN_LEN - length);
  endfunction

  virtual function void capture(
      input int p, input int unsigned k, input wjr_ref_pkg::chain_cells_t load,
      output wjr_ref_pkg::chain_cells_t value, output wjr_ref_pkg::chain_cells_t unknown);
    foreach (value[c]) begin
      value[c]   = '0;
      unknown[c] = '0;
    end
    for (int c = 0; c < chains; c++) begin
      int base = c - c % 16;
      int partner = base + (c % 16 + 1) % 16;
      int neighbour = base + (c % 16 + 5) % 16;
      value[c] = (load[c] ^ ((load[c] >> 1) & load[partner]) ^ ~load[neighbour]) &
          length_mask(lens[p][c]);
      if (p == defect_part && c == defect_chain) value[c][defect_cell] = defect_level;
      if (x_source[p].size() != 0) unknown[c] = x_source[p][c];
    end
  endfunction
endclass

module wjr_ref_selftest;

  import wjr_lbist_pkg::*;
  import wjr_ref_pkg::*;

  localparam int CHAINS = 128;
  localparam int ERROR_PRINT_LIMIT = 100;

  int    fd;
  int    records;
  int    care_checks;
  int    care_errors;
  int    session_errors;
  string dump_path;
  string pattern_dir;
  int    error_lines = 0;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // The callers keep their own error counts, so this counts lines only
  function automatic void report(input string message);
    error_lines++;
    if (error_lines <= ERROR_PRINT_LIMIT) begin
      $display("ERROR %s", message);
    end else if (error_lines == ERROR_PRINT_LIMIT + 1) begin
      $display("ERROR more than %0d errors, later ones are counted but not printed",
               ERROR_PRINT_LIMIT);
    end
  endfunction

  function automatic void random_lens(ref int lens[], input int chain_len, input int ragged);
    lens = new[CHAINS];
    foreach (lens[c]) lens[c] = (ragged > 1) ? chain_len - (c % ragged) : chain_len;
  endfunction

  function automatic chain_bits_t random_bits();
    chain_bits_t bits;
    for (int w = 0; w < NUM_CHAINS / 32; w++) bits[w*32+:32] = $urandom;
    return bits;
  endfunction

  // Every code in the first five groups, the rest drawn
  function automatic weight_codes_t random_codes();
    weight_codes_t codes = '0;
    for (int g = 0; g < CHAINS / CHAINS_PER_GROUP; g++) begin
      codes[g] = (g < 5) ? WEIGHT_CODE_WIDTH'(g) : WEIGHT_CODE_WIDTH'($urandom_range(4));
    end
    return codes;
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
                            input int patterns, input int chain_len,
                            input logic [NUM_SEEDS-1:0] weight_enable = '0);
    int                   lens         [];
    logic          [63:0] seeds        [NUM_SEEDS];
    chain_bits_t          scan_in      [$        ];
    chain_cells_t         cells;
    wjr_ref_slice         slice;
    logic          [63:0] ring_state;
    logic          [15:0] toggle_state;
    weight_codes_t        codes;

    random_lens(lens, chain_len, 1);
    foreach (seeds[e]) seeds[e] = {$urandom, $urandom};
    codes = random_codes();
    slice = new(partition, CHAINS, 8, 0, chain_len, lens, lp_weight);
    slice.set_weights(codes, weight_enable);
    slice.lbist_start(seeds, reload);

    $fdisplay(fd, "LBIST %0d %0d %0d %0d %0d %04h %024h", partition, lp_weight, reload, patterns,
              chain_len, weight_enable, codes);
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

  // Without the enable every code must leave the phase-shifter bits
  function automatic int unweighted_mismatches();
    int errors = 0;
    repeat (200) begin
      logic          [RING_WIDTH-1:0] state = {$urandom, $urandom};
      weight_codes_t                  codes = random_codes();
      if (weight_shift(state, codes, 1'b0, CHAINS) != phase_shift(state, CHAINS)) errors++;
    end
    if (errors != 0) report($sformatf("weight_shift without enable differs in %0d states", errors));
    return errors;
  endfunction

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
      pattern_mask = 32'h0000_0004 | (($urandom_range(1) != 0) ? 32'h0000_0100 : 32'h0);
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
          report($sformatf(
                 "%s pattern %0d partition %0d: chain %0d cell %0d is %0d, cube has %0d",
                 path,
                 k,
                 p,
                 chain,
                 position,
                 cells[chain][position],
                 value
                 ));
        end
      end
    end
    $fclose(fd_in);
  endtask

  // ==========================================================================
  // LBIST sessions of several partitions
  // ==========================================================================
  localparam int SESSION_PARTITIONS = 3;
  localparam int SESSION_PATTERNS = 23;

  int session_parts  [SESSION_PARTITIONS] = '{1, 4, 6};
  int session_lengths[SESSION_PARTITIONS] = '{20, 13, 24};

  function automatic wjr_ref_lbist session_model(input wjr_ref_selftest_capture capture_fn);
    wjr_ref_lbist model = new(CHAINS);
    model.patterns          = SESSION_PATTERNS;
    model.reload_interval   = 6;
    model.snapshot_interval = 4;
    model.lp_weight         = 3;
    model.keep_states       = 1'b1;
    model.weight_enable     = 16'h9696;
    foreach (model.seeds[e]) model.seeds[e] = {$urandom, $urandom};
    foreach (session_parts[n]) begin
      int p = session_parts[n];
      int lens                 [];
      random_lens(lens, session_lengths[n], n + 2);
      model.active[p] = 1'b1;
      model.set_lengths(p, lens);
      model.weight_codes[p]  = random_codes();
      capture_fn.lens[p]     = lens;
      capture_fn.x_source[p] = new[CHAINS];
      foreach (capture_fn.x_source[p][c]) capture_fn.x_source[p][c] = '0;
      // X sources in a statically masked group only
      model.static_mask[p]                  = 32'h1 << (n + 1);
      capture_fn.x_source[p][16*(n+1)+3][2] = 1'b1;
    end
    // Mask entries: one at a reload with a snapshot (12), one right after a
    // snapshot (9), two on one pattern
    model.mask_table[0] = '{1'b1, 3'd4, 32'd2, 32'h0000_0100};
    model.mask_table[1] = '{1'b1, 3'd1, 32'd9, 32'h0000_0040};
    model.mask_table[2] = '{1'b1, 3'd6, 32'd12, 32'h0000_0001};
    model.mask_table[3] = '{1'b1, 3'd4, 32'd12, 32'h0000_0080};
    model.mask_table[4] = '{1'b1, 3'd1, 32'd13, 32'h0000_0020};
    return model;
  endfunction

  function automatic void write_session(input wjr_ref_lbist model, input string tag,
                                        input int restart_from, input wjr_ref_selftest_capture cap);
    $fdisplay(fd, "SESSION %s %0d %0d %0d %0d %0d %02h %0d", tag, CHAINS, model.patterns,
              model.reload_interval, model.snapshot_interval, model.lp_weight, model.active,
              restart_from);
    foreach (model.seeds[e]) $fdisplay(fd, "E %016h", model.seeds[e]);
    $fdisplay(fd, "WE %04h", model.weight_enable);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      string line;
      if (!model.active[p]) continue;
      line = $sformatf("L %0d %08h", p, model.static_mask[p]);
      foreach (model.lens[p][c]) line = {line, $sformatf(" %0d", model.lens[p][c])};
      $fdisplay(fd, "%s", line);
      $fdisplay(fd, "WC %0d %024h", p, model.weight_codes[p]);
      for (int c = 0; c < CHAINS; c++) begin
        if (cap.x_source[p][c] != '0) $fdisplay(fd, "XS %0d %0d %064h", p, c, cap.x_source[p][c]);
      end
      $fdisplay(fd, "G %0d %016h", p, model.golden[p]);
    end
    if (cap.defect_part >= 0)
      $fdisplay(
          fd,
          "D %0d %0d %0d %0d",
          cap.defect_part,
          cap.defect_chain,
          cap.defect_cell,
          cap.defect_level
      );
    foreach (model.mask_table[e])
    $fdisplay(
        fd,
        "MT %0d %0d %0d %08h",
        model.mask_table[e].valid,
        model.mask_table[e].partition,
        model.mask_table[e].pattern,
        model.mask_table[e].mask
    );
    foreach (model.checkpoints[e])
    $fdisplay(
        fd,
        "CP %0d %0d %0d %0d %016h",
        model.checkpoints[e].valid,
        model.checkpoints[e].partition,
        model.checkpoints[e].pattern,
        model.checkpoints[e].step,
        model.checkpoints[e].expected
    );
    foreach (model.snapshots[n]) begin
      wjr_ref_snapshot snapshot = model.snapshots[n];
      $fdisplay(fd, "N %0d %0d %0d %0d", snapshot.pattern, snapshot.seed_ptr, snapshot.mask_ptr,
                snapshot.to_reload);
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (!model.active[p]) continue;
        $fdisplay(fd, "NP %0d %016h %04h %016h %0d %0d", p, snapshot.ring[p], snapshot.toggle[p],
                  snapshot.misr[p], snapshot.check_done[p], snapshot.check_ptr[p]);
      end
    end
    foreach (model.fails[n])
    $fdisplay(
        fd,
        "F %0d %0d %0d %0d %016h",
        model.fails[n].partition,
        model.fails[n].kind,
        model.fails[n].pattern,
        model.fails[n].step,
        model.fails[n].signature
    );
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (model.active[p])
        $fdisplay(
            fd,
            "Z %0d %016h %0d %0d",
            p,
            model.signature[p],
            model.passed[p],
            model.response_misr[p].size()
        );
    end
    $fdisplay(fd, "ENDSESSION %0d", model.x_count);
    records++;
  endfunction

  // Restart from every snapshot must give the later snapshots, fail records
  // and signatures of the uninterrupted run
  function automatic int restart_mismatches(input wjr_ref_lbist full,
                                            input wjr_ref_selftest_capture cap);
    int errors = 0;
    foreach (full.snapshots[n]) begin
      wjr_ref_lbist again = full.clone();
      again.restart(full.snapshots[n], cap);
      foreach (again.snapshots[m]) begin
        string text = again.snapshots[m].differs(full.snapshots[n+m], again.active, 1'b1);
        if (text != "") begin
          errors++;
          report($sformatf("restart from snapshot %0d: snapshot %0d differs: %s", n, n + m, text));
        end
      end
      if (again.snapshots.size() != full.snapshots.size() - n) errors++;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (again.active[p] && again.signature[p] != full.signature[p]) begin
          errors++;
          report($sformatf("restart from snapshot %0d: partition %0d signature differs", n, p));
        end
      end
      foreach (again.fails[f]) begin
        int position = f + full.fails.size() - again.fails.size();
        if (position < 0 || again.fails[f] != full.fails[position]) begin
          errors++;
          report($sformatf("restart from snapshot %0d: fail record %0d differs", n, f));
        end
      end
      if (n == 2) write_session(again, "restart", full.snapshots[n].pattern, cap);
    end
    return errors;
  endfunction

  task automatic session_case(output int errors);
    wjr_ref_selftest_capture cap = new(CHAINS);
    wjr_ref_lbist            good;
    wjr_ref_lbist            bad;
    int                      next_entry = 0;
    errors = 0;

    good   = session_model(cap);
    good.run(cap);

    // Goldens and checkpoints from the good run, two of them on one step
    foreach (session_parts[n]) good.golden[session_parts[n]] = good.signature[session_parts[n]];
    for (int k = 3; k < SESSION_PATTERNS && next_entry < 12; k += 4) begin
      foreach (session_parts[n]) begin
        int p = session_parts[n];
        int step = (n == 1) ? 5 : k % (session_lengths[n] - 1);
        if (n == 2) step = 5;
        if (next_entry < NUM_CHECKPOINTS && step < good.chain_len[p]) begin
          good.checkpoints[next_entry] = '{1'b1, 3'(p), k, 8'(step), 64'h0};
          next_entry++;
        end
      end
    end
    // An entry whose step is L_p or more is never compared, and the first
    // invalid entry ends the table, so neither of the last two entries of
    // the table may write a record
    good.checkpoints[next_entry] = '{
        1'b1,
        3'(session_parts[0]),
        22,
        8'(session_lengths[0] + 3),
        64'h0
    };
    good.checkpoints[next_entry+2] = '{1'b1, 3'(session_parts[1]), 22, 8'(2), 64'h0};
    good.run(cap);
    foreach (good.checkpoints[e]) begin
      int p = good.checkpoints[e].partition;
      if (!good.checkpoints[e].valid) break;
      if (good.checkpoints[e].step < good.chain_len[p])
        good.checkpoints[e].expected = good.misr_after_step(
            p, good.checkpoints[e].pattern, good.checkpoints[e].step
        );
    end
    good.run(cap);
    if (good.fails.size() != 0 || good.passed != good.active || good.x_count != 0) begin
      errors++;
      report($sformatf(
             "good session: %0d fail records, passed %02h, %0d unknown bits",
             good.fails.size(),
             good.passed,
             good.x_count
             ));
    end
    write_session(good, "good", -1, cap);
    errors += restart_mismatches(good, cap);

    // Stuck-at cell in partition 4
    cap.defect_part  = 4;
    cap.defect_chain = 57;
    cap.defect_cell  = 3;
    cap.defect_level = 1'b1;
    bad              = session_model(cap);
    bad.seeds        = good.seeds;
    bad.weight_codes = good.weight_codes;
    bad.golden       = good.golden;
    bad.checkpoints  = good.checkpoints;
    bad.run(cap);
    if (bad.passed != (good.active & ~(8'h1 << 4)) || bad.fails.size() < 2) begin
      errors++;
      report($sformatf(
             "defect session: passed %02h with %0d fail records", bad.passed, bad.fails.size()));
    end
    write_session(bad, "defect", -1, cap);
    errors += restart_mismatches(bad, cap);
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
    lbist_case(4, 0, 2, 9, 21, 16'hA5A5);
    lbist_case(3, 5, 3, 8, 17, 16'h0006);
    lbist_case(1, 0, 0, 2, 12, 16'h0001);

    observe_case(8, 24, 1, 4, 24);
    observe_case(4, 30, 6, 3, 37);
    observe_case(2, 17, 4, 3, 17);

    session_case(session_errors);
    session_errors += unweighted_mismatches();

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
    if (session_errors != 0)
      $fatal(1, "FAIL wjr_ref_selftest: %0d restart or session errors", session_errors);
    if (care_errors != 0 || care_checks == 0)
      $fatal(1, "FAIL wjr_ref_selftest: %0d of %0d care bits missed", care_errors, care_checks);
    $display("PASS wjr_ref_selftest: %0d care bits of the encoded pattern set met by the model",
             care_checks);
    $finish;
  end

endmodule
