// ============================================================================
// wjr_ref_pkg.sv : GF(2) reference model of decompressor, compactor, MISR
// ============================================================================
//
// Types
//   chain_bits_t        one bit per chain (bit c = chain c)
//   chain_cells_t       per chain, bit i = cell i (cell 0 at the scan-out end)
//   ref_beat_t          AXI4-Stream beat, tlast and tdata
//
// Linear maps
//   ring_step(state, channel_bits, channels)   one ring step, channels 0 = none
//   phase_shift(state, chains)                 scan-in bit of every chain
//   toggle_step(state)                         toggle-control LFSR step
//   ring_seed(entry, p), toggle_seed(entry, p)
//   group_keep(mask, chains)                   chains of the unmasked groups
//   compact(value, unknown, keep, x_hit)       o8 and unknown-bit flag
//   fold(o8, channels)                         response bits of one step
//   misr_step(state, o8)
//
// wjr_ref_misr
//   clear(), load(value), step(o8), value, steps, dump(fd, name)
//
// wjr_ref_slice, one per partition
//   new(partition, chains, channels, warmup, chain_len, lens, lp_weight,
//       static_mask, session_len)
//   compress_load(stim, scan_in, cells)       one pattern from W + L_p cycles
//   compress_final_bits(scan_in)              final pass, ring cleared
//   lbist_start(seeds, reload_interval)       entry 0, MISR cleared
//   lbist_restart(k, ring, toggle, misr, seed_ptr)
//   next_pattern(scan_in, cells)              LBIST load of the next pattern
//   lbist_final_bits(scan_in)                 final pass, ring held
//   unload_observe(value, unknown, next_bits, pattern_mask, first_load,
//                  o8, folded)                one response, steps the MISR
//   pattern, seed_ptr, patterns_to_reload(), ring, toggle, misr
//   x_count, x_first_step, x_first_chain      unknown bits that reached o8
//
// Packets
//   pattern_packet(p, k, last, mask, stim, channels, beats)
//   end_of_set_packet(count, beats)
//   response_packet(p, k, chain_len, channels, folded, beats)
//
// Mask table
//   lbist_pattern_mask(entries, k, p)

