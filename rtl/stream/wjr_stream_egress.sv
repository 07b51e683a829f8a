// ============================================================================
// wjr_stream_egress.sv : Response packet arbiter and framer
// ============================================================================

module wjr_stream_egress
  import wjr_lbist_pkg::AXIS_WIDTH;
  import wjr_lbist_pkg::BEAT_CNT_WIDTH;
  import wjr_lbist_pkg::CHAIN_LEN_WIDTH;
  import wjr_lbist_pkg::PATTERN_WIDTH;
  import wjr_lbist_pkg::PKT_RESPONSE;
  import wjr_lbist_pkg::chan_mode_e;
  import wjr_stream_pkg::*;
#(
  parameter int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS
) (
  input  logic                                                  i_clk,
  input  logic                                                  i_rst_n,
  // AXI4-Stream master
  output logic                                                  o_m_axis_tvalid,
  input  logic                                                  i_m_axis_tready,
  output logic       [    AXIS_WIDTH-1:0]                       o_m_axis_tdata,
  output logic                                                  o_m_axis_tlast,
  // Static configuration
  input  chan_mode_e                                            i_chan_mode,
  input  logic       [NUM_PARTITIONS-1:0][ CHAIN_LEN_WIDTH-1:0] i_chain_len,
  // Session
  input  logic                                                  i_abort,
  input  logic                                                  i_clear,
  // Egress FIFO read sides
  input  logic       [NUM_PARTITIONS-1:0]                       i_fifo_valid,
  output logic       [NUM_PARTITIONS-1:0]                       o_fifo_ready,
  input  logic       [NUM_PARTITIONS-1:0][      AXIS_WIDTH-1:0] i_fifo_data,
  input  logic       [NUM_PARTITIONS-1:0][     LEVEL_WIDTH-1:0] i_fifo_level,
  // Packets completed by the packers (shift, Gray count)
  input  logic       [NUM_PARTITIONS-1:0][PACKET_CNT_WIDTH-1:0] i_packets,
  // Status
  output logic                                                  o_idle,
  output logic       [ COUNTER_WIDTH-1:0]                       o_discarded
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned GRANT_WIDTH = (NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1;
  localparam int unsigned SUM_WIDTH = PACKET_CNT_WIDTH + $clog2(NUM_PARTITIONS + 1);
  localparam int unsigned SYNC_STAGES = 2;

  typedef logic [GRANT_WIDTH-1:0] grant_t;
  typedef logic [PATTERN_WIDTH-1:0] index_t;
  typedef logic [SUM_WIDTH-1:0] sum_t;
  typedef logic [PACKET_CNT_WIDTH-1:0] packet_cnt_t;

  typedef struct packed {
    logic  last;
    beat_t data;
  } out_entry_t;

  typedef enum logic [1:0] {
    EG_IDLE,
    EG_HEAD1,
    EG_PAYLOAD
  } egress_state_e;

  // ==========================================================================
  // Per-partition sizes
  // ==========================================================================
  beats_t [NUM_PARTITIONS-1:0] packet_beats_r;
  beat_t  [NUM_PARTITIONS-1:0] head1_r;
  beat_t  [NUM_PARTITIONS-1:0] head1_nxt;

  always_comb begin
    head1_nxt = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      head1_nxt[p][HDR_LEN_LSB+:HDR_LEN_WIDTH]   = HDR_LEN_WIDTH'(i_chain_len[p]);
      head1_nxt[p][HDR_CHAN_LSB+:HDR_CHAN_WIDTH] = chan_count(i_chan_mode);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      packet_beats_r[p] <= beats_for(cycles_t'(i_chain_len[p]), i_chan_mode);
    end
    head1_r <= head1_nxt;
  end

  // ==========================================================================
  // Complete packets waiting
  // ==========================================================================
  // Every word in a FIFO is either part of a packet already counted (started
  // or waiting) or not yet counted. A packet is counted once the uncounted
  // words reach its size, which needs no divide.
  level_t [NUM_PARTITIONS-1:0] counted_r;
  level_t [NUM_PARTITIONS-1:0] waiting_r;
  logic   [NUM_PARTITIONS-1:0] arrive;
  logic   [NUM_PARTITIONS-1:0] word_taken;
  logic   [NUM_PARTITIONS-1:0] grant_onehot;
  logic   [NUM_PARTITIONS-1:0] waiting_any;
  logic                        clear_d_r;
  logic                        clear_end;

  assign clear_end  = clear_d_r & ~i_clear;

  assign word_taken = o_fifo_ready & i_fifo_valid;

  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      arrive[p] = ~i_clear & (packet_beats_r[p] != '0) &
          ((LEVEL_WIDTH + 1)'(i_fifo_level[p]) >=
           (LEVEL_WIDTH + 1)'(counted_r[p]) + (LEVEL_WIDTH + 1)'(packet_beats_r[p]));
      waiting_any[p] = (waiting_r[p] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (!i_rst_n || i_clear) begin
        counted_r[p] <= '0;
        waiting_r[p] <= '0;
      end else begin
        counted_r[p] <= counted_r[p] - level_t'(word_taken[p]) +
            (arrive[p] ? level_t'(packet_beats_r[p]) : '0);
        waiting_r[p] <= waiting_r[p] + level_t'(arrive[p]) - level_t'(grant_onehot[p]);
      end
    end
  end

  // ==========================================================================
  // Discarded packets
  // ==========================================================================
  // Every packet that a packer completed and whose header never left is
  // discarded. The count is taken when the clear step ends, when the shift
  // side has been quiet for longer than the synchronizer takes, so a packet
  // completed just before the clear is counted too.
  logic        [NUM_PARTITIONS-1:0][PACKET_CNT_WIDTH-1:0] packets_gray;
  packet_cnt_t [NUM_PARTITIONS-1:0]                       completed;
  packet_cnt_t [NUM_PARTITIONS-1:0]                       accounted_r;
  packet_cnt_t [NUM_PARTITIONS-1:0]                       pending_r;
  sum_t                                                   discard_sum;
  sum_t                                                   discard_sum_r;
  logic                                                   discard_add_r;
  logic        [ COUNTER_WIDTH-1:0]                       discarded_r;

  wjr_sync_bit #(
    .WIDTH      (NUM_PARTITIONS * PACKET_CNT_WIDTH),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE('0)
  ) u_packets_sync (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (i_packets),
    .o_q    (packets_gray)
  );

  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      completed[p][PACKET_CNT_WIDTH-1] = packets_gray[p][PACKET_CNT_WIDTH-1];
      for (int b = PACKET_CNT_WIDTH - 2; b >= 0; b--) begin
        completed[p][b] = completed[p][b+1] ^ packets_gray[p][b];
      end
    end
  end

  always_comb begin
    discard_sum = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      discard_sum = discard_sum + sum_t'(pending_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_d_r     <= 1'b0;
      accounted_r   <= '0;
      pending_r     <= '0;
      discard_add_r <= 1'b0;
      discard_sum_r <= '0;
      discarded_r   <= '0;
    end else begin
      clear_d_r <= i_clear;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        pending_r[p] <= completed[p] - accounted_r[p];
        if (clear_end) begin
          accounted_r[p] <= completed[p];
        end else begin
          accounted_r[p] <= accounted_r[p] + packet_cnt_t'(grant_onehot[p]);
        end
      end
      discard_add_r <= clear_end;
      if (clear_end) begin
        discard_sum_r <= discard_sum;
      end
      if (discard_add_r) begin
        discarded_r <= discarded_r + COUNTER_WIDTH'(discard_sum_r);
      end
    end
  end

  assign o_discarded = discarded_r;

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  out_entry_t [OUT_DEPTH-1:0] out_r;
  out_entry_t [OUT_DEPTH-1:0] out_nxt;
  logic       [          1:0] out_count_r;
  logic                       out_take;
  logic                       out_slot;
  logic                       emit;
  out_entry_t                 emit_entry;
  logic                       can_emit;
  logic                       can_start;

  assign out_take  = (out_count_r != 2'd0) & i_m_axis_tready;
  assign can_emit  = (out_count_r < 2'(OUT_DEPTH));
  assign out_slot  = out_count_r[0] & ~out_take;

  // A header beat 0 is written only into the port-facing slot, so it is on
  // the port in the next cycle. A header queued behind the last beat of the
  // packet before it could not be withdrawn at an abort.
  assign can_start = (out_count_r == 2'd0) | ((out_count_r == 2'd1) & i_m_axis_tready);

  always_comb begin
    out_nxt = out_r;
    if (out_take) begin
      out_nxt[0] = out_r[1];
    end
    if (emit) begin
      out_nxt[out_slot] = emit_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= 2'd0;
    end else begin
      out_count_r <= out_count_r + 2'(emit) - 2'(out_take);
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  assign o_m_axis_tvalid = (out_count_r != 2'd0);
  assign o_m_axis_tdata  = out_r[0].data;
  assign o_m_axis_tlast  = out_r[0].last;

  // ==========================================================================
  // Packet framing
  // ==========================================================================
  egress_state_e                      state_r;
  egress_state_e                      state_nxt;
  grant_t                             grant_r;
  grant_t                             last_grant_r;
  grant_t                             pick;
  logic                               pick_valid;
  index_t        [NUM_PARTITIONS-1:0] index_r;
  index_t                             packet_index_r;
  beats_t                             beats_left_r;
  logic                               abort_r;
  logic                               zero_fill_r;
  logic                               stop;
  grant_t                             candidate;
  beat_t                              head0;
  beat_t                              payload;
  logic                               payload_valid;
  logic                               payload_zero;

  assign stop = abort_r | i_abort | i_clear;

  // Round robin, starting after the last grant
  always_comb begin
    pick       = last_grant_r;
    pick_valid = 1'b0;
    candidate  = '0;
    for (int offset = NUM_PARTITIONS; offset >= 1; offset--) begin
      candidate = grant_t'((int'(last_grant_r) + offset) % NUM_PARTITIONS);
      if (waiting_any[candidate]) begin
        pick       = grant_t'(candidate);
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    head0                                = '0;
    head0[HDR_TYPE_LSB+:HDR_TYPE_WIDTH]  = PKT_RESPONSE;
    head0[HDR_PART_LSB+:HDR_PART_WIDTH]  = HDR_PART_WIDTH'(pick);
    head0[HDR_BEATS_LSB+:BEAT_CNT_WIDTH] = packet_beats_r[pick];
    head0[HDR_INDEX_LSB+:PATTERN_WIDTH]  = index_r[pick];
  end

  // After an abort the open packet takes zeros once its FIFO is cleared
  assign payload_zero  = zero_fill_r | i_clear;
  assign payload_valid = payload_zero | i_fifo_valid[grant_r];
  assign payload       = payload_zero ? '0 : i_fifo_data[grant_r];

  always_comb begin
    state_nxt    = state_r;
    emit         = 1'b0;
    emit_entry   = '{last: 1'b0, data: '0};
    grant_onehot = '0;
    o_fifo_ready = '0;

    case (state_r)
      EG_IDLE: begin
        if (can_start && pick_valid && !stop) begin
          emit               = 1'b1;
          emit_entry.data    = head0;
          grant_onehot[pick] = 1'b1;
          state_nxt          = EG_HEAD1;
        end
      end

      EG_HEAD1: begin
        if (can_emit) begin
          emit            = 1'b1;
          emit_entry.data = head1_r[grant_r];
          state_nxt       = EG_PAYLOAD;
        end
      end

      default: begin
        if (can_emit && payload_valid) begin
          emit                  = 1'b1;
          emit_entry.data       = payload;
          emit_entry.last       = (beats_left_r == beats_t'(1));
          o_fifo_ready[grant_r] = ~payload_zero;
          if (beats_left_r == beats_t'(1)) begin
            state_nxt = EG_IDLE;
          end
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= EG_IDLE;
      grant_r      <= '0;
      last_grant_r <= grant_t'(NUM_PARTITIONS - 1);
      beats_left_r <= '0;
      abort_r      <= 1'b0;
      zero_fill_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;

      if (grant_onehot != '0) begin
        grant_r      <= pick;
        last_grant_r <= pick;
        beats_left_r <= packet_beats_r[pick];
      end else if (emit && state_r == EG_PAYLOAD) begin
        beats_left_r <= beats_left_r - beats_t'(1);
      end

      if (i_clear) begin
        abort_r <= 1'b0;
      end else if (i_abort) begin
        abort_r <= 1'b1;
      end

      // A packet open across a clear never takes data of the next session
      if (state_nxt == EG_IDLE) begin
        zero_fill_r <= 1'b0;
      end else if (i_clear) begin
        zero_fill_r <= 1'b1;
      end
    end
  end

  // Pattern index of each partition's next response packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      index_r        <= '0;
      packet_index_r <= '0;
    end else begin
      if (grant_onehot != '0) begin
        packet_index_r <= index_r[pick];
      end
      if (state_r == EG_HEAD1 && emit) begin
        index_r[grant_r] <= packet_index_r + index_t'(1);
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  logic fifos_empty;

  always_comb begin
    fifos_empty = 1'b1;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      fifos_empty &= (i_fifo_level[p] == '0) & ~i_fifo_valid[p];
    end
  end

  assign o_idle = (state_r == EG_IDLE) & (out_count_r == 2'd0) & fifos_empty;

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

  // AXI4-Stream: a presented beat stays until taken
  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_m_axis_tvalid && !i_m_axis_tready |=>
      o_m_axis_tvalid && $stable(
      o_m_axis_tdata
  ) && $stable(
      o_m_axis_tlast
  ));

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_axis_tvalid);

  a_out_bound :
  assert property (@(posedge i_clk) disable iff (check_off) out_count_r <= 2'(OUT_DEPTH));

  // Every header in the output buffer is offered at the port
  a_head_port_slot :
  assert property (@(posedge i_clk) disable iff (check_off)
    state_r == EG_IDLE && emit |-> !out_slot);

  a_no_start_stopped :
  assert property (@(posedge i_clk) disable iff (check_off) stop |-> grant_onehot == '0);

  a_head_offered :
  assert property (@(posedge i_clk) disable iff (check_off)
    state_r == EG_IDLE && emit |=> o_m_axis_tvalid && o_m_axis_tdata == $past(
      emit_entry.data
  ));

  // A granted packet is complete, so its words never run dry before a clear
  a_payload_present :
  assert property (@(posedge i_clk) disable iff (check_off)
    state_r == EG_PAYLOAD && can_emit && !payload_zero |-> i_fifo_valid[grant_r]);

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_counted
    a_counted_bound :
    assert property (@(posedge i_clk) disable iff (check_off || i_clear)
      counted_r[p] <= i_fifo_level[p]);
  end
`endif
`endif

endmodule
