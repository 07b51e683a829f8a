// ============================================================================
// wjr_sig_pkg.sv : Snapshot store and checkpoint types
// ============================================================================

package wjr_sig_pkg;

  import wjr_lbist_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned SNAP_SLOTS = 32;
  localparam int unsigned SLOT_WIDTH = $clog2(SNAP_SLOTS);
  localparam int unsigned SLOT_COUNT_WIDTH = SLOT_WIDTH + 1;
  localparam int unsigned CKPT_PTR_WIDTH = $clog2(NUM_CHECKPOINTS);
  localparam int unsigned MASK_POS_WIDTH = MASK_PTR_WIDTH + 1;

  // Partition RAM: four words per slot, the last one unused
  localparam int unsigned PART_RAM_WIDTH = 64;
  localparam int unsigned PART_RAM_DEPTH = 4 * SNAP_SLOTS;
  localparam int unsigned PART_ADDR_WIDTH = $clog2(PART_RAM_DEPTH);
  localparam int unsigned WORD_SEL_WIDTH = 2;

  localparam logic [WORD_SEL_WIDTH-1:0] WORD_RING = 2'd0;
  localparam logic [WORD_SEL_WIDTH-1:0] WORD_TOGGLE = 2'd1;
  localparam logic [WORD_SEL_WIDTH-1:0] WORD_MISR = 2'd2;

  // ==========================================================================
  // APB window, in 32-bit words from SNAP_DATA
  // ==========================================================================
  localparam int unsigned WINDOW_ADDR_WIDTH = 6;
  localparam int unsigned GLOBAL_WORDS = 4;
  localparam int unsigned PART_WORDS = 6;

  localparam int unsigned GLOBAL_SEED_LSB = 0;
  localparam int unsigned GLOBAL_MASK_LSB = 8;
  localparam int unsigned GLOBAL_USED_LSB = 16;

  // SNAP_STATUS
  localparam int unsigned STATUS_COUNT_LSB = 0;
  localparam int unsigned STATUS_OVERFLOW_BIT = 8;

  // ==========================================================================
  // Global part of one snapshot
  // ==========================================================================
  typedef struct packed {
    logic [NUM_PARTITIONS-1:0]                     active;
    logic [NUM_PARTITIONS-1:0]                     ckpt_used;
    logic [NUM_PARTITIONS-1:0][CKPT_PTR_WIDTH-1:0] ckpt_ptr;
    logic [MASK_POS_WIDTH-1:0]                     mask_ptr;
    logic [SEED_PTR_WIDTH-1:0]                     seed_ptr;
    logic [PATTERN_WIDTH-1:0]                      reload_left;
    logic [PATTERN_WIDTH-1:0]                      pattern;
  } snap_global_t;

  localparam int unsigned GLOBAL_WIDTH = $bits(snap_global_t);

endpackage
