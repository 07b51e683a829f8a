// ============================================================================
// wjr_stream_ingress.sv : Ingress packet parser, checker and credits
// ============================================================================

module wjr_stream_ingress
  import wjr_lbist_pkg::AXIS_WIDTH;
  import wjr_lbist_pkg::BEAT_CNT_WIDTH;
  import wjr_lbist_pkg::CHAIN_LEN_WIDTH;
  import wjr_lbist_pkg::FIFO_DEPTH;
  import wjr_lbist_pkg::MASK_QUEUE_DEPTH;
  import wjr_lbist_pkg::PATTERN_WIDTH;
  import wjr_lbist_pkg::WARMUP_WIDTH;
  import wjr_lbist_pkg::PKT_END;
  import wjr_lbist_pkg::PKT_PATTERN;
  import wjr_lbist_pkg::PKT_UNLOAD;
  import wjr_lbist_pkg::chan_mode_e;
  import wjr_stream_pkg::*;
#(
  parameter int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS
) (
  input  logic                                                     i_clk,
  input  logic                                                     i_rst_n,
  // AXI4-Stream slave
  input  logic                                                     i_s_axis_tvalid,
  output logic                                                     o_s_axis_tready,
  input  logic       [        AXIS_WIDTH-1:0]                      i_s_axis_tdata,
  input  logic                                                     i_s_axis_tlast,
  // Static configuration
  input  logic       [    NUM_PARTITIONS-1:0]                      i_part_en,
  input  chan_mode_e                                               i_chan_mode,
  input  logic       [      WARMUP_WIDTH-1:0]                      i_warmup,
  input  logic       [    NUM_PARTITIONS-1:0][CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input  logic                                                     i_compare,
  // Session
  input  logic                                                     i_session_open,
  // Ingress FIFO write sides
  output logic       [    NUM_PARTITIONS-1:0]                      o_fifo_valid,
  input  logic       [    NUM_PARTITIONS-1:0]                      i_fifo_ready,
  output logic       [        AXIS_WIDTH-1:0]                      o_fifo_data,
  input  logic       [    NUM_PARTITIONS-1:0][    LEVEL_WIDTH-1:0] i_fifo_level,
  // Mask entries freed on the shift side
  input  logic       [    NUM_PARTITIONS-1:0]                      i_mask_free,
  // Status
  output logic                                                     o_proto_error,
  output logic       [  PROTO_CODE_WIDTH-1:0]                      o_proto_code,
  output logic       [    HDR_PART_WIDTH-1:0]                      o_proto_part,
  output logic       [HEADER_COUNT_WIDTH-1:0]                      o_proto_headers,
  output logic                                                     o_end_of_set,
  output logic       [     COUNTER_WIDTH-1:0]                      o_dropped,
  output logic                                                     o_stray
);

  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned MASK_COUNT_WIDTH = $clog2(MASK_QUEUE_DEPTH + 1);
  localparam int unsigned ROOM_WIDTH = LEVEL_WIDTH + 2;

  typedef logic [PATTERN_WIDTH-1:0] index_t;
  typedef logic [MASK_COUNT_WIDTH-1:0] mask_count_t;
  typedef logic [ROOM_WIDTH-1:0] room_t;
  typedef logic [HEADER_COUNT_WIDTH-1:0] header_count_t;

  typedef struct packed {
    logic  stray;
    logic  last;
    beat_t data;
  } skid_entry_t;

  typedef enum logic [1:0] {
    ST_HEAD0,
    ST_HEAD1,
    ST_PAYLOAD,
    ST_DISCARD
  } parse_state_e;

  typedef enum logic [1:0] {
    PORT_HEAD0,
    PORT_HEAD1,
    PORT_PAYLOAD
  } port_state_e;

  // ==========================================================================
  // Per-partition sizes
  // ==========================================================================
  beats_t  [NUM_PARTITIONS-1:0] payload_beats_r;
  cycles_t [NUM_PARTITIONS-1:0] compare_cycles_r;
  beats_t  [NUM_PARTITIONS-1:0] compare_beats_r;
  beats_t  [NUM_PARTITIONS-1:0] unload_beats_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      payload_beats_r[p] <= beats_for(cycles_t'(i_warmup) + cycles_t'(i_chain_len[p]), i_chan_mode);

      // Compare session: pattern k >= 1 and unload packets
      compare_cycles_r[p] <= cycles_t'(i_warmup) + (cycles_t'(i_chain_len[p]) << 1);
      compare_beats_r[p] <= beats_for(compare_cycles_r[p], i_chan_mode);
      unload_beats_r[p] <= beats_for(cycles_t'(i_chain_len[p]), i_chan_mode);
    end
  end

  // ==========================================================================
  // Input skid buffer
  // ==========================================================================
  skid_entry_t [SKID_DEPTH-1:0] skid_r;
  skid_entry_t [SKID_DEPTH-1:0] skid_nxt;
  logic        [           1:0] skid_count_r;
  logic        [           1:0] skid_count_nxt;
  logic                         tready_r;
  logic                         in_take;
  logic                         head_valid;
  skid_entry_t                  head;
  logic                         head_take;
  logic                         skid_slot;
  logic                         hold_nxt;

  assign o_s_axis_tready = tready_r;
  assign in_take         = i_s_axis_tvalid & tready_r;
  assign head_valid      = (skid_count_r != 2'd0);
  assign head            = skid_r[0];

  // tready is only high with a free entry, so the slot is 0 or 1
  assign skid_slot       = skid_count_r[0] & ~head_take;

  always_comb begin
    skid_nxt = skid_r;
    if (head_take) begin
      skid_nxt[0] = skid_r[1];
    end
    if (in_take) begin
      skid_nxt[skid_slot] = '{
          stray: ~i_session_open,
          last: i_s_axis_tlast,
          data: i_s_axis_tdata
      };
    end
  end

  assign skid_count_nxt = skid_count_r + 2'(in_take) - 2'(head_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_count_r <= 2'd0;
      tready_r     <= 1'b0;
    end else begin
      skid_count_r <= skid_count_nxt;
      tready_r     <= (skid_count_nxt < 2'(SKID_DEPTH)) & ~hold_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    skid_r <= skid_nxt;
  end

  // ==========================================================================
  // Beat position at the port
  // ==========================================================================
  port_state_e port_state_r;
  logic        in_head0;

  assign in_head0 = in_take & i_session_open & (port_state_r == PORT_HEAD0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_session_open) begin
      port_state_r <= PORT_HEAD0;
    end else if (in_take) begin
      case (port_state_r)
        PORT_HEAD0: port_state_r <= PORT_HEAD1;
        PORT_HEAD1: port_state_r <= i_s_axis_tlast ? PORT_HEAD0 : PORT_PAYLOAD;
        default: begin
          if (i_s_axis_tlast) begin
            port_state_r <= PORT_HEAD0;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Session state
  // ==========================================================================
  parse_state_e                       state_r;
  parse_state_e                       state_nxt;
  index_t        [NUM_PARTITIONS-1:0] expected_r;
  logic          [NUM_PARTITIONS-1:0] done_r;
  logic          [NUM_PARTITIONS-1:0] started_r;
  logic          [NUM_PARTITIONS-1:0] unloaded_r;
  logic          [NUM_PARTITIONS-1:0] round_r;
  logic          [NUM_PARTITIONS-1:0] round_nxt;
  mask_count_t   [NUM_PARTITIONS-1:0] mask_used_r;
  logic                               last_known_r;
  index_t                             last_index_r;
  header_count_t                      headers_r;
  beats_t                             beats_left_r;

  // Registered header beat 0
  proto_code_e                        head_code_r;
  logic          [HDR_PART_WIDTH-1:0] head_part_r;
  logic                               head_is_end_r;
  logic                               head_is_unload_r;
  logic                               head_expect_r;
  logic                               head_flag_r;
  index_t                             head_index_r;
  beats_t                             head_beats_r;

  // ==========================================================================
  // Header beat 0 checks
  // ==========================================================================
  // Beat 0 is checked as it enters the port, so that a header that fails
  // takes no credit and never stalls its beat 1
  logic          [HDR_TYPE_WIDTH-1:0] beat_type;
  logic          [HDR_PART_WIDTH-1:0] beat_part;
  beats_t                             beat_beats;
  logic                               beat_flag;
  index_t                             beat_index;
  logic                               part_valid;
  logic                               part_active;
  logic                               part_done;
  logic                               part_started;
  logic                               part_unloaded;
  logic                               part_round;
  index_t                             part_expected;
  beats_t                             part_beats;
  beats_t                             part_compare_beats;
  beats_t                             part_unload_beats;
  beats_t                             part_pattern_beats;
  logic                               index_match;
  logic                               index_is_last;
  logic                               index_past_last;
  logic                               last_conflict;
  logic          [NUM_PARTITIONS-1:0] count_mismatch;
  logic          [HDR_PART_WIDTH-1:0] mismatch_part;
  logic          [NUM_PARTITIONS-1:0] unload_missing;
  logic          [HDR_PART_WIDTH-1:0] missing_part;
  proto_code_e                        beat0_code;
  logic          [HDR_PART_WIDTH-1:0] beat0_part;

  assign beat_type  = i_s_axis_tdata[HDR_TYPE_LSB+:HDR_TYPE_WIDTH];
  assign beat_part  = i_s_axis_tdata[HDR_PART_LSB+:HDR_PART_WIDTH];
  assign beat_beats = i_s_axis_tdata[HDR_BEATS_LSB+:BEAT_CNT_WIDTH];
  assign beat_flag  = i_s_axis_tdata[HDR_LAST_BIT];
  assign beat_index = i_s_axis_tdata[HDR_INDEX_LSB+:PATTERN_WIDTH];

  // Partition lookups
  always_comb begin
    part_valid         = 1'b0;
    part_active        = 1'b0;
    part_done          = 1'b0;
    part_started       = 1'b0;
    part_unloaded      = 1'b0;
    part_round         = 1'b0;
    part_expected      = '0;
    part_beats         = '0;
    part_compare_beats = '0;
    part_unload_beats  = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (beat_part == HDR_PART_WIDTH'(p)) begin
        part_valid         = 1'b1;
        part_active        = i_part_en[p];
        part_done          = done_r[p];
        part_started       = started_r[p];
        part_unloaded      = unloaded_r[p];
        part_round         = round_r[p];
        part_expected      = expected_r[p];
        part_beats         = payload_beats_r[p];
        part_compare_beats = compare_beats_r[p];
        part_unload_beats  = unload_beats_r[p];
      end
    end
  end

  // Pattern 0 carries no expected bits
  assign part_pattern_beats = (i_compare && part_started) ? part_compare_beats : part_beats;

  // Each compare below is one 32-bit operation between the beat and a register
  assign index_match = (beat_index == part_expected);
  assign index_is_last = (beat_index == last_index_r);
  assign index_past_last = (beat_index >= last_index_r);

  assign last_conflict = part_done |
      (last_known_r & (beat_flag ? ~index_is_last : index_past_last));

  // End-of-set count against every active partition
  always_comb begin
    mismatch_part = '0;
    for (int p = NUM_PARTITIONS - 1; p >= 0; p--) begin
      count_mismatch[p] = i_part_en[p] & (~done_r[p] | (expected_r[p] != beat_index));
      if (count_mismatch[p]) begin
        mismatch_part = HDR_PART_WIDTH'(p);
      end
    end
  end

  // End-of-set against the unload packets of a compare session
  always_comb begin
    missing_part = '0;
    for (int p = NUM_PARTITIONS - 1; p >= 0; p--) begin
      unload_missing[p] = i_part_en[p] & ~unloaded_r[p];
      if (unload_missing[p]) begin
        missing_part = HDR_PART_WIDTH'(p);
      end
    end
  end

  // Lowest code wins
  always_comb begin
    beat0_code = PROTO_NONE;
    beat0_part = beat_part;
    if (beat_type == PKT_PATTERN) begin
      if (!(part_valid && part_active)) begin
        beat0_code = PROTO_PART;
      end else if (!index_match) begin
        beat0_code = PROTO_INDEX;
      end else if (beat_beats != part_pattern_beats) begin
        beat0_code = PROTO_BEATS;
      end else if (i_s_axis_tlast) begin
        beat0_code = PROTO_TLAST;
      end else if (last_conflict) begin
        beat0_code = PROTO_LAST;
      end else if (i_compare && part_round) begin
        beat0_code = PROTO_STRICT_ORDER;
      end
    end else if (beat_type == PKT_UNLOAD) begin
      if (!(part_valid && part_active)) begin
        beat0_code = PROTO_PART;
      end else if (part_done && !index_is_last) begin
        beat0_code = PROTO_INDEX;
      end else if (beat_beats != part_unload_beats) begin
        beat0_code = PROTO_BEATS;
      end else if (i_s_axis_tlast) begin
        beat0_code = PROTO_TLAST;
      end else if (!i_compare) begin
        beat0_code = PROTO_UNLOAD_MODE;
      end else if (!part_done || part_unloaded) begin
        beat0_code = PROTO_UNLOAD_ORDER;
      end else if (part_round) begin
        beat0_code = PROTO_STRICT_ORDER;
      end
    end else if (beat_type == PKT_END) begin
      if (beat_beats != '0) begin
        beat0_code = PROTO_BEATS;
      end else if (i_s_axis_tlast) begin
        beat0_code = PROTO_TLAST;
      end else if (|count_mismatch) begin
        beat0_code = PROTO_COUNT;
        beat0_part = mismatch_part;
      end else if (i_compare && (|unload_missing)) begin
        beat0_code = PROTO_UNLOAD_ORDER;
        beat0_part = missing_part;
      end
    end else begin
      beat0_code = PROTO_TYPE;
    end
  end

  // ==========================================================================
  // Parser
  // ==========================================================================
  logic                             drop;
  logic                             accept_packet;
  logic                             accept_pattern;
  logic                             accept_unload;
  logic                             accept_end;
  logic                             write_payload;
  logic                             error_now;
  proto_code_e                      error_code;
  logic        [NUM_PARTITIONS-1:0] part_onehot;

  always_comb begin
    part_onehot = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (head_part_r == HDR_PART_WIDTH'(p)) begin
        part_onehot[p] = 1'b1;
      end
    end
  end

  always_comb begin
    state_nxt     = state_r;
    head_take     = 1'b0;
    drop          = 1'b0;
    accept_packet = 1'b0;
    accept_end    = 1'b0;
    write_payload = 1'b0;
    error_now     = 1'b0;
    error_code    = PROTO_NONE;

    if (!i_session_open) begin
      state_nxt = ST_HEAD0;
      head_take = head_valid;
      drop      = head_valid;
    end else if (head_valid && head.stray) begin
      head_take = 1'b1;
      drop      = 1'b1;
    end else begin
      case (state_r)
        ST_HEAD0: begin
          if (head_valid) begin
            head_take = 1'b1;
            state_nxt = ST_HEAD1;
          end
        end

        // Beat 1 enters only once the credit of the packet is taken. A beat 0
        // error drops beat 1 at once.
        ST_HEAD1: begin
          if (head_code_r != PROTO_NONE) begin
            head_take  = head_valid;
            drop       = head_valid;
            error_now  = 1'b1;
            error_code = head_code_r;
            state_nxt  = ST_DISCARD;
          end else if (head_valid) begin
            head_take = 1'b1;
            if (head.last == head_is_end_r) begin
              if (head_is_end_r) begin
                accept_end = 1'b1;
                state_nxt  = ST_HEAD0;
              end else begin
                accept_packet = 1'b1;
                state_nxt     = ST_PAYLOAD;
              end
            end else begin
              error_now  = 1'b1;
              error_code = PROTO_TLAST;
              state_nxt  = ST_DISCARD;
            end
          end
        end

        ST_PAYLOAD: begin
          if (head_valid) begin
            head_take     = 1'b1;
            write_payload = 1'b1;
            if (head.last != (beats_left_r == beats_t'(1))) begin
              error_now  = 1'b1;
              error_code = PROTO_TLAST;
              state_nxt  = ST_DISCARD;
            end else if (head.last) begin
              state_nxt = ST_HEAD0;
            end
          end
        end

        default: begin
          head_take = head_valid;
          drop      = head_valid;
        end
      endcase
    end
  end

  assign accept_pattern = accept_packet & ~head_is_unload_r;
  assign accept_unload  = accept_packet & head_is_unload_r;

  // FIFO writes
  always_comb begin
    o_fifo_valid = '0;
    if (accept_packet || write_payload) begin
      o_fifo_valid = part_onehot;
    end
  end

  // Header word: group mask and flags, or the unload flag alone
  beat_t header_word;

  always_comb begin
    header_word = '0;
    if (head_is_unload_r) begin
      header_word[MASK_WORD_UNLOAD_BIT] = 1'b1;
    end else begin
      header_word[MASK_WIDTH-1:0]       = head.data[HDR_MASK_LSB+:MASK_WIDTH];
      header_word[MASK_WORD_LAST_BIT]   = head_flag_r;
      header_word[MASK_WORD_EXPECT_BIT] = head_expect_r;
    end
  end

  assign o_fifo_data = accept_packet ? header_word : head.data;

  // Header beat 0 registers, loaded at the port. The parser reads them in
  // ST_HEAD1, before the next header beat 0 can enter.
  always_ff @(posedge i_clk) begin
    if (in_head0) begin
      head_code_r      <= beat0_code;
      head_part_r      <= beat0_part;
      head_is_end_r    <= (beat_type == PKT_END);
      head_is_unload_r <= (beat_type == PKT_UNLOAD);
      head_expect_r    <= i_compare & part_started;
      head_flag_r      <= beat_flag;
      head_index_r     <= beat_index;
      head_beats_r     <= beat_beats;
    end
  end

  // Session state is held at its start value while no session runs, so the
  // credits reload only once the clear step has emptied the FIFOs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_session_open) begin
      state_r      <= ST_HEAD0;
      expected_r   <= '0;
      done_r       <= '0;
      started_r    <= '0;
      unloaded_r   <= '0;
      round_r      <= '0;
      last_known_r <= 1'b0;
      last_index_r <= '0;
      headers_r    <= '0;
      beats_left_r <= '0;
    end else begin
      state_r <= state_nxt;

      // The beat count was checked on beat 0
      if (accept_packet) begin
        beats_left_r <= head_beats_r;
      end else if (write_payload) begin
        beats_left_r <= beats_left_r - beats_t'(1);
      end

      if (accept_pattern) begin
        for (int p = 0; p < NUM_PARTITIONS; p++) begin
          if (part_onehot[p]) begin
            expected_r[p] <= head_index_r + index_t'(1);
            done_r[p]     <= head_flag_r;
            started_r[p]  <= 1'b1;
          end
        end
        if (head_flag_r && !last_known_r) begin
          last_known_r <= 1'b1;
          last_index_r <= head_index_r;
        end
      end

      if (accept_unload) begin
        unloaded_r <= unloaded_r | part_onehot;
      end

      round_r <= round_nxt;

      if ((accept_packet || accept_end) && (headers_r != '1)) begin
        headers_r <= headers_r + header_count_t'(1);
      end
    end
  end

  // Partitions whose packet of the current pattern has been accepted. The set
  // empties once it holds every active partition, so the next pattern starts.
  always_comb begin
    round_nxt = round_r;
    if (accept_packet) begin
      round_nxt = round_r | part_onehot;
    end
    if ((round_nxt & i_part_en) == i_part_en) begin
      round_nxt = '0;
    end
  end

  // ==========================================================================
  // Credits
  // ==========================================================================
  // The credit of a packet is taken in the cycle its header beat 0 enters the
  // port, from the partition and the checked beat count in that beat. Without
  // credit tready falls for beat 1, so that no payload beat is ever stalled.
  logic                        parse_stop;
  logic                        in_claim;
  logic                        hold_r;
  logic   [HDR_PART_WIDTH-1:0] hold_part_r;
  beats_t                      hold_beats_r;
  logic                        hold_mask_r;
  logic                        claim_valid;
  logic   [HDR_PART_WIDTH-1:0] claim_part;
  beats_t                      claim_beats;
  logic                        claim_mask;
  logic                        claim_fits;
  logic                        claim_take;
  logic   [NUM_PARTITIONS-1:0] claim_onehot;
  room_t  [NUM_PARTITIONS-1:0] owed_r;
  room_t  [NUM_PARTITIONS-1:0] used;
  room_t  [NUM_PARTITIONS-1:0] space;
  logic   [NUM_PARTITIONS-1:0] room_fits;
  logic   [NUM_PARTITIONS-1:0] mask_fits;

  assign parse_stop  = error_now | (state_r == ST_DISCARD);

  // A checked pattern or unload header beat 0 taken now, or a header waiting
  assign in_claim    = in_head0 & ~parse_stop & (beat0_code == PROTO_NONE) & (beat_type != PKT_END);

  assign claim_valid = in_claim | hold_r;
  assign claim_part  = hold_r ? hold_part_r : beat_part;
  assign claim_beats = hold_r ? hold_beats_r : beat_beats;
  assign claim_mask  = hold_r ? hold_mask_r : (beat_type == PKT_PATTERN);

  // Room for the header word and the payload, and a mask entry for a pattern
  // packet. Words owed by packets whose credit is taken count as used.
  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      used[p]      = room_t'(i_fifo_level[p]) + owed_r[p];
      space[p]     = room_t'(FIFO_DEPTH - 1) - used[p];
      room_fits[p] = (used[p] < room_t'(FIFO_DEPTH)) & (claim_beats <= beats_t'(space[p]));
      mask_fits[p] = mask_used_r[p] < mask_count_t'(MASK_QUEUE_DEPTH);
    end
  end

  always_comb begin
    claim_onehot = '0;
    claim_fits   = 1'b0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (claim_part == HDR_PART_WIDTH'(p)) begin
        claim_onehot[p] = 1'b1;
        claim_fits      = room_fits[p] & (mask_fits[p] | ~claim_mask);
      end
    end
  end

  assign claim_take = claim_valid & claim_fits;
  assign hold_nxt   = claim_valid & ~claim_fits & ~parse_stop & i_session_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_session_open) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_claim) begin
      hold_part_r  <= beat_part;
      hold_beats_r <= beat_beats;
      hold_mask_r  <= (beat_type == PKT_PATTERN);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (!i_rst_n || !i_session_open) begin
        owed_r[p]      <= '0;
        mask_used_r[p] <= '0;
      end else begin
        owed_r[p] <= owed_r[p] - room_t'(o_fifo_valid[p]) +
            ((claim_take && claim_onehot[p]) ? room_t'(claim_beats) + room_t'(1) : '0);

        case ({
          claim_take & claim_mask & claim_onehot[p], i_mask_free[p] & (mask_used_r[p] != '0)
        })
          2'b10:   mask_used_r[p] <= mask_used_r[p] + mask_count_t'(1);
          2'b01:   mask_used_r[p] <= mask_used_r[p] - mask_count_t'(1);
          default: mask_used_r[p] <= mask_used_r[p];
        endcase
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  logic                               proto_error_r;
  proto_code_e                        proto_code_r;
  logic          [HDR_PART_WIDTH-1:0] proto_part_r;
  header_count_t                      proto_headers_r;
  logic                               end_of_set_r;
  logic          [ COUNTER_WIDTH-1:0] dropped_r;
  logic                               stray_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      proto_error_r   <= 1'b0;
      proto_code_r    <= PROTO_NONE;
      proto_part_r    <= '0;
      proto_headers_r <= '0;
      end_of_set_r    <= 1'b0;
      dropped_r       <= '0;
      stray_r         <= 1'b0;
    end else begin
      proto_error_r <= error_now;
      if (error_now) begin
        proto_code_r    <= error_code;
        proto_part_r    <= head_part_r;
        proto_headers_r <= headers_r;
      end
      end_of_set_r <= accept_end;
      if (drop) begin
        dropped_r <= dropped_r + COUNTER_WIDTH'(1);
      end
      stray_r <= drop & head.stray;
    end
  end

  assign o_proto_error   = proto_error_r;
  assign o_proto_code    = proto_code_r;
  assign o_proto_part    = proto_part_r;
  assign o_proto_headers = proto_headers_r;
  assign o_end_of_set    = end_of_set_r;
  assign o_dropped       = dropped_r;
  assign o_stray         = stray_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  logic check_off;

  wjr_assert_off u_assert_off (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  // No transfer while in reset
  a_tready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_s_axis_tready);

  a_skid_bound :
  assert property (@(posedge i_clk) disable iff (check_off) skid_count_r <= 2'(SKID_DEPTH));

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_mask_bound
    a_mask_bound :
    assert property (@(posedge i_clk) disable iff (check_off)
      mask_used_r[p] <= mask_count_t'(MASK_QUEUE_DEPTH));
  end

  // Credit keeps every write inside its FIFO
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (check_off) (o_fifo_valid & ~i_fifo_ready) == '0);

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_owed
    a_write_owed :
    assert property (@(posedge i_clk) disable iff (check_off) o_fifo_valid[p] |-> owed_r[p] != '0);

    a_owed_bound :
    assert property (@(posedge i_clk) disable iff (check_off)
      room_t'(i_fifo_level[p]) + owed_r[p] <= room_t'(FIFO_DEPTH));
  end

  // The parser never waits, so tready falls only for beat 1 of a header
  // without credit and no payload beat is stalled
  a_stall_beat1 :
  assert property (@(posedge i_clk) disable iff (check_off) $past(
      i_rst_n
  ) && !o_s_axis_tready |-> hold_r && port_state_r == PORT_HEAD1);

  a_payload_ready :
  assert property (@(posedge i_clk) disable iff (check_off) $past(
      i_rst_n
  ) && port_state_r == PORT_PAYLOAD |-> o_s_axis_tready);

  a_skid_drains :
  assert property (@(posedge i_clk) disable iff (check_off) head_valid |-> head_take);

  a_fifo_onehot :
  assert property (@(posedge i_clk) disable iff (check_off) $onehot0(o_fifo_valid));

  a_pattern_active :
  assert property (@(posedge i_clk) disable iff (check_off)
    accept_pattern |-> (part_onehot & i_part_en) != '0);

  a_payload_count :
  assert property (@(posedge i_clk) disable iff (check_off) write_payload |-> beats_left_r != '0);

  // Unload packets
  a_unload_compare :
  assert property (@(posedge i_clk) disable iff (check_off) accept_unload |-> i_compare);

  a_unload_after_last :
  assert property (@(posedge i_clk) disable iff (check_off)
    accept_unload |-> (part_onehot & done_r & ~unloaded_r) != '0);

  a_unload_word :
  assert property (@(posedge i_clk) disable iff (check_off)
    accept_unload |-> o_fifo_data == (beat_t'(1) << MASK_WORD_UNLOAD_BIT));

  a_unload_no_mask :
  assert property (@(posedge i_clk) disable iff (check_off)
    accept_unload && (i_mask_free == '0) && i_session_open |=> $stable(
      mask_used_r
  ));

  a_expect_compare :
  assert property (@(posedge i_clk) disable iff (check_off)
    accept_pattern && o_fifo_data[MASK_WORD_EXPECT_BIT] |-> i_compare);

  a_end_unloaded :
  assert property (@(posedge i_clk) disable iff (check_off)
    accept_end && i_compare |-> (i_part_en & ~unloaded_r) == '0);

  // Strict packet order
  a_round_active :
  assert property (@(posedge i_clk) disable iff (check_off) (round_r & ~i_part_en) == '0);

  a_round_open :
  assert property (@(posedge i_clk) disable iff (check_off)
    (i_part_en != '0) |-> (round_r != i_part_en));

  a_strict_order :
  assert property (@(posedge i_clk) disable iff (check_off)
    accept_packet && i_compare |-> (part_onehot & round_r) == '0);
`endif
`endif

endmodule
