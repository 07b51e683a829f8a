// ============================================================================
// wjr_sig.sv : Snapshot store and checkpoint compare
// ============================================================================

module wjr_sig
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::ckpt_entry_t;
  import wjr_lbist_regs_pkg::STEP_WIDTH;
  import wjr_sig_pkg::*;
(
  // Shift domain
  input  logic                                                     i_clk,
  input  logic                                                     i_rst_n,
  // Core domain
  input  logic                                                     i_core_clk,
  input  logic                                                     i_core_rst_n,
  // Static configuration
  input  logic        [   NUM_PARTITIONS-1:0]                      i_part_en,
  input  logic        [   NUM_PARTITIONS-1:0][CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input  logic        [       SLOT_WIDTH-1:0]                      i_snap_select,
  input  ckpt_entry_t [  NUM_CHECKPOINTS-1:0]                      i_checkpoint,
  // Session control, core domain
  input  logic                                                     i_run,
  input  logic                                                     i_restart,
  input  logic                                                     i_clear,
  output logic                                                     o_restart_ready,
  output logic        [ SLOT_COUNT_WIDTH-1:0]                      o_snap_count,
  // Sequencer, shift domain
  input  logic                                                     i_misr_clear,
  input  logic                                                     i_state_load,
  input  logic                                                     i_snap_start,
  input  logic                                                     i_snap_misr,
  input  logic        [    PATTERN_WIDTH-1:0]                      i_pattern_index,
  input  logic        [   SEED_PTR_WIDTH-1:0]                      i_seed_ptr,
  input  logic        [    PATTERN_WIDTH-1:0]                      i_reload_left,
  input  logic        [   MASK_POS_WIDTH-1:0]                      i_mask_ptr,
  input  logic        [    PATTERN_WIDTH-1:0]                      i_unload_index,
  input  logic        [  SHIFT_CNT_WIDTH-1:0]                      i_obs_step,
  input  logic        [   NUM_PARTITIONS-1:0]                      i_misr_absorb,
  // Slices, shift domain
  input  logic        [   NUM_PARTITIONS-1:0][     RING_WIDTH-1:0] i_ring_state,
  input  logic        [   NUM_PARTITIONS-1:0][   TOGGLE_WIDTH-1:0] i_toggle_state,
  input  logic        [   NUM_PARTITIONS-1:0][     MISR_WIDTH-1:0] i_misr,
  // Restart state, core domain, held for the session
  output logic        [    PATTERN_WIDTH-1:0]                      o_restart_pattern,
  output logic        [   SEED_PTR_WIDTH-1:0]                      o_restart_seed_ptr,
  output logic        [    PATTERN_WIDTH-1:0]                      o_restart_reload_left,
  output logic        [   MASK_POS_WIDTH-1:0]                      o_restart_mask_ptr,
  output logic        [   NUM_PARTITIONS-1:0][     RING_WIDTH-1:0] o_restart_ring,
  output logic        [   NUM_PARTITIONS-1:0][   TOGGLE_WIDTH-1:0] o_restart_toggle,
  output logic        [   NUM_PARTITIONS-1:0][     MISR_WIDTH-1:0] o_restart_misr,
  // Checkpoint results to the fail collector, shift domain
  output logic        [   NUM_PARTITIONS-1:0]                      o_ckpt_valid,
  output logic        [   NUM_PARTITIONS-1:0]                      o_ckpt_match,
  output logic        [   NUM_PARTITIONS-1:0][  PATTERN_WIDTH-1:0] o_ckpt_pattern,
  output logic        [   NUM_PARTITIONS-1:0][     STEP_WIDTH-1:0] o_ckpt_step,
  output logic        [   NUM_PARTITIONS-1:0][     MISR_WIDTH-1:0] o_ckpt_signature,
  // Register file, core domain
  input  logic                                                     i_snap_rd_en,
  input  logic        [WINDOW_ADDR_WIDTH-1:0]                      i_snap_rd_addr,
  output logic        [   APB_DATA_WIDTH-1:0]                      o_snap_rd_data,
  output logic        [   APB_DATA_WIDTH-1:0]                      o_snap_status,
  output logic                                                     o_snap_overflow
);

  // ==========================================================================
  // Session start and clear
  // ==========================================================================
  // Only the first cycle of a session clears or loads the MISR
  logic start;
  logic clear;

  assign start = i_misr_clear || i_state_load;

  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_clear_sync (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (i_clear),
    .o_q    (clear)
  );

  // ==========================================================================
  // Checkpoint table views
  // ==========================================================================
  // The walks see the table only through one bit per entry and the shared
  // fetch port below, so no walk multiplexes the table by its pointer. The
  // first invalid entry ends the table, and an entry whose step is at or
  // above the chain length can never be observed, so it belongs to no walk.
  localparam int unsigned TURN_WIDTH = (NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1;

  logic [NUM_CHECKPOINTS-1:0]                      in_table;
  logic [NUM_CHECKPOINTS-1:0]                      observable;
  logic [NUM_CHECKPOINTS-1:0]                      observable_r;
  logic [ NUM_PARTITIONS-1:0][NUM_CHECKPOINTS-1:0] own;
  logic [NUM_CHECKPOINTS-1:0]                      here;
  logic [NUM_CHECKPOINTS-1:0]                      behind;

  always_comb begin
    for (int unsigned e = 0; e < NUM_CHECKPOINTS; e++) begin
      logic [CHAIN_LEN_WIDTH-1:0] entry_len;
      in_table[e] = 1'b1;
      for (int unsigned earlier = 0; earlier <= e; earlier++) begin
        in_table[e] = in_table[e] && i_checkpoint[earlier].valid;
      end
      entry_len = '0;
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        if (i_checkpoint[e].part == 3'(p)) begin
          entry_len = i_chain_len[p];
        end
      end
      observable[e] = in_table[e] && (CHAIN_LEN_WIDTH'(i_checkpoint[e].step) < entry_len);
      here[e]       = (i_checkpoint[e].pattern == i_unload_index)
                   && (SHIFT_CNT_WIDTH'(i_checkpoint[e].step) == i_obs_step);
      behind[e] = i_checkpoint[e].pattern < i_unload_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      observable_r <= '0;
    end else begin
      observable_r <= observable;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      for (int unsigned e = 0; e < NUM_CHECKPOINTS; e++) begin
        own[p][e] = observable_r[e] && (i_checkpoint[e].part == 3'(p));
      end
    end
  end

  // ==========================================================================
  // Expected signature fetch
  // ==========================================================================
  // One read of the table per cycle, given to the walks in turn
  logic [    TURN_WIDTH-1:0]                     turn_r;
  logic [NUM_PARTITIONS-1:0][CKPT_PTR_WIDTH-1:0] fetch_ptr;
  logic [NUM_PARTITIONS-1:0]                     fetch_en;
  logic [    MISR_WIDTH-1:0]                     fetch_expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
    end else if (turn_r == TURN_WIDTH'(NUM_PARTITIONS - 1)) begin
      turn_r <= '0;
    end else begin
      turn_r <= turn_r + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      fetch_en[p] = (turn_r == TURN_WIDTH'(p));
    end
  end

  assign fetch_expected = i_checkpoint[fetch_ptr[turn_r]].expected;

  // ==========================================================================
  // Checkpoint walks
  // ==========================================================================
  snap_global_t                                          restart_global;
  logic         [NUM_PARTITIONS-1:0][CKPT_PTR_WIDTH-1:0] ckpt_ptr;
  logic         [NUM_PARTITIONS-1:0]                     ckpt_used;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_walk
    wjr_ckpt_walk u_walk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_own           (own[p]),
      .i_here          (here),
      .i_behind        (behind),
      .i_start         (start),
      .i_restart       (i_restart),
      .i_restart_ptr   (restart_global.ckpt_ptr[p]),
      .i_restart_used  (restart_global.ckpt_used[p]),
      .i_clear         (clear),
      .o_fetch_ptr     (fetch_ptr[p]),
      .i_fetch_en      (fetch_en[p]),
      .i_fetch_expected(fetch_expected),
      .i_absorb        (i_misr_absorb[p]),
      .i_obs_step      (i_obs_step),
      .i_unload_index  (i_unload_index),
      .i_misr          (i_misr[p]),
      .o_ptr           (ckpt_ptr[p]),
      .o_used          (ckpt_used[p]),
      .o_valid         (o_ckpt_valid[p]),
      .o_match         (o_ckpt_match[p]),
      .o_pattern       (o_ckpt_pattern[p]),
      .o_step          (o_ckpt_step[p]),
      .o_signature     (o_ckpt_signature[p])
    );
  end

  // ==========================================================================
  // Snapshot writes
  // ==========================================================================
  logic         [ NUM_PARTITIONS-1:0]                     part_wr_en;
  logic         [PART_ADDR_WIDTH-1:0]                     part_wr_addr;
  logic         [ NUM_PARTITIONS-1:0][PART_RAM_WIDTH-1:0] part_wr_data;
  logic                                                   global_wr_en;
  logic         [     SLOT_WIDTH-1:0]                     global_wr_addr;
  snap_global_t                                           global_wr_data;
  logic                                                   stored_toggle;
  logic                                                   dropped_toggle;

  wjr_snap_write u_write (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_part_en       (i_part_en),
    .i_start         (start),
    .i_clear         (clear),
    .i_snap_start    (i_snap_start),
    .i_snap_misr     (i_snap_misr),
    .i_pattern_index (i_pattern_index),
    .i_seed_ptr      (i_seed_ptr),
    .i_reload_left   (i_reload_left),
    .i_mask_ptr      (i_mask_ptr),
    .i_ring_state    (i_ring_state),
    .i_toggle_state  (i_toggle_state),
    .i_misr          (i_misr),
    .i_ckpt_ptr      (ckpt_ptr),
    .i_ckpt_used     (ckpt_used),
    .o_part_wr_en    (part_wr_en),
    .o_part_wr_addr  (part_wr_addr),
    .o_part_wr_data  (part_wr_data),
    .o_global_wr_en  (global_wr_en),
    .o_global_wr_addr(global_wr_addr),
    .o_global_wr_data(global_wr_data),
    .o_stored_toggle (stored_toggle),
    .o_dropped_toggle(dropped_toggle)
  );

  // ==========================================================================
  // Snapshot RAMs
  // ==========================================================================
  logic                                                   part_rd_en;
  logic         [PART_ADDR_WIDTH-1:0]                     part_rd_addr;
  logic         [ NUM_PARTITIONS-1:0][PART_RAM_WIDTH-1:0] part_rd_data;
  logic                                                   global_rd_en;
  logic         [     SLOT_WIDTH-1:0]                     global_rd_addr;
  snap_global_t                                           global_rd_data;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_ram
    wjr_ram_1r1w #(
      .WIDTH(PART_RAM_WIDTH),
      .DEPTH(PART_RAM_DEPTH)
    ) u_ram (
      .i_wr_clk (i_clk),
      .i_wr_en  (part_wr_en[p]),
      .i_wr_addr(part_wr_addr),
      .i_wr_data(part_wr_data[p]),
      .i_rd_clk (i_core_clk),
      .i_rd_en  (part_rd_en),
      .i_rd_addr(part_rd_addr),
      .o_rd_data(part_rd_data[p])
    );
  end

  // Under 4,096 bits, so the wrapper builds it from flops
  wjr_ram_1r1w #(
    .WIDTH(GLOBAL_WIDTH),
    .DEPTH(SNAP_SLOTS)
  ) u_global_ram (
    .i_wr_clk (i_clk),
    .i_wr_en  (global_wr_en),
    .i_wr_addr(global_wr_addr),
    .i_wr_data(global_wr_data),
    .i_rd_clk (i_core_clk),
    .i_rd_en  (global_rd_en),
    .i_rd_addr(global_rd_addr),
    .o_rd_data(global_rd_data)
  );

  // ==========================================================================
  // Events into the core domain
  // ==========================================================================
  logic stored;
  logic dropped;
  logic stored_level_unused;
  logic dropped_level_unused;

  wjr_sync_toggle #(
    .STAGES(2)
  ) u_stored_sync (
    .i_clk   (i_core_clk),
    .i_rst_n (i_core_rst_n),
    .i_toggle(stored_toggle),
    .o_toggle(stored_level_unused),
    .o_pulse (stored)
  );

  wjr_sync_toggle #(
    .STAGES(2)
  ) u_dropped_sync (
    .i_clk   (i_core_clk),
    .i_rst_n (i_core_rst_n),
    .i_toggle(dropped_toggle),
    .o_toggle(dropped_level_unused),
    .o_pulse (dropped)
  );

  // ==========================================================================
  // Count, read window and restart load
  // ==========================================================================
  wjr_snap_read u_read (
    .i_clk           (i_core_clk),
    .i_rst_n         (i_core_rst_n),
    .i_snap_select   (i_snap_select),
    .i_run           (i_run),
    .i_restart       (i_restart),
    .o_restart_ready (o_restart_ready),
    .o_count         (o_snap_count),
    .i_stored        (stored),
    .i_dropped       (dropped),
    .i_rd_en         (i_snap_rd_en),
    .i_rd_addr       (i_snap_rd_addr),
    .o_rd_data       (o_snap_rd_data),
    .o_status        (o_snap_status),
    .o_overflow      (o_snap_overflow),
    .o_part_rd_en    (part_rd_en),
    .o_part_rd_addr  (part_rd_addr),
    .i_part_rd_data  (part_rd_data),
    .o_global_rd_en  (global_rd_en),
    .o_global_rd_addr(global_rd_addr),
    .i_global_rd_data(global_rd_data),
    .o_restart_global(restart_global),
    .o_restart_ring  (o_restart_ring),
    .o_restart_toggle(o_restart_toggle),
    .o_restart_misr  (o_restart_misr)
  );

  assign o_restart_pattern     = restart_global.pattern;
  assign o_restart_seed_ptr    = restart_global.seed_ptr;
  assign o_restart_reload_left = restart_global.reload_left;
  assign o_restart_mask_ptr    = restart_global.mask_ptr;

  // The active set of the restart comes from PART_ENABLE, not the snapshot
  logic unused_bits;
  assign unused_bits = ^{restart_global.active, stored_level_unused, dropped_level_unused};

endmodule
