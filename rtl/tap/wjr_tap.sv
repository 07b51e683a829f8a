// ============================================================================
// wjr_tap.sv : TAP with register network and core access port
// ============================================================================

module wjr_tap
  import wjr_tap_pkg::*;
(
  // TAP pins
  input  logic                         i_tck,
  input  logic                         i_trst_n,
  input  logic                         i_tms,
  input  logic                         i_tdi,
  output logic                         o_tdo,
  output logic                         o_tdo_en,
  // Core domain
  input  logic                         i_core_clk,
  input  logic                         i_core_rst_n,
  output logic                         o_tap_reset,
  output logic                         o_tap_req,
  output logic                         o_tap_write,
  output logic [ACCESS_ADDR_WIDTH-1:0] o_tap_addr,
  output logic [ACCESS_DATA_WIDTH-1:0] o_tap_wdata,
  input  logic                         i_tap_ack,
  input  logic [ACCESS_DATA_WIDTH-1:0] i_tap_rdata,
  input  logic                         i_tap_err,
  input  logic                         i_busy,
  // Shift domain status
  input  logic                         i_start_ready,
  input  logic                         i_started
);

  localparam int unsigned SYNC_STAGES = 2;

  // ==========================================================================
  // Reset and controller
  // ==========================================================================
  logic       tap_rst_n;
  tap_state_e state;
  logic       in_reset;

  wjr_tap_rst_sync #(
    .STAGES(SYNC_STAGES)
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
  // Instruction register
  // ==========================================================================
  logic [IR_WIDTH-1:0] ir_shift_r;
  logic [IR_WIDTH-1:0] ir_r;

  always_ff @(posedge i_tck) begin
    if (state == TAP_CAPTURE_IR) begin
      ir_shift_r <= IR_CAPTURE;
    end else if (state == TAP_SHIFT_IR) begin
      ir_shift_r <= {i_tdi, ir_shift_r[IR_WIDTH-1:1]};
    end
  end

  // The instruction is reset by TRST without TCK
  always_ff @(posedge i_tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      ir_r <= IR_IDCODE;
    end else if (in_reset) begin
      ir_r <= IR_IDCODE;
    end else if (state == TAP_UPDATE_IR) begin
      ir_r <= ir_shift_r;
    end
  end

  // ==========================================================================
  // Data registers
  // ==========================================================================
  logic                    select_network;
  logic                    select_idcode;
  logic                    capture_dr;
  logic                    shift_dr;
  logic                    update_dr;
  logic                    bypass_r;
  logic [IDCODE_WIDTH-1:0] idcode_r;
  logic                    network_tdo;

  assign select_network = (ir_r == IR_NETWORK);
  assign select_idcode  = (ir_r == IR_IDCODE);
  assign capture_dr     = (state == TAP_CAPTURE_DR);
  assign shift_dr       = (state == TAP_SHIFT_DR);
  assign update_dr      = (state == TAP_UPDATE_DR);

  always_ff @(posedge i_tck) begin
    if (capture_dr) begin
      bypass_r <= 1'b0;
      idcode_r <= IDCODE_VALUE;
    end else if (shift_dr) begin
      bypass_r <= i_tdi;
      idcode_r <= {i_tdi, idcode_r[IDCODE_WIDTH-1:1]};
    end
  end

  // ==========================================================================
  // Register network and access unit
  // ==========================================================================
  status_seg_t                         status;
  logic                                request;
  logic                                request_write;
  logic        [ACCESS_ADDR_WIDTH-1:0] request_addr;
  logic        [ACCESS_DATA_WIDTH-1:0] request_wdata;
  logic                                access_blocked;
  logic                                access_guard;
  logic                                access_busy;
  logic                                access_error;
  logic        [ACCESS_DATA_WIDTH-1:0] access_rdata;

  wjr_tap_network u_network (
    .i_tck    (i_tck),
    .i_rst_n  (tap_rst_n),
    .i_clear  (in_reset),
    .i_select (select_network),
    .i_capture(capture_dr),
    .i_shift  (shift_dr),
    .i_update (update_dr),
    .i_tdi    (i_tdi),
    .o_tdo    (network_tdo),
    .i_status (status),
    .o_request(request),
    .o_write  (request_write),
    .o_addr   (request_addr),
    .o_wdata  (request_wdata),
    .i_busy   (access_blocked),
    .i_guard  (access_guard),
    .i_error  (access_error),
    .i_rdata  (access_rdata)
  );

  wjr_tap_access u_access (
    .i_tck       (i_tck),
    .i_tck_rst_n (tap_rst_n),
    .i_tck_clear (in_reset),
    .i_request   (request),
    .i_write     (request_write),
    .i_addr      (request_addr),
    .i_wdata     (request_wdata),
    .o_busy      (access_blocked),
    .o_guard     (access_guard),
    .o_error     (access_error),
    .o_rdata     (access_rdata),
    .i_core_clk  (i_core_clk),
    .i_core_rst_n(i_core_rst_n),
    .o_tap_req   (o_tap_req),
    .o_tap_write (o_tap_write),
    .o_tap_addr  (o_tap_addr),
    .o_tap_wdata (o_tap_wdata),
    .i_tap_ack   (i_tap_ack),
    .i_tap_rdata (i_tap_rdata),
    .i_tap_err   (i_tap_err)
  );

  // BUSY reads low in the guard, which still refuses a request
  assign access_busy = access_blocked & ~access_guard;

  // ==========================================================================
  // Status segment sources
  // ==========================================================================
  logic       busy_core_r;
  logic [3:0] status_tck;

  // Registered in its own domain so that the crossing starts from a flop
  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      busy_core_r <= 1'b0;
    end else begin
      busy_core_r <= i_busy;
    end
  end

  // Sampled levels, each bit on its own
  wjr_sync_bit #(
    .WIDTH      (4),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE('0)
  ) u_status_sync (
    .i_clk  (i_tck),
    .i_rst_n(1'b1),
    .i_d    ({i_started, i_start_ready, busy_core_r, i_core_rst_n}),
    .o_q    (status_tck)
  );

  always_comb begin
    status             = '0;
    status.core_ready  = status_tck[0];
    status.busy        = status_tck[1];
    status.start_ready = status_tck[2];
    status.started     = status_tck[3];
    status.access_busy = access_busy;
  end

  // ==========================================================================
  // TAP reset into the core domain
  // ==========================================================================
  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(1'b1)
  ) u_reset_sync (
    .i_clk  (i_core_clk),
    .i_rst_n(i_core_rst_n),
    .i_d    (in_reset),
    .o_q    (o_tap_reset)
  );

  // ==========================================================================
  // TDO on the falling edge
  // ==========================================================================
  logic shift_ir;
  logic tdo_nxt;
  logic tdo_r;
  logic tdo_en_r;

  assign shift_ir = (state == TAP_SHIFT_IR);

  always_comb begin
    if (shift_ir) begin
      tdo_nxt = ir_shift_r[0];
    end else if (!shift_dr) begin
      tdo_nxt = 1'b0;
    end else if (select_network) begin
      tdo_nxt = network_tdo;
    end else if (select_idcode) begin
      tdo_nxt = idcode_r[0];
    end else begin
      tdo_nxt = bypass_r;
    end
  end

  always_ff @(negedge i_tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tdo_r    <= 1'b0;
      tdo_en_r <= 1'b0;
    end else begin
      tdo_r    <= tdo_nxt;
      tdo_en_r <= shift_ir | shift_dr;
    end
  end

  assign o_tdo    = tdo_r;
  assign o_tdo_en = tdo_en_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  logic check_off;

  wjr_assert_off u_assert_off (
    .i_clk  (i_tck),
    .i_rst_n(tap_rst_n),
    .o_off  (check_off)
  );

  // TDO is quiet while disabled
  a_tdo_quiet :
  assert property (@(posedge i_tck) disable iff (check_off) !tdo_en_r |-> !tdo_r);

  // Test-Logic-Reset selects IDCODE
  a_reset_idcode :
  assert property (@(posedge i_tck) disable iff (check_off) in_reset |=> ir_r == IR_IDCODE);
`endif
`endif

endmodule
