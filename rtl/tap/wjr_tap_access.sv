// ============================================================================
// wjr_tap_access.sv : Register access handshake from TCK into the core
// ============================================================================

module wjr_tap_access
  import wjr_tap_pkg::*;
(
  // TCK side
  input  logic                         i_tck,
  input  logic                         i_tck_rst_n,
  input  logic                         i_tck_clear,
  input  logic                         i_request,
  input  logic                         i_write,
  input  logic [ACCESS_ADDR_WIDTH-1:0] i_addr,
  input  logic [ACCESS_DATA_WIDTH-1:0] i_wdata,
  output logic                         o_busy,
  output logic                         o_guard,
  output logic                         o_error,
  output logic [ACCESS_DATA_WIDTH-1:0] o_rdata,
  // Core side
  input  logic                         i_core_clk,
  input  logic                         i_core_rst_n,
  output logic                         o_tap_req,
  output logic                         o_tap_write,
  output logic [ACCESS_ADDR_WIDTH-1:0] o_tap_addr,
  output logic [ACCESS_DATA_WIDTH-1:0] o_tap_wdata,
  input  logic                         i_tap_ack,
  input  logic [ACCESS_DATA_WIDTH-1:0] i_tap_rdata,
  input  logic                         i_tap_err
);

  localparam int unsigned SYNC_STAGES = 2;

  // A flag set before BUSY falls reaches the state machine at most three
  // edges later: one possibly metastable sample, the second stage, the update.
  localparam int unsigned GUARD_EDGES = 3;
  localparam int unsigned GUARD_WIDTH = $clog2(GUARD_EDGES);
  localparam logic [GUARD_WIDTH-1:0] GUARD_LAST = GUARD_WIDTH'(GUARD_EDGES - 1);

  // ==========================================================================
  // TCK side
  // ==========================================================================
  access_state_e                         state_r;
  access_state_e                         state_nxt;
  logic          [      GUARD_WIDTH-1:0] guard_count_r;
  logic                                  req_r;
  logic                                  write_r;
  logic          [ACCESS_ADDR_WIDTH-1:0] addr_r;
  logic          [ACCESS_DATA_WIDTH-1:0] wdata_r;
  logic                                  take;
  logic                                  publish;
  logic                                  taken_error_r;
  logic          [ACCESS_DATA_WIDTH-1:0] taken_rdata_r;
  logic                                  error_r;
  logic          [ACCESS_DATA_WIDTH-1:0] rdata_r;
  logic                                  ack_tck;
  logic                                  flag_tck;
  logic                                  ack_core_r;
  logic                                  flag_core_r;
  logic                                  error_core_r;
  logic          [ACCESS_DATA_WIDTH-1:0] rdata_core_r;

  // Left without reset: after a TAP reset the busy flag must still see an
  // acknowledge that the core has not yet withdrawn.
  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(1'b0)
  ) u_ack_sync (
    .i_clk  (i_tck),
    .i_rst_n(1'b1),
    .i_d    (ack_core_r),
    .o_q    (ack_tck)
  );

  // Also left without reset, because its output is the echo that releases
  // the core after a core reset, also while the TAP is in reset.
  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(1'b0)
  ) u_flag_sync (
    .i_clk  (i_tck),
    .i_rst_n(1'b1),
    .i_d    (flag_core_r),
    .o_q    (flag_tck)
  );

  // A core reset flag seen while busy throws away any acknowledge and result
  // and requests the access again. HOLD keeps busy one edge after the
  // acknowledge falls, which is as late as the flag of a reset that cleared
  // the acknowledge can arrive. GUARD watches for the flag of a reset that
  // began after the acknowledge fell but before BUSY fell. It takes no new
  // request, because the held fields may still be needed.
  always_comb begin
    state_nxt = state_r;
    take      = 1'b0;
    publish   = 1'b0;
    case (state_r)
      ACC_IDLE: begin
        if (i_request) begin
          state_nxt = ACC_REQUEST;
        end
      end
      ACC_REQUEST: begin
        if (ack_tck && !flag_tck) begin
          state_nxt = ACC_RELEASE;
          take      = 1'b1;
        end
      end
      ACC_RELEASE: begin
        if (flag_tck) begin
          state_nxt = ACC_REQUEST;
        end else if (!ack_tck) begin
          state_nxt = ACC_HOLD;
        end
      end
      ACC_HOLD: begin
        if (flag_tck) begin
          state_nxt = ACC_REQUEST;
        end else begin
          state_nxt = ACC_GUARD;
          publish   = 1'b1;
        end
      end
      ACC_GUARD: begin
        if (flag_tck) begin
          state_nxt = ACC_REQUEST;
        end else if (guard_count_r == '0) begin
          state_nxt = ACC_IDLE;
        end
      end
      default: state_nxt = ACC_IDLE;
    endcase
  end

  // State, request and result, reset by TRST without TCK
  always_ff @(posedge i_tck or negedge i_tck_rst_n) begin
    if (!i_tck_rst_n) begin
      state_r       <= ACC_IDLE;
      guard_count_r <= '0;
      req_r         <= 1'b0;
      error_r       <= 1'b0;
      rdata_r       <= '0;
    end else if (i_tck_clear) begin
      state_r       <= ACC_IDLE;
      guard_count_r <= '0;
      req_r         <= 1'b0;
      error_r       <= 1'b0;
      rdata_r       <= '0;
    end else begin
      state_r <= state_nxt;
      req_r   <= (state_nxt == ACC_REQUEST);
      if (publish) begin
        guard_count_r <= GUARD_LAST;
        error_r       <= taken_error_r;
        rdata_r       <= taken_rdata_r;
      end else if (guard_count_r != '0) begin
        guard_count_r <= guard_count_r - 1'b1;
      end
    end
  end

  // Core result, stable while its acknowledge is high
  always_ff @(posedge i_tck) begin
    if (take) begin
      taken_error_r <= error_core_r;
      taken_rdata_r <= rdata_core_r;
    end
  end

  // Request fields, held while the request is high
  always_ff @(posedge i_tck) begin
    if (i_request) begin
      write_r <= i_write;
      addr_r  <= i_addr;
      wdata_r <= i_wdata;
    end
  end

  // BUSY as captured is o_busy without o_guard
  assign o_busy  = (state_r != ACC_IDLE) | ack_tck;
  assign o_guard = (state_r == ACC_GUARD);
  assign o_error = error_r;
  assign o_rdata = rdata_r;

  // ==========================================================================
  // Core side
  // ==========================================================================
  logic                         req_core;
  logic                         echo_core;
  logic                         ready_core_r;
  logic                         core_req_r;
  logic                         core_write_r;
  logic [ACCESS_ADDR_WIDTH-1:0] core_addr_r;
  logic [ACCESS_DATA_WIDTH-1:0] core_wdata_r;

  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(1'b0)
  ) u_req_sync (
    .i_clk  (i_core_clk),
    .i_rst_n(i_core_rst_n),
    .i_d    (req_r),
    .o_q    (req_core)
  );

  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(1'b0)
  ) u_echo_sync (
    .i_clk  (i_core_clk),
    .i_rst_n(i_core_rst_n),
    .i_d    (flag_tck),
    .o_q    (echo_core)
  );

  // Reset flag: set by the core reset, cleared by its echo from TCK. No
  // access is served until the echo has fallen again, so TCK has seen the
  // flag before any acknowledge that follows the reset.
  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      flag_core_r  <= 1'b1;
      ready_core_r <= 1'b0;
    end else if (flag_core_r) begin
      if (echo_core) begin
        flag_core_r <= 1'b0;
      end
    end else if (!echo_core) begin
      ready_core_r <= 1'b1;
    end
  end

  // Four-phase handshake: issue, acknowledge, wait for the request to fall
  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      core_req_r   <= 1'b0;
      ack_core_r   <= 1'b0;
      error_core_r <= 1'b0;
      rdata_core_r <= '0;
    end else if (core_req_r) begin
      if (i_tap_ack) begin
        core_req_r   <= 1'b0;
        ack_core_r   <= 1'b1;
        error_core_r <= i_tap_err;
        rdata_core_r <= (core_write_r || i_tap_err) ? '0 : i_tap_rdata;
      end
    end else if (ack_core_r) begin
      if (!req_core) begin
        ack_core_r <= 1'b0;
      end
    end else if (req_core && ready_core_r) begin
      core_req_r <= 1'b1;
    end
  end

  // The TCK fields have been stable for two core cycles when the request is
  // seen, so they are sampled directly.
  always_ff @(posedge i_core_clk) begin
    if (!core_req_r && !ack_core_r && req_core && ready_core_r) begin
      core_write_r <= write_r;
      core_addr_r  <= addr_r;
      core_wdata_r <= wdata_r;
    end
  end

  assign o_tap_req   = core_req_r;
  assign o_tap_write = core_write_r;
  assign o_tap_addr  = core_addr_r;
  assign o_tap_wdata = core_wdata_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  logic tck_check_off;
  logic core_check_off;

  wjr_assert_off u_tck_assert_off (
    .i_clk  (i_tck),
    .i_rst_n(i_tck_rst_n),
    .o_off  (tck_check_off)
  );

  wjr_assert_off u_core_assert_off (
    .i_clk  (i_core_clk),
    .i_rst_n(i_core_rst_n),
    .o_off  (core_check_off)
  );

  // TCK side: one request at a time, fields held while it is open
  a_request_idle :
  assert property (@(posedge i_tck) disable iff (tck_check_off) i_request |-> !o_busy);

  a_fields_held :
  assert property (@(posedge i_tck) disable iff (tck_check_off) req_r && !i_request |=> $stable(
      {write_r, addr_r, wdata_r}
  ));

  // TCK side: the reset flag keeps or restores the request
  a_request_state :
  assert property (@(posedge i_tck) disable iff (tck_check_off) req_r == (state_r == ACC_REQUEST));

  a_flag_no_take :
  assert property (@(posedge i_tck) disable iff (tck_check_off)
    flag_tck && !i_tck_clear && state_r != ACC_IDLE |=> req_r);

  // TCK side: the guard follows every published result and lasts
  // GUARD_EDGES edges unless the flag sends the access back
  a_guard_after_hold :
  assert property (@(posedge i_tck) disable iff (tck_check_off)
    publish && !i_tck_clear |=> state_r == ACC_GUARD && guard_count_r == GUARD_LAST);

  a_guard_ends :
  assert property (@(posedge i_tck) disable iff (tck_check_off)
    state_r == ACC_GUARD && guard_count_r == '0 && !flag_tck && !i_tck_clear |=> state_r == ACC_IDLE);

  a_guard_no_ack :
  assert property (@(posedge i_tck) disable iff (tck_check_off) o_guard |-> !ack_tck);

  a_guard_no_request :
  assert property (@(posedge i_tck) disable iff (tck_check_off) o_guard |-> !i_request);

  a_result_after_hold :
  assert property (@(posedge i_tck) disable iff (tck_check_off)
    !(state_r == ACC_HOLD && !flag_tck) && !i_tck_clear |=> $stable(
      {error_r, rdata_r}
  ));

  // Core side: the request is held until acknowledged, with stable fields
  a_core_req_held :
  assert property (@(posedge i_core_clk) disable iff (core_check_off)
    core_req_r && !i_tap_ack |=> core_req_r && $stable(
      {core_write_r, core_addr_r, core_wdata_r}
  ));

  a_ack_with_req :
  assert property (@(posedge i_core_clk) disable iff (core_check_off) i_tap_ack |-> core_req_r);

  // Core side: no access until the reset flag handshake has ended
  a_serve_ready :
  assert property (@(posedge i_core_clk) disable iff (core_check_off)
    core_req_r || ack_core_r |-> ready_core_r);

  a_flag_not_ready :
  assert property (@(posedge i_core_clk) disable iff (core_check_off)
    !(flag_core_r && ready_core_r));

  a_flag_on_echo :
  assert property (@(posedge i_core_clk) disable iff (core_check_off)
    flag_core_r && !echo_core |=> flag_core_r);

  a_ready_on_echo_low :
  assert property (@(posedge i_core_clk) disable iff (core_check_off)
    !ready_core_r && echo_core |=> !ready_core_r);

  a_ready_kept :
  assert property (@(posedge i_core_clk) disable iff (core_check_off)
    ready_core_r |=> ready_core_r && !flag_core_r);

`endif
`endif

endmodule
