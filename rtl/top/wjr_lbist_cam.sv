// ============================================================================
// wjr_lbist_cam.sv : Camera build top level
// ============================================================================

module wjr_lbist_cam
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::PIN_BASE_WIDTH;
  import wjr_lbist_regs_pkg::DESKEW_WIDTH;
(
  // Core clock and reset
  input  logic                                         i_core_clk,
  input  logic                                         i_core_rst_n,
  // Functional clocks and resets
  input  logic [     NUM_DOMAINS-1:0]                  i_func_clk,
  input  logic [     NUM_DOMAINS-1:0]                  i_func_rst_n,
  // APB4 slave
  input  logic                                         i_apb_psel,
  input  logic                                         i_apb_penable,
  input  logic                                         i_apb_pwrite,
  input  logic [  APB_ADDR_WIDTH-1:0]                  i_apb_paddr,
  input  logic [  APB_DATA_WIDTH-1:0]                  i_apb_pwdata,
  input  logic [APB_DATA_WIDTH/8-1:0]                  i_apb_pstrb,
  input  logic [                 2:0]                  i_apb_pprot,
  output logic [  APB_DATA_WIDTH-1:0]                  o_apb_prdata,
  output logic                                         o_apb_pready,
  output logic                                         o_apb_pslverr,
  // Safety manager
  output logic                                         o_sm_req,
  input  logic                                         i_sm_gnt,
  output logic                                         o_sm_done,
  output logic                                         o_sm_pass,
  // Interrupt
  output logic                                         o_irq,
  // TAP
  input  logic                                         i_tck,
  input  logic                                         i_trst_n,
  input  logic                                         i_tms,
  input  logic                                         i_tdi,
  output logic                                         o_tdo,
  output logic                                         o_tdo_en,
  // Tester pins
  input  logic                                         i_tester_clk,
  input  logic [ NUM_TESTER_PINS-1:0]                  i_tester_si,
  output logic [ NUM_TESTER_PINS-1:0]                  o_tester_so,
  // Partitions
  output logic [  NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] o_part_clk,
  output logic [  NUM_PARTITIONS-1:0]                  o_scan_en,
  output logic [  NUM_PARTITIONS-1:0]                  o_test_mode,
  output logic [  NUM_PARTITIONS-1:0][ NUM_CHAINS-1:0] o_scan_in,
  input  logic [  NUM_PARTITIONS-1:0][ NUM_CHAINS-1:0] i_scan_out
);

  // ==========================================================================
  // Core to pin router and TAP
  // ==========================================================================
  logic                                                 core_rst_n;
  logic                                                 shift_clk;
  logic                                                 shift_rst_n;
  logic       [ NUM_PARTITIONS-1:0]                     part_en;
  chan_mode_e                                           chan_mode;
  mode_e                                                mode;
  logic       [ NUM_PARTITIONS-1:0][PIN_BASE_WIDTH-1:0] pin_base;
  logic       [NUM_TESTER_PINS-1:0][  DESKEW_WIDTH-1:0] deskew;
  logic                                                 busy;
  logic                                                 start_wait;
  logic                                                 tester_go;
  logic                                                 start_ready;
  logic                                                 started;

  logic       [ NUM_PARTITIONS-1:0]                     stim_pop;
  logic       [ NUM_PARTITIONS-1:0][  MAX_CHANNELS-1:0] stim_data;
  logic       [ NUM_PARTITIONS-1:0]                     stim_ok;
  logic       [ NUM_PARTITIONS-1:0]                     next_ok;
  logic       [ NUM_PARTITIONS-1:0]                     last;
  logic       [ NUM_PARTITIONS-1:0]                     resp_push;
  logic       [ NUM_PARTITIONS-1:0][ COMPACT_WIDTH-1:0] resp_data;
  logic       [ NUM_PARTITIONS-1:0]                     resp_ok;
  logic       [ NUM_PARTITIONS-1:0][    MAX_GROUPS-1:0] mask;
  logic       [ NUM_PARTITIONS-1:0]                     mask_pop;
  logic                                                 stream_clear;
  logic                                                 stream_clear_done;

  logic                                                 tap_reset;
  logic                                                 tap_req;
  logic                                                 tap_write;
  logic       [ APB_ADDR_WIDTH-1:0]                     tap_addr;
  logic       [ APB_DATA_WIDTH-1:0]                     tap_wdata;
  logic                                                 tap_ack;
  logic       [ APB_DATA_WIDTH-1:0]                     tap_rdata;
  logic                                                 tap_err;

  // ==========================================================================
  // Core
  // ==========================================================================
  // The camera has no stream port, so the stream session inputs are idle and
  // the outputs that only the stream port uses are left open
  /* verilator lint_off PINCONNECTEMPTY */
  wjr_lbist_core #(
    .CAMERA(1'b1)
  ) u_core (
    .i_core_clk         (i_core_clk),
    .i_core_rst_n       (i_core_rst_n),
    .i_func_clk         (i_func_clk),
    .i_func_rst_n       (i_func_rst_n),
    .i_tester_clk       (i_tester_clk),
    .i_apb_psel         (i_apb_psel),
    .i_apb_penable      (i_apb_penable),
    .i_apb_pwrite       (i_apb_pwrite),
    .i_apb_paddr        (i_apb_paddr),
    .i_apb_pwdata       (i_apb_pwdata),
    .i_apb_pstrb        (i_apb_pstrb),
    .i_apb_pprot        (i_apb_pprot),
    .o_apb_prdata       (o_apb_prdata),
    .o_apb_pready       (o_apb_pready),
    .o_apb_pslverr      (o_apb_pslverr),
    .o_sm_req           (o_sm_req),
    .i_sm_gnt           (i_sm_gnt),
    .o_sm_done          (o_sm_done),
    .o_sm_pass          (o_sm_pass),
    .o_irq              (o_irq),
    .o_part_clk         (o_part_clk),
    .o_scan_en          (o_scan_en),
    .o_test_mode        (o_test_mode),
    .o_scan_in          (o_scan_in),
    .i_scan_out         (i_scan_out),
    .o_core_rst_n       (core_rst_n),
    .o_shift_clk        (shift_clk),
    .o_shift_rst_n      (shift_rst_n),
    .o_part_en          (part_en),
    .o_chan_mode        (chan_mode),
    .o_warmup           (),
    .o_chain_len        (),
    .o_compare          (),
    .o_stim_pop         (stim_pop),
    .i_stim_data        (stim_data),
    .i_stim_ok          (stim_ok),
    .o_exp_pop          (),
    .i_pair_ok          ('0),
    .i_exp_data         ('0),
    .i_next_ok          (next_ok),
    .i_last             (last),
    .o_resp_push        (resp_push),
    .o_resp_data        (resp_data),
    .i_resp_ok          (resp_ok),
    .i_mask             (mask),
    .o_mask_pop         (mask_pop),
    .o_stream_clear     (stream_clear),
    .i_stream_clear_done(stream_clear_done),
    .o_session_open     (),
    .o_stream_abort     (),
    .o_egress_clear     (),
    .i_proto_error      (1'b0),
    .i_proto_code       ('0),
    .i_proto_part       ('0),
    .i_proto_headers    ('0),
    .i_end_of_set       (1'b0),
    .i_egress_idle      (1'b1),
    .i_ingress_idle     (1'b1),
    .i_ingress_dropped  ('0),
    .i_egress_discarded ('0),
    .i_stray            (1'b0),
    .i_tap_req          (tap_req),
    .i_tap_write        (tap_write),
    .i_tap_addr         (tap_addr),
    .i_tap_wdata        (tap_wdata),
    .o_tap_ack          (tap_ack),
    .o_tap_rdata        (tap_rdata),
    .o_tap_err          (tap_err),
    .i_tap_reset        (tap_reset),
    .o_mode             (mode),
    .o_busy             (busy),
    .o_tester_sel       (),
    .o_start_wait       (start_wait),
    .i_tester_go        (tester_go),
    .o_pin_base         (pin_base),
    .o_deskew           (deskew)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // TAP and register network
  // ==========================================================================
  wjr_tap u_tap (
    .i_tck        (i_tck),
    .i_trst_n     (i_trst_n),
    .i_tms        (i_tms),
    .i_tdi        (i_tdi),
    .o_tdo        (o_tdo),
    .o_tdo_en     (o_tdo_en),
    .i_core_clk   (i_core_clk),
    .i_core_rst_n (core_rst_n),
    .o_tap_reset  (tap_reset),
    .o_tap_req    (tap_req),
    .o_tap_write  (tap_write),
    .o_tap_addr   (tap_addr),
    .o_tap_wdata  (tap_wdata),
    .i_tap_ack    (tap_ack),
    .i_tap_rdata  (tap_rdata),
    .i_tap_err    (tap_err),
    .i_busy       (busy),
    .i_start_ready(start_ready),
    .i_started    (started)
  );

  // ==========================================================================
  // Pin router
  // ==========================================================================
  wjr_pin_router u_pin_router (
    .i_clk              (shift_clk),
    .i_rst_n            (shift_rst_n),
    .i_tester_si        (i_tester_si),
    .o_tester_so        (o_tester_so),
    .i_mode             (mode),
    .i_part_en          (part_en),
    .i_chan_mode        (chan_mode),
    .i_pin_base         (pin_base),
    .i_deskew           (deskew),
    .i_start_wait       (start_wait),
    .o_tester_go        (tester_go),
    .o_start_ready      (start_ready),
    .o_started          (started),
    .i_stim_pop         (stim_pop),
    .o_stim_data        (stim_data),
    .o_stim_ok          (stim_ok),
    .o_next_ok          (next_ok),
    .o_last             (last),
    .i_resp_push        (resp_push),
    .i_resp_data        (resp_data),
    .o_resp_ok          (resp_ok),
    .o_mask             (mask),
    .i_mask_pop         (mask_pop),
    .i_stream_clear     (stream_clear),
    .o_stream_clear_done(stream_clear_done)
  );

endmodule
