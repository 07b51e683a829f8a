// ============================================================================
// wjr_stream_unpack.sv : Ingress words to channel cycles, per partition
// ============================================================================

module wjr_stream_unpack
  import wjr_lbist_pkg::*;
  import wjr_stream_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_clear,
  // Static configuration
  input  chan_mode_e                       i_chan_mode,
  input  logic       [   WARMUP_WIDTH-1:0] i_warmup,
  input  logic       [CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input  logic                             i_compare,
  // Ingress FIFO read side
  input  logic                             i_fifo_valid,
  output logic                             o_fifo_ready,
  input  beat_t                            i_fifo_data,
  input  level_t                           i_fifo_level,
  // Mask queue
  output logic                             o_mask_push,
  output mask_t                            o_mask,
  input  logic                             i_mask_room,
  // Channel interface
  input  logic                             i_pop,
  input  logic                             i_exp_pop,
  output logic       [   MAX_CHANNELS-1:0] o_data,
  output logic       [   MAX_CHANNELS-1:0] o_exp_data,
  output logic                             o_ok,
  output logic                             o_pair_ok,
  output logic                             o_next_ok,
  output logic                             o_last
);

  // Both word registers together hold up to two words of cycles
  typedef logic [WORD_CYCLE_WIDTH:0] held_t;

  // ==========================================================================
  // Packet sizes
  // ==========================================================================
  logic         [CHAN_SHIFT_WIDTH-1:0] chan_shift_r;
  cycles_t                             packet_cycles_r;
  beats_t                              packet_words_r;
  word_cycles_t                        full_cycles_r;
  word_cycles_t                        tail_cycles_r;
  beats_t                              spare_words_r;

  // Compare packets: pattern packets with expected bits, and unload packets
  cycles_t                             exp_cycles_r;
  beats_t                              exp_words_r;
  word_cycles_t                        exp_tail_r;
  beats_t                              exp_spare_r;
  cycles_t                             unload_cycles_r;
  beats_t                              unload_words_r;
  word_cycles_t                        unload_tail_r;

  // Words beyond the warm-up words of a packet
  always_ff @(posedge i_clk) begin
    chan_shift_r    <= chan_shift(i_chan_mode);
    packet_cycles_r <= cycles_t'(i_warmup) + cycles_t'(i_chain_len);
    packet_words_r  <= beats_for(packet_cycles_r, i_chan_mode);
    full_cycles_r   <= word_cycles(i_chan_mode);
    tail_cycles_r   <= tail_cycles(packet_cycles_r, i_chan_mode);
    spare_words_r   <= packet_words_r - beats_for(cycles_t'(i_warmup), i_chan_mode);
    exp_cycles_r    <= packet_cycles_r + cycles_t'(i_chain_len);
    exp_words_r     <= beats_for(exp_cycles_r, i_chan_mode);
    exp_tail_r      <= tail_cycles(exp_cycles_r, i_chan_mode);
    exp_spare_r     <= exp_words_r - beats_for(cycles_t'(i_warmup), i_chan_mode);
    unload_cycles_r <= cycles_t'(i_chain_len);
    unload_words_r  <= beats_for(unload_cycles_r, i_chan_mode);
    unload_tail_r   <= tail_cycles(unload_cycles_r, i_chan_mode);
  end

  // ==========================================================================
  // Header word at the FIFO head
  // ==========================================================================
  logic         head_expected;
  logic         head_unload;
  logic         head_last;
  cycles_t      head_cycles;
  beats_t       head_words;
  word_cycles_t head_tail;
  beats_t       head_spare;

  assign head_expected = i_compare & i_fifo_data[MASK_WORD_EXPECT_BIT];
  assign head_unload   = i_compare & i_fifo_data[MASK_WORD_UNLOAD_BIT];

  // The last flag stays up through the unload packet that follows the last pattern
  assign head_last     = i_fifo_data[MASK_WORD_LAST_BIT] | head_unload;

  always_comb begin
    head_cycles = packet_cycles_r;
    head_words  = packet_words_r;
    head_tail   = tail_cycles_r;
    head_spare  = spare_words_r;
    if (head_unload) begin
      head_cycles = unload_cycles_r;
      head_words  = unload_words_r;
      head_tail   = unload_tail_r;
      head_spare  = unload_words_r;
    end else if (head_expected) begin
      head_cycles = exp_cycles_r;
      head_words  = exp_words_r;
      head_tail   = exp_tail_r;
      head_spare  = exp_spare_r;
    end
  end

  // ==========================================================================
  // Fetch from the FIFO
  // ==========================================================================
  beats_t       fetch_left_r;
  word_cycles_t fetch_tail_r;
  beats_t       fetch_spare_r;
  logic         take_mask;
  logic         take_word;
  logic         next_word_free;
  word_cycles_t fetch_cycles;

  // Current and next word
  beat_t        current_word_r;
  word_cycles_t current_cycles_r;
  beat_t        next_word_r;
  word_cycles_t next_cycles_r;
  logic         next_valid_r;
  logic         refill;
  logic         straddle;
  word_cycles_t pops;
  held_t        held;

  // Packets: the one being popped and the one whose header is taken after it
  logic         packet_valid_r;
  cycles_t      packet_left_r;
  logic         packet_last_r;
  logic         packet_expected_r;
  logic         follow_valid_r;
  logic         follow_last_r;
  cycles_t      follow_cycles_r;
  logic         follow_expected_r;
  logic         finish;
  logic         words_ok_r;
  cycles_t      packet_after;

  // Expected bits come first within an advance, so a pair of pops takes two
  // consecutive channel cycles
  assign pops = word_cycles_t'(i_pop) + word_cycles_t'(i_exp_pop);
  assign refill = (current_cycles_r <= pops);
  assign straddle = (current_cycles_r < pops);
  assign next_word_free = ~next_valid_r | refill;

  // An unload packet takes no mask entry
  assign take_mask = ~i_clear & i_fifo_valid & (fetch_left_r == '0) & ~follow_valid_r &
      (i_mask_room | head_unload);
  assign take_word = ~i_clear & i_fifo_valid & (fetch_left_r != '0) & next_word_free;

  assign fetch_cycles = (fetch_left_r == beats_t'(1)) ? fetch_tail_r : full_cycles_r;

  assign o_fifo_ready = take_mask | take_word;
  assign o_mask_push = take_mask & ~head_unload;
  assign o_mask = i_fifo_data[HDR_MASK_LSB+:MASK_WIDTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fetch_left_r  <= '0;
      fetch_tail_r  <= '0;
      fetch_spare_r <= '0;
    end else if (take_mask) begin
      fetch_left_r  <= head_words;
      fetch_tail_r  <= head_tail;
      fetch_spare_r <= head_spare;
    end else if (take_word) begin
      fetch_left_r <= fetch_left_r - beats_t'(1);
    end
  end

  // ==========================================================================
  // Word registers
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      current_cycles_r <= '0;
      next_valid_r     <= 1'b0;
      next_cycles_r    <= '0;
    end else begin
      if (refill) begin
        if (!next_valid_r) begin
          current_cycles_r <= '0;
        end else if (straddle) begin
          current_cycles_r <= next_cycles_r - word_cycles_t'(1);
        end else begin
          current_cycles_r <= next_cycles_r;
        end
      end else begin
        current_cycles_r <= current_cycles_r - pops;
      end

      if (take_word) begin
        next_valid_r  <= 1'b1;
        next_cycles_r <= fetch_cycles;
      end else if (refill) begin
        next_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (refill) begin
      current_word_r <= straddle ? (next_word_r >> (1 << chan_shift_r)) : next_word_r;
    end else if (pops != '0) begin
      current_word_r <= current_word_r >> (pops << chan_shift_r);
    end
    if (take_word) begin
      next_word_r <= i_fifo_data;
    end
  end

  // ==========================================================================
  // Packet tracking
  // ==========================================================================
  assign packet_after = packet_left_r - cycles_t'(pops);
  assign finish       = (pops != '0) & packet_valid_r & (packet_after == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      packet_valid_r <= 1'b0;
      packet_left_r  <= '0;
      packet_last_r  <= 1'b0;
      follow_valid_r <= 1'b0;
      follow_last_r  <= 1'b0;
    end else begin
      // The last flag stays up after the final packet is consumed
      if (finish && follow_valid_r) begin
        packet_left_r <= follow_cycles_r;
        packet_last_r <= follow_last_r;
      end else if (take_mask && (!packet_valid_r || finish)) begin
        packet_valid_r <= 1'b1;
        packet_left_r  <= head_cycles;
        packet_last_r  <= head_last;
      end else if (finish) begin
        packet_valid_r <= 1'b0;
        packet_left_r  <= '0;
      end else if (pops != '0) begin
        packet_left_r <= packet_after;
      end

      if (take_mask && packet_valid_r && !finish) begin
        follow_valid_r <= 1'b1;
        follow_last_r  <= head_last;
      end else if (finish) begin
        follow_valid_r <= 1'b0;
      end
    end
  end

  // Size and kind of both packets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      packet_expected_r <= 1'b0;
      follow_cycles_r   <= '0;
      follow_expected_r <= 1'b0;
    end else begin
      if (finish && follow_valid_r) begin
        packet_expected_r <= follow_expected_r;
      end else if (take_mask && (!packet_valid_r || finish)) begin
        packet_expected_r <= head_expected | head_unload;
      end

      if (take_mask && packet_valid_r && !finish) begin
        follow_cycles_r   <= head_cycles;
        follow_expected_r <= head_expected | head_unload;
      end
    end
  end

  // The following packet's warm-up words are present once the FIFO holds
  // all of its words that are not fetched yet, less those beyond the
  // warm-up. The warm-up leads the packet's bit stream also in a compare
  // session. The sum only grows while the packet waits, so a registered copy
  // is safe.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      words_ok_r <= 1'b0;
    end else begin
      words_ok_r <= follow_valid_r & ~finish &
          ((beats_t'(i_fifo_level) + fetch_spare_r) >= fetch_left_r);
    end
  end

  // ==========================================================================
  // Channel interface
  // ==========================================================================
  logic [MAX_CHANNELS-1:0] first_cycle;
  logic [MAX_CHANNELS-1:0] second_cycle;
  logic [MAX_CHANNELS-1:0] channel_mask;

  assign channel_mask = MAX_CHANNELS'((1 << (1 << chan_shift_r)) - 1);
  assign first_cycle = current_word_r[MAX_CHANNELS-1:0];
  assign second_cycle = (current_cycles_r > word_cycles_t'(1)) ?
      MAX_CHANNELS'(current_word_r >> (1 << chan_shift_r)) : next_word_r[MAX_CHANNELS-1:0];

  assign o_data = i_exp_pop ? second_cycle : first_cycle;
  assign o_exp_data = first_cycle & channel_mask;

  // Channel cycles held after this cycle's pops
  assign held = held_t'(current_cycles_r) + (next_valid_r ? held_t'(next_cycles_r) : '0);

  assign o_ok = ~i_clear & (held > held_t'(pops));
  assign o_pair_ok = ~i_clear & (held > held_t'(pops) + held_t'(1));

  // The cycles of the last advance are all that is left of the current packet
  // after this cycle's pops: its stimulus, and in a compare packet possibly
  // the expected bits before it
  assign o_next_ok = ~i_clear & packet_valid_r & follow_valid_r & words_ok_r &
      ((packet_after == cycles_t'(1)) | ((packet_after == cycles_t'(2)) & packet_expected_r));

  assign o_last = packet_last_r;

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

  // Every pop finds its channel cycles
  a_pop_data :
  assert property (@(posedge i_clk) disable iff (check_off || i_clear)
    (pops != '0) |-> (current_cycles_r != '0) && (held >= held_t'(pops)));

  a_pop_packet :
  assert property (@(posedge i_clk) disable iff (check_off || i_clear)
    (pops != '0) |-> packet_valid_r);

  // The expected and stimulus cycles of one advance belong to one packet
  a_pair_in_packet :
  assert property (@(posedge i_clk) disable iff (check_off || i_clear)
    (pops != '0) |-> packet_left_r >= cycles_t'(pops));

  // The previous cycle's ok covers this cycle's pops
  a_pop_announced :
  assert property (@(posedge i_clk) disable iff (check_off || i_clear) !o_ok |=> (pops == '0) || $past(
      i_clear
  ));

  a_pair_announced :
  assert property (@(posedge i_clk) disable iff (check_off || i_clear)
    !o_pair_ok |=> (pops != word_cycles_t'(2)) || $past(
      i_clear
  ));

  // Expected bits only from a packet that carries them
  a_expected_packet :
  assert property (@(posedge i_clk) disable iff (check_off || i_clear)
    i_exp_pop |-> packet_expected_r);

  a_mask_room :
  assert property (@(posedge i_clk) disable iff (check_off) o_mask_push |-> i_mask_room);

  a_follow_needs_packet :
  assert property (@(posedge i_clk) disable iff (check_off) follow_valid_r |-> packet_valid_r);

  a_word_cycles :
  assert property (@(posedge i_clk) disable iff (check_off)
    current_cycles_r <= full_cycles_r && next_cycles_r <= full_cycles_r);
`endif
`endif

endmodule
