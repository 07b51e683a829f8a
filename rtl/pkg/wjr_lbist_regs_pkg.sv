// ============================================================================
// wjr_lbist_regs_pkg.sv : Register map, fields and configuration types
// ============================================================================

package wjr_lbist_regs_pkg;

  import wjr_lbist_pkg::*;

  // ==========================================================================
  // Address map
  // ==========================================================================
  typedef logic [APB_ADDR_WIDTH-1:0] reg_addr_t;

  localparam reg_addr_t ADDR_ID = 12'h000;
  localparam reg_addr_t ADDR_BUILD = 12'h004;
  localparam reg_addr_t ADDR_CTRL = 12'h008;
  localparam reg_addr_t ADDR_CMD = 12'h00C;
  localparam reg_addr_t ADDR_STATUS = 12'h010;
  localparam reg_addr_t ADDR_ERROR = 12'h014;
  localparam reg_addr_t ADDR_EVENT = 12'h018;
  localparam reg_addr_t ADDR_IRQ_ENABLE = 12'h01C;
  localparam reg_addr_t ADDR_PART_ENABLE = 12'h020;
  localparam reg_addr_t ADDR_SHIFT_CFG = 12'h024;
  localparam reg_addr_t ADDR_WINDOW_CFG = 12'h028;
  localparam reg_addr_t ADDR_CAPTURE_CFG = 12'h02C;
  localparam reg_addr_t ADDR_PATTERN_COUNT = 12'h030;
  localparam reg_addr_t ADDR_RELOAD_INTERVAL = 12'h034;
  localparam reg_addr_t ADDR_SNAPSHOT_INTERVAL = 12'h038;
  localparam reg_addr_t ADDR_GRANT_TIMEOUT = 12'h03C;
  localparam reg_addr_t ADDR_RUN_WATCHDOG = 12'h040;
  localparam reg_addr_t ADDR_PATTERN_INDEX = 12'h044;
  localparam reg_addr_t ADDR_RESULT = 12'h048;
  localparam reg_addr_t ADDR_PROTO_INFO = 12'h04C;
  localparam reg_addr_t ADDR_INGRESS_DROPPED = 12'h050;
  localparam reg_addr_t ADDR_EGRESS_DISCARDED = 12'h054;
  localparam reg_addr_t ADDR_FAIL_COUNT = 12'h058;
  localparam reg_addr_t ADDR_FAIL_LOST = 12'h05C;
  localparam reg_addr_t ADDR_SNAP_SELECT = 12'h060;
  localparam reg_addr_t ADDR_SNAP_STATUS = 12'h064;
  localparam reg_addr_t ADDR_FAIL_SELECT = 12'h068;
  localparam reg_addr_t ADDR_CAPTURE_STATS = 12'h06C;
  localparam reg_addr_t ADDR_PIN_MAP = 12'h070;
  localparam reg_addr_t ADDR_WEIGHT_ENABLE = 12'h074;
  localparam reg_addr_t ADDR_CHAIN_LEN = 12'h080;
  localparam reg_addr_t ADDR_STATIC_MASK = 12'h0A0;
  localparam reg_addr_t ADDR_DESKEW = 12'h0C0;
  localparam reg_addr_t ADDR_SEED = 12'h100;
  localparam reg_addr_t ADDR_GOLDEN = 12'h180;
  localparam reg_addr_t ADDR_MISR = 12'h1C0;
  localparam reg_addr_t ADDR_MASK_TABLE = 12'h200;
  localparam reg_addr_t ADDR_CHECKPOINT = 12'h300;
  localparam reg_addr_t ADDR_SNAP_DATA = 12'h400;
  localparam reg_addr_t ADDR_FAIL_DATA = 12'h500;
  localparam reg_addr_t ADDR_WEIGHT = 12'h600;
  localparam reg_addr_t ADDR_CMP_STATUS = 12'h680;

  function automatic logic in_range(input reg_addr_t addr, input reg_addr_t base,
                                    input int unsigned bytes);
    return (addr >= base) && (int'(addr) < int'(base) + int'(bytes));
  endfunction

  // Array strides and window sizes in bytes
  localparam int unsigned STRIDE_WORD = 4;
  localparam int unsigned STRIDE_DWORD = 8;
  localparam int unsigned STRIDE_ENTRY = 16;
  localparam int unsigned MAP_PARTITIONS = 8;
  localparam int unsigned NUM_DESKEW_REGS = 2;
  localparam int unsigned SNAP_DATA_BYTES = 256;
  localparam int unsigned FAIL_DATA_BYTES = 16;
  localparam int unsigned SNAP_WORD_WIDTH = $clog2(SNAP_DATA_BYTES / STRIDE_WORD);

  // ==========================================================================
  // Register values and field positions
  // ==========================================================================
  localparam logic [31:0] ID_VALUE = 32'h574A_4C42;

  // BUILD
  localparam int unsigned BUILD_PARTITIONS_LSB = 0;
  localparam int unsigned BUILD_CHAINS_LSB = 8;
  localparam int unsigned BUILD_MAX_LEN_LSB = 20;
  localparam int unsigned BUILD_CAMERA_BIT = 31;

  // CTRL
  localparam int unsigned CTRL_MODE_LSB = 0;
  localparam int unsigned CTRL_COMPARE_BIT = 2;

  // CMD
  localparam int unsigned CMD_START_BIT = 0;
  localparam int unsigned CMD_ABORT_BIT = 1;
  localparam int unsigned CMD_RESTART_BIT = 2;

  // STATUS
  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_CLOCKS_BIT = 1;
  localparam int unsigned STATUS_DONE_BIT = 2;
  localparam int unsigned STATUS_RESULT_LSB = 4;
  localparam int unsigned STATUS_CAUSE_LSB = 8;

  // SHIFT_CFG
  localparam int unsigned SHIFT_DIV_LSB = 0;
  localparam int unsigned CHAN_MODE_LSB = 4;
  localparam int unsigned LP_WEIGHT_LSB = 8;
  localparam int unsigned WARMUP_LSB = 16;

  // WINDOW_CFG
  localparam int unsigned SETTLE_FALL_LSB = 0;
  localparam int unsigned SETTLE_RISE_LSB = 4;
  localparam int unsigned WINDOW_MIN_LSB = 8;

  // CAPTURE_CFG, slot s at bit 8s
  localparam int unsigned SLOT_STRIDE = 8;
  localparam int unsigned SLOT_DOMAIN_LSB = 0;
  localparam int unsigned SLOT_PULSES_LSB = 2;
  localparam int unsigned SLOT_ENABLE_BIT = 4;

  // RESULT
  localparam int unsigned RESULT_PASS_LSB = 0;
  localparam int unsigned RESULT_FAIL_LSB = 8;

  // PROTO_INFO
  localparam int unsigned PROTO_CODE_LSB = 0;
  localparam int unsigned PROTO_PART_LSB = 8;
  localparam int unsigned PROTO_HEADERS_LSB = 16;
  localparam int unsigned PROTO_CODE_WIDTH = 4;
  localparam int unsigned PROTO_HEADERS_WIDTH = 16;

  // IRQ_ENABLE
  localparam int unsigned IRQ_EVENT_LSB = 16;

  // PIN_MAP and DESKEW
  localparam int unsigned PIN_BASE_WIDTH = 4;
  localparam int unsigned DESKEW_WIDTH = 3;
  localparam int unsigned DESKEW_STRIDE = 4;
  localparam int unsigned PINS_PER_DESKEW = 8;

  // MASK_TABLE and CHECKPOINT entry words
  localparam int unsigned ENTRY_VALID_BIT = 31;
  localparam int unsigned MASK_PART_LSB = 0;
  localparam int unsigned CKPT_STEP_LSB = 0;
  localparam int unsigned CKPT_PART_LSB = 8;
  localparam int unsigned STEP_WIDTH = 8;

  // CMP_STATUS entry words: first pattern, first step and found flag, count
  localparam int unsigned CMP_WORD_PATTERN = 0;
  localparam int unsigned CMP_WORD_STEP = 1;
  localparam int unsigned CMP_WORD_COUNT = 2;
  localparam int unsigned CMP_STEP_LSB = 0;
  localparam int unsigned CMP_FOUND_BIT = 31;
  localparam int unsigned CMP_COUNT_WIDTH = 32;

  // WEIGHT, ten codes per word and two in the last word of a partition
  localparam int unsigned WEIGHT_WORDS = 4;
  localparam int unsigned WEIGHT_CODES_PER_WORD = 10;

  // Selects
  localparam int unsigned NUM_SNAPSHOTS = 32;
  localparam int unsigned SNAP_SEL_WIDTH = $clog2(NUM_SNAPSHOTS);
  localparam int unsigned SNAP_COUNT_WIDTH = $clog2(NUM_SNAPSHOTS + 1);
  localparam int unsigned FAIL_LOG_RECORDS = 64;
  localparam int unsigned FAIL_SEL_WIDTH = $clog2(FAIL_LOG_RECORDS);
  localparam int unsigned FAIL_COUNT_WIDTH = FAIL_SEL_WIDTH + 1;
  localparam int unsigned FAIL_WORD_WIDTH = 64;
  localparam int unsigned FAIL_ADDR_WIDTH = FAIL_SEL_WIDTH + 1;

  // Result code of a compression session that ended normally
  localparam logic [2:0] RESULT_CODE_COMPLETE = 3'd5;

  // ==========================================================================
  // Weight table words
  // ==========================================================================
  // Bits of a WEIGHT word that hold a code of this build
  function automatic logic [APB_DATA_WIDTH-1:0] weight_stored_bits(input logic [2:0] part,
                                                                   input logic [1:0] index);
    logic        [APB_DATA_WIDTH-1:0] bits;
    int unsigned                      group;
    bits = '0;
    for (int unsigned i = 0; i < WEIGHT_CODES_PER_WORD; i++) begin
      group = int'(index) * WEIGHT_CODES_PER_WORD + i;
      if (int'(part) < NUM_PARTITIONS && group < MAX_WEIGHT_GROUPS && group < MAX_GROUPS) begin
        bits[i*WEIGHT_CODE_WIDTH+:WEIGHT_CODE_WIDTH] = '1;
      end
    end
    return bits;
  endfunction

  // Any code of the word above WEIGHT_SEVEN_EIGHTH
  function automatic logic weight_reserved(input logic [APB_DATA_WIDTH-1:0] word);
    logic found;
    found = 1'b0;
    for (int unsigned i = 0; i < WEIGHT_CODES_PER_WORD; i++) begin
      found |= word[i*WEIGHT_CODE_WIDTH+:WEIGHT_CODE_WIDTH] > WEIGHT_SEVEN_EIGHTH;
    end
    return found;
  endfunction

  // Byte strobes widened to bits
  function automatic logic [APB_DATA_WIDTH-1:0] strobe_bits(
      input logic [APB_DATA_WIDTH/8-1:0] strobe);
    logic [APB_DATA_WIDTH-1:0] bits;
    for (int unsigned b = 0; b < APB_DATA_WIDTH / 8; b++) begin
      bits[b*8+:8] = {8{strobe[b]}};
    end
    return bits;
  endfunction

  // ==========================================================================
  // Abort causes, errors and events
  // ==========================================================================
  typedef enum logic [3:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_SW_ABORT      = 4'd1,
    CAUSE_GRANT_REVOKED = 4'd2,
    CAUSE_PROTOCOL      = 4'd3,
    CAUSE_CAPTURE_MISS  = 4'd4,
    CAUSE_RUN_TIMEOUT   = 4'd5,
    CAUSE_FUNC_RESET    = 4'd6,
    CAUSE_TAP_RESET     = 4'd7,
    CAUSE_TESTER_CLOCK  = 4'd8,
    CAUSE_FUNC_CLOCK    = 4'd9,
    CAUSE_CAPTURE_CLOCK = 4'd10
  } cause_e;

  localparam int unsigned NUM_CAUSES = 10;

  // ERROR bits
  localparam int unsigned ERR_PROTOCOL = 0;
  localparam int unsigned ERR_GRANT_REVOKED = 1;
  localparam int unsigned ERR_GRANT_TIMEOUT = 2;
  localparam int unsigned ERR_RUN_TIMEOUT = 3;
  localparam int unsigned ERR_SW_ABORT = 4;
  localparam int unsigned ERR_FUNC_RESET = 5;
  localparam int unsigned ERR_TAP_RESET = 6;
  localparam int unsigned ERR_CAPTURE_MISS = 7;
  localparam int unsigned ERR_STRAY_DATA = 8;
  localparam int unsigned ERR_LOCKED_WRITE = 9;
  localparam int unsigned ERR_FAIL_OVERFLOW = 10;
  localparam int unsigned ERR_SNAP_OVERFLOW = 11;
  localparam int unsigned ERR_START_REFUSED = 12;
  localparam int unsigned ERR_CONFIG = 13;
  localparam int unsigned ERR_TESTER_CLOCK = 14;
  localparam int unsigned ERR_FUNC_CLOCK = 15;
  localparam int unsigned NUM_ERRORS = 16;

  // EVENT bits
  localparam int unsigned EVT_DONE = 0;
  localparam int unsigned EVT_FAIL = 1;
  localparam int unsigned NUM_EVENTS = 2;

  // ==========================================================================
  // Table entries
  // ==========================================================================
  typedef struct packed {
    logic [PATTERN_WIDTH-1:0] pattern;
    logic [2:0]               part;
    logic                     valid;
    logic [MAX_GROUPS-1:0]    mask;
  } mask_entry_t;

  typedef struct packed {
    logic [PATTERN_WIDTH-1:0] pattern;
    logic [STEP_WIDTH-1:0]    step;
    logic [2:0]               part;
    logic                     valid;
    logic [MISR_WIDTH-1:0]    expected;
  } ckpt_entry_t;

  // ==========================================================================
  // Configuration, static while STATUS.BUSY is high
  // ==========================================================================
  typedef struct packed {
    mode_e                                             mode;
    logic                                              compare;
    logic [NUM_PARTITIONS-1:0]                         part_en;
    shift_div_e                                        shift_div;
    chan_mode_e                                        chan_mode;
    logic [LP_WEIGHT_WIDTH-1:0]                        lp_weight;
    logic [WARMUP_WIDTH-1:0]                           warmup;
    logic [SETTLE_WIDTH-1:0]                           settle_fall;
    logic [SETTLE_WIDTH-1:0]                           settle_rise;
    logic [WINDOW_WIDTH-1:0]                           window_min;
    capture_prog_t                                     capture;
    logic [PATTERN_WIDTH-1:0]                          pattern_count;
    logic [PATTERN_WIDTH-1:0]                          reload_interval;
    logic [PATTERN_WIDTH-1:0]                          snapshot_interval;
    logic [31:0]                                       grant_timeout;
    logic [31:0]                                       run_watchdog;
    logic [SNAP_SEL_WIDTH-1:0]                         snap_select;
    logic [NUM_PARTITIONS-1:0][PIN_BASE_WIDTH-1:0]     pin_base;
    logic [NUM_PARTITIONS-1:0][CHAIN_LEN_WIDTH-1:0]    chain_len;
    logic [NUM_PARTITIONS-1:0][MAX_GROUPS-1:0]         static_mask;
    logic [NUM_TESTER_PINS-1:0][DESKEW_WIDTH-1:0]      deskew;
    logic [NUM_SEEDS-1:0][RING_WIDTH-1:0]              seed;
    logic [NUM_SEEDS-1:0]                              weight_enable;
    weight_code_e [NUM_PARTITIONS-1:0][MAX_GROUPS-1:0] weight;
    logic [NUM_PARTITIONS-1:0][MISR_WIDTH-1:0]         golden;
    mask_entry_t [NUM_MASK_ENTRIES-1:0]                mask_table;
    ckpt_entry_t [NUM_CHECKPOINTS-1:0]                 checkpoint;
  } cfg_t;

  // ==========================================================================
  // Session status
  // ==========================================================================
  typedef struct packed {
    logic    clocks;
    logic    done;
    result_e result;
    cause_e  cause;
  } status_t;

  // ==========================================================================
  // Fail record, two log words
  // ==========================================================================
  typedef enum logic [1:0] {
    FAIL_KIND_NONE       = 2'd0,
    FAIL_KIND_CHECKPOINT = 2'd1,
    FAIL_KIND_GOLDEN     = 2'd2,
    FAIL_KIND_COMPARE    = 2'd3
  } fail_kind_e;

  typedef struct packed {
    logic [MISR_WIDTH-1:0]    signature;
    logic [PATTERN_WIDTH-1:0] pattern;
    logic [7:0]               reserved_high;
    logic [STEP_WIDTH-1:0]    step;
    logic [9:0]               reserved_mid;
    fail_kind_e               kind;
    logic                     reserved_low;
    logic [2:0]               part;
  } fail_rec_t;

  localparam int unsigned FAIL_REC_WIDTH = $bits(fail_rec_t);

  // ==========================================================================
  // Compare result of one partition, static once the collector has settled
  // ==========================================================================
  typedef struct packed {
    logic                       found;
    logic [PATTERN_WIDTH-1:0]   pattern;
    logic [STEP_WIDTH-1:0]      step;
    logic [CMP_COUNT_WIDTH-1:0] count;
  } cmp_status_t;

endpackage
