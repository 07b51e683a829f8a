// ============================================================================
// wjr_ref_pkg.sv : GF(2) reference model of decompressor, compactor, MISR
// ============================================================================

package wjr_ref_pkg;

  import wjr_lbist_pkg::*;
  import wjr_lbist_tables_pkg::*;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef logic [NUM_CHAINS-1:0] chain_bits_t;
  typedef logic [MAX_CHAIN_LEN-1:0] chain_cells_t[NUM_CHAINS];
  typedef logic [MAX_GROUPS-1:0][WEIGHT_CODE_WIDTH-1:0] weight_codes_t;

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

  // Scan-in bits of one advance under weighted fill
  function automatic chain_bits_t weight_shift(
      input logic [RING_WIDTH-1:0] state, input logic [MAX_GROUPS-1:0][WEIGHT_CODE_WIDTH-1:0] codes,
      input bit weighted, input int chains);
    chain_bits_t bits = phase_shift(state, chains);
    if (!weighted) return bits;
    for (int x = 0; x < chains; x++) begin
      logic a = bits[x];
      logic b = state[WEIGHT_B_TAPS[x][0]] ^ state[WEIGHT_B_TAPS[x][1]] ^ state[WEIGHT_B_TAPS[x][2]];
      logic c = state[WEIGHT_C_TAPS[x][0]] ^ state[WEIGHT_C_TAPS[x][1]] ^ state[WEIGHT_C_TAPS[x][2]];
      case (codes[x/CHAINS_PER_GROUP])
        WEIGHT_HALF: bits[x] = a;
        WEIGHT_QUARTER: bits[x] = a & b;
        WEIGHT_THREE_QUARTER: bits[x] = a | b;
        WEIGHT_EIGHTH: bits[x] = a & b & c;
        WEIGHT_SEVEN_EIGHTH: bits[x] = a | b | c;
        default:
        $fatal(
            1,
            "weight_shift: reserved code %0d in group %0d",
            codes[x/CHAINS_PER_GROUP],
            x / CHAINS_PER_GROUP
        );
      endcase
    end
    return bits;
  endfunction

  // Probability of a one under each code, zero for a reserved code
  function automatic real weight_probability(input logic [WEIGHT_CODE_WIDTH-1:0] code);
    case (code)
      WEIGHT_HALF:          return 0.5;
      WEIGHT_QUARTER:       return 0.25;
      WEIGHT_THREE_QUARTER: return 0.75;
      WEIGHT_EIGHTH:        return 0.125;
      WEIGHT_SEVEN_EIGHTH:  return 0.875;
      default:              return 0.0;
    endcase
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
    int                               partition;
    int                               chains;
    int                               channels;
    int                               warmup;
    int                               chain_len;
    int                               session_len;
    int                               lens            [];
    int                               lp_weight;
    logic          [  MAX_GROUPS-1:0] static_mask;

    logic          [  RING_WIDTH-1:0] ring;
    logic          [TOGGLE_WIDTH-1:0] toggle;
    wjr_ref_misr                      misr;

    // LBIST schedule
    logic          [            63:0] seeds           [NUM_SEEDS];
    logic          [   NUM_SEEDS-1:0] weight_enable;
    weight_codes_t                    weight_codes;
    int unsigned                      reload_interval;
    int unsigned                      pattern;
    int unsigned                      seed_ptr;
    bit                               prepared;

    // Unknown bits that reached an unmasked compactor input
    int                               x_count;
    int                               x_first_step;
    int                               x_first_chain;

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
      weight_enable    = '0;
      weight_codes     = '0;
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

    // Codes of this partition's groups and the enable bit of every seed entry
    function void set_weights(input weight_codes_t codes, input logic [NUM_SEEDS-1:0] enable);
      weight_codes  = codes;
      weight_enable = enable;
    endfunction

    // The entry that last seeded the ring decides, so the enable follows
    // reloads and restarts with the seed pointer
    function bit weighted();
      return weight_enable[seed_ptr];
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
        scan_in.push_back(weight_shift(ring, weight_codes, weighted(), chains));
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

    // The final pass keeps the weighting of the last pattern, because no
    // reload moves the seed pointer before it
    function void lbist_final_bits(output chain_bits_t scan_in[$]);
      chain_bits_t held = weight_shift(ring, weight_codes, weighted(), chains);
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
  // Expected-response compare
  // ==========================================================================
  localparam int unsigned FAIL_KIND_COMPARE = 3;
  localparam int unsigned COMPARE_COUNT_MAX = 32'hFFFF_FFFF;

  // Payload cycles of a compare pattern packet in the order the partition
  // consumes them. An empty expected queue gives the packet of pattern 0.
  function automatic void compare_payload(input logic [7:0] stim[$], input logic [7:0] expected[$],
                                          input int warmup, input int session_len,
                                          input int chain_len, ref logic [7:0] cycles[$]);
    int pad = session_len - chain_len;
    if (stim.size() != warmup + chain_len)
      $fatal(1, "compare_payload: %0d stimulus cycles for W=%0d L_p=%0d", stim.size(), warmup,
             chain_len);
    if (expected.size() != 0 && expected.size() != chain_len)
      $fatal(1, "compare_payload: %0d expected cycles for L_p=%0d", expected.size(), chain_len);
    if (pad < 0) $fatal(1, "compare_payload: L=%0d below L_p=%0d", session_len, chain_len);
    cycles.delete();
    for (int t = 0; t < warmup; t++) cycles.push_back(stim[t]);
    for (int i = 0; i < session_len; i++) begin
      if (expected.size() != 0 && i < chain_len) cycles.push_back(expected[i]);
      if (i >= pad) cycles.push_back(stim[warmup+i-pad]);
    end
  endfunction

  function automatic void compare_pattern_packet(input int p, input int unsigned k,
                                                 input bit last_pattern, input logic [31:0] mask,
                                                 input logic [7:0] stim[$],
                                                 input logic [7:0] expected[$], input int channels,
                                                 input int warmup, input int session_len,
                                                 ref beat_queue_t beats);
    logic [7:0] cycles[$];
    compare_payload(stim, expected, warmup, session_len, stim.size() - warmup, cycles);
    pattern_packet(p, k, last_pattern, mask, cycles, channels, beats);
  endfunction

  // Expected response of the last pattern for the final pass
  function automatic void unload_packet(input int p, input int unsigned last_pattern,
                                        input logic [7:0] expected[$], input int channels,
                                        ref beat_queue_t beats);
    logic [63:0] header;
    header        = '0;
    header[3:0]   = PKT_UNLOAD;
    header[10:8]  = 3'(p);
    header[27:16] = 12'(beats_for(expected.size() * channels));
    header[63:32] = last_pattern;
    beats.delete();
    beats.push_back('{last: 1'b0, data: header});
    beats.push_back('{last: 1'b0, data: '0});
    pack_payload(expected, channels, beats);
    beats[beats.size()-1].last = 1'b1;
  endfunction

  typedef struct packed {
    logic [PART_WIDTH-1:0]    partition;
    logic [PATTERN_WIDTH-1:0] pattern;
    logic [7:0]               step;
    logic [7:0]               diff;
  } ref_compare_record_t;

  // Mismatches of a compare session: every compare record in log order,
  // and the first mismatch and saturating count of each partition
  class wjr_ref_compare;
    ref_compare_record_t                          records      [$];
    longint unsigned                              record_key   [$];
    bit                  [    NUM_PARTITIONS-1:0] found;
    logic                [     PATTERN_WIDTH-1:0] first_pattern[NUM_PARTITIONS];
    logic                [                   7:0] first_step   [NUM_PARTITIONS];
    logic                [                  31:0] count        [NUM_PARTITIONS];

    function new();
      clear();
    endfunction

    function void clear();
      records.delete();
      record_key.delete();
      found = '0;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        first_pattern[p] = '0;
        first_step[p]    = '0;
        count[p]         = '0;
      end
    endfunction

    // Observation step i of the response of pattern k. Records of one step
    // are compared in one shift cycle in every partition, so the log holds
    // them by pattern, step and partition.
    function void step(input int p, input int unsigned k, input int unsigned i,
                       input logic [7:0] observed, input logic [7:0] expected, input int channels);
      logic                [7:0] diff = (observed ^ expected) & 8'((1 << channels) - 1);
      ref_compare_record_t       record;
      longint unsigned           key = (longint'(k) * 256 + i) * NUM_PARTITIONS + p;
      int unsigned               position = records.size();
      if (diff == '0) return;
      if (!found[p]) begin
        found[p]         = 1'b1;
        first_pattern[p] = k;
        first_step[p]    = 8'(i);
      end
      if (count[p] != COMPARE_COUNT_MAX) count[p]++;
      record.partition = PART_WIDTH'(p);
      record.pattern   = k;
      record.step      = 8'(i);
      record.diff      = diff;
      while (position > 0 && record_key[position-1] > key) position--;
      records.insert(position, record);
      record_key.insert(position, key);
    endfunction

    function void response(input int p, input int unsigned k, input logic [7:0] observed[$],
                           input logic [7:0] expected[$], input int channels);
      if (observed.size() != expected.size())
        $fatal(1, "wjr_ref_compare: %0d observed and %0d expected steps", observed.size(),
               expected.size());
      foreach (observed[i]) step(p, k, i, observed[i], expected[i], channels);
    endfunction

    // Index of the record of partition p, pattern k and step i, -1 if the
    // step matched
    function int find(input int p, input int unsigned k, input int unsigned i);
      longint unsigned key = (longint'(k) * 256 + i) * NUM_PARTITIONS + p;
      foreach (record_key[n]) if (record_key[n] == key) return n;
      return -1;
    endfunction

    function int unsigned mismatches();
      return records.size();
    endfunction
  endclass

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

  // ==========================================================================
  // LBIST run
  // ==========================================================================
  typedef struct packed {
    logic                     valid;
    logic [PART_WIDTH-1:0]    partition;
    logic [PATTERN_WIDTH-1:0] pattern;
    logic [7:0]               step;
    logic [MISR_WIDTH-1:0]    expected;
  } ref_checkpoint_t;

  localparam int unsigned FAIL_KIND_CHECKPOINT = 1;
  localparam int unsigned FAIL_KIND_GOLDEN = 2;
  localparam int unsigned FAIL_LOG_DEPTH = 64;
  localparam int unsigned SNAPSHOT_DEPTH = 32;

  typedef struct packed {
    logic [PART_WIDTH-1:0]    partition;
    logic [1:0]               kind;
    logic [PATTERN_WIDTH-1:0] pattern;
    logic [7:0]               step;
    logic [MISR_WIDTH-1:0]    signature;
  } ref_fail_record_t;

  // Per-partition and global state of one snapshot
  class wjr_ref_snapshot;
    int unsigned                    pattern;
    int unsigned                    seed_ptr;
    int unsigned                    mask_ptr;
    int unsigned                    to_reload;
    int unsigned                    check_ptr [NUM_PARTITIONS];
    bit                             check_done[NUM_PARTITIONS];
    logic        [  RING_WIDTH-1:0] ring      [NUM_PARTITIONS];
    logic        [TOGGLE_WIDTH-1:0] toggle    [NUM_PARTITIONS];
    logic        [  MISR_WIDTH-1:0] misr      [NUM_PARTITIONS];

    function new();
      pattern   = 0;
      seed_ptr  = 0;
      mask_ptr  = 0;
      to_reload = 0;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        check_ptr[p]  = 0;
        check_done[p] = 1'b0;
        ring[p]       = '0;
        toggle[p]     = '0;
        misr[p]       = '0;
      end
    endfunction

    // Text of the first field that differs, empty when equal
    function string differs(wjr_ref_snapshot other, bit [NUM_PARTITIONS-1:0] active,
                            bit check_reload);
      if (pattern != other.pattern) return $sformatf("pattern %0d/%0d", pattern, other.pattern);
      if (seed_ptr != other.seed_ptr)
        return $sformatf("seed pointer %0d/%0d", seed_ptr, other.seed_ptr);
      if (mask_ptr != other.mask_ptr)
        return $sformatf("mask pointer %0d/%0d", mask_ptr, other.mask_ptr);
      if (check_reload && to_reload != other.to_reload)
        return $sformatf("patterns to reload %0d/%0d", to_reload, other.to_reload);
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (!active[p]) continue;
        if (check_done[p] != other.check_done[p])
          return $sformatf("p%0d checkpoint flag %0b/%0b", p, check_done[p], other.check_done[p]);
        if (check_ptr[p] != other.check_ptr[p])
          return $sformatf("p%0d checkpoint pointer %0d/%0d", p, check_ptr[p], other.check_ptr[p]);
        if (ring[p] != other.ring[p])
          return $sformatf("p%0d ring %016h/%016h", p, ring[p], other.ring[p]);
        if (toggle[p] != other.toggle[p])
          return $sformatf("p%0d toggle %04h/%04h", p, toggle[p], other.toggle[p]);
        if (misr[p] != other.misr[p])
          return $sformatf("p%0d MISR %016h/%016h", p, misr[p], other.misr[p]);
      end
      return "";
    endfunction

    function wjr_ref_snapshot copy();
      copy            = new();
      copy.pattern    = pattern;
      copy.seed_ptr   = seed_ptr;
      copy.mask_ptr   = mask_ptr;
      copy.to_reload  = to_reload;
      copy.check_ptr  = check_ptr;
      copy.check_done = check_done;
      copy.ring       = ring;
      copy.toggle     = toggle;
      copy.misr       = misr;
    endfunction
  endclass

  // Capture of every partition, supplied by the testbench or self-test
  virtual class wjr_ref_capture;
    pure virtual function void capture(input int p, input int unsigned k, input chain_cells_t load,
                                       output chain_cells_t value, output chain_cells_t unknown);
  endclass

  // Session-level LBIST model of every partition: seed table and reloads,
  // mask table, snapshots, checkpoints, fail records and golden compare
  class wjr_ref_lbist;
    // Configuration
    bit               [NUM_PARTITIONS-1:0] active;
    int                                    chains;
    int                                    chain_len         [  NUM_PARTITIONS];
    int                                    lens              [  NUM_PARTITIONS] [];
    logic             [    MAX_GROUPS-1:0] static_mask       [  NUM_PARTITIONS];
    int                                    lp_weight;
    logic             [              63:0] seeds             [       NUM_SEEDS];
    logic             [     NUM_SEEDS-1:0] weight_enable;
    weight_codes_t                         weight_codes      [  NUM_PARTITIONS];
    int unsigned                           reload_interval;
    int unsigned                           snapshot_interval;
    int unsigned                           patterns;
    ref_mask_entry_t                       mask_table        [NUM_MASK_ENTRIES];
    ref_checkpoint_t                       checkpoints       [ NUM_CHECKPOINTS];
    logic             [    MISR_WIDTH-1:0] golden            [  NUM_PARTITIONS];
    bit                                    keep_states;

    // Results
    wjr_ref_slice                          slices            [  NUM_PARTITIONS];
    wjr_ref_snapshot                       snapshots         [               $];
    bit                                    snap_overflow;
    ref_fail_record_t                      fails             [               $];
    int unsigned                           fail_order        [               $];
    logic             [    MISR_WIDTH-1:0] signature         [  NUM_PARTITIONS];
    logic             [    MISR_WIDTH-1:0] response_misr     [  NUM_PARTITIONS] [$ ];
    logic             [    MAX_GROUPS-1:0] response_mask     [  NUM_PARTITIONS] [$ ];
    chain_cells_t                          loads             [  NUM_PARTITIONS] [$ ];
    chain_cells_t                          captures          [  NUM_PARTITIONS] [$ ];
    bit               [NUM_PARTITIONS-1:0] passed;
    int unsigned                           first_pattern;
    int unsigned                           x_count;

    // Run state
    int unsigned                           mask_ptr;
    int unsigned                           check_ptr         [  NUM_PARTITIONS];
    logic             [    MAX_GROUPS-1:0] window_mask       [  NUM_PARTITIONS];

    function new(int chains);
      this.chains       = chains;
      active            = '0;
      lp_weight         = 0;
      reload_interval   = 0;
      snapshot_interval = 0;
      patterns          = 1;
      keep_states       = 1'b0;
      weight_enable     = '0;
      foreach (weight_codes[p]) weight_codes[p] = '0;
      foreach (seeds[e]) seeds[e] = '0;
      foreach (mask_table[e]) mask_table[e] = '0;
      foreach (checkpoints[e]) checkpoints[e] = '0;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        chain_len[p]   = 1;
        static_mask[p] = '0;
        golden[p]      = '0;
      end
    endfunction

    // A model of the same configuration, without results
    function wjr_ref_lbist clone();
      clone                   = new(chains);
      clone.active            = active;
      clone.chain_len         = chain_len;
      clone.static_mask       = static_mask;
      clone.lp_weight         = lp_weight;
      clone.seeds             = seeds;
      clone.weight_enable     = weight_enable;
      clone.weight_codes      = weight_codes;
      clone.reload_interval   = reload_interval;
      clone.snapshot_interval = snapshot_interval;
      clone.patterns          = patterns;
      clone.mask_table        = mask_table;
      clone.checkpoints       = checkpoints;
      clone.golden            = golden;
      clone.keep_states       = keep_states;
      for (int p = 0; p < NUM_PARTITIONS; p++) clone.lens[p] = lens[p];
    endfunction

    // Chain lengths of partition p; L_p is the longest
    function void set_lengths(int p, int partition_lens[]);
      lens[p]      = partition_lens;
      chain_len[p] = 0;
      foreach (partition_lens[c]) begin
        if (partition_lens[c] > chain_len[p]) chain_len[p] = partition_lens[c];
      end
    endfunction

    // Seed entry of pattern k and whether its loads are weighted
    function int unsigned seed_entry(int unsigned k);
      return (reload_interval == 0) ? 0 : (k / reload_interval) % NUM_SEEDS;
    endfunction

    function bit pattern_weighted(int unsigned k);
      return weight_enable[seed_entry(k)];
    endfunction

    function int session_len();
      int longest = 0;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (active[p] && chain_len[p] > longest) longest = chain_len[p];
      end
      return longest;
    endfunction

    // ------------------------------------------------------------------------
    // Tables
    // ------------------------------------------------------------------------
    // Next entry of partition p at or after entry e, NUM_CHECKPOINTS when
    // the table is used up. The first invalid entry ends the table, and an
    // entry whose step is L_p or more is never compared.
    function int unsigned next_checkpoint(int p, int unsigned e);
      for (int unsigned n = e; n < NUM_CHECKPOINTS; n++) begin
        if (!checkpoints[n].valid) break;
        if (checkpoints[n].partition == p && checkpoints[n].step < chain_len[p]) return n;
      end
      return NUM_CHECKPOINTS;
    endfunction

    // Window k: entries with pattern index k mask the response of pattern k,
    // entries behind the run are stepped over
    function void step_mask_table(int unsigned k);
      for (int p = 0; p < NUM_PARTITIONS; p++) window_mask[p] = '0;
      while (mask_ptr < NUM_MASK_ENTRIES && mask_table[mask_ptr].valid
             && mask_table[mask_ptr].pattern <= k) begin
        if (mask_table[mask_ptr].pattern == k)
          window_mask[mask_table[mask_ptr].partition] |= mask_table[mask_ptr].mask;
        mask_ptr++;
      end
      if (mask_ptr < NUM_MASK_ENTRIES && !mask_table[mask_ptr].valid) mask_ptr = NUM_MASK_ENTRIES;
    endfunction

    // ------------------------------------------------------------------------
    // Runs
    // ------------------------------------------------------------------------
    function void build_slices();
      int longest = session_len();
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        slices[p] = null;
        if (!active[p]) continue;
        slices[p] = new(p, chains, 8, 0, chain_len[p], lens[p], lp_weight, static_mask[p], longest);
        slices[p].set_weights(weight_codes[p], weight_enable);
        response_misr[p].delete();
        response_mask[p].delete();
        loads[p].delete();
        captures[p].delete();
      end
      snapshots.delete();
      snap_overflow = 1'b0;
      fails.delete();
      fail_order.delete();
      x_count = 0;
    endfunction

    // Run from pattern 0
    function void run(wjr_ref_capture capture_fn);
      build_slices();
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (!active[p]) continue;
        slices[p].lbist_start(seeds, reload_interval);
        check_ptr[p] = next_checkpoint(p, 0);
      end
      mask_ptr = 0;
      run_from(0, capture_fn);
    endfunction

    // Run from a snapshot: its state, no reload at k, first unload masked
    function void restart(wjr_ref_snapshot snapshot, wjr_ref_capture capture_fn);
      build_slices();
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (!active[p]) continue;
        slices[p].lbist_start(seeds, reload_interval);
        slices[p].lbist_restart(snapshot.pattern, snapshot.ring[p], snapshot.toggle[p],
                                snapshot.misr[p], snapshot.seed_ptr);
        check_ptr[p] = snapshot.check_done[p] ? NUM_CHECKPOINTS : snapshot.check_ptr[p];
      end
      mask_ptr = snapshot.mask_ptr;
      run_from(snapshot.pattern, capture_fn);
    endfunction

    function void run_from(int unsigned start, wjr_ref_capture capture_fn);
      chain_cells_t                     captured_value  [NUM_PARTITIONS];
      chain_cells_t                     captured_unknown[NUM_PARTITIONS];
      logic            [MAX_GROUPS-1:0] pending_mask    [NUM_PARTITIONS];
      wjr_ref_snapshot                  snapshot;
      first_pattern = start;
      for (int p = 0; p < NUM_PARTITIONS; p++) pending_mask[p] = '0;

      for (int unsigned k = start; k < patterns; k++) begin
        bit take_snapshot = snapshot_interval != 0 && k != 0 && k % snapshot_interval == 0;
        snapshot = null;
        if (take_snapshot) begin
          snapshot          = new();
          snapshot.pattern  = k;
          snapshot.mask_ptr = mask_ptr;
        end

        for (int p = 0; p < NUM_PARTITIONS; p++) begin
          chain_bits_t  scan_in[$];
          chain_cells_t cells;
          if (!active[p]) continue;
          if (take_snapshot) begin
            slices[p].start_state(snapshot.ring[p], snapshot.toggle[p]);
            snapshot.seed_ptr  = slices[p].seed_ptr;
            snapshot.to_reload = slices[p].patterns_to_reload();
          end
          slices[p].next_pattern(scan_in, cells);
          if (keep_states) loads[p].push_back(cells);

          // Response k-1, or the masked first unload
          observe(p, k - 1, captured_value[p], captured_unknown[p], scan_in, pending_mask[p],
                  k == start);

          if (take_snapshot) begin
            snapshot.misr[p]       = slices[p].misr.value;
            snapshot.check_done[p] = check_ptr[p] >= NUM_CHECKPOINTS;
            snapshot.check_ptr[p]  = snapshot.check_done[p] ? 0 : check_ptr[p];
          end

          capture_fn.capture(p, k, cells, captured_value[p], captured_unknown[p]);
          if (keep_states) captures[p].push_back(captured_value[p]);
        end

        if (take_snapshot) begin
          if (snapshots.size() < SNAPSHOT_DEPTH) snapshots.push_back(snapshot);
          else snap_overflow = 1'b1;
        end

        step_mask_table(k);
        for (int p = 0; p < NUM_PARTITIONS; p++) pending_mask[p] = window_mask[p];
      end

      // Final pass and golden compare
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        chain_bits_t held[$];
        if (!active[p]) continue;
        slices[p].lbist_final_bits(held);
        observe(p, patterns - 1, captured_value[p], captured_unknown[p], held, pending_mask[p],
                patterns == start);
      end
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        passed[p] = 1'b0;
        if (!active[p]) continue;
        signature[p] = slices[p].misr.value;
        passed[p]    = signature[p] == golden[p];
        if (!passed[p])
          add_fail(p, FAIL_KIND_GOLDEN, patterns - 1, chain_len[p] - 1, signature[p], '1);
      end
    endfunction

    // One unload with the checkpoint compares of its observation steps
    function void observe(int p, int unsigned k, chain_cells_t value, chain_cells_t unknown,
                          chain_bits_t next_bits[$], logic [MAX_GROUPS-1:0] pattern_mask,
                          bit first_load);
      logic [MISR_WIDTH-1:0] state = slices[p].misr.value;
      logic [           7:0] o8                           [$];
      logic [           7:0] folded                       [$];
      int                    x_before = slices[p].x_count;
      slices[p].unload_observe(value, unknown, next_bits, pattern_mask, first_load, o8, folded);
      x_count += slices[p].x_count - x_before;
      if (first_load) return;
      response_mask[p].push_back(pattern_mask);
      foreach (o8[i]) begin
        state = misr_step(state, o8[i]);

        // Entries behind the pattern being unloaded are passed without a
        // compare
        while (check_ptr[p] < NUM_CHECKPOINTS && checkpoints[check_ptr[p]].pattern < k) begin
          check_ptr[p] = next_checkpoint(p, check_ptr[p] + 1);
        end
        if (check_ptr[p] < NUM_CHECKPOINTS && checkpoints[check_ptr[p]].pattern == k
            && checkpoints[check_ptr[p]].step == i) begin
          if (state != checkpoints[check_ptr[p]].expected)
            add_fail(p, FAIL_KIND_CHECKPOINT, k, i, state, k * 256 + i);
          check_ptr[p] = next_checkpoint(p, check_ptr[p] + 1);
        end
      end
      response_misr[p].push_back(state);
    endfunction

    function void add_fail(int p, int unsigned kind, int unsigned k, int unsigned step,
                           logic [MISR_WIDTH-1:0] observed, int unsigned order);
      ref_fail_record_t record;
      int unsigned      position = fail_order.size();
      record.partition = PART_WIDTH'(p);
      record.kind      = 2'(kind);
      record.pattern   = k;
      record.step      = 8'(step);
      record.signature = observed;
      // Records enter the log in step order, those of one step in partition
      // order, golden records last
      while (position > 0 && fail_order[position-1] > order) position--;
      fails.insert(position, record);
      fail_order.insert(position, order);
    endfunction

    // Records that the fail log stores, and those it only counts
    function int unsigned fails_stored();
      return (fails.size() < FAIL_LOG_DEPTH) ? fails.size() : FAIL_LOG_DEPTH;
    endfunction

    function int unsigned fails_lost();
      return fails.size() - fails_stored();
    endfunction

    // MISR of partition p just after observation step i of the response of
    // pattern k, replayed from the observed compactor outputs
    function logic [MISR_WIDTH-1:0] misr_after_step(int p, int unsigned k, int unsigned i);
      logic [MISR_WIDTH-1:0] state = slices[p].misr.start_value;
      int                    last = (k - first_pattern) * chain_len[p] + i;
      for (int s = 0; s <= last && s < slices[p].misr.steps.size(); s++) begin
        state = misr_step(state, slices[p].misr.steps[s]);
      end
      return state;
    endfunction

    // Index of the first snapshot whose MISR of partition p differs from
    // the one of another run, -1 when none does
    function int first_differing_snapshot(wjr_ref_lbist other, int p);
      for (int s = 0; s < snapshots.size() && s < other.snapshots.size(); s++) begin
        if (snapshots[s].misr[p] != other.snapshots[s].misr[p]) return s;
      end
      return -1;
    endfunction

    // First pattern whose response differs in partition p, -1 when none
    function int first_differing_response(wjr_ref_lbist other, int p);
      for (int k = 0; k < response_misr[p].size() && k < other.response_misr[p].size(); k++) begin
        if (response_misr[p][k] != other.response_misr[p][k]) return first_pattern + k;
      end
      return -1;
    endfunction
  endclass

endpackage
