// ============================================================================
// wjr_clk_ctrl.sv : Shift clock, OCCs, partition clocks and abort path
// ============================================================================

module wjr_clk_ctrl
  import wjr_lbist_pkg::*;
#(
  parameter bit TESTER_CLOCK = 1'b0
) (
  // Clocks and resets
  input  logic                                                i_core_clk,
  input  logic                                                i_core_rst_n,
  input  logic          [   NUM_DOMAINS-1:0]                  i_func_clk,
  input  logic          [   NUM_DOMAINS-1:0]                  i_func_rst_n,
  input  logic                                                i_tester_clk,
  input  logic                                                i_tester_sel,
  output logic                                                o_core_rst_n,
  output logic                                                o_clk_shift,
  output logic                                                o_shift_rst_n,
  // Core domain
  input  shift_div_e                                          i_shift_div,
  input  logic          [NUM_PARTITIONS-1:0]                  i_part_en,
  input  logic                                                i_clk_take,
  output logic                                                o_clk_taken,
  input  logic                                                i_abort,
  output logic                                                o_clk_released,
  output logic                                                o_func_reset,
  output logic          [  DOMAIN_WIDTH-1:0]                  o_func_reset_domain,
  output logic                                                o_take_late,
  output logic                                                o_return_late,
  output logic          [   NUM_DOMAINS-1:0]                  o_func_late_domains,
  output logic                                                o_tester_clk_lost,
  output logic                                                o_capture_late,
  // Shift domain
  input  logic                                                i_advance,
  input  logic                                                i_scan_en,
  output logic                                                o_delivered,
  input  logic                                                i_capture_start,
  input  capture_prog_t                                       i_capture_prog,
  output logic                                                o_capture_done,
  // Partitions
  output logic          [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] o_part_clk,
  output logic          [NUM_PARTITIONS-1:0]                  o_scan_en,
  output logic          [NUM_PARTITIONS-1:0]                  o_test_mode
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned TAKE_CODE_WIDTH = 2;

  // ==========================================================================
  // Resets
  // ==========================================================================
  logic                   core_pin_rst_n;
  logic                   shift_rst_n;
  logic                   clk_shift;
  logic                   div_clk;
  logic                   div_phase;
  logic [NUM_DOMAINS-1:0] func_rst_n;
  logic [NUM_DOMAINS-1:0] func_rst_core_n;

  wjr_reset_ctrl u_reset_ctrl (
    .i_core_clk       (i_core_clk),
    .i_core_rst_n     (i_core_rst_n),
    .i_shift_clk      (clk_shift),
    .i_shift_high     (div_phase),
    .i_func_clk       (i_func_clk),
    .i_func_rst_n     (i_func_rst_n),
    .o_core_pin_rst_n (core_pin_rst_n),
    .o_core_rst_n     (o_core_rst_n),
    .o_shift_rst_n    (shift_rst_n),
    .o_func_rst_n     (func_rst_n),
    .o_func_rst_core_n(func_rst_core_n)
  );

  assign o_shift_rst_n = shift_rst_n;

  // ==========================================================================
  // Shift clock
  // ==========================================================================
  logic stop;
  logic source_ok;
  logic in_session;
  logic tester_on;
  logic tester_rise;
  logic tester_hold;
  logic shift_open;

  wjr_shift_div u_shift_div (
    .i_clk       (i_core_clk),
    .i_rst_n     (core_pin_rst_n),
    .i_force_div2(~o_core_rst_n),
    .i_ratio     (i_shift_div),
    .i_stop      (stop),
    .o_clk       (div_clk),
    .o_phase     (div_phase)
  );

  if (TESTER_CLOCK) begin : g_tester_mux
    wjr_clk_tester u_tester (
      .i_core_clk       (i_core_clk),
      .i_rst_n          (core_pin_rst_n),
      .i_core_rst_n     (i_core_rst_n),
      .i_div_clk        (div_clk),
      .i_tester_clk     (i_tester_clk),
      .i_tester_sel     (i_tester_sel),
      .i_in_session     (in_session),
      .i_shift_open     (shift_open),
      .o_clk_shift      (clk_shift),
      .o_source_ok      (source_ok),
      .o_tester_on      (tester_on),
      .o_tester_rise    (tester_rise),
      .o_tester_hold    (tester_hold),
      .o_tester_clk_lost(o_tester_clk_lost)
    );
  end else begin : g_divider_only
    // The tester ports exist in both builds and have no load here
    /* verilator lint_off UNUSEDSIGNAL */
    logic tester_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign tester_unused     = i_tester_clk ^ i_tester_sel ^ shift_open;
    assign clk_shift         = div_clk;
    assign source_ok         = 1'b1;
    assign tester_on         = 1'b0;
    assign tester_rise       = 1'b0;
    assign tester_hold       = 1'b0;
    assign o_tester_clk_lost = 1'b0;
  end

  assign o_clk_shift = clk_shift;

  // ==========================================================================
  // Hand-over and abort sequencing
  // ==========================================================================
  logic                                        session;
  logic                                        session_nxt;
  logic [NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] take_code;
  logic [NUM_DOMAINS-1:0][TAKE_CODE_WIDTH-1:0] take_echo;
  logic [NUM_DOMAINS-1:0]                      shift_ready;
  logic [NUM_DOMAINS-1:0]                      heartbeat;
  logic [NUM_DOMAINS-1:0]                      ready_core;
  logic [NUM_DOMAINS-1:0]                      late;

  wjr_clk_handover #(
    .TAKE_CODE_WIDTH(TAKE_CODE_WIDTH)
  ) u_handover (
    .i_clk              (i_core_clk),
    .i_rst_n            (core_pin_rst_n),
    .i_clk_take         (i_clk_take),
    .i_abort            (i_abort),
    .o_clk_taken        (o_clk_taken),
    .o_clk_released     (o_clk_released),
    .o_take_late        (o_take_late),
    .o_return_late      (o_return_late),
    .o_func_late_domains(o_func_late_domains),
    .o_func_reset       (o_func_reset),
    .o_func_reset_domain(o_func_reset_domain),
    .i_source_ok        (source_ok),
    .i_div_phase        (div_phase),
    .i_tester_on        (tester_on),
    .i_tester_rise      (tester_rise),
    .o_stop             (stop),
    .i_shift_ready      (shift_ready),
    .i_take_echo        (take_echo),
    .i_heartbeat        (heartbeat),
    .i_func_rst_core_n  (func_rst_core_n),
    .o_take_code        (take_code),
    .o_ready            (ready_core),
    .o_late             (late),
    .o_in_session       (in_session),
    .o_session          (session),
    .o_session_nxt      (session_nxt)
  );

  // ==========================================================================
  // Shift gates and partition outputs
  // ==========================================================================
  logic                   shift_hold;
  logic [NUM_DOMAINS-1:0] shift_en;
  logic [NUM_DOMAINS-1:0] shift_busy;

  assign shift_hold = tester_on ? tester_hold : div_phase;

  wjr_clk_part_out u_part_out (
    .i_core_clk   (i_core_clk),
    .i_rst_n      (core_pin_rst_n),
    .i_clk_shift  (clk_shift),
    .i_shift_rst_n(shift_rst_n),
    .i_session    (session),
    .i_session_nxt(session_nxt),
    .i_ready      (ready_core),
    .i_late       (late),
    .i_shift_hold (shift_hold),
    .i_div_phase  (div_phase),
    .i_tester_on  (tester_on),
    .i_part_en    (i_part_en),
    .i_advance    (i_advance),
    .i_scan_en    (i_scan_en),
    .o_shift_open (shift_open),
    .o_shift_en   (shift_en),
    .o_shift_busy (shift_busy),
    .o_delivered  (o_delivered),
    .o_scan_en    (o_scan_en),
    .o_test_mode  (o_test_mode)
  );

  // ==========================================================================
  // Capture chain routing
  // ==========================================================================
  // The slot order is a static register, so the routing below is a
  // quasi-static select ahead of each domain's start synchronizer.
  logic [NUM_CAPTURE_SLOTS-1:0][   DOMAIN_WIDTH-1:0] slot_prev_domain;
  logic [      NUM_DOMAINS-1:0]                      domain_used;
  logic [      NUM_DOMAINS-1:0]                      domain_first;
  logic [      NUM_DOMAINS-1:0][   DOMAIN_WIDTH-1:0] domain_prev;
  logic [      NUM_DOMAINS-1:0][PULSE_CNT_WIDTH-1:0] domain_pulses_m1;
  logic [      NUM_DOMAINS-1:0]                      domain_start;
  logic [      NUM_DOMAINS-1:0]                      domain_done;
  logic                                              last_valid;
  logic [     DOMAIN_WIDTH-1:0]                      last_domain;
  logic                                              last_done;

  always_comb begin
    slot_prev_domain[0] = '0;
    for (int s = 1; s < NUM_CAPTURE_SLOTS; s++) begin
      slot_prev_domain[s] = i_capture_prog[s-1].domain;
    end
  end

  // Lowest enabled slot of each domain
  always_comb begin
    domain_used      = '0;
    domain_first     = '0;
    domain_prev      = '0;
    domain_pulses_m1 = '0;
    for (int s = NUM_CAPTURE_SLOTS - 1; s >= 0; s--) begin
      if (i_capture_prog[s].enable) begin
        domain_used[i_capture_prog[s].domain]      = 1'b1;
        domain_first[i_capture_prog[s].domain]     = (s == 0);
        domain_prev[i_capture_prog[s].domain]      = slot_prev_domain[s];
        domain_pulses_m1[i_capture_prog[s].domain] = i_capture_prog[s].pulses_m1;
      end
    end
  end

  // Highest enabled slot
  always_comb begin
    last_valid  = 1'b0;
    last_domain = '0;
    for (int s = 0; s < NUM_CAPTURE_SLOTS; s++) begin
      if (i_capture_prog[s].enable) begin
        last_valid  = 1'b1;
        last_domain = i_capture_prog[s].domain;
      end
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_start
    assign domain_start[d] = domain_used[d]
                           & (domain_first[d] ? i_capture_start : domain_done[domain_prev[d]]);
  end

  assign last_done = last_valid & domain_done[last_domain];

  // ==========================================================================
  // OCCs
  // ==========================================================================
  logic [NUM_DOMAINS-1:0][NUM_PARTITIONS-1:0] occ_part_clk;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_occ
    wjr_occ #(
      .TAKE_CODE_WIDTH(TAKE_CODE_WIDTH)
    ) u_occ (
      .i_core_rst_n (core_pin_rst_n),
      .i_func_clk   (i_func_clk[d]),
      .i_func_rst_n (func_rst_n[d]),
      .i_shift_clk  (clk_shift),
      .i_shift_en   (shift_en[d]),
      .i_take_code  (take_code[d]),
      .i_shift_busy (shift_busy[d]),
      .i_start      (domain_start[d]),
      .i_pulses_m1  (domain_pulses_m1[d]),
      .i_part_en    (i_part_en),
      .o_done       (domain_done[d]),
      .o_shift_ready(shift_ready[d]),
      .o_take_echo  (take_echo[d]),
      .o_heartbeat  (heartbeat[d]),
      .o_part_clk   (occ_part_clk[d])
    );

    for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
      assign o_part_clk[p][d] = occ_part_clk[d][p];
    end
  end

  // ==========================================================================
  // Capture limit
  // ==========================================================================
  wjr_capture_limit u_capture_limit (
    .i_clk          (i_core_clk),
    .i_rst_n        (core_pin_rst_n),
    .i_session      (session),
    .i_capture_start(i_capture_start),
    .i_last_done    (last_done),
    .o_capture_late (o_capture_late)
  );

  // ==========================================================================
  // Capture done
  // ==========================================================================
  logic start_seen_r;
  logic capture_pending_r;
  logic done_sync;
  logic done_seen_r;
  logic done_pulse;

  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(1'b0)
  ) u_done_sync (
    .i_clk  (clk_shift),
    .i_rst_n(shift_rst_n),
    .i_d    (last_done),
    .o_q    (done_sync)
  );

  assign done_pulse = done_sync ^ done_seen_r;

  // A done that arrives with no capture outstanding is dropped. It can only
  // come from a program change between sessions.
  always_ff @(posedge clk_shift) begin
    if (!shift_rst_n) begin
      start_seen_r      <= i_capture_start;
      done_seen_r       <= 1'b0;
      capture_pending_r <= 1'b0;
    end else begin
      start_seen_r <= i_capture_start;
      done_seen_r  <= done_sync;
      if (!session || done_pulse) begin
        capture_pending_r <= 1'b0;
      end else if (i_capture_start != start_seen_r) begin
        capture_pending_r <= 1'b1;
      end
    end
  end

  assign o_capture_done = done_pulse & capture_pending_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic check_off;

  wjr_assert_off #(
    .LOOK_BACK(1'b1)
  ) u_assert_off (
    .i_clk  (i_core_clk),
    .i_rst_n(core_pin_rst_n),
    .o_off  (check_off)
  );

  // Divider low one edge later and held until every OCC is back
  a_abort_divider :
  assert property (@(posedge i_core_clk) disable iff (check_off)
    i_abort && in_session |-> ##2 !div_clk);

  a_abort_stopped :
  assert property (@(posedge i_core_clk) disable iff (check_off) stop && $past(stop) |-> !div_clk);

  // No shift gate enabled for a domain that is late
  a_shift_late :
  assert property (@(posedge i_core_clk) disable iff (check_off) (shift_en & late) == '0);
`endif

endmodule