package wjr_ref_pkg;

  import wjr_lbist_pkg::*;
  import wjr_lbist_tables_pkg::*;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef logic [NUM_CHAINS-1:0] chain_bits_t;
  typedef logic [MAX_CHAIN_LEN-1:0] chain_cells_t[NUM_CHAINS];

  typedef struct packed {
    logic        last;
    logic [63:0] data;
  } ref_beat_t;

  typedef ref_beat_t beat_queue_t[$];

  typedef struct packed {
    logic                     valid;
    logic [PART_WIDTH-1:0]    partition;
    logic [PATTERN_WIDTH-1:0] pattern;
    logic [MAX_GROUPS-1:0]    mask;
  } ref_mask_entry_t;

  // ==========================================================================
  // Linear maps
  // ==========================================================================
  function automatic logic [RING_WIDTH-1:0] ring_step(
      input logic [RING_WIDTH-1:0] state, input logic [7:0] channel_bits, input int channels);
    logic [RING_WIDTH-1:0] next;
    next = {state[RING_WIDTH-2:0], state[RING_WIDTH-1]};
    for (int t = 0; t < RING_NUM_TAPS; t++) begin
      next[RING_TAP_DST[t]] ^= state[RING_TAP_SRC[t]];
    end
    for (int k = 0; k < channels; k++) begin
      next[injector_stage(channels, k)] ^= channel_bits[k];
    end
    return next;
  endfunction

  function automatic int injector_stage(input int channels, input int k);
    case (channels)
      8:       return INJ_STAGES_8[k];
      4:       return INJ_STAGES_4[k];
      2:       return INJ_STAGES_2[k];
      default: $fatal(1, "wjr_ref_pkg: %0d channels", channels);
    endcase
    return 0;
  endfunction

  function automatic int channels_of(input chan_mode_e mode);
    case (mode)
      CHAN_8:  return 8;
      CHAN_4:  return 4;
      CHAN_2:  return 2;
      default: return 0;
    endcase
  endfunction

  function automatic chain_bits_t phase_shift(input logic [RING_WIDTH-1:0] state, input int chains);
    chain_bits_t bits = '0;
    for (int c = 0; c < chains; c++) begin
      bits[c] = state[PS_TAPS[c][0]] ^ state[PS_TAPS[c][1]] ^ state[PS_TAPS[c][2]];
    end
    return bits;
  endfunction

  function automatic logic [TOGGLE_WIDTH-1:0] toggle_step(input logic [TOGGLE_WIDTH-1:0] state);
    return {state[TOGGLE_WIDTH-2:0], 1'b0} ^ (state[TOGGLE_WIDTH-1] ? TOGGLE_POLY_LOW : '0);
  endfunction

  function automatic logic [RING_WIDTH-1:0] ring_seed(input logic [63:0] entry, input int p);
    return (entry ^ PART_SALT[p]) | 64'd1;
  endfunction

  function automatic logic [TOGGLE_WIDTH-1:0] toggle_seed(input logic [63:0] entry, input int p);
    return (entry[63:48] ^ PART_SALT[p][63:48]) | 16'd1;
  endfunction

  function automatic chain_bits_t group_keep(input logic [MAX_GROUPS-1:0] mask, input int chains);
    chain_bits_t keep = '0;
    for (int c = 0; c < chains; c++) begin
      keep[c] = !mask[c/CHAINS_PER_GROUP];
    end
    return keep;
  endfunction

  function automatic logic [7:0] compact(input chain_bits_t value, input chain_bits_t unknown,
                                         input chain_bits_t keep, output logic x_hit);
    logic        [7:0] o8 = '0;
    chain_bits_t       kept = value & keep;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      o8[c%8] ^= kept[c];
    end
    x_hit = |(unknown & keep);
    return o8;
  endfunction

  function automatic logic [7:0] fold(input logic [7:0] o8, input int channels);
    logic [3:0] o4 = o8[3:0] ^ o8[7:4];
    logic [1:0] o2 = o4[1:0] ^ o4[3:2];
    case (channels)
      8:       return o8;
      4:       return {4'd0, o4};
      2:       return {6'd0, o2};
      default: return o8;
    endcase
  endfunction

  function automatic logic [MISR_WIDTH-1:0] misr_step(input logic [MISR_WIDTH-1:0] state,
                                                      input logic [7:0] o8);
    logic [MISR_WIDTH-1:0] next;
    next = {state[MISR_WIDTH-2:0], 1'b0} ^ (state[MISR_WIDTH-1] ? MISR_POLY_LOW : '0);
    for (int j = 0; j < 8; j++) begin
      next[MISR_INJ_STAGES[j]] ^= o8[j];
    end
    return next;
  endfunction

  // ==========================================================================
  // MISR with its observation log
  // ==========================================================================
  class wjr_ref_misr;
    logic [MISR_WIDTH-1:0] value;
    logic [MISR_WIDTH-1:0] start_value;
    logic [           7:0] steps       [$];

    function new();
      clear();
    endfunction

    function void clear();
      load('0);
    endfunction

    function void load(input logic [MISR_WIDTH-1:0] state);
      value       = state;
      start_value = state;
      steps.delete();
    endfunction

    function void step(input logic [7:0] o8);
      value = misr_step(value, o8);
      steps.push_back(o8);
    endfunction

    // Format read by dv/py/misr_div.py; name must be one word
    function void dump(input int fd, input string name);
      $fdisplay(fd, "B %s %016h", name, start_value);
      foreach (steps[i]) $fdisplay(fd, "S %02h", steps[i]);
      $fdisplay(fd, "E %016h", value);
    endfunction
  endclass

  // ==========================================================================
  // Partition slice
  // ==========================================================================
  class wjr_ref_slice;
    int                             partition;
    int                             chains;
    int                             channels;
    int                             warmup;
    int                             chain_len;
    int                             session_len;
    int                             lens            [];
    int                             lp_weight;
    logic        [  MAX_GROUPS-1:0] static_mask;

    logic        [  RING_WIDTH-1:0] ring;
    logic        [TOGGLE_WIDTH-1:0] toggle;
    wjr_ref_misr                    misr;

    // LBIST schedule
    logic        [            63:0] seeds           [NUM_SEEDS];
    int unsigned                    reload_interval;
    int unsigned                    pattern;
    int unsigned                    seed_ptr;
    bit                             prepared;

    // Unknown bits that reached an unmasked compactor input
    int                             x_count;
    int                             x_first_step;
    int                             x_first_chain;

    function new(input int partition, input int chains, input int channels, input int warmup,
                 input int chain_len, input int lens[], input int lp_weight = 0,
                 input logic [MAX_GROUPS-1:0] static_mask = '0, input int session_len = 0);
      if (chains > NUM_CHAINS || chains > PS_ROWS || chains % CHAINS_PER_GROUP != 0)
        $fatal(1, "wjr_ref_slice: %0d chains", chains);
      if (chain_len < 1 || chain_len > MAX_CHAIN_LEN)
        $fatal(1, "wjr_ref_slice: chain length %0d", chain_len);
      if (lens.size() != chains) $fatal(1, "wjr_ref_slice: %0d chain lengths", lens.size());
      foreach (lens[c]) begin
        if (lens[c] < 1 || lens[c] > chain_len)
          $fatal(1, "wjr_ref_slice: chain %0d has length %0d", c, lens[c]);
      end
      this.partition   = partition;
      this.chains      = chains;
      this.channels    = channels;
      this.warmup      = warmup;
      this.chain_len   = chain_len;
      this.session_len = (session_len > chain_len) ? session_len : chain_len;
      this.lens        = lens;
      this.lp_weight   = lp_weight;
      this.static_mask = static_mask;
      this.misr        = new();
      ring             = '0;
      toggle           = '0;
      x_count          = 0;
      x_first_step     = -1;
      x_first_chain    = -1;
    endfunction

    // ------------------------------------------------------------------------
    // Loads
    // ------------------------------------------------------------------------

    // Bit a chain takes on advance i of a load of session_len advances
    function chain_bits_t advance_bits(input chain_bits_t scan_in[$], input int i);
      int j = i - (session_len - chain_len);
      return scan_in[(j<0)?0 : j];
    endfunction

    function void cells_of(input chain_bits_t scan_in[$], output chain_cells_t cells);
      foreach (cells[c]) cells[c] = '0;
      for (int c = 0; c < chains; c++) begin
        for (int x = 0; x < lens[c]; x++) begin
          cells[c][x] = scan_in[x+chain_len-lens[c]][c];
        end
      end
    endfunction

    // Ring cleared, W warm-up cycles, then real load cycles W to W+L_p-1
    function void compress_load(input logic [7:0] stim[$], output chain_bits_t scan_in[$],
                                output chain_cells_t cells);
      if (stim.size() != warmup + chain_len)
        $fatal(
            1,
            "wjr_ref_slice: %0d stimulus cycles for W=%0d L_p=%0d",
            stim.size(),
            warmup,
            chain_len
        );
      scan_in.delete();
      ring = '0;
      for (int t = 0; t < warmup; t++) ring = ring_step(ring, stim[t], channels);
      for (int j = 0; j < chain_len; j++) begin
        scan_in.push_back(phase_shift(ring, chains));
        ring = ring_step(ring, stim[warmup+j], channels);
      end
      cells_of(scan_in, cells);
      ring = '0;
    endfunction

    function void compress_final_bits(output chain_bits_t scan_in[$]);
      scan_in.delete();
      repeat (chain_len) scan_in.push_back('0);
    endfunction

    // ------------------------------------------------------------------------
    // LBIST
    // ------------------------------------------------------------------------
    function void seed_from(input logic [63:0] entry);
      ring   = ring_seed(entry, partition);
      toggle = toggle_seed(entry, partition);
    endfunction

    function void lbist_start(input logic [63:0] seed_table[NUM_SEEDS],
                              input int unsigned reload_interval);
      seeds                = seed_table;
      this.reload_interval = reload_interval;
      pattern              = 0;
      seed_ptr             = 0;
      prepared             = 1'b0;
      seed_from(seeds[0]);
      misr.clear();
    endfunction

    // Restart from a snapshot taken at pattern k: no reload at k
    function void lbist_restart(input int unsigned k, input logic [RING_WIDTH-1:0] ring_state,
                                input logic [TOGGLE_WIDTH-1:0] toggle_state,
                                input logic [MISR_WIDTH-1:0] misr_state,
                                input int unsigned snapshot_seed_ptr);
      pattern  = k;
      seed_ptr = snapshot_seed_ptr;
      ring     = ring_state;
      toggle   = toggle_state;
      prepared = 1'b1;
      misr.load(misr_state);
    endfunction

    // Reload in window k-1 for every nonzero multiple k of R
    function void prepare_pattern();
      if (prepared) return;
      if (reload_interval != 0 && pattern != 0 && pattern % reload_interval == 0) begin
        seed_ptr = (seed_ptr + 1) % NUM_SEEDS;
        seed_from(seeds[seed_ptr]);
      end
      prepared = 1'b1;
    endfunction

    // Patterns from k (after its reload) to the next reload pattern
    function int unsigned patterns_to_reload();
      if (reload_interval == 0) return 0;
      return reload_interval - (pattern % reload_interval);
    endfunction

    // Ring and toggle-control state with which the next load starts
    function void start_state(output logic [RING_WIDTH-1:0] ring_state,
                              output logic [TOGGLE_WIDTH-1:0] toggle_state);
      prepare_pattern();
      ring_state   = ring;
      toggle_state = toggle;
    endfunction

    function void next_pattern(output chain_bits_t scan_in[$], output chain_cells_t cells);
      logic hold;
      prepare_pattern();
      scan_in.delete();
      for (int j = 0; j < chain_len; j++) begin
        scan_in.push_back(phase_shift(ring, chains));
        hold = 1'b0;
        if (lp_weight != 0) begin
          hold   = toggle[2:0] < lp_weight[2:0];
          toggle = toggle_step(toggle);
        end
        if (!hold) ring = ring_step(ring, '0, 0);
      end
      cells_of(scan_in, cells);
      pattern++;
      prepared = 1'b0;
    endfunction

    function void lbist_final_bits(output chain_bits_t scan_in[$]);
      chain_bits_t held = phase_shift(ring, chains);
      scan_in.delete();
      repeat (chain_len) scan_in.push_back(held);
    endfunction

    // ------------------------------------------------------------------------
    // Unload and observation
    // ------------------------------------------------------------------------

    // Bits leaving the chains on observation step i
    function void unload_step(input chain_cells_t value, input chain_cells_t unknown,
                              input chain_bits_t next_bits[$], input int i,
                              output chain_bits_t bits, output chain_bits_t bits_unknown);
      bits         = '0;
      bits_unknown = '0;
      for (int c = 0; c < chains; c++) begin
        if (i < lens[c]) begin
          bits[c]         = value[c][i];
          bits_unknown[c] = unknown[c][i];
        end else begin
          chain_bits_t taken = advance_bits(next_bits, i - lens[c]);
          bits[c] = taken[c];
        end
      end
    endfunction

    // One response: observation steps 0 to L_p-1
    function void unload_observe(input chain_cells_t value, input chain_cells_t unknown,
                                 input chain_bits_t next_bits[$],
                                 input logic [MAX_GROUPS-1:0] pattern_mask, input bit first_load,
                                 output logic [7:0] o8[$], output logic [7:0] folded[$]);
      chain_bits_t keep;
      keep = first_load ? '0 : group_keep(static_mask | pattern_mask, chains);
      o8.delete();
      folded.delete();
      for (int i = 0; i < chain_len; i++) begin
        chain_bits_t       bits;
        chain_bits_t       bits_unknown;
        logic        [7:0] out;
        logic              x_hit;
        unload_step(value, unknown, next_bits, i, bits, bits_unknown);
        out = compact(bits, bits_unknown, keep, x_hit);
        if (x_hit) begin
          if (x_count == 0) begin
            x_first_step  = i;
            x_first_chain = first_unknown(bits_unknown & keep);
          end
          x_count++;
        end
        o8.push_back(out);
        folded.push_back(fold(out, channels));
        if (!first_load) misr.step(out);
      end
    endfunction

    function int first_unknown(input chain_bits_t bits);
      for (int c = 0; c < NUM_CHAINS; c++) if (bits[c]) return c;
      return -1;
    endfunction
  endclass

  // ==========================================================================
  // Packets
  // ==========================================================================
  function automatic int beats_for(input int bits);
    return (bits + 63) / 64;
  endfunction

  function automatic void pack_payload(input logic [7:0] cycles[$], input int channels,
                                       ref beat_queue_t beats);
    int        count = beats_for(cycles.size() * channels);
    int        first = beats.size();
    ref_beat_t blank = '{last: 1'b0, data: '0};
    repeat (count) beats.push_back(blank);
    foreach (cycles[t]) begin
      for (int b = 0; b < channels; b++) begin
        int position = t * channels + b;
        beats[first+position/64].data[position%64] = cycles[t][b];
      end
    end
  endfunction

  function automatic void pattern_packet(input int p, input int unsigned k, input bit last_pattern,
                                         input logic [31:0] mask, input logic [7:0] stim[$],
                                         input int channels, ref beat_queue_t beats);
    logic [63:0] header;
    header        = '0;
    header[3:0]   = PKT_PATTERN;
    header[10:8]  = 3'(p);
    header[27:16] = 12'(beats_for(stim.size() * channels));
    header[28]    = last_pattern;
    header[63:32] = k;
    beats.delete();
    beats.push_back('{last: 1'b0, data: header});
    beats.push_back('{last: 1'b0, data: {32'd0, mask}});
    pack_payload(stim, channels, beats);
    beats[beats.size()-1].last = 1'b1;
  endfunction

  function automatic void end_of_set_packet(input int unsigned count, ref beat_queue_t beats);
    logic [63:0] header;
    header        = '0;
    header[3:0]   = PKT_END;
    header[63:32] = count;
    beats.delete();
    beats.push_back('{last: 1'b0, data: header});
    beats.push_back('{last: 1'b1, data: '0});
  endfunction

  function automatic void response_packet(input int p, input int unsigned k, input int chain_len,
                                          input int channels, input logic [7:0] folded[$],
                                          ref beat_queue_t beats);
    logic [63:0] header;
    if (folded.size() != chain_len)
      $fatal(1, "response_packet: %0d steps for L_p=%0d", folded.size(), chain_len);
    header        = '0;
    header[3:0]   = PKT_RESPONSE;
    header[10:8]  = 3'(p);
    header[27:16] = 12'(beats_for(chain_len * channels));
    header[63:32] = k;
    beats.delete();
    beats.push_back('{last: 1'b0, data: header});
    beats.push_back('{last: 1'b0, data: {44'd0, 4'(channels), 16'(chain_len)}});
    pack_payload(folded, channels, beats);
    beats[beats.size()-1].last = 1'b1;
  endfunction

  // ==========================================================================
  // Mask table
  // ==========================================================================

  // Valid entries from entry 0; the first invalid entry ends the table
  function automatic logic [MAX_GROUPS-1:0] lbist_pattern_mask(
      input ref_mask_entry_t entries[NUM_MASK_ENTRIES], input int unsigned k, input int p);
    for (int e = 0; e < NUM_MASK_ENTRIES; e++) begin
      if (!entries[e].valid) break;
      if (entries[e].pattern == k && entries[e].partition == p) return entries[e].mask;
    end
    return '0;
  endfunction

endpackage
