// ============================================================================
// wjr_stream_port.sv : AXI4-Stream port with per-partition FIFOs
// ============================================================================

module wjr_stream_port
  import wjr_lbist_pkg::AXIS_WIDTH;
  import wjr_lbist_pkg::CHAIN_LEN_WIDTH;
  import wjr_lbist_pkg::COMPACT_WIDTH;
  import wjr_lbist_pkg::FIFO_DEPTH;
  import wjr_lbist_pkg::MAX_CHANNELS;
  import wjr_lbist_pkg::WARMUP_WIDTH;
  import wjr_lbist_pkg::chan_mode_e;
  import wjr_stream_pkg::*;
#(
  parameter int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS
) (
  // Clocks and resets
  input  logic                                                     i_core_clk,
  input  logic                                                     i_core_rst_n,
  input  logic                                                     i_shift_clk,
  input  logic                                                     i_shift_rst_n,
  // AXI4-Stream ingress
  input  logic                                                     i_s_axis_tvalid,
  output logic                                                     o_s_axis_tready,
  input  logic       [        AXIS_WIDTH-1:0]                      i_s_axis_tdata,
  input  logic                                                     i_s_axis_tlast,
  // AXI4-Stream egress
  output logic                                                     o_m_axis_tvalid,
  input  logic                                                     i_m_axis_tready,
  output logic       [        AXIS_WIDTH-1:0]                      o_m_axis_tdata,
  output logic                                                     o_m_axis_tlast,
  // Channel interface (shift)
  input  logic       [    NUM_PARTITIONS-1:0]                      i_stim_pop,
  output logic       [    NUM_PARTITIONS-1:0][   MAX_CHANNELS-1:0] o_stim_data,
  output logic       [    NUM_PARTITIONS-1:0]                      o_stim_ok,
  output logic       [    NUM_PARTITIONS-1:0]                      o_pair_ok,
  input  logic       [    NUM_PARTITIONS-1:0]                      i_exp_pop,
  output logic       [    NUM_PARTITIONS-1:0][   MAX_CHANNELS-1:0] o_exp_data,
  output logic       [    NUM_PARTITIONS-1:0]                      o_next_ok,
  output logic       [    NUM_PARTITIONS-1:0]                      o_last,
  input  logic       [    NUM_PARTITIONS-1:0]                      i_resp_push,
  input  logic       [    NUM_PARTITIONS-1:0][  COMPACT_WIDTH-1:0] i_resp_data,
  output logic       [    NUM_PARTITIONS-1:0]                      o_resp_ok,
  output logic       [    NUM_PARTITIONS-1:0][     MASK_WIDTH-1:0] o_mask,
  input  logic       [    NUM_PARTITIONS-1:0]                      i_mask_pop,
  input  logic                                                     i_stream_clear,
  output logic                                                     o_stream_clear_done,
  // Static configuration
  input  logic       [    NUM_PARTITIONS-1:0]                      i_part_en,
  input  chan_mode_e                                               i_chan_mode,
  input  logic       [      WARMUP_WIDTH-1:0]                      i_warmup,
  input  logic       [    NUM_PARTITIONS-1:0][CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input  logic                                                     i_compare,
  // Session control (core)
  input  logic                                                     i_session_open,
  input  logic                                                     i_abort,
  input  logic                                                     i_egress_clear,
  // Status (core)
  output logic                                                     o_proto_error,
  output logic       [  PROTO_CODE_WIDTH-1:0]                      o_proto_code,
  output logic       [    HDR_PART_WIDTH-1:0]                      o_proto_part,
  output logic       [HEADER_COUNT_WIDTH-1:0]                      o_proto_headers,
  output logic                                                     o_end_of_set,
  output logic                                                     o_egress_idle,
  output logic                                                     o_ingress_idle,
  output logic       [     COUNTER_WIDTH-1:0]                      o_ingress_dropped,
  output logic       [     COUNTER_WIDTH-1:0]                      o_egress_discarded,
  output logic                                                     o_stray
);

  // Shift cycles the clear condition must hold, to cover the delay of the
  // core-side empty flag against the FIFO pointer synchronizers
  localparam int unsigned CLEAR_SETTLE = 4;
  localparam int unsigned CLEAR_WIDTH = $clog2(CLEAR_SETTLE + 1);

  // Core cycles both egress idle parts must hold, more than a shift cycle at
  // ratio 8 plus the synchronizer
  localparam int unsigned IDLE_SETTLE = 12;
  localparam int unsigned IDLE_WIDTH = $clog2(IDLE_SETTLE + 1);

  // ==========================================================================
  // Ingress
  // ==========================================================================
  // Both handshakes are closed in every cycle of a core reset, including the
  // first one, before the registers behind them have been reset
  logic ingress_tready;
  logic egress_tvalid;

  assign o_s_axis_tready = ingress_tready & i_core_rst_n;
  assign o_m_axis_tvalid = egress_tvalid & i_core_rst_n;

  logic   [NUM_PARTITIONS-1:0] in_wr_valid;
  logic   [NUM_PARTITIONS-1:0] in_wr_ready;
  beat_t                       in_wr_data;
  level_t [NUM_PARTITIONS-1:0] in_wr_level;
  logic   [NUM_PARTITIONS-1:0] in_wr_empty;
  logic   [NUM_PARTITIONS-1:0] in_rd_valid;
  logic   [NUM_PARTITIONS-1:0] in_rd_ready;
  beat_t  [NUM_PARTITIONS-1:0] in_rd_data;
  level_t [NUM_PARTITIONS-1:0] in_rd_level;
  logic   [NUM_PARTITIONS-1:0] mask_freed;
  logic   [NUM_PARTITIONS-1:0] mask_free;

  wjr_stream_ingress #(
    .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_ingress (
    .i_clk          (i_core_clk),
    .i_rst_n        (i_core_rst_n),
    .i_s_axis_tvalid(i_s_axis_tvalid),
    .o_s_axis_tready(ingress_tready),
    .i_s_axis_tdata (i_s_axis_tdata),
    .i_s_axis_tlast (i_s_axis_tlast),
    .i_part_en      (i_part_en),
    .i_chan_mode    (i_chan_mode),
    .i_warmup       (i_warmup),
    .i_chain_len    (i_chain_len),
    .i_compare      (i_compare),
    .i_session_open (i_session_open),
    .o_fifo_valid   (in_wr_valid),
    .i_fifo_ready   (in_wr_ready),
    .o_fifo_data    (in_wr_data),
    .i_fifo_level   (in_wr_level),
    .i_mask_free    (mask_free),
    .o_proto_error  (o_proto_error),
    .o_proto_code   (o_proto_code),
    .o_proto_part   (o_proto_part),
    .o_proto_headers(o_proto_headers),
    .o_end_of_set   (o_end_of_set),
    .o_dropped      (o_ingress_dropped),
    .o_stray        (o_stray)
  );

  // ==========================================================================
  // Per-partition FIFOs, unpackers, mask queues and packers
  // ==========================================================================
  logic   [NUM_PARTITIONS-1:0]                       out_wr_valid;
  logic   [NUM_PARTITIONS-1:0]                       out_wr_ready;
  beat_t  [NUM_PARTITIONS-1:0]                       out_wr_data;
  level_t [NUM_PARTITIONS-1:0]                       out_wr_level;
  logic   [NUM_PARTITIONS-1:0]                       out_wr_empty;
  logic   [NUM_PARTITIONS-1:0]                       out_rd_valid;
  logic   [NUM_PARTITIONS-1:0]                       out_rd_ready;
  beat_t  [NUM_PARTITIONS-1:0]                       out_rd_data;
  level_t [NUM_PARTITIONS-1:0]                       out_rd_level;
  logic   [NUM_PARTITIONS-1:0]                       pack_idle;
  logic   [NUM_PARTITIONS-1:0][PACKET_CNT_WIDTH-1:0] pack_packets;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    logic  mask_push;
    mask_t mask_in;
    logic  mask_room;

    wjr_fifo_dc #(
      .WIDTH(AXIS_WIDTH),
      .DEPTH(FIFO_DEPTH)
    ) u_in_fifo (
      .i_wr_clk  (i_core_clk),
      .i_wr_rst_n(i_core_rst_n),
      .i_wr_valid(in_wr_valid[p]),
      .o_wr_ready(in_wr_ready[p]),
      .i_wr_data (in_wr_data),
      .o_wr_level(in_wr_level[p]),
      .o_wr_empty(in_wr_empty[p]),
      .i_rd_clk  (i_shift_clk),
      .i_rd_rst_n(i_shift_rst_n),
      .o_rd_valid(in_rd_valid[p]),
      .i_rd_ready(in_rd_ready[p]),
      .o_rd_data (in_rd_data[p]),
      .o_rd_level(in_rd_level[p]),
      .i_rd_flush(i_stream_clear)
    );

    wjr_stream_unpack u_unpack (
      .i_clk       (i_shift_clk),
      .i_rst_n     (i_shift_rst_n),
      .i_clear     (i_stream_clear),
      .i_chan_mode (i_chan_mode),
      .i_warmup    (i_warmup),
      .i_chain_len (i_chain_len[p]),
      .i_compare   (i_compare),
      .i_fifo_valid(in_rd_valid[p]),
      .o_fifo_ready(in_rd_ready[p]),
      .i_fifo_data (in_rd_data[p]),
      .i_fifo_level(in_rd_level[p]),
      .o_mask_push (mask_push),
      .o_mask      (mask_in),
      .i_mask_room (mask_room),
      .i_pop       (i_stim_pop[p]),
      .i_exp_pop   (i_exp_pop[p]),
      .o_data      (o_stim_data[p]),
      .o_exp_data  (o_exp_data[p]),
      .o_ok        (o_stim_ok[p]),
      .o_pair_ok   (o_pair_ok[p]),
      .o_next_ok   (o_next_ok[p]),
      .o_last      (o_last[p])
    );

    wjr_stream_maskq u_maskq (
      .i_clk  (i_shift_clk),
      .i_rst_n(i_shift_rst_n),
      .i_clear(i_stream_clear),
      .i_push (mask_push),
      .i_mask (mask_in),
      .o_room (mask_room),
      .o_head (o_mask[p]),
      .i_pop  (i_mask_pop[p]),
      .o_free (mask_freed[p])
    );

    // Mask entries are freed at most once a pattern
    wjr_sync_pulse u_mask_free_sync (
      .i_src_clk  (i_shift_clk),
      .i_src_rst_n(i_shift_rst_n),
      .i_src_pulse(mask_freed[p]),
      .i_dst_clk  (i_core_clk),
      .i_dst_rst_n(i_core_rst_n),
      .o_dst_pulse(mask_free[p])
    );

    wjr_stream_pack u_pack (
      .i_clk       (i_shift_clk),
      .i_rst_n     (i_shift_rst_n),
      .i_clear     (i_stream_clear),
      .i_chan_mode (i_chan_mode),
      .i_chain_len (i_chain_len[p]),
      .i_push      (i_resp_push[p]),
      .i_data      (i_resp_data[p]),
      .o_ok        (o_resp_ok[p]),
      .o_fifo_valid(out_wr_valid[p]),
      .i_fifo_ready(out_wr_ready[p]),
      .o_fifo_data (out_wr_data[p]),
      .i_fifo_level(out_wr_level[p]),
      .o_idle      (pack_idle[p]),
      .o_packets   (pack_packets[p])
    );

    wjr_fifo_dc #(
      .WIDTH(AXIS_WIDTH),
      .DEPTH(FIFO_DEPTH)
    ) u_out_fifo (
      .i_wr_clk  (i_shift_clk),
      .i_wr_rst_n(i_shift_rst_n),
      .i_wr_valid(out_wr_valid[p]),
      .o_wr_ready(out_wr_ready[p]),
      .i_wr_data (out_wr_data[p]),
      .o_wr_level(out_wr_level[p]),
      .o_wr_empty(out_wr_empty[p]),
      .i_rd_clk  (i_core_clk),
      .i_rd_rst_n(i_core_rst_n),
      .o_rd_valid(out_rd_valid[p]),
      .i_rd_ready(out_rd_ready[p]),
      .o_rd_data (out_rd_data[p]),
      .o_rd_level(out_rd_level[p]),
      .i_rd_flush(i_egress_clear)
    );
  end

  // ==========================================================================
  // Egress
  // ==========================================================================
  logic egress_core_idle;
  logic shift_idle_r;
  logic shift_idle_core;

  wjr_stream_egress #(
    .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_egress (
    .i_clk          (i_core_clk),
    .i_rst_n        (i_core_rst_n),
    .o_m_axis_tvalid(egress_tvalid),
    .i_m_axis_tready(i_m_axis_tready),
    .o_m_axis_tdata (o_m_axis_tdata),
    .o_m_axis_tlast (o_m_axis_tlast),
    .i_chan_mode    (i_chan_mode),
    .i_chain_len    (i_chain_len),
    .i_abort        (i_abort),
    .i_clear        (i_egress_clear),
    .i_fifo_valid   (out_rd_valid),
    .o_fifo_ready   (out_rd_ready),
    .i_fifo_data    (out_rd_data),
    .i_fifo_level   (out_rd_level),
    .i_packets      (pack_packets),
    .o_idle         (egress_core_idle),
    .o_discarded    (o_egress_discarded)
  );

  // ==========================================================================
  // Egress idle
  // ==========================================================================
  // Idle means every packer, both sides of every egress FIFO, the framer and
  // its output buffer are empty. A word stays visible on the write side until
  // the core has read it, so the shift-side flag has no gap within a packet.
  always_ff @(posedge i_shift_clk) begin
    if (!i_shift_rst_n) begin
      shift_idle_r <= 1'b1;
    end else begin
      shift_idle_r <= (&pack_idle) & (&out_wr_empty);
    end
  end

  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_shift_idle_sync (
    .i_clk  (i_core_clk),
    .i_rst_n(i_core_rst_n),
    .i_d    (shift_idle_r),
    .o_q    (shift_idle_core)
  );

  // The shift-side flag reaches the core up to one slowest shift cycle and
  // the synchronizer after a first push into an empty port, so idle is
  // reported only once both parts have read idle for longer than that.
  logic [IDLE_WIDTH-1:0] idle_cnt_r;

  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n || !(egress_core_idle && shift_idle_core)) begin
      idle_cnt_r <= '0;
    end else if (idle_cnt_r != IDLE_WIDTH'(IDLE_SETTLE)) begin
      idle_cnt_r <= idle_cnt_r + IDLE_WIDTH'(1);
    end
  end

  assign o_egress_idle = (idle_cnt_r == IDLE_WIDTH'(IDLE_SETTLE));

  // ==========================================================================
  // Clear handshake
  // ==========================================================================
  logic                   ingress_idle_r;
  logic                   core_empty_r;
  logic                   core_empty_shift;
  logic                   shift_empty;
  logic [CLEAR_WIDTH-1:0] settle_r;
  logic                   clear_done_r;

  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      ingress_idle_r <= 1'b0;
      core_empty_r   <= 1'b0;
    end else begin
      ingress_idle_r <= &in_wr_empty;
      core_empty_r   <= (&in_wr_empty) & ~(|out_rd_valid) & (out_rd_level == '0);
    end
  end

  assign o_ingress_idle = ingress_idle_r;

  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_core_empty_sync (
    .i_clk  (i_shift_clk),
    .i_rst_n(i_shift_rst_n),
    .i_d    (core_empty_r),
    .o_q    (core_empty_shift)
  );

  assign shift_empty = (in_rd_level == '0) & ~(|in_rd_valid) & (&out_wr_empty);

  always_ff @(posedge i_shift_clk) begin
    if (!i_shift_rst_n || !i_stream_clear) begin
      settle_r     <= '0;
      clear_done_r <= 1'b0;
    end else begin
      if (!(shift_empty && core_empty_shift)) begin
        settle_r <= '0;
      end else if (settle_r != CLEAR_WIDTH'(CLEAR_SETTLE)) begin
        settle_r <= settle_r + CLEAR_WIDTH'(1);
      end
      clear_done_r <= (settle_r == CLEAR_WIDTH'(CLEAR_SETTLE));
    end
  end

  assign o_stream_clear_done = clear_done_r & i_stream_clear;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  logic check_off;

  wjr_assert_off u_assert_off (
    .i_clk  (i_shift_clk),
    .i_rst_n(i_shift_rst_n),
    .o_off  (check_off)
  );

  a_clear_done_in_clear :
  assert property (@(posedge i_shift_clk) disable iff (check_off)
    o_stream_clear_done |-> i_stream_clear);

  // Nothing is written into the shift side while it is cleared
  // A compare session sends no response
  a_no_response_in_compare :
  assert property (@(posedge i_shift_clk) disable iff (check_off) i_compare |-> i_resp_push == '0);

  a_no_egress_write_in_clear :
  assert property (@(posedge i_shift_clk) disable iff (check_off)
    i_stream_clear |-> out_wr_valid == '0);
`endif
`endif

endmodule
