// ============================================================================
// wjr_seq.sv : Pattern sequencer
// ============================================================================

module wjr_seq
  import wjr_lbist_regs_pkg::mask_entry_t;
  import wjr_lbist_pkg::*;
  import wjr_seq_pkg::*;
#(
  parameter int unsigned COMPARE_WAIT = 4
) (
  // Shift domain
  input logic i_clk,
  input logic i_rst_n,

  // Core domain control
  input  logic                          i_core_clk,
  input  logic                          i_core_rst_n,
  input  logic                          i_run,
  output logic                          o_run_done,
  input  logic                          i_clear,
  output logic                          o_clear_ack,
  output logic                          o_capture_miss,
  output logic [     PATTERN_WIDTH-1:0] o_pattern_index_core,
  output logic [2*WINDOW_LEN_WIDTH-1:0] o_capture_stats,

  // Static configuration
  input mode_e                                                   i_mode,
  input logic                                                    i_compare,
  input logic        [  NUM_PARTITIONS-1:0]                      i_part_en,
  input logic        [  NUM_PARTITIONS-1:0][CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input logic        [    WARMUP_WIDTH-1:0]                      i_warmup,
  input logic        [    SETTLE_WIDTH-1:0]                      i_settle_fall,
  input logic        [    SETTLE_WIDTH-1:0]                      i_settle_rise,
  input logic        [    WINDOW_WIDTH-1:0]                      i_window_min,
  input logic        [   PATTERN_WIDTH-1:0]                      i_pattern_count,
  input logic        [   PATTERN_WIDTH-1:0]                      i_reload_interval,
  input logic        [   PATTERN_WIDTH-1:0]                      i_snapshot_interval,
  input mask_entry_t [NUM_MASK_ENTRIES-1:0]                      i_mask_table,

  // Restart from a snapshot (static)
  input logic                        i_restart,
  input logic [   PATTERN_WIDTH-1:0] i_restart_pattern,
  input logic [  SEED_PTR_WIDTH-1:0] i_restart_seed_ptr,
  input logic [   PATTERN_WIDTH-1:0] i_restart_reload_left,
  input logic [MASK_INDEX_WIDTH-1:0] i_restart_mask_ptr,

  // Tester start
  output logic o_start_wait,
  input  logic i_tester_go,

  // Channel interface
  output logic [NUM_PARTITIONS-1:0]                   o_stim_pop,
  output logic [NUM_PARTITIONS-1:0]                   o_resp_push,
  output logic [NUM_PARTITIONS-1:0]                   o_mask_pop,
  output logic                                        o_stream_clear,
  input  logic [NUM_PARTITIONS-1:0]                   i_stim_ok,
  output logic [NUM_PARTITIONS-1:0]                   o_exp_pop,
  input  logic [NUM_PARTITIONS-1:0]                   i_pair_ok,
  input  logic [NUM_PARTITIONS-1:0][MAX_CHANNELS-1:0] i_exp_data,
  input  logic [NUM_PARTITIONS-1:0]                   i_next_ok,
  input  logic [NUM_PARTITIONS-1:0]                   i_last,
  input  logic [NUM_PARTITIONS-1:0]                   i_resp_ok,
  input  logic [NUM_PARTITIONS-1:0][  MAX_GROUPS-1:0] i_mask,
  input  logic                                        i_stream_clear_done,

  // Slice control
  output logic                                         o_ring_clear,
  output logic                                         o_seed_load,
  output logic                                         o_state_load,
  output logic [SEED_PTR_WIDTH-1:0]                    o_seed_ptr,
  output logic [NUM_PARTITIONS-1:0]                    o_ring_advance,
  output logic                                         o_inject,
  output logic                                         o_obs_capture,
  output logic [NUM_PARTITIONS-1:0]                    o_misr_absorb,
  output logic                                         o_misr_clear,
  output logic                                         o_mask_all,
  output logic [NUM_PARTITIONS-1:0][   MAX_GROUPS-1:0] o_pattern_mask,
  output logic                                         o_compare_strobe,
  output logic [NUM_PARTITIONS-1:0]                    o_cmp_en,
  output logic [NUM_PARTITIONS-1:0][COMPACT_WIDTH-1:0] o_cmp_expected,

  // Snapshot and checkpoint events
  output logic o_snap_start,
  output logic o_snap_misr,

  // Clock controller
  output logic o_advance,
  input  logic i_delivered,
  output logic o_scan_en,
  output logic o_capture_start,
  input  logic i_capture_done,

  // Status (shift domain)
  output logic [   PATTERN_WIDTH-1:0] o_pattern_index,
  output logic [   PATTERN_WIDTH-1:0] o_unload_index,
  output logic [  OBS_STEP_WIDTH-1:0] o_obs_step,
  output logic                        o_load_start,
  output logic [   PATTERN_WIDTH-1:0] o_reload_left,
  output logic [MASK_INDEX_WIDTH-1:0] o_mask_ptr,
  output logic [WINDOW_LEN_WIDTH-1:0] o_window_len,
  output logic [      STAT_WIDTH-1:0] o_advance_count,
  output logic [      STAT_WIDTH-1:0] o_session_cycles
);

  localparam int unsigned STATUS_WIDTH = PATTERN_WIDTH + 2 * WINDOW_LEN_WIDTH;

  // ==========================================================================
  // Crossings
  // ==========================================================================
  logic                        run_sync;
  logic                        clear_sync;
  logic                        run_done;
  logic                        clear_ack;
  logic                        capture_miss;
  logic [WINDOW_LEN_WIDTH-1:0] window_max;
  logic [    STATUS_WIDTH-1:0] status_core;

  wjr_seq_sync #(
    .STATUS_WIDTH(STATUS_WIDTH)
  ) u_sync (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .o_run              (run_sync),
    .o_clear            (clear_sync),
    .i_run_done         (run_done),
    .i_clear_ack        (clear_ack),
    .i_capture_miss     (capture_miss),
    .i_status           ({window_max, o_window_len, o_pattern_index}),
    .i_core_clk         (i_core_clk),
    .i_core_rst_n       (i_core_rst_n),
    .i_core_run         (i_run),
    .i_core_clear       (i_clear),
    .o_core_run_done    (o_run_done),
    .o_core_clear_ack   (o_clear_ack),
    .o_core_capture_miss(o_capture_miss),
    .o_core_status      (status_core)
  );

  assign o_pattern_index_core = status_core[PATTERN_WIDTH-1:0];
  assign o_capture_stats      = status_core[STATUS_WIDTH-1:PATTERN_WIDTH];

  // ==========================================================================
  // Control
  // ==========================================================================
  seq_step_t                       step;
  logic                            issue;
  logic                            drain;
  logic                            obs_delivered;
  logic                            mask_pop;
  logic                            compress;
  logic                            compare;
  logic      [CHAIN_LEN_WIDTH-1:0] load_len;
  logic                            table_mode;
  logic                            session_start;
  logic                            window_start;
  logic                            clearing;
  logic                            step_busy;
  logic      [ NUM_PARTITIONS-1:0] part_ready;
  logic      [ NUM_PARTITIONS-1:0] full_len;

  wjr_seq_ctrl #(
    .COMPARE_WAIT(COMPARE_WAIT)
  ) u_ctrl (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_core_rst_n         (i_core_rst_n),
    .i_run                (run_sync),
    .i_clear              (clear_sync),
    .o_run_done           (run_done),
    .o_clear_ack          (clear_ack),
    .o_capture_miss       (capture_miss),
    .i_mode               (i_mode),
    .i_compare            (i_compare),
    .i_part_en            (i_part_en),
    .i_chain_len          (i_chain_len),
    .i_warmup             (i_warmup),
    .i_settle_fall        (i_settle_fall),
    .i_settle_rise        (i_settle_rise),
    .i_window_min         (i_window_min),
    .i_pattern_count      (i_pattern_count),
    .i_reload_interval    (i_reload_interval),
    .i_snapshot_interval  (i_snapshot_interval),
    .i_restart            (i_restart),
    .i_restart_pattern    (i_restart_pattern),
    .i_restart_seed_ptr   (i_restart_seed_ptr),
    .i_restart_reload_left(i_restart_reload_left),
    .i_part_ready         (part_ready),
    .i_full_len           (full_len),
    .o_step               (step),
    .o_issue              (issue),
    .o_drain              (drain),
    .o_mask_pop           (mask_pop),
    .o_compress           (compress),
    .o_compare            (compare),
    .o_load_len           (load_len),
    .i_tester_go          (i_tester_go),
    .o_start_wait         (o_start_wait),
    .i_next_ok            (i_next_ok),
    .i_last               (i_last),
    .o_stream_clear       (o_stream_clear),
    .i_stream_clear_done  (i_stream_clear_done),
    .o_table_mode         (table_mode),
    .o_session_start      (session_start),
    .o_window_start       (window_start),
    .o_clearing           (clearing),
    .i_step_busy          (step_busy),
    .o_ring_clear         (o_ring_clear),
    .o_seed_load          (o_seed_load),
    .o_state_load         (o_state_load),
    .o_seed_ptr           (o_seed_ptr),
    .o_inject             (o_inject),
    .o_advance            (o_advance),
    .i_delivered          (i_delivered),
    .o_obs_delivered      (obs_delivered),
    .o_misr_clear         (o_misr_clear),
    .o_mask_all           (o_mask_all),
    .o_compare_strobe     (o_compare_strobe),
    .o_snap_start         (o_snap_start),
    .o_snap_misr          (o_snap_misr),
    .o_scan_en            (o_scan_en),
    .o_capture_start      (o_capture_start),
    .i_capture_done       (i_capture_done),
    .o_pattern_index      (o_pattern_index),
    .o_unload_index       (o_unload_index),
    .o_obs_step           (o_obs_step),
    .o_load_start         (o_load_start),
    .o_reload_left        (o_reload_left),
    .o_window_len         (o_window_len),
    .o_window_max         (window_max),
    .o_advance_count      (o_advance_count),
    .o_session_cycles     (o_session_cycles)
  );

  // Scan-out registers capture on every chain advance
  assign o_obs_capture = o_advance;

  // ==========================================================================
  // Pattern masks
  // ==========================================================================
  wjr_seq_masks u_masks (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_table_mode   (table_mode),
    .i_mask_table   (i_mask_table),
    .i_queue_mask   (i_mask),
    .i_pattern_index(o_pattern_index),
    .i_session_start(session_start),
    .i_start_ptr    (i_restart ? i_restart_mask_ptr : '0),
    .i_window_start (window_start),
    .i_clear        (clearing),
    .o_step_busy    (step_busy),
    .o_mask_ptr     (o_mask_ptr),
    .o_pattern_mask (o_pattern_mask)
  );

  // ==========================================================================
  // Partitions
  // ==========================================================================
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    wjr_seq_part u_part (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_core_rst_n  (i_core_rst_n),
      .i_active      (i_part_en[p]),
      .i_chain_len   (i_chain_len[p]),
      .i_load_len    (load_len),
      .i_compress    (compress),
      .i_compare     (compare),
      .i_clear       (clearing),
      .i_step        (step),
      .i_issue       (issue),
      .i_drain       (drain),
      .i_delivered   (obs_delivered),
      .i_mask_pop    (mask_pop),
      .i_stim_ok     (i_stim_ok[p]),
      .i_pair_ok     (i_pair_ok[p]),
      .i_exp_data    (i_exp_data[p]),
      .i_resp_ok     (i_resp_ok[p]),
      .o_ready       (part_ready[p]),
      .o_full_len    (full_len[p]),
      .o_stim_pop    (o_stim_pop[p]),
      .o_exp_pop     (o_exp_pop[p]),
      .o_ring_advance(o_ring_advance[p]),
      .o_misr_absorb (o_misr_absorb[p]),
      .o_resp_push   (o_resp_push[p]),
      .o_mask_pop    (o_mask_pop[p]),
      .o_cmp_en      (o_cmp_en[p]),
      .o_cmp_expected(o_cmp_expected[p])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic check_off;

  wjr_assert_off u_assert_off (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  a_no_absorb_when_masked :
  assert property (@(posedge i_clk) disable iff (check_off) o_mask_all |-> (o_misr_absorb == '0));

  a_pop_with_inject :
  assert property (@(posedge i_clk) disable iff (check_off) (o_stim_pop != '0) |-> o_inject);

  a_chains_follow_advance :
  assert property (@(posedge i_clk) disable iff (check_off)
    ((o_misr_absorb != '0) && !o_advance) |-> !o_scan_en);

  a_snap_start_on_load_start :
  assert property (@(posedge i_clk) disable iff (check_off) o_snap_start |-> o_load_start && o_advance);

  a_snap_misr_after_unload :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_snap_misr |-> !o_advance && (o_misr_absorb == '0));


  // The slices register the difference of a compare one cycle after it, and
  // both cycles fall before the run is reported done
  logic sva_compare_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_compare_late <= 1'b0;
    end else begin
      sva_compare_late <= (o_cmp_en != '0);
    end
  end

  a_done_after_compare :
  assert property (@(posedge i_clk) disable iff (check_off)
    ((o_cmp_en != '0) || sva_compare_late) |-> !run_done);

  a_no_expected_outside_compare :
  assert property (@(posedge i_clk) disable iff (check_off || !i_core_rst_n)
    !compare |-> (o_exp_pop == '0) && (o_cmp_en == '0));

  a_no_pop_outside_compression :
  assert property (@(posedge i_clk) disable iff (check_off)
    !compress |-> (o_stim_pop == '0) && (o_resp_push == '0));
`endif

endmodule
