// ============================================================================
// wjr_stream_pkg.sv : Stream packet fields and sizing functions
// ============================================================================

package wjr_stream_pkg;

  import wjr_lbist_pkg::*;

  // ==========================================================================
  // Packet header fields
  // ==========================================================================
  // Beat 0
  localparam int unsigned HDR_TYPE_LSB = 0;
  localparam int unsigned HDR_TYPE_WIDTH = 4;
  localparam int unsigned HDR_PART_LSB = 8;
  localparam int unsigned HDR_PART_WIDTH = 3;
  localparam int unsigned HDR_BEATS_LSB = 16;
  localparam int unsigned HDR_LAST_BIT = 28;
  localparam int unsigned HDR_INDEX_LSB = 32;

  // Beat 1
  localparam int unsigned MASK_WIDTH = 32;
  localparam int unsigned HDR_MASK_LSB = 0;
  localparam int unsigned HDR_LEN_LSB = 0;
  localparam int unsigned HDR_LEN_WIDTH = 16;
  localparam int unsigned HDR_CHAN_LSB = 16;
  localparam int unsigned HDR_CHAN_WIDTH = 4;

  // Ingress FIFO mask word: mask in the low bits, flags above
  localparam int unsigned MASK_WORD_LAST_BIT = MASK_WIDTH;
  localparam int unsigned MASK_WORD_EXPECT_BIT = MASK_WIDTH + 1;
  localparam int unsigned MASK_WORD_UNLOAD_BIT = MASK_WIDTH + 2;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned CYCLE_WIDTH = CHAIN_LEN_WIDTH + 1;
  localparam int unsigned LEVEL_WIDTH = FIFO_ADDR_WIDTH + 1;
  localparam int unsigned WORD_CYCLE_WIDTH = $clog2(AXIS_WIDTH / 2 + 1);
  localparam int unsigned CHAN_SHIFT_WIDTH = 2;
  localparam int unsigned PROTO_CODE_WIDTH = 4;
  localparam int unsigned HEADER_COUNT_WIDTH = 16;
  localparam int unsigned COUNTER_WIDTH = 32;
  localparam int unsigned BEAT_SHIFT = $clog2(AXIS_WIDTH);

  // Completed response packets, counted modulo a range above the most that
  // an egress FIFO can hold
  localparam int unsigned PACKET_CNT_WIDTH = 8;

  typedef logic [AXIS_WIDTH-1:0] beat_t;
  typedef logic [CYCLE_WIDTH-1:0] cycles_t;
  typedef logic [BEAT_CNT_WIDTH-1:0] beats_t;
  typedef logic [LEVEL_WIDTH-1:0] level_t;
  typedef logic [WORD_CYCLE_WIDTH-1:0] word_cycles_t;
  typedef logic [MASK_WIDTH-1:0] mask_t;

  // ==========================================================================
  // Protocol error codes
  // ==========================================================================
  typedef enum logic [PROTO_CODE_WIDTH-1:0] {
    PROTO_NONE = 4'd0,
    PROTO_TYPE = 4'd1,
    PROTO_PART = 4'd2,
    PROTO_INDEX = 4'd3,
    PROTO_BEATS = 4'd4,
    PROTO_TLAST = 4'd5,
    PROTO_LAST = 4'd6,
    PROTO_COUNT = 4'd7,
    PROTO_UNLOAD_MODE = 4'd8,
    PROTO_UNLOAD_ORDER = 4'd9,
    PROTO_STRICT_ORDER = 4'd10
  } proto_code_e;

  // ==========================================================================
  // Sizing
  // ==========================================================================
  // log2 of the channel count; the invalid mode 3 sizes like 8 channels
  function automatic logic [CHAN_SHIFT_WIDTH-1:0] chan_shift(input chan_mode_e mode);
    case (mode)
      CHAN_2:  return 2'd1;
      CHAN_4:  return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [HDR_CHAN_WIDTH-1:0] chan_count(input chan_mode_e mode);
    return HDR_CHAN_WIDTH'(1) << chan_shift(mode);
  endfunction

  // Channel cycles held by one 64-bit word
  function automatic word_cycles_t word_cycles(input chan_mode_e mode);
    return word_cycles_t'(AXIS_WIDTH >> chan_shift(mode));
  endfunction

  // Words needed for a number of channel cycles, rounded up
  function automatic beats_t beats_for(input cycles_t cycles, input chan_mode_e mode);
    logic [CYCLE_WIDTH+BEAT_SHIFT:0] bits;
    bits = (CYCLE_WIDTH + BEAT_SHIFT + 1)'(cycles) << chan_shift(mode);
    bits = bits + (CYCLE_WIDTH + BEAT_SHIFT + 1)'(AXIS_WIDTH - 1);
    return beats_t'(bits >> BEAT_SHIFT);
  endfunction

  // Cycles held by the last word of a run of cycles (1 to a full word)
  function automatic word_cycles_t tail_cycles(input cycles_t cycles, input chan_mode_e mode);
    word_cycles_t in_word;
    in_word = word_cycles_t'(cycles - cycles_t'(1)) & (word_cycles(mode) - word_cycles_t'(1));
    return in_word + word_cycles_t'(1);
  endfunction

endpackage
