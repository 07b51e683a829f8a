// ============================================================================
// wjr_tap_pkg.sv : TAP states, instructions and network layout
// ============================================================================

package wjr_tap_pkg;

  // ==========================================================================
  // Controller states
  // ==========================================================================
  typedef enum logic [3:0] {
    TAP_RESET      = 4'd0,
    TAP_IDLE       = 4'd1,
    TAP_SELECT_DR  = 4'd2,
    TAP_CAPTURE_DR = 4'd3,
    TAP_SHIFT_DR   = 4'd4,
    TAP_EXIT1_DR   = 4'd5,
    TAP_PAUSE_DR   = 4'd6,
    TAP_EXIT2_DR   = 4'd7,
    TAP_UPDATE_DR  = 4'd8,
    TAP_SELECT_IR  = 4'd9,
    TAP_CAPTURE_IR = 4'd10,
    TAP_SHIFT_IR   = 4'd11,
    TAP_EXIT1_IR   = 4'd12,
    TAP_PAUSE_IR   = 4'd13,
    TAP_EXIT2_IR   = 4'd14,
    TAP_UPDATE_IR  = 4'd15
  } tap_state_e;

  // ==========================================================================
  // Instructions
  // ==========================================================================
  localparam int unsigned IR_WIDTH = 4;

  typedef enum logic [IR_WIDTH-1:0] {
    IR_IDCODE  = 4'h1,
    IR_NETWORK = 4'h8,
    IR_BYPASS  = 4'hF
  } tap_instr_e;

  localparam logic [IR_WIDTH-1:0] IR_CAPTURE = 4'b0001;

  localparam int unsigned IDCODE_WIDTH = 32;
  localparam logic [IDCODE_WIDTH-1:0] IDCODE_VALUE = 32'h1574_A001;

  // ==========================================================================
  // Register network
  // ==========================================================================
  localparam int unsigned NUM_SIBS = 2;
  localparam int unsigned SIB_STATUS = 0;
  localparam int unsigned SIB_ACCESS = 1;

  // Status segment
  localparam int unsigned STATUS_SEG_WIDTH = 8;

  typedef struct packed {
    logic [2:0] reserved;
    logic       access_busy;
    logic       started;
    logic       start_ready;
    logic       busy;
    logic       core_ready;
  } status_seg_t;

  // Register-access segment
  localparam int unsigned ACCESS_SEG_WIDTH = 48;
  localparam int unsigned ACCESS_ADDR_WIDTH = 12;
  localparam int unsigned ACCESS_DATA_WIDTH = 32;

  // Captured value
  typedef struct packed {
    logic [ACCESS_ADDR_WIDTH-1:0] addr;
    logic [ACCESS_DATA_WIDTH-1:0] rdata;
    logic                         reserved;
    logic                         overrun;
    logic                         error;
    logic                         busy;
  } access_capture_t;

  // Updated value
  typedef struct packed {
    logic [ACCESS_ADDR_WIDTH-1:0] addr;
    logic [ACCESS_DATA_WIDTH-1:0] wdata;
    logic [1:0]                   reserved;
    logic                         write;
    logic                         start;
  } access_update_t;

  // ==========================================================================
  // Access unit
  // ==========================================================================
  typedef enum logic [2:0] {
    ACC_IDLE    = 3'd0,
    ACC_REQUEST = 3'd1,
    ACC_RELEASE = 3'd2,
    ACC_HOLD    = 3'd3,
    ACC_GUARD   = 3'd4
  } access_state_e;

endpackage
