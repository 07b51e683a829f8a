// ============================================================================
// wjr_compare_check.sv : Expected-bit order check, unpacker and stage
// ============================================================================

module wjr_compare_check
  import wjr_lbist_pkg::*;
  import wjr_stream_pkg::*;
  import wjr_seq_pkg::*;
#(
  parameter  int unsigned MAX_LOAD      = 6,
  parameter  int unsigned MAX_PATTERNS  = 3,
  localparam int unsigned COUNT_WIDTH   = $clog2(MAX_PATTERNS + 4),
  localparam int unsigned COMPARE_WIDTH = $clog2(MAX_PATTERNS * MAX_LOAD + 1)
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  // Session configuration, held from the first cycle
  input  chan_mode_e                       i_chan_mode,
  input  logic       [CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input  logic       [CHAIN_LEN_WIDTH-1:0] i_load_len,
  input  logic       [   WARMUP_WIDTH-1:0] i_warmup,
  input  logic       [    COUNT_WIDTH-1:0] i_patterns,
  // Tracked expected cycle: packet 1 to N (N is the unload packet) and step
  input  logic       [    COUNT_WIDTH-1:0] i_track_packet,
  input  logic       [CHAIN_LEN_WIDTH-1:0] i_track_step,
  input  logic       [   MAX_CHANNELS-1:0] i_track_value,
  // FIFO read side
  input  logic                             i_fifo_valid,
  input  beat_t                            i_fifo_data,
  input  level_t                           i_fifo_level,
  input  logic                             i_mask_room,
  // Stall of a ready step
  input  logic                             i_stall,
  // Observation
  output logic                             o_done,
  output logic       [  COMPARE_WIDTH-1:0] o_compares
);

  localparam int unsigned SIZE_WIDTH = 16;
  localparam int unsigned WORD_BITS = AXIS_WIDTH;

  typedef logic [SIZE_WIDTH-1:0] size_t;

  typedef enum logic [1:0] {
    MODEL_IDLE = 2'd0,
    MODEL_WARM = 2'd1,
    MODEL_LOAD = 2'd2,
    MODEL_END  = 2'd3
  } model_state_e;

  // ==========================================================================
  // Sizes from the specification
  // ==========================================================================
  logic  [1:0] chan_log;
  size_t       warmup;
  size_t       chain_len;
  size_t       load_len;
  size_t       pad_len;
  size_t       track_cycle;
  size_t       track_index;
  size_t       total_compares;

  assign chan_log  = 2'(i_chan_mode) + 2'd1;
  assign warmup    = size_t'(i_warmup);
  assign chain_len = size_t'(i_chain_len);
  assign load_len  = size_t'(i_load_len);
  assign pad_len   = load_len - chain_len;

  // Channel cycles of a packet
  function automatic size_t cycles_of(input logic [COUNT_WIDTH-1:0] packet,
                                      input logic [COUNT_WIDTH-1:0] patterns, input size_t w,
                                      input size_t len);
    if (packet == patterns) return len;
    if (packet == '0) return w + len;
    return w + 2 * len;
  endfunction

  // Position of the tracked expected cycle in its packet's channel cycles.
  // Advances before step i took i expected cycles and, from advance L - L_p
  // on, one stimulus cycle each.
  always_comb begin
    if (i_track_packet == i_patterns) begin
      track_cycle = size_t'(i_track_step);
    end else if (size_t'(i_track_step) >= pad_len) begin
      track_cycle = warmup + size_t'(i_track_step) + (size_t'(i_track_step) - pad_len);
    end else begin
      track_cycle = warmup + size_t'(i_track_step);
    end
  end

  assign track_index    = size_t'(i_track_packet - 1'b1) * chain_len + size_t'(i_track_step);
  assign total_compares = size_t'(i_patterns) * chain_len;

  // ==========================================================================
  // Packet source
  // ==========================================================================
  // Packets 0 to N - 1 carry patterns, packet N is the unload packet
  logic  [COUNT_WIDTH-1:0] source_packet_r;
  size_t                   source_word_r;
  size_t                   payload_cycles;
  size_t                   payload_words;
  logic                    source_open;
  logic                    fifo_valid;
  logic                    fifo_ready;
  logic                    tracked_packet;
  size_t                   word_first_cycle;

  assign payload_cycles   = cycles_of(source_packet_r, i_patterns, warmup, chain_len);
  assign payload_words    = ((payload_cycles << chan_log) + size_t'(WORD_BITS - 1)) >> 6;
  assign source_open      = (source_packet_r <= i_patterns);
  assign fifo_valid       = i_fifo_valid && source_open;
  assign tracked_packet   = (source_packet_r == i_track_packet);
  assign word_first_cycle = (source_word_r - 1'b1) << (3'd6 - 3'(chan_log));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_packet_r <= '0;
      source_word_r   <= '0;
    end else if (fifo_ready) begin
      if (source_word_r == payload_words) begin
        source_packet_r <= source_packet_r + 1'b1;
        source_word_r   <= '0;
      end else begin
        source_word_r <= source_word_r + 1'b1;
      end
    end
  end

  // Payload words: free data, with the tracked cycle set to the tracked
  // value. Every other cycle stays free, so a compare that shows any cycle but
  // the tracked one can differ from the tracked value.
  beat_t word_2;
  beat_t word_4;
  beat_t word_8;
  beat_t payload_word;
  beat_t header_word;

  for (genvar s = 0; s < WORD_BITS / 2; s++) begin : g_slot_2
    assign word_2[2*s+:2] = (tracked_packet && (word_first_cycle + size_t'(s) == track_cycle)) ?
        i_track_value[1:0] : i_fifo_data[2*s+:2];
  end

  for (genvar s = 0; s < WORD_BITS / 4; s++) begin : g_slot_4
    assign word_4[4*s+:4] = (tracked_packet && (word_first_cycle + size_t'(s) == track_cycle)) ?
        i_track_value[3:0] : i_fifo_data[4*s+:4];
  end

  for (genvar s = 0; s < WORD_BITS / 8; s++) begin : g_slot_8
    assign word_8[8*s+:8] = (tracked_packet && (word_first_cycle + size_t'(s) == track_cycle)) ?
        i_track_value[7:0] : i_fifo_data[8*s+:8];
  end

  always_comb begin
    case (i_chan_mode)
      CHAN_2:  payload_word = word_2;
      CHAN_4:  payload_word = word_4;
      default: payload_word = word_8;
    endcase
  end

  // Header word as the ingress writes it
  always_comb begin
    header_word = '0;
    if (source_packet_r != i_patterns) begin
      header_word[HDR_MASK_LSB+:MASK_WIDTH] = i_fifo_data[MASK_WIDTH-1:0];
    end
    header_word[MASK_WORD_LAST_BIT]   = (source_packet_r == i_patterns - 1'b1);
    header_word[MASK_WORD_EXPECT_BIT] = (source_packet_r != '0) && (source_packet_r != i_patterns);
    header_word[MASK_WORD_UNLOAD_BIT] = (source_packet_r == i_patterns);
  end

  // ==========================================================================
  // Sequencer model
  // ==========================================================================
  // Session warm-up, loads 0 to N - 1 with their windows and the final pass
  // (load N), with a free stall on every step that the partition is ready for
  model_state_e                   state_r;
  logic         [COUNT_WIDTH-1:0] load_r;
  size_t                          advance_r;
  size_t                          warm_r;
  size_t                          warm_need;
  seq_step_t                      step;
  logic                           ready;
  logic                           issue;
  logic                           observe;

  assign warm_need = (load_r == i_patterns) ? '0 : warmup;

  always_comb begin
    step            = '0;
    step.kind       = STEP_NONE;
    step.final_pass = (load_r == i_patterns);
    step.observed   = (load_r != '0);
    if (state_r == MODEL_WARM && warm_r != warm_need) begin
      step.kind = STEP_WARMUP;
    end else if (state_r == MODEL_WARM) begin
      step.kind = STEP_ADVANCE;
    end else if (state_r == MODEL_LOAD && advance_r != load_len) begin
      step.kind      = STEP_ADVANCE;
      step.index     = CHAIN_LEN_WIDTH'(advance_r);
      step.obs_valid = (advance_r != '0);
      step.obs_index = CHAIN_LEN_WIDTH'(advance_r - 1'b1);
    end else if (state_r == MODEL_LOAD) begin
      step.kind      = STEP_OBSERVE;
      step.obs_valid = 1'b1;
      step.obs_index = CHAIN_LEN_WIDTH'(load_len - 1'b1);
    end
  end

  assign issue   = (step.kind != STEP_NONE) && ready && !i_stall;
  assign observe = step.obs_valid && step.observed && (size_t'(step.obs_index) < chain_len);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= MODEL_IDLE;
      load_r    <= '0;
      advance_r <= '0;
      warm_r    <= '0;
    end else if (state_r == MODEL_IDLE) begin
      state_r <= MODEL_WARM;
    end else if (issue) begin
      case (step.kind)
        STEP_WARMUP: warm_r <= warm_r + 1'b1;
        STEP_ADVANCE: begin
          state_r   <= MODEL_LOAD;
          advance_r <= size_t'(step.index) + 1'b1;
        end
        default: begin
          state_r   <= (load_r == i_patterns) ? MODEL_END : MODEL_WARM;
          load_r    <= load_r + 1'b1;
          advance_r <= '0;
          warm_r    <= '0;
        end
      endcase
    end
  end

  // Response and step of the observation step issued in the last cycle
  logic                    observe_r;
  logic  [COUNT_WIDTH-1:0] obs_response_r;
  size_t                   obs_step_r;
  logic                    done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      observe_r      <= 1'b0;
      obs_response_r <= '0;
      obs_step_r     <= '0;
      done_r         <= 1'b0;
    end else begin
      observe_r <= issue && observe;
      if (issue && observe) begin
        obs_response_r <= load_r - 1'b1;
        obs_step_r     <= size_t'(step.obs_index);
      end
      done_r <= (state_r == MODEL_END);
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                      stim_pop;
  logic                      exp_pop;
  logic  [ MAX_CHANNELS-1:0] stim_data;
  logic  [ MAX_CHANNELS-1:0] exp_data;
  logic                      stim_ok;
  logic                      pair_ok;
  logic                      next_ok;
  logic                      last;
  logic                      mask_push;
  mask_t                     mask;
  logic                      full_len;
  logic                      ring_advance;
  logic                      misr_absorb;
  logic                      resp_push;
  logic                      mask_pop;
  logic                      cmp_en;
  logic  [COMPACT_WIDTH-1:0] cmp_expected;

  wjr_stream_unpack u_unpack (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_clear     (1'b0),
    .i_chan_mode (i_chan_mode),
    .i_warmup    (i_warmup),
    .i_chain_len (i_chain_len),
    .i_compare   (1'b1),
    .i_fifo_valid(fifo_valid),
    .o_fifo_ready(fifo_ready),
    .i_fifo_data (source_word_r == '0 ? header_word : payload_word),
    .i_fifo_level(i_fifo_level),
    .o_mask_push (mask_push),
    .o_mask      (mask),
    .i_mask_room (i_mask_room),
    .i_pop       (stim_pop),
    .i_exp_pop   (exp_pop),
    .o_data      (stim_data),
    .o_exp_data  (exp_data),
    .o_ok        (stim_ok),
    .o_pair_ok   (pair_ok),
    .o_next_ok   (next_ok),
    .o_last      (last)
  );

  wjr_seq_part u_part (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_core_rst_n  (1'b1),
    .i_active      (1'b1),
    .i_chain_len   (i_chain_len),
    .i_load_len    (i_load_len),
    .i_compress    (1'b1),
    .i_compare     (1'b1),
    .i_clear       (1'b0),
    .i_step        (step),
    .i_issue       (issue),
    .i_drain       (1'b0),
    .i_delivered   (1'b1),
    .i_mask_pop    (1'b0),
    .i_stim_ok     (stim_ok),
    .i_pair_ok     (pair_ok),
    .i_exp_data    (exp_data),
    .i_resp_ok     (1'b1),
    .o_ready       (ready),
    .o_full_len    (full_len),
    .o_stim_pop    (stim_pop),
    .o_exp_pop     (exp_pop),
    .o_ring_advance(ring_advance),
    .o_misr_absorb (misr_absorb),
    .o_resp_push   (resp_push),
    .o_mask_pop    (mask_pop),
    .o_cmp_en      (cmp_en),
    .o_cmp_expected(cmp_expected)
  );

  // ==========================================================================
  // Compares
  // ==========================================================================
  logic [COMPACT_WIDTH-1:0] channel_mask;
  logic                     tracked_value;
  logic                     at_tracked_step;
  logic                     at_tracked_count;
  logic [COMPARE_WIDTH-1:0] compares_r;

  assign channel_mask = COMPACT_WIDTH'((1 << (1 << chan_log)) - 1);
  assign tracked_value = ((cmp_expected & channel_mask) == (i_track_value & channel_mask));
  assign at_tracked_step  = (obs_response_r == i_track_packet - 1'b1)
                         && (obs_step_r == size_t'(i_track_step));
  assign at_tracked_count = (size_t'(compares_r) == track_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compares_r <= '0;
    end else if (cmp_en) begin
      compares_r <= compares_r + 1'b1;
    end
  end

  // ==========================================================================
  // Invariants for the induction
  // ==========================================================================
  // The position of the next channel cycle that the unpacker hands out, in
  // packet and cycle, advanced by the pops as the sequencer stage issues them
  logic  [COUNT_WIDTH-1:0] consumed_packet_r;
  size_t                   consumed_cycle_r;
  logic  [COUNT_WIDTH-1:0] consumed_packet_next;
  size_t                   consumed_cycle_next;
  size_t                   consumed_packet_cycles;
  size_t                   pops;

  assign consumed_packet_cycles = cycles_of(consumed_packet_r, i_patterns, warmup, chain_len);
  assign pops                   = size_t'(stim_pop) + size_t'(exp_pop);

  always_comb begin
    consumed_packet_next = consumed_packet_r;
    consumed_cycle_next  = consumed_cycle_r + pops;
    if (consumed_cycle_next == consumed_packet_cycles) begin
      consumed_packet_next = consumed_packet_r + 1'b1;
      consumed_cycle_next  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      consumed_packet_r <= '0;
      consumed_cycle_r  <= '0;
    end else begin
      consumed_packet_r <= consumed_packet_next;
      consumed_cycle_r  <= consumed_cycle_next;
    end
  end

  // Model position: the next cycle that the model's state has not yet
  // consumed, and the observation steps it has issued
  logic  [COUNT_WIDTH-1:0] model_packet;
  size_t                   model_cycle;
  size_t                   model_compares;
  size_t                   unloaded;
  size_t                   loaded;

  always_comb begin
    unloaded       = (advance_r < chain_len) ? advance_r : chain_len;
    loaded         = (advance_r > pad_len) ? advance_r - pad_len : '0;
    model_packet   = load_r;
    model_cycle    = '0;
    model_compares = '0;
    case (state_r)
      MODEL_WARM: begin
        model_cycle    = (load_r == i_patterns) ? '0 : warm_r;
        model_compares = (load_r == '0) ? '0 : size_t'(load_r - 1'b1) * chain_len;
      end
      MODEL_LOAD: begin
        if (load_r == i_patterns) begin
          model_cycle = unloaded;
        end else if (load_r == '0) begin
          model_cycle = warmup + loaded;
        end else begin
          model_cycle = warmup + unloaded + loaded;
        end
        if (load_r != '0) begin
          model_compares = size_t'(load_r - 1'b1) * chain_len
                         + ((advance_r == '0) ? '0 :
                            (advance_r - 1'b1 < chain_len) ? advance_r - 1'b1 : chain_len);
        end
      end
      MODEL_END: begin
        model_compares = size_t'(i_patterns) * chain_len;
      end
      default: begin
        model_packet = '0;
      end
    endcase
    if (model_cycle == cycles_of(model_packet, i_patterns, warmup, chain_len)) begin
      model_packet = model_packet + 1'b1;
      model_cycle  = '0;
    end
  end

  // Expected cycles of a packet: cycle W + i + max(0, i - (L - L_p)) for
  // step i of a pattern packet, every cycle of the unload packet
  function automatic logic expected_at(input logic [COUNT_WIDTH-1:0] packet, input size_t cycle,
                                       input logic [COUNT_WIDTH-1:0] patterns, input size_t w,
                                       input size_t len, input size_t pad);
    logic found;
    found = 1'b0;
    if (packet == patterns) return cycle < len;
    if (packet == '0) return 1'b0;
    for (int i = 0; i < MAX_LOAD; i++) begin
      if (size_t'(i) < len
          && cycle == w + size_t'(i) + ((size_t'(i) > pad) ? size_t'(i) - pad : '0)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Words taken from the packet source: the unpacker holds the cycles from
  // the consumed position up to the fetched one
  size_t                     word_cycles_full;
  logic  [  COUNT_WIDTH-1:0] fetch_packet;
  size_t                     fetch_cycle;
  size_t                     held_expected;
  size_t                     held;
  size_t                     last_word_cycles;
  size_t                     source_prev_cycles;
  size_t                     track_distance;
  logic                      track_held;
  logic                      track_consumed;
  logic  [COMPACT_WIDTH-1:0] track_slot;
  size_t                     word_end;

  assign word_cycles_full = size_t'(WORD_BITS) >> chan_log;
  assign fetch_packet = source_packet_r;
  assign fetch_cycle = (source_word_r == '0) ? '0 : (source_word_r - 1'b1) << (3'd6 - 3'(chan_log));
  assign source_prev_cycles = cycles_of(source_packet_r - 1'b1, i_patterns, warmup, chain_len);

  // Distance in cycles from the consumed position to a later one
  function automatic size_t distance(
      input logic [COUNT_WIDTH-1:0] from_packet, input size_t from_cycle,
      input logic [COUNT_WIDTH-1:0] to_packet, input size_t to_cycle,
      input logic [COUNT_WIDTH-1:0] patterns, input size_t w, input size_t len);
    if (to_packet == from_packet) return to_cycle - from_cycle;
    if (to_packet == from_packet + 1'b1) begin
      return cycles_of(from_packet, patterns, w, len) - from_cycle + to_cycle;
    end
    return cycles_of(
        from_packet, patterns, w, len
    ) - from_cycle + cycles_of(
        from_packet + 1'b1, patterns, w, len
    ) + to_cycle;
  endfunction

  always_comb begin
    held_expected = distance(consumed_packet_r, consumed_cycle_r, fetch_packet, fetch_cycle,
                             i_patterns, warmup, chain_len);
    held = size_t'(u_unpack.current_cycles_r)
         + (u_unpack.next_valid_r ? size_t'(u_unpack.next_cycles_r) : '0);

    // End of the payload word that holds the consumed position
    word_end = ((consumed_cycle_r >> (3'd6 - 3'(chan_log))) + 1'b1) << (3'd6 - 3'(chan_log));
    if (word_end > consumed_packet_cycles) begin
      word_end = consumed_packet_cycles;
    end

    // Cycles of the last payload word taken
    last_word_cycles = word_cycles_full;
    if (source_word_r <= size_t'(1)) begin
      last_word_cycles = source_prev_cycles
                       - ((((source_prev_cycles << chan_log) + size_t'(WORD_BITS - 1)) >> 6) - 1'b1)
                         * word_cycles_full;
    end

    track_consumed = (consumed_packet_r > i_track_packet)
                  || (consumed_packet_r == i_track_packet && consumed_cycle_r > track_cycle);
    track_held     = !track_consumed
                  && ((fetch_packet > i_track_packet)
                      || (fetch_packet == i_track_packet && fetch_cycle > track_cycle));
    track_distance = distance(
      consumed_packet_r,
      consumed_cycle_r,
      i_track_packet,
      track_cycle,
      i_patterns,
      warmup,
      chain_len
    );
    if (track_distance < size_t'(u_unpack.current_cycles_r)) begin
      track_slot = COMPACT_WIDTH'(u_unpack.current_word_r >> (track_distance << chan_log));
    end else begin
      track_slot = COMPACT_WIDTH'(u_unpack.next_word_r
                                  >> ((track_distance - size_t'(u_unpack.current_cycles_r))
                                      << chan_log));
    end
  end

  logic expected_here;
  logic expected_after;
  logic lemma_model;
  logic lemma_pops;
  logic lemma_compares;
  logic lemma_obs;
  logic lemma_fetch;
  logic lemma_held;
  logic lemma_next;
  logic lemma_packets;
  logic lemma_track;
  logic lemma_stage;
  logic lemma_ranges;

  assign expected_here = expected_at(
      consumed_packet_r, consumed_cycle_r, i_patterns, warmup, chain_len, pad_len
  );
  assign expected_after = expected_at(
      consumed_packet_r, consumed_cycle_r + 1'b1, i_patterns, warmup, chain_len, pad_len
  );

  always_comb begin
    // Specification level
    lemma_model = (consumed_packet_next == model_packet) && (consumed_cycle_next == model_cycle);
    lemma_pops     = (!exp_pop || expected_here) && (exp_pop || !stim_pop || !expected_here)
                  && (!(stim_pop && exp_pop) || !expected_after);
    lemma_compares = (size_t'(compares_r) + size_t'(observe_r) == model_compares);
    lemma_obs      = !observe_r
                  || (size_t'(obs_response_r) * chain_len + obs_step_r == size_t'(compares_r));
    lemma_ranges   = (state_r != MODEL_IDLE || (load_r == '0 && advance_r == '0 && warm_r == '0))
                  && (state_r != MODEL_WARM || (advance_r == '0 && warm_r <= warm_need))
                  && (state_r != MODEL_LOAD || (advance_r <= load_len && advance_r != '0))
                  && ((state_r == MODEL_END) == (load_r == i_patterns + 1'b1))
                  && (state_r == MODEL_END || load_r <= i_patterns)
                  && (state_r == MODEL_IDLE || size_t'(u_part.pad_len_r) == pad_len)
                  && (source_packet_r <= i_patterns + 1'b1)
                  && (source_word_r <= payload_words)
                  && (source_packet_r <= i_patterns || source_word_r == '0)
                  && (consumed_cycle_r < consumed_packet_cycles
                      || consumed_packet_r == i_patterns + 1'b1)
                  && (fetch_packet < consumed_packet_r + 2'd2
                      || (fetch_packet == consumed_packet_r + 2'd2 && source_word_r == '0))
                  && (fetch_packet >= consumed_packet_r);

    // Unpacker state against the packet source and the consumed position
    lemma_fetch    = (size_t'(u_unpack.fetch_left_r)
                      == ((source_word_r == '0) ? '0 : payload_words - source_word_r + 1'b1))
                  && (source_word_r == '0
                      || size_t'(u_unpack.fetch_tail_r)
                         == payload_cycles - (payload_words - 1'b1) * word_cycles_full);
    lemma_held     = (held == held_expected)
                  && (u_unpack.current_cycles_r == '0
                      || size_t'(u_unpack.current_cycles_r) == word_end - consumed_cycle_r);
    lemma_next     = !u_unpack.next_valid_r
                  || ((source_packet_r != '0 || source_word_r > size_t'(1))
                      && size_t'(u_unpack.next_cycles_r) == last_word_cycles);
    lemma_packets  = (u_unpack.packet_valid_r
                      == ((fetch_packet > consumed_packet_r)
                          || (fetch_packet == consumed_packet_r && source_word_r != '0)))
                  && (!u_unpack.packet_valid_r
                      || (size_t'(u_unpack.packet_left_r)
                          == consumed_packet_cycles - consumed_cycle_r
                          && u_unpack.packet_expected_r == (consumed_packet_r != '0)))
                  && (u_unpack.follow_valid_r
                      == ((fetch_packet > consumed_packet_r + 1'b1)
                          || (fetch_packet == consumed_packet_r + 1'b1 && source_word_r != '0)))
                  && (!u_unpack.follow_valid_r
                      || (size_t'(u_unpack.follow_cycles_r)
                          == cycles_of(consumed_packet_r + 1'b1, i_patterns, warmup, chain_len)
                          && u_unpack.follow_expected_r));

    // Tracked cycle in the word registers, then in the expected stage
    lemma_track    = !track_held
                  || ((track_slot & channel_mask) == (i_track_value & channel_mask));
    lemma_stage    = !(track_consumed && (size_t'(compares_r) == track_index))
                  || ((cmp_expected & channel_mask) == (i_track_value & channel_mask));
  end

  // Stall between the pop of the tracked cycle and its compare
  logic tag_held_r;
  logic tag_stalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmp_en) begin
      tag_held_r    <= 1'b0;
      tag_stalled_r <= 1'b0;
    end else if (exp_pop && consumed_packet_r == i_track_packet
                 && consumed_cycle_r == track_cycle) begin
      tag_held_r <= 1'b1;
    end else if (tag_held_r && !issue) begin
      tag_stalled_r <= 1'b1;
    end
  end

  assign o_done     = done_r;
  assign o_compares = compares_r;

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================
`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      // A compare exactly on every observation step i < L_p of an observed
      // load
      assert (cmp_en == observe_r);

      // The tracked cycle at its own step of its own response, and at the
      // compare whose count equals its position in the partition's stream
      if (cmp_en && at_tracked_step) begin
        assert (tracked_value);
      end
      if (cmp_en && at_tracked_count) begin
        assert (tracked_value);
      end

      // Every expected cycle compared by the end of the session
      if (done_r) begin
        assert (size_t'(compares_r) == total_compares);
      end

      // Invariants, left out to see the properties alone fail on a faulty copy
`ifndef WJR_COMPARE_NO_INVARIANTS
      assert (lemma_model);
      assert (lemma_pops);
      assert (lemma_compares);
      assert (lemma_obs);
      assert (lemma_ranges);
      assert (lemma_fetch);
      assert (lemma_held);
      assert (lemma_next);
      assert (lemma_packets);
      assert (lemma_track);
      assert (lemma_stage);
`endif
    end
  end

  always_comb begin
    if (i_rst_n) begin
      // Reachability
      cover (done_r && i_track_packet == i_patterns);
      cover (done_r && size_t'(i_patterns) == size_t'(MAX_PATTERNS) && chain_len < load_len
             && warmup != '0);
      cover (cmp_en && at_tracked_count && tag_stalled_r);
      cover (exp_pop && stim_pop && u_unpack.straddle && track_distance == '0 && track_held);
    end
  end
`else

  // ==========================================================================
  // Assertions for simulation
  // ==========================================================================
  a_compare_on_observed_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmp_en == observe_r);

  a_tracked_at_its_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmp_en && at_tracked_step |-> tracked_value);

  a_tracked_at_its_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmp_en && at_tracked_count |-> tracked_value);

  a_all_compared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r |-> size_t'(compares_r) == total_compares);

  // The invariants of the proof, here at larger sizes
`ifndef WJR_COMPARE_NO_INVARIANTS
  a_invariants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lemma_model && lemma_pops && lemma_compares && lemma_obs && lemma_ranges && lemma_fetch
    && lemma_held && lemma_next && lemma_packets && lemma_track && lemma_stage);
`endif
`endif

endmodule
