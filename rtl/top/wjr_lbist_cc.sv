// ============================================================================
// wjr_lbist_cc.sv : Central-compute build top level
// ============================================================================

module wjr_lbist_cc
  import wjr_lbist_pkg::*;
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
  // AXI4-Stream ingress
  input  logic                                         i_s_axis_tvalid,
  output logic                                         o_s_axis_tready,
  input  logic [      AXIS_WIDTH-1:0]                  i_s_axis_tdata,
  input  logic                                         i_s_axis_tlast,
  // AXI4-Stream egress
  output logic                                         o_m_axis_tvalid,
  input  logic                                         i_m_axis_tready,
  output logic [      AXIS_WIDTH-1:0]                  o_m_axis_tdata,
  output logic                                         o_m_axis_tlast,
  // Partitions
  output logic [  NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] o_part_clk,
  output logic [  NUM_PARTITIONS-1:0]                  o_scan_en,
  output logic [  NUM_PARTITIONS-1:0]                  o_test_mode,
  output logic [  NUM_PARTITIONS-1:0][ NUM_CHAINS-1:0] o_scan_in,
  input  logic [  NUM_PARTITIONS-1:0][ NUM_CHAINS-1:0] i_scan_out
);

  // ==========================================================================
  // Core to stream port
  // ==========================================================================
  logic                                                                          core_rst_n;
  logic                                                                          shift_clk;
  logic                                                                          shift_rst_n;
  logic       [                         NUM_PARTITIONS-1:0]                      part_en;
  chan_mode_e                                                                    chan_mode;
  logic       [                           WARMUP_WIDTH-1:0]                      warmup;
  logic       [                         NUM_PARTITIONS-1:0][CHAIN_LEN_WIDTH-1:0] chain_len;
  logic       [                         NUM_PARTITIONS-1:0]                      stim_pop;
  logic       [                         NUM_PARTITIONS-1:0][   MAX_CHANNELS-1:0] stim_data;
  logic       [                         NUM_PARTITIONS-1:0]                      stim_ok;
  logic                                                                          compare;
  logic       [                         NUM_PARTITIONS-1:0]                      exp_pop;
  logic       [                         NUM_PARTITIONS-1:0]                      pair_ok;
  logic       [                         NUM_PARTITIONS-1:0][   MAX_CHANNELS-1:0] exp_data;
  logic       [                         NUM_PARTITIONS-1:0]                      next_ok;
  logic       [                         NUM_PARTITIONS-1:0]                      last;
  logic       [                         NUM_PARTITIONS-1:0]                      resp_push;
  logic       [                         NUM_PARTITIONS-1:0][  COMPACT_WIDTH-1:0] resp_data;
  logic       [                         NUM_PARTITIONS-1:0]                      resp_ok;
  logic       [                         NUM_PARTITIONS-1:0][     MAX_GROUPS-1:0] mask;
  logic       [                         NUM_PARTITIONS-1:0]                      mask_pop;
  logic                                                                          stream_clear;
  logic                                                                          stream_clear_done;
  logic                                                                          session_open;
  logic                                                                          stream_abort;
  logic                                                                          egress_clear;
  logic                                                                          proto_error;
  logic       [   wjr_lbist_regs_pkg::PROTO_CODE_WIDTH-1:0]                      proto_code;
  logic       [                                        2:0]                      proto_part;
  logic       [wjr_lbist_regs_pkg::PROTO_HEADERS_WIDTH-1:0]                      proto_headers;
  logic                                                                          end_of_set;
  logic                                                                          egress_idle;
  logic                                                                          ingress_idle;
  logic       [                                       31:0]                      ingress_dropped;
  logic       [                                       31:0]                      egress_discarded;
  logic                                                                          stray;

  // ==========================================================================
  // Core
  // ==========================================================================
  wjr_lbist_core #(
    .CAMERA(1'b0)
  ) u_core (
    .i_core_clk         (i_core_clk),
    .i_core_rst_n       (i_core_rst_n),
    .i_func_clk         (i_func_clk),
    .i_func_rst_n       (i_func_rst_n),
    .i_tester_clk       (1'b0),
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
    .o_warmup           (warmup),
    .o_chain_len        (chain_len),
    .o_compare          (compare),
    .o_stim_pop         (stim_pop),
    .i_stim_data        (stim_data),
    .i_stim_ok          (stim_ok),
    .o_exp_pop          (exp_pop),
    .i_pair_ok          (pair_ok),
    .i_exp_data         (exp_data),
    .i_next_ok          (next_ok),
    .i_last             (last),
    .o_resp_push        (resp_push),
    .o_resp_data        (resp_data),
    .i_resp_ok          (resp_ok),
    .i_mask             (mask),
    .o_mask_pop         (mask_pop),
    .o_stream_clear     (stream_clear),
    .i_stream_clear_done(stream_clear_done),
    .o_session_open     (session_open),
    .o_stream_abort     (stream_abort),
    .o_egress_clear     (egress_clear),
    .i_proto_error      (proto_error),
    .i_proto_code       (proto_code),
    .i_proto_part       (proto_part),
    .i_proto_headers    (proto_headers),
    .i_end_of_set       (end_of_set),
    .i_egress_idle      (egress_idle),
    .i_ingress_idle     (ingress_idle),
    .i_ingress_dropped  (ingress_dropped),
    .i_egress_discarded (egress_discarded),
    .i_stray            (stray),
    .i_tap_req          (1'b0),
    .i_tap_write        (1'b0),
    .i_tap_addr         ('0),
    .i_tap_wdata        ('0),
    .o_tap_ack          (),
    .o_tap_rdata        (),
    .o_tap_err          (),
    .i_tap_reset        (1'b0),
    .i_tester_go        (1'b0),
    .o_mode             (),
    .o_busy             (),
    .o_tester_sel       (),
    .o_start_wait       (),
    .o_pin_base         (),
    .o_deskew           ()
  );

  // ==========================================================================
  // Stream port
  // ==========================================================================
  wjr_stream_port u_stream_port (
    .i_core_clk         (i_core_clk),
    .i_core_rst_n       (core_rst_n),
    .i_shift_clk        (shift_clk),
    .i_shift_rst_n      (shift_rst_n),
    .i_s_axis_tvalid    (i_s_axis_tvalid),
    .o_s_axis_tready    (o_s_axis_tready),
    .i_s_axis_tdata     (i_s_axis_tdata),
    .i_s_axis_tlast     (i_s_axis_tlast),
    .o_m_axis_tvalid    (o_m_axis_tvalid),
    .i_m_axis_tready    (i_m_axis_tready),
    .o_m_axis_tdata     (o_m_axis_tdata),
    .o_m_axis_tlast     (o_m_axis_tlast),
    .i_stim_pop         (stim_pop),
    .o_stim_data        (stim_data),
    .o_stim_ok          (stim_ok),
    .o_pair_ok          (pair_ok),
    .i_exp_pop          (exp_pop),
    .o_exp_data         (exp_data),
    .o_next_ok          (next_ok),
    .o_last             (last),
    .i_resp_push        (resp_push),
    .i_resp_data        (resp_data),
    .o_resp_ok          (resp_ok),
    .o_mask             (mask),
    .i_mask_pop         (mask_pop),
    .i_stream_clear     (stream_clear),
    .o_stream_clear_done(stream_clear_done),
    .i_part_en          (part_en),
    .i_chan_mode        (chan_mode),
    .i_warmup           (warmup),
    .i_chain_len        (chain_len),
    .i_compare          (compare),
    .i_session_open     (session_open),
    .i_abort            (stream_abort),
    .i_egress_clear     (egress_clear),
    .o_proto_error      (proto_error),
    .o_proto_code       (proto_code),
    .o_proto_part       (proto_part),
    .o_proto_headers    (proto_headers),
    .o_end_of_set       (end_of_set),
    .o_egress_idle      (egress_idle),
    .o_ingress_idle     (ingress_idle),
    .o_ingress_dropped  (ingress_dropped),
    .o_egress_discarded (egress_discarded),
    .o_stray            (stray)
  );

endmodule
