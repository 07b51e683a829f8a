// ============================================================================
// wjr_lbist_pkg.sv : Wajir-LBIST parameters, types and enums
// ============================================================================

package wjr_lbist_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // The reduced layout build overrides these three with its macros.
`ifdef WJR_NUM_PARTITIONS
  localparam int unsigned NUM_PARTITIONS = `WJR_NUM_PARTITIONS;
`else
  localparam int unsigned NUM_PARTITIONS = 8;
`endif
`ifdef WJR_NUM_CHAINS
  localparam int unsigned NUM_CHAINS = `WJR_NUM_CHAINS;
`else
  localparam int unsigned NUM_CHAINS = 512;
`endif
`ifdef WJR_MAX_CHAIN_LEN
  localparam int unsigned MAX_CHAIN_LEN = `WJR_MAX_CHAIN_LEN;
`else
  localparam int unsigned MAX_CHAIN_LEN = 256;
`endif
  localparam int unsigned NUM_DOMAINS = 4;
  localparam int unsigned RING_WIDTH = 64;
  localparam int unsigned MISR_WIDTH = 64;
  localparam int unsigned TOGGLE_WIDTH = 16;
  localparam int unsigned MAX_CHANNELS = 8;
  localparam int unsigned COMPACT_WIDTH = 8;
  localparam int unsigned CHAINS_PER_GROUP = 16;
  localparam int unsigned MAX_GROUPS = NUM_CHAINS / CHAINS_PER_GROUP;
  localparam int unsigned NUM_CAPTURE_SLOTS = 4;
  localparam int unsigned MAX_PULSES = 4;
  localparam int unsigned NUM_SEEDS = 16;
  localparam int unsigned NUM_MASK_ENTRIES = 16;
  localparam int unsigned NUM_CHECKPOINTS = 16;
  localparam int unsigned MASK_QUEUE_DEPTH = 4;
  localparam int unsigned NUM_TESTER_PINS = 16;

  // Stream port
  localparam int unsigned AXIS_WIDTH = 64;
  localparam int unsigned FIFO_DEPTH = 128;
  localparam int unsigned FIFO_ADDR_WIDTH = $clog2(FIFO_DEPTH);

  // Register file
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;

  // Derived widths
  localparam int unsigned PART_WIDTH = $clog2(NUM_PARTITIONS);
  localparam int unsigned DOMAIN_WIDTH = $clog2(NUM_DOMAINS);
  localparam int unsigned CHAIN_LEN_WIDTH = $clog2(MAX_CHAIN_LEN + 1);
  localparam int unsigned SHIFT_CNT_WIDTH = $clog2(MAX_CHAIN_LEN);
  localparam int unsigned PATTERN_WIDTH = 32;
  localparam int unsigned WARMUP_WIDTH = 6;
  localparam int unsigned SETTLE_WIDTH = 3;
  localparam int unsigned WINDOW_WIDTH = 6;
  localparam int unsigned PULSE_CNT_WIDTH = 2;
  localparam int unsigned LP_WEIGHT_WIDTH = 3;
  localparam int unsigned WEIGHT_CODE_WIDTH = 3;
  localparam int unsigned MAX_WEIGHT_GROUPS = 32;
  localparam int unsigned SEED_PTR_WIDTH = $clog2(NUM_SEEDS);
  localparam int unsigned MASK_PTR_WIDTH = $clog2(NUM_MASK_ENTRIES);
  localparam int unsigned BEAT_CNT_WIDTH = 12;

  // ==========================================================================
  // Modes
  // ==========================================================================
  typedef enum logic [1:0] {
    MODE_FUNCTIONAL = 2'd0,
    MODE_LBIST      = 2'd1,
    MODE_STREAM     = 2'd2,
    MODE_TESTER     = 2'd3
  } mode_e;

  // Channels per partition in compression mode
  typedef enum logic [1:0] {
    CHAN_2 = 2'd0,
    CHAN_4 = 2'd1,
    CHAN_8 = 2'd2
  } chan_mode_e;

  // Shift clock ratio to the core clock
  typedef enum logic [1:0] {
    SHIFT_DIV_2 = 2'd0,
    SHIFT_DIV_4 = 2'd1,
    SHIFT_DIV_8 = 2'd2
  } shift_div_e;

  // ==========================================================================
  // Capture program
  // ==========================================================================
  typedef struct packed {
    logic                       enable;
    logic [DOMAIN_WIDTH-1:0]    domain;
    logic [PULSE_CNT_WIDTH-1:0] pulses_m1;
  } capture_slot_t;

  typedef capture_slot_t [NUM_CAPTURE_SLOTS-1:0] capture_prog_t;

  // ==========================================================================
  // Weighted fill
  // ==========================================================================
  typedef enum logic [WEIGHT_CODE_WIDTH-1:0] {
    WEIGHT_HALF          = 3'd0,
    WEIGHT_QUARTER       = 3'd1,
    WEIGHT_THREE_QUARTER = 3'd2,
    WEIGHT_EIGHTH        = 3'd3,
    WEIGHT_SEVEN_EIGHTH  = 3'd4
  } weight_code_e;

  // ==========================================================================
  // Stream packets
  // ==========================================================================
  typedef enum logic [3:0] {
    PKT_PATTERN  = 4'h1,
    PKT_END      = 4'h2,
    PKT_UNLOAD   = 4'h3,
    PKT_RESPONSE = 4'h8
  } pkt_type_e;

  // ==========================================================================
  // Session status
  // ==========================================================================
  typedef enum logic [2:0] {
    RESULT_NONE        = 3'd0,
    RESULT_PASS        = 3'd1,
    RESULT_FAIL        = 3'd2,
    RESULT_INCOMPLETE  = 3'd3,
    RESULT_GNT_TIMEOUT = 3'd4,
    RESULT_COMPLETE    = 3'd5
  } result_e;

endpackage
