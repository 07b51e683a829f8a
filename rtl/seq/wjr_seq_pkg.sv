// ============================================================================
// wjr_seq_pkg.sv : Pattern sequencer types and widths
// ============================================================================

package wjr_seq_pkg;

  import wjr_lbist_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned WINDOW_LEN_WIDTH = 16;
  localparam int unsigned STAT_WIDTH = 32;
  localparam int unsigned MASK_INDEX_WIDTH = MASK_PTR_WIDTH + 1;
  localparam int unsigned OBS_STEP_WIDTH = SHIFT_CNT_WIDTH;

  // ==========================================================================
  // States
  // ==========================================================================
  typedef enum logic [2:0] {
    SEQ_IDLE   = 3'd0,
    SEQ_PREP   = 3'd1,
    SEQ_LOAD   = 3'd2,
    SEQ_WINDOW = 3'd3,
    SEQ_END    = 3'd4,
    SEQ_DONE   = 3'd5,
    SEQ_HALT   = 3'd6,
    SEQ_CLEAR  = 3'd7
  } seq_state_e;

  // Capture progress inside a window
  typedef enum logic [1:0] {
    PHASE_FALL    = 2'd0,
    PHASE_CAPTURE = 2'd1,
    PHASE_RISE    = 2'd2
  } window_phase_e;

  // Kind of the step proposed for the next shift cycle
  typedef enum logic [1:0] {
    STEP_NONE    = 2'd0,
    STEP_ADVANCE = 2'd1,
    STEP_OBSERVE = 2'd2,
    STEP_WARMUP  = 2'd3
  } step_kind_e;

  // ==========================================================================
  // Step proposal, shared by the control and the partition decode
  // ==========================================================================
  typedef struct packed {
    step_kind_e                 kind;
    logic [CHAIN_LEN_WIDTH-1:0] index;
    logic                       obs_valid;
    logic [CHAIN_LEN_WIDTH-1:0] obs_index;
    logic                       final_pass;
    logic                       observed;
  } seq_step_t;

endpackage
