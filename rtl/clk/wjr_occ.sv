// ============================================================================
// wjr_occ.sv : On-chip clock controller of one functional domain
// ============================================================================

module wjr_occ
  import wjr_lbist_pkg::*;
#(
  parameter int unsigned TAKE_CODE_WIDTH = 2
) (
  input  logic                       i_core_rst_n,
  input  logic                       i_func_clk,
  input  logic                       i_func_rst_n,
  input  logic                       i_shift_clk,
  input  logic                       i_shift_en,
  input  logic [TAKE_CODE_WIDTH-1:0] i_take_code,
  input  logic                       i_shift_busy,
  input  logic                       i_start,
  input  logic [PULSE_CNT_WIDTH-1:0] i_pulses_m1,
  input  logic [ NUM_PARTITIONS-1:0] i_part_en,
  output logic                       o_done,
  output logic                       o_shift_ready,
  output logic [TAKE_CODE_WIDTH-1:0] o_take_echo,
  output logic                       o_heartbeat,
  output logic [ NUM_PARTITIONS-1:0] o_part_clk
);

  localparam int unsigned SYNC_STAGES = 2;

  // ==========================================================================
  // Branch interlock
  // ==========================================================================
  logic [TAKE_CODE_WIDTH-1:0] code_sync;
  logic [TAKE_CODE_WIDTH-1:0] code_prev_r;
  logic [TAKE_CODE_WIDTH-1:0] code_branch_r;
  logic [TAKE_CODE_WIDTH-1:0] code_ready_r;
  logic                       take_sync;
  logic                       take_held;
  logic                       busy_sync;
  logic                       func_branch_r;
  logic                       shift_ready_r;
  logic                       armed;

  // The interlock is deliberately left out of every reset. Its flops only
  // follow the core-domain take request and shift-gate status, so no reset,
  // and in particular no functional reset, can open the functional gate
  // while the shift gate may be enabled.
  // The take is a Gray-coded step count whose parity is the request. The
  // count travels beside the branch flops, so the echo always names the take
  // state that the returned shift-ready answers.
  wjr_sync_bit #(
    .WIDTH      (TAKE_CODE_WIDTH + 1),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE('0)
  ) u_core_sync (
    .i_clk  (i_func_clk),
    .i_rst_n(1'b1),
    .i_d    ({i_take_code, i_shift_busy}),
    .o_q    ({code_sync, busy_sync})
  );

  assign take_sync = ^code_sync;

  // A core reset from code 11 loads 00, the only two-bit step of the count,
  // and one sample of 01 or 10 between them would read as a take. A take
  // therefore clears the functional branch only once two samples in a row
  // agree, which holds because the two bits arrive within one functional
  // period of each other. Withdrawals are not filtered, to keep the abort
  // bound, and the echo is delayed by the same edge.
  assign take_held = take_sync & (code_sync == code_prev_r);

  always_ff @(posedge i_func_clk) begin
    code_prev_r   <= code_sync;
    func_branch_r <= ~take_held & ~busy_sync;
    shift_ready_r <= ~func_branch_r;
    code_branch_r <= code_prev_r;
    code_ready_r  <= code_branch_r;
  end

  assign armed         = take_sync & shift_ready_r;
  assign o_shift_ready = shift_ready_r;
  assign o_take_echo   = code_ready_r;

  // ==========================================================================
  // Heartbeat
  // ==========================================================================
  // Toggles on every second edge, so that the core sees every change even
  // with the functional clock at the core frequency. The functional reset
  // gives it a known value, and its changes show the core that the
  // interlock above has been clocked since a core reset.
  logic heartbeat_phase_r;
  logic heartbeat_r;

  always_ff @(posedge i_func_clk) begin
    if (!i_func_rst_n) begin
      heartbeat_phase_r <= 1'b0;
      heartbeat_r       <= 1'b0;
    end else begin
      heartbeat_phase_r <= ~heartbeat_phase_r;
      heartbeat_r       <= heartbeat_r ^ heartbeat_phase_r;
    end
  end

  assign o_heartbeat = heartbeat_r;

  // ==========================================================================
  // Capture pulses
  // ==========================================================================
  logic pulse_en;

  wjr_pulse_gen u_pulse_gen (
    .i_clk       (i_func_clk),
    .i_rst_n     (i_func_rst_n),
    .i_start     (i_start),
    .i_armed     (armed),
    .i_shift_busy(busy_sync),
    .i_pulses_m1 (i_pulses_m1),
    .o_pulse_en  (pulse_en),
    .o_done      (o_done)
  );

  // ==========================================================================
  // Branch gates
  // ==========================================================================
  logic func_gate_en;
  logic func_branch_clk;
  logic shift_branch_clk;
  logic occ_clk;

  assign func_gate_en = (func_branch_r | pulse_en) & ~busy_sync;

  wjr_clk_gate u_func_gate (
    .i_clk    (i_func_clk),
    .i_en     (func_gate_en),
    .i_test_en(1'b0),
    .o_clk    (func_branch_clk)
  );

  wjr_clk_gate u_shift_gate (
    .i_clk    (i_shift_clk),
    .i_en     (i_shift_en),
    .i_test_en(1'b0),
    .o_clk    (shift_branch_clk)
  );

  assign occ_clk = func_branch_clk | shift_branch_clk;

  // ==========================================================================
  // Partition gates
  // ==========================================================================
  // The enables change only with the functional branch, which moves while the
  // shift branch is closed, so each gate latch sees its enable change in step
  // with the functional clock.
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    wjr_clk_gate u_gate (
      .i_clk    (occ_clk),
      .i_en     (func_branch_r | i_part_en[p]),
      .i_test_en(1'b0),
      .o_clk    (o_part_clk[p])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Mirrors of the two branch gate latches
  logic shift_latched;
  logic func_latched;

  // Checked from the first release of the core reset on, because before it
  // the interlock holds power-up values.
  bit   check_en;

  initial check_en = 1'b0;

  always @(posedge i_core_rst_n) begin
    check_en <= 1'b1;
  end

  always_latch begin
    if (!i_shift_clk) begin
      shift_latched = i_shift_en;
    end
  end

  always_latch begin
    if (!i_func_clk) begin
      func_latched = func_gate_en;
    end
  end

  // The two gates are never enabled together, seen at either clock's edge
  a_exclusive_func :
  assert property (@(posedge i_func_clk) disable iff (!check_en) !(shift_latched && func_latched));

  a_exclusive_shift :
  assert property (@(posedge i_shift_clk) disable iff (!check_en) !(shift_latched && func_latched));
`endif

endmodule
