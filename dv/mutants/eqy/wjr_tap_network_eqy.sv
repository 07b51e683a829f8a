// ============================================================================
// wjr_tap_network_eqy.sv : TAP register network under its own controller
// ============================================================================

module wjr_tap_network_eqy
  import wjr_tap_pkg::*;
(
  input  logic                                i_tck,
  input  logic                                i_trst_n,
  input  logic                                i_tms,
  input  logic                                i_tdi,
  input  logic                                i_select,
  input  status_seg_t                         i_status,
  input  logic                                i_busy,
  input  logic                                i_guard,
  input  logic                                i_error,
  input  logic        [ACCESS_DATA_WIDTH-1:0] i_rdata,
  output logic                                o_tdo,
  output logic                                o_request,
  output logic                                o_write,
  output logic        [ACCESS_ADDR_WIDTH-1:0] o_addr,
  output logic        [ACCESS_DATA_WIDTH-1:0] o_wdata
);

  // ==========================================================================
  // Reset and controller
  // ==========================================================================
  logic       tap_rst_n;
  tap_state_e state;
  logic       in_reset;

  wjr_tap_rst_sync #(
    .STAGES(2)
  ) u_rst_sync (
    .i_clk   (i_tck),
    .i_arst_n(i_trst_n),
    .o_rst_n (tap_rst_n)
  );

  wjr_tap_fsm u_fsm (
    .i_tck     (i_tck),
    .i_rst_n   (tap_rst_n),
    .i_tms     (i_tms),
    .o_state   (state),
    .o_in_reset(in_reset)
  );

  // ==========================================================================
  // Network
  // ==========================================================================
  wjr_tap_network u_network (
    .i_tck    (i_tck),
    .i_rst_n  (tap_rst_n),
    .i_clear  (in_reset),
    .i_select (i_select),
    .i_capture(state == TAP_CAPTURE_DR),
    .i_shift  (state == TAP_SHIFT_DR),
    .i_update (state == TAP_UPDATE_DR),
    .i_tdi    (i_tdi),
    .o_tdo    (o_tdo),
    .i_status (i_status),
    .o_request(o_request),
    .o_write  (o_write),
    .o_addr   (o_addr),
    .o_wdata  (o_wdata),
    .i_busy   (i_busy),
    .i_guard  (i_guard),
    .i_error  (i_error),
    .i_rdata  (i_rdata)
  );

endmodule
