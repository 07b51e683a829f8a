// ============================================================================
// wjr_lbist_core.sv : Shared LBIST core of both builds
// ============================================================================

module wjr_lbist_core
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
#(
  parameter bit CAMERA = 1'b0
) (
  // Core clock and reset
  input  logic                                                      i_core_clk,
  input  logic                                                      i_core_rst_n,
  // Functional clocks and resets
  input  logic       [        NUM_DOMAINS-1:0]                      i_func_clk,
  input  logic       [        NUM_DOMAINS-1:0]                      i_func_rst_n,
  // Tester clock
  input  logic                                                      i_tester_clk,
  // APB4 slave
  input  logic                                                      i_apb_psel,
  input  logic                                                      i_apb_penable,
  input  logic                                                      i_apb_pwrite,
  input  logic       [     APB_ADDR_WIDTH-1:0]                      i_apb_paddr,
  input  logic       [     APB_DATA_WIDTH-1:0]                      i_apb_pwdata,
  input  logic       [   APB_DATA_WIDTH/8-1:0]                      i_apb_pstrb,
  input  logic       [                    2:0]                      i_apb_pprot,
  output logic       [     APB_DATA_WIDTH-1:0]                      o_apb_prdata,
  output logic                                                      o_apb_pready,
  output logic                                                      o_apb_pslverr,
  // Safety manager
  output logic                                                      o_sm_req,
  input  logic                                                      i_sm_gnt,
  output logic                                                      o_sm_done,
  output logic                                                      o_sm_pass,
  // Interrupt
  output logic                                                      o_irq,
  // Partitions
  output logic       [     NUM_PARTITIONS-1:0][    NUM_DOMAINS-1:0] o_part_clk,
  output logic       [     NUM_PARTITIONS-1:0]                      o_scan_en,
  output logic       [     NUM_PARTITIONS-1:0]                      o_test_mode,
  output logic       [     NUM_PARTITIONS-1:0][     NUM_CHAINS-1:0] o_scan_in,
  input  logic       [     NUM_PARTITIONS-1:0][     NUM_CHAINS-1:0] i_scan_out,
  // Internal clocks and resets for the channel source
  output logic                                                      o_core_rst_n,
  output logic                                                      o_shift_clk,
  output logic                                                      o_shift_rst_n,
  // Static configuration for the channel source
  output logic       [     NUM_PARTITIONS-1:0]                      o_part_en,
  output chan_mode_e                                                o_chan_mode,
  output logic       [       WARMUP_WIDTH-1:0]                      o_warmup,
  output logic       [     NUM_PARTITIONS-1:0][CHAIN_LEN_WIDTH-1:0] o_chain_len,
  output logic                                                      o_compare,
  // Channel interface, shift domain
  output logic       [     NUM_PARTITIONS-1:0]                      o_stim_pop,
  input  logic       [     NUM_PARTITIONS-1:0][   MAX_CHANNELS-1:0] i_stim_data,
  input  logic       [     NUM_PARTITIONS-1:0]                      i_stim_ok,
  output logic       [     NUM_PARTITIONS-1:0]                      o_exp_pop,
  input  logic       [     NUM_PARTITIONS-1:0]                      i_pair_ok,
  input  logic       [     NUM_PARTITIONS-1:0][   MAX_CHANNELS-1:0] i_exp_data,
  input  logic       [     NUM_PARTITIONS-1:0]                      i_next_ok,
  input  logic       [     NUM_PARTITIONS-1:0]                      i_last,
  output logic       [     NUM_PARTITIONS-1:0]                      o_resp_push,
  output logic       [     NUM_PARTITIONS-1:0][  COMPACT_WIDTH-1:0] o_resp_data,
  input  logic       [     NUM_PARTITIONS-1:0]                      i_resp_ok,
  input  logic       [     NUM_PARTITIONS-1:0][     MAX_GROUPS-1:0] i_mask,
  output logic       [     NUM_PARTITIONS-1:0]                      o_mask_pop,
  output logic                                                      o_stream_clear,
  input  logic                                                      i_stream_clear_done,
  // Stream session control, core domain
  output logic                                                      o_session_open,
  output logic                                                      o_stream_abort,
  output logic                                                      o_egress_clear,
  input  logic                                                      i_proto_error,
  input  logic       [   PROTO_CODE_WIDTH-1:0]                      i_proto_code,
  input  logic       [                    2:0]                      i_proto_part,
  input  logic       [PROTO_HEADERS_WIDTH-1:0]                      i_proto_headers,
  input  logic                                                      i_end_of_set,
  input  logic                                                      i_egress_idle,
  input  logic                                                      i_ingress_idle,
  input  logic       [                   31:0]                      i_ingress_dropped,
  input  logic       [                   31:0]                      i_egress_discarded,
  input  logic                                                      i_stray,
  // TAP register access and TAP reset, core domain (camera build)
  input  logic                                                      i_tap_req,
  input  logic                                                      i_tap_write,
  input  logic       [     APB_ADDR_WIDTH-1:0]                      i_tap_addr,
  input  logic       [     APB_DATA_WIDTH-1:0]                      i_tap_wdata,
  output logic                                                      o_tap_ack,
  output logic       [     APB_DATA_WIDTH-1:0]                      o_tap_rdata,
  output logic                                                      o_tap_err,
  input  logic                                                      i_tap_reset,
  input  logic                                                      i_tester_go,
  // Session and pin router configuration for the camera top
  output mode_e                                                     o_mode,
  output logic                                                      o_busy,
  output logic                                                      o_tester_sel,
  output logic                                                      o_start_wait,
  output logic       [     NUM_PARTITIONS-1:0][ PIN_BASE_WIDTH-1:0] o_pin_base,
  output logic       [    NUM_TESTER_PINS-1:0][   DESKEW_WIDTH-1:0] o_deskew
);

  // Compare results of every partition
  typedef cmp_status_t [NUM_PARTITIONS-1:0] cmp_part_t;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic                                                core_rst_n;
  logic                                                clk_shift;
  logic                                                shift_rst_n;

  // ==========================================================================
  // Registers and session control
  // ==========================================================================
  cfg_t                                                cfg;
  status_t                                             status;
  logic                                                cmd_start;
  logic                                                cmd_abort;
  logic                                                cmd_restart;
  logic                                                busy;
  logic      [  NUM_PARTITIONS-1:0]                    result_pass;
  logic      [  NUM_PARTITIONS-1:0]                    result_fail;
  logic      [  NUM_PARTITIONS-1:0][   MISR_WIDTH-1:0] misr_core;
  logic      [      NUM_ERRORS-1:0]                    error_set;
  logic      [      NUM_ERRORS-1:0]                    error_set_all;
  logic                                                event_done;
  logic      [      NUM_EVENTS-1:0]                    event_set;

  logic                                                clk_take;
  logic                                                clk_taken;
  logic                                                clk_abort;
  logic                                                clk_released;
  logic                                                func_reset;
  logic                                                tester_sel;
  logic                                                take_late;
  logic                                                return_late;
  logic                                                capture_late;
  logic                                                tester_clk_lost;

  logic                                                seq_run;
  logic                                                seq_run_done;
  logic                                                seq_restart;
  logic                                                session_clear;
  logic                                                seq_clear_ack;
  logic                                                capture_miss;
  logic      [   PATTERN_WIDTH-1:0]                    pattern_index_core;
  logic      [                31:0]                    capture_stats;

  // ==========================================================================
  // Fail path
  // ==========================================================================
  logic                                                fail_settled;
  logic      [  NUM_PARTITIONS-1:0]                    golden_pass;
  logic      [  NUM_PARTITIONS-1:0]                    golden_fail;
  logic                                                fail_clear_ack;
  logic                                                log_clear;
  logic                                                log_idle;
  logic                                                rec_valid;
  logic                                                rec_ready;
  fail_rec_t                                           rec_data;
  logic                                                fail_rd_en;
  logic      [ FAIL_ADDR_WIDTH-1:0]                    fail_rd_addr;
  logic      [ FAIL_WORD_WIDTH-1:0]                    fail_rd_data;
  logic      [FAIL_COUNT_WIDTH-1:0]                    fail_count;
  logic      [                31:0]                    fail_lost;
  logic                                                event_fail;
  logic                                                fail_overflow;
  logic      [  NUM_PARTITIONS-1:0]                    cmp_valid;
  logic      [  NUM_PARTITIONS-1:0][COMPACT_WIDTH-1:0] cmp_diff;
  logic      [  NUM_PARTITIONS-1:0]                    cmp_fail_unused;
  cmp_part_t                                           cmp_status;
  cmp_part_t                                           cmp_status_core;

  // ==========================================================================
  // Sequencer to slices
  // ==========================================================================
  logic                                                ring_clear;
  logic                                                seed_load;
  logic                                                state_load;
  logic      [  SEED_PTR_WIDTH-1:0]                    seed_ptr;
  logic      [  NUM_PARTITIONS-1:0]                    ring_advance;
  logic                                                inject;
  logic                                                obs_capture;
  logic      [  NUM_PARTITIONS-1:0]                    misr_absorb;
  logic                                                misr_clear;
  logic                                                mask_all;
  logic      [  NUM_PARTITIONS-1:0][   MAX_GROUPS-1:0] pattern_mask;
  logic                                                compare_strobe;
  logic      [  NUM_PARTITIONS-1:0]                    cmp_en;
  logic      [  NUM_PARTITIONS-1:0][COMPACT_WIDTH-1:0] cmp_expected;
  logic                                                advance;
  logic                                                delivered;
  logic                                                seq_scan_en;
  logic                                                capture_start;
  logic                                                capture_done;
  logic      [      RING_WIDTH-1:0]                    seed_entry;
  logic                                                weight_on;

  logic      [  NUM_PARTITIONS-1:0]                    compare_valid;
  logic      [  NUM_PARTITIONS-1:0]                    compare_match;
  logic      [  NUM_PARTITIONS-1:0][   MISR_WIDTH-1:0] misr;
  logic      [  NUM_PARTITIONS-1:0][   MISR_WIDTH-1:0] compare_signature;
  logic      [  NUM_PARTITIONS-1:0][COMPACT_WIDTH-1:0] fold;

  logic      [  NUM_PARTITIONS-1:0][   RING_WIDTH-1:0] ring_state;
  logic      [  NUM_PARTITIONS-1:0][ TOGGLE_WIDTH-1:0] toggle_state;

  // ==========================================================================
  // Snapshots and checkpoints
  // ==========================================================================
  logic                                                snap_start;
  logic                                                snap_misr;
  logic                                                start_wait;
  logic      [   PATTERN_WIDTH-1:0]                    seq_pattern_index;
  logic      [   PATTERN_WIDTH-1:0]                    unload_index;
  logic      [ SHIFT_CNT_WIDTH-1:0]                    obs_step;
  logic      [   PATTERN_WIDTH-1:0]                    reload_left;
  logic      [    MASK_PTR_WIDTH:0]                    mask_ptr;
  logic                                                restart_ready;
  logic      [SNAP_COUNT_WIDTH-1:0]                    snap_count;
  logic      [   PATTERN_WIDTH-1:0]                    restart_pattern;
  logic      [  SEED_PTR_WIDTH-1:0]                    restart_seed_ptr;
  logic      [   PATTERN_WIDTH-1:0]                    restart_reload_left;
  logic      [    MASK_PTR_WIDTH:0]                    restart_mask_ptr;
  logic      [  NUM_PARTITIONS-1:0][   RING_WIDTH-1:0] restart_ring;
  logic      [  NUM_PARTITIONS-1:0][ TOGGLE_WIDTH-1:0] restart_toggle;
  logic      [  NUM_PARTITIONS-1:0][   MISR_WIDTH-1:0] restart_misr;
  logic      [  NUM_PARTITIONS-1:0]                    ckpt_valid;
  logic      [  NUM_PARTITIONS-1:0]                    ckpt_match;
  logic      [  NUM_PARTITIONS-1:0][PATTERN_WIDTH-1:0] ckpt_pattern;
  logic      [  NUM_PARTITIONS-1:0][   STEP_WIDTH-1:0] ckpt_step;
  logic      [  NUM_PARTITIONS-1:0][   MISR_WIDTH-1:0] ckpt_signature;
  logic                                                snap_rd_en;
  logic      [ SNAP_WORD_WIDTH-1:0]                    snap_rd_addr;
  logic      [  APB_DATA_WIDTH-1:0]                    snap_rd_data;
  logic      [  APB_DATA_WIDTH-1:0]                    snap_status;
  logic                                                snap_overflow;

  // ==========================================================================
  // Clock controller
  // ==========================================================================
  wjr_clk_ctrl #(
    .TESTER_CLOCK(CAMERA)
  ) u_clk_ctrl (
    .i_core_clk         (i_core_clk),
    .i_core_rst_n       (i_core_rst_n),
    .i_func_clk         (i_func_clk),
    .i_func_rst_n       (i_func_rst_n),
    .i_tester_clk       (i_tester_clk),
    .i_tester_sel       (tester_sel),
    .o_core_rst_n       (core_rst_n),
    .o_clk_shift        (clk_shift),
    .o_shift_rst_n      (shift_rst_n),
    .i_shift_div        (cfg.shift_div),
    .i_part_en          (cfg.part_en),
    .i_clk_take         (clk_take),
    .o_clk_taken        (clk_taken),
    .i_abort            (clk_abort),
    .o_clk_released     (clk_released),
    .o_func_reset       (func_reset),
    .o_func_reset_domain(),
    .o_take_late        (take_late),
    .o_return_late      (return_late),
    .o_func_late_domains(),
    .o_tester_clk_lost  (tester_clk_lost),
    .o_capture_late     (capture_late),
    .i_advance          (advance),
    .i_scan_en          (seq_scan_en),
    .o_delivered        (delivered),
    .i_capture_start    (capture_start),
    .i_capture_prog     (cfg.capture),
    .o_capture_done     (capture_done),
    .o_part_clk         (o_part_clk),
    .o_scan_en          (o_scan_en),
    .o_test_mode        (o_test_mode)
  );

  // ==========================================================================
  // Register file
  // ==========================================================================
  always_comb begin
    error_set_all                    = error_set;
    error_set_all[ERR_FAIL_OVERFLOW] = error_set[ERR_FAIL_OVERFLOW] | fail_overflow;
    error_set_all[ERR_SNAP_OVERFLOW] = error_set[ERR_SNAP_OVERFLOW] | snap_overflow;
    event_set                        = '0;
    event_set[EVT_DONE]              = event_done;
    event_set[EVT_FAIL]              = event_fail;
  end

  wjr_regfile #(
    .CAMERA(CAMERA)
  ) u_regfile (
    .i_clk             (i_core_clk),
    .i_rst_n           (core_rst_n),
    .i_apb_psel        (i_apb_psel),
    .i_apb_penable     (i_apb_penable),
    .i_apb_pwrite      (i_apb_pwrite),
    .i_apb_paddr       (i_apb_paddr),
    .i_apb_pwdata      (i_apb_pwdata),
    .i_apb_pstrb       (i_apb_pstrb),
    .i_apb_pprot       (i_apb_pprot),
    .o_apb_prdata      (o_apb_prdata),
    .o_apb_pready      (o_apb_pready),
    .o_apb_pslverr     (o_apb_pslverr),
    .i_tap_req         (i_tap_req),
    .i_tap_write       (i_tap_write),
    .i_tap_addr        (i_tap_addr),
    .i_tap_wdata       (i_tap_wdata),
    .o_tap_ack         (o_tap_ack),
    .o_tap_rdata       (o_tap_rdata),
    .o_tap_err         (o_tap_err),
    .o_cfg             (cfg),
    .o_cmd_start       (cmd_start),
    .o_cmd_abort       (cmd_abort),
    .o_cmd_restart     (cmd_restart),
    .i_busy            (busy),
    .i_status          (status),
    .i_pattern_index   (pattern_index_core),
    .i_result_pass     (result_pass),
    .i_result_fail     (result_fail),
    .i_misr            (misr_core),
    .i_cmp_status      (cmp_status_core),
    .i_proto_error     (i_proto_error),
    .i_proto_code      (i_proto_code),
    .i_proto_part      (i_proto_part),
    .i_proto_headers   (i_proto_headers),
    .i_ingress_dropped (i_ingress_dropped),
    .i_egress_discarded(i_egress_discarded),
    .i_fail_count      (fail_count),
    .i_fail_lost       (fail_lost),
    .o_fail_rd_en      (fail_rd_en),
    .o_fail_rd_addr    (fail_rd_addr),
    .i_fail_rd_data    (fail_rd_data),
    .i_snap_status     (snap_status),
    .o_snap_rd_en      (snap_rd_en),
    .o_snap_rd_addr    (snap_rd_addr),
    .i_snap_rd_data    (snap_rd_data),
    .i_capture_stats   (capture_stats),
    .i_error_set       (error_set_all),
    .i_event_set       (event_set),
    .o_irq             (o_irq)
  );

  // ==========================================================================
  // Session control
  // ==========================================================================
  wjr_lbist_ctrl #(
    .CAMERA(CAMERA)
  ) u_lbist_ctrl (
    .i_clk            (i_core_clk),
    .i_rst_n          (core_rst_n),
    .i_cfg            (cfg),
    .i_cmd_start      (cmd_start),
    .i_cmd_abort      (cmd_abort),
    .i_cmd_restart    (cmd_restart),
    .o_busy           (busy),
    .o_status         (status),
    .o_result_pass    (result_pass),
    .o_result_fail    (result_fail),
    .o_misr           (misr_core),
    .o_error_set      (error_set),
    .o_event_done     (event_done),
    .o_sm_req         (o_sm_req),
    .i_sm_gnt         (i_sm_gnt),
    .o_sm_done        (o_sm_done),
    .o_sm_pass        (o_sm_pass),
    .o_clk_take       (clk_take),
    .i_clk_taken      (clk_taken),
    .o_abort          (clk_abort),
    .i_clk_released   (clk_released),
    .i_func_reset     (func_reset),
    .i_take_late      (take_late),
    .i_return_late    (return_late),
    .i_capture_late   (capture_late),
    .o_tester_sel     (tester_sel),
    .o_run            (seq_run),
    .i_run_done       (seq_run_done),
    .o_restart        (seq_restart),
    .o_clear          (session_clear),
    .i_clear_ack      (seq_clear_ack),
    .i_snap_count     (snap_count),
    .i_restart_ready  (restart_ready),
    .o_session_open   (o_session_open),
    .i_end_of_set     (i_end_of_set),
    .i_proto_error    (i_proto_error),
    .i_stray          (i_stray),
    .i_egress_idle    (i_egress_idle),
    .i_ingress_idle   (i_ingress_idle),
    .o_stream_abort   (o_stream_abort),
    .o_egress_clear   (o_egress_clear),
    .i_capture_miss   (capture_miss),
    .i_tap_reset      (i_tap_reset),
    .i_tester_clk_lost(tester_clk_lost),
    .i_fail_settled   (fail_settled),
    .i_golden_pass    (golden_pass),
    .i_golden_fail    (golden_fail),
    .i_fail_log_idle  (log_idle),
    .i_fail_clear_ack (fail_clear_ack),
    .o_log_clear      (log_clear),
    .i_cmp_status     (cmp_status),
    .o_cmp_status     (cmp_status_core),
    .i_misr           (misr)
  );

  // ==========================================================================
  // Pattern sequencer
  // ==========================================================================
  wjr_seq u_seq (
    .i_clk                (clk_shift),
    .i_rst_n              (shift_rst_n),
    .i_core_clk           (i_core_clk),
    .i_core_rst_n         (core_rst_n),
    .i_run                (seq_run),
    .o_run_done           (seq_run_done),
    .i_clear              (session_clear),
    .o_clear_ack          (seq_clear_ack),
    .o_capture_miss       (capture_miss),
    .o_pattern_index_core (pattern_index_core),
    .o_capture_stats      (capture_stats),
    .i_mode               (cfg.mode),
    .i_compare            (cfg.compare),
    .i_part_en            (cfg.part_en),
    .i_chain_len          (cfg.chain_len),
    .i_warmup             (cfg.warmup),
    .i_settle_fall        (cfg.settle_fall),
    .i_settle_rise        (cfg.settle_rise),
    .i_window_min         (cfg.window_min),
    .i_pattern_count      (cfg.pattern_count),
    .i_reload_interval    (cfg.reload_interval),
    .i_snapshot_interval  (cfg.snapshot_interval),
    .i_mask_table         (cfg.mask_table),
    .i_restart            (seq_restart),
    .i_restart_pattern    (restart_pattern),
    .i_restart_seed_ptr   (restart_seed_ptr),
    .i_restart_reload_left(restart_reload_left),
    .i_restart_mask_ptr   (restart_mask_ptr),
    .o_start_wait         (start_wait),
    .i_tester_go          (i_tester_go),
    .o_stim_pop           (o_stim_pop),
    .o_resp_push          (o_resp_push),
    .o_mask_pop           (o_mask_pop),
    .o_stream_clear       (o_stream_clear),
    .i_stim_ok            (i_stim_ok),
    .o_exp_pop            (o_exp_pop),
    .i_pair_ok            (i_pair_ok),
    .i_exp_data           (i_exp_data),
    .i_next_ok            (i_next_ok),
    .i_last               (i_last),
    .i_resp_ok            (i_resp_ok),
    .i_mask               (i_mask),
    .i_stream_clear_done  (i_stream_clear_done),
    .o_ring_clear         (ring_clear),
    .o_seed_load          (seed_load),
    .o_state_load         (state_load),
    .o_seed_ptr           (seed_ptr),
    .o_ring_advance       (ring_advance),
    .o_inject             (inject),
    .o_obs_capture        (obs_capture),
    .o_misr_absorb        (misr_absorb),
    .o_misr_clear         (misr_clear),
    .o_mask_all           (mask_all),
    .o_pattern_mask       (pattern_mask),
    .o_compare_strobe     (compare_strobe),
    .o_cmp_en             (cmp_en),
    .o_cmp_expected       (cmp_expected),
    .o_snap_start         (snap_start),
    .o_snap_misr          (snap_misr),
    .o_advance            (advance),
    .i_delivered          (delivered),
    .o_scan_en            (seq_scan_en),
    .o_capture_start      (capture_start),
    .i_capture_done       (capture_done),
    .o_pattern_index      (seq_pattern_index),
    .o_unload_index       (unload_index),
    .o_obs_step           (obs_step),
    .o_load_start         (),
    .o_reload_left        (reload_left),
    .o_mask_ptr           (mask_ptr),
    .o_window_len         (),
    .o_advance_count      (),
    .o_session_cycles     ()
  );

  // ==========================================================================
  // Partition slices
  // ==========================================================================
  // The seed table is static during a session, so the pointer selects
  // from settled values.
  assign seed_entry = cfg.seed[seed_ptr];

  // Weighted fill follows the seed pointer and never acts in compression mode
  assign weight_on  = (cfg.mode == MODE_LBIST) & cfg.weight_enable[seed_ptr];

  for (genvar part = 0; part < NUM_PARTITIONS; part++) begin : g_slice
    wjr_partition_slice #(
      .NUM_CHAINS     (NUM_CHAINS),
      .PARTITION_INDEX(part)
    ) u_slice (
      .i_clk              (clk_shift),
      .i_rst_n            (shift_rst_n),
      .i_ring_clear       (ring_clear),
      .i_state_load       (state_load),
      .i_ring_state_in    (restart_ring[part]),
      .i_toggle_state_in  (restart_toggle[part]),
      .i_seed_load        (seed_load),
      .i_seed_entry       (seed_entry),
      .i_ring_advance     (ring_advance[part]),
      .i_inject           (inject),
      .i_chan_mode        (cfg.chan_mode),
      .i_channel          (i_stim_data[part]),
      .i_lp_weight        (cfg.lp_weight),
      .i_weight_on        (weight_on),
      .i_weight_code      (cfg.weight[part]),
      .o_scan_in          (o_scan_in[part]),
      .o_ring_state       (ring_state[part]),
      .o_toggle_state     (toggle_state[part]),
      .i_obs_capture      (obs_capture),
      .i_scan_out         (i_scan_out[part]),
      .i_static_mask      (cfg.static_mask[part][MAX_GROUPS-1:0]),
      .i_pattern_mask     (pattern_mask[part][MAX_GROUPS-1:0]),
      .i_mask_all         (mask_all),
      .o_compact          (),
      .o_fold             (fold[part]),
      .i_misr_clear       (misr_clear),
      .i_misr_load        (state_load),
      .i_misr_value       (restart_misr[part]),
      .i_misr_absorb      (misr_absorb[part]),
      .o_misr             (misr[part]),
      .i_compare_strobe   (compare_strobe),
      .i_expected         (cfg.golden[part]),
      .o_compare_valid    (compare_valid[part]),
      .o_compare_match    (compare_match[part]),
      .o_compare_signature(compare_signature[part]),
      .i_cmp_en           (cmp_en[part]),
      .i_cmp_expected     (cmp_expected[part]),
      .o_cmp_valid        (cmp_valid[part]),
      .o_cmp_diff         (cmp_diff[part])
    );
  end

  assign o_resp_data = fold;

  // ==========================================================================
  // Snapshot store and checkpoints
  // ==========================================================================
  wjr_sig u_sig (
    .i_clk                (clk_shift),
    .i_rst_n              (shift_rst_n),
    .i_core_clk           (i_core_clk),
    .i_core_rst_n         (core_rst_n),
    .i_part_en            (cfg.part_en),
    .i_chain_len          (cfg.chain_len),
    .i_snap_select        (cfg.snap_select),
    .i_checkpoint         (cfg.checkpoint),
    .i_run                (seq_run),
    .i_restart            (seq_restart),
    .i_clear              (session_clear),
    .o_restart_ready      (restart_ready),
    .o_snap_count         (snap_count),
    .i_misr_clear         (misr_clear),
    .i_state_load         (state_load),
    .i_snap_start         (snap_start),
    .i_snap_misr          (snap_misr),
    .i_pattern_index      (seq_pattern_index),
    .i_seed_ptr           (seed_ptr),
    .i_reload_left        (reload_left),
    .i_mask_ptr           (mask_ptr),
    .i_unload_index       (unload_index),
    .i_obs_step           (obs_step),
    .i_misr_absorb        (misr_absorb),
    .i_ring_state         (ring_state),
    .i_toggle_state       (toggle_state),
    .i_misr               (misr),
    .o_restart_pattern    (restart_pattern),
    .o_restart_seed_ptr   (restart_seed_ptr),
    .o_restart_reload_left(restart_reload_left),
    .o_restart_mask_ptr   (restart_mask_ptr),
    .o_restart_ring       (restart_ring),
    .o_restart_toggle     (restart_toggle),
    .o_restart_misr       (restart_misr),
    .o_ckpt_valid         (ckpt_valid),
    .o_ckpt_match         (ckpt_match),
    .o_ckpt_pattern       (ckpt_pattern),
    .o_ckpt_step          (ckpt_step),
    .o_ckpt_signature     (ckpt_signature),
    .i_snap_rd_en         (snap_rd_en),
    .i_snap_rd_addr       (snap_rd_addr),
    .o_snap_rd_data       (snap_rd_data),
    .o_snap_status        (snap_status),
    .o_snap_overflow      (snap_overflow)
  );

  // ==========================================================================
  // Fail path
  // ==========================================================================
  wjr_fail_collect u_fail_collect (
    .i_clk           (clk_shift),
    .i_rst_n         (shift_rst_n),
    .i_core_clk      (i_core_clk),
    .i_core_rst_n    (core_rst_n),
    .i_mode          (cfg.mode),
    .i_part_en       (cfg.part_en),
    .i_chain_len     (cfg.chain_len),
    .i_pattern_count (cfg.pattern_count),
    .i_compare_valid (compare_valid),
    .i_compare_match (compare_match),
    .i_misr          (compare_signature),
    .i_ckpt_valid    (ckpt_valid),
    .i_ckpt_match    (ckpt_match),
    .i_ckpt_pattern  (ckpt_pattern),
    .i_ckpt_step     (ckpt_step),
    .i_ckpt_signature(ckpt_signature),
    .i_compare       (cfg.compare),
    .i_unload_index  (unload_index),
    .i_obs_step      (obs_step),
    .i_cmp_valid     (cmp_valid),
    .i_cmp_diff      (cmp_diff),
    .o_golden_pass   (golden_pass),
    .o_golden_fail   (golden_fail),
    .o_cmp_status    (cmp_status),
    .o_cmp_fail      (cmp_fail_unused),
    .o_settled       (fail_settled),
    .i_clear         (session_clear),
    .o_clear_ack     (fail_clear_ack),
    .o_rec_valid     (rec_valid),
    .i_rec_ready     (rec_ready),
    .o_rec_data      (rec_data)
  );

  wjr_fail_log u_fail_log (
    .i_clk       (i_core_clk),
    .i_rst_n     (core_rst_n),
    .i_rec_valid (rec_valid),
    .o_rec_ready (rec_ready),
    .i_rec_data  (rec_data),
    .i_log_clear (log_clear),
    .i_flush     (session_clear),
    .o_idle      (log_idle),
    .i_rd_en     (fail_rd_en),
    .i_rd_addr   (fail_rd_addr),
    .o_rd_data   (fail_rd_data),
    .o_count     (fail_count),
    .o_lost      (fail_lost),
    .o_event_fail(event_fail),
    .o_overflow  (fail_overflow)
  );

  // ==========================================================================
  // Outputs to the channel source
  // ==========================================================================
  assign o_core_rst_n  = core_rst_n;
  assign o_shift_clk   = clk_shift;
  assign o_shift_rst_n = shift_rst_n;
  assign o_part_en     = cfg.part_en;
  assign o_chan_mode   = cfg.chan_mode;
  assign o_warmup      = cfg.warmup;
  assign o_chain_len   = cfg.chain_len;
  assign o_compare     = cfg.compare;

  // ==========================================================================
  // Outputs to the camera top
  // ==========================================================================
  assign o_mode        = cfg.mode;
  assign o_busy        = busy;
  assign o_tester_sel  = tester_sel;
  assign o_start_wait  = start_wait;
  assign o_pin_base    = cfg.pin_base;
  assign o_deskew      = cfg.deskew;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic shift_check_off;

  wjr_assert_off #(
    .LOOK_BACK(1'b1)
  ) u_shift_assert_off (
    .i_clk  (clk_shift),
    .i_rst_n(shift_rst_n),
    .o_off  (shift_check_off)
  );

  // A core reset clears the configuration while the shift domain still
  // advances until its own reset, so the check pauses from the core reset
  // until the shift reset has been seen
  logic config_reset_r;

  always_ff @(posedge i_core_clk) begin
    if (!core_rst_n) begin
      config_reset_r <= 1'b1;
    end else if (!shift_rst_n) begin
      config_reset_r <= 1'b0;
    end
  end

  // The slice registers its weight select, so the seed pointer and the
  // weight enable must have held for a shift cycle before every advance,
  // at a reload, at the session start and after a restart load
  a_weight_select_settled :
  assert property (@(posedge clk_shift) disable iff (shift_check_off || config_reset_r)
    |ring_advance |-> $stable(
      {seed_ptr, weight_on}
  ));
`endif

endmodule
