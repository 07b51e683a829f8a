// ============================================================================
// wjr_clk_mux2.sv : Glitch-free two-input clock multiplexer
// ============================================================================

module wjr_clk_mux2 (
  input  logic i_clk0,
  input  logic i_clk1,
  input  logic i_sel,
  input  logic i_arst_n,
  input  logic i_force_off,
  output logic o_clk,
  output logic o_sel0_active,
  output logic o_sel1_active
);

  localparam int unsigned SYNC_STAGES = 2;

  // Branch requests
  logic                   sel1;
  logic                   want0;
  logic                   want1;

  // Clear of branch 1, asynchronous and active low
  logic                   clear1_n;
  logic                   reclear_r;

  // Enable synchronizers on the falling edge of their own clock
  logic [SYNC_STAGES-1:0] enable0_r;
  logic [SYNC_STAGES-1:0] enable1_r;

  logic                   enable0;
  logic                   enable1;

  assign enable0 = enable0_r[SYNC_STAGES-1];
  assign enable1 = enable1_r[SYNC_STAGES-1];

  // Reset and force hold the selection at clk0, and each branch waits for the
  // other to be off before it turns on.
  assign sel1    = i_sel & i_arst_n & ~i_force_off;
  assign want0   = ~sel1 & ~enable1;
  assign want1   = sel1 & ~enable0;

  // ==========================================================================
  // Branch 1 clear
  // ==========================================================================
  // During reset the clear is released and reapplied on every other falling
  // edge of clk0. A reset that is low from time zero has no edge of its own,
  // and a two-state simulation would otherwise never clear branch 1. The
  // branch 1 input is low in reset, so the gaps cannot turn it on.
  always_ff @(negedge i_clk0) begin
    reclear_r <= ~i_arst_n & ~reclear_r;
  end

  assign clear1_n = i_arst_n ? ~i_force_off : reclear_r;

  // ==========================================================================
  // Branches
  // ==========================================================================
  // Branch 0 is never reset, so a running clk0 is not cut short and it takes
  // over on its own edges
  always_ff @(negedge i_clk0) begin
    enable0_r <= {enable0_r[SYNC_STAGES-2:0], want0};
  end

  always_ff @(negedge i_clk1 or negedge clear1_n) begin
    if (!clear1_n) begin
      enable1_r <= '0;
    end else begin
      enable1_r <= {enable1_r[SYNC_STAGES-2:0], want1};
    end
  end

`ifdef WJR_ASAP7
  // Output gate placed by hand, so that the mapper cannot restructure the
  // clock path and the branch clocks have a fixed pin to be declared on
  AO22x1_ASAP7_75t_R u_out_gate (
    .A1(i_clk0),
    .A2(enable0),
    .B1(i_clk1),
    .B2(enable1),
    .Y (o_clk)
  );
`else
  assign o_clk = (i_clk0 & enable0) | (i_clk1 & enable1);
`endif

  assign o_sel0_active = enable0;
  assign o_sel1_active = enable1;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  // Checks start once branch 1 has been cleared in a reset and branch 0 has
  // had time to fill, because the flops hold no defined value before that.
  bit          cleared_once;
  bit          armed;
  int unsigned fill_edges;

  initial begin
    cleared_once = 1'b0;
    armed        = 1'b0;
    fill_edges   = 0;
  end

  always @(negedge clear1_n) begin
    if (!i_arst_n) cleared_once <= 1'b1;
  end

  always @(negedge i_clk0) begin
    if (cleared_once && !armed) begin
      fill_edges <= fill_edges + 1;
      if (fill_edges >= SYNC_STAGES) armed <= 1'b1;
    end
  end

  // A release before branch 1 was cleared means the reset saw no falling
  // edge of clk0. Transitions at time zero are initialization and are skipped.
  always @(posedge i_arst_n) begin
    if ($time > 0) begin
      a_cleared_before_release : assert (cleared_once);
    end
  end

  // Never both branches on
  always @(enable0 or enable1) begin
    if (armed) begin
      a_one_branch : assert (!(enable0 && enable1));
    end
  end

  // The selection may change only once the previous switch has completed
  always @(i_sel) begin
    if (armed && i_arst_n && !i_force_off) begin
      a_sel_settled : assert (i_sel ? (enable0 && !enable1) : (enable1 && !enable0));
    end
  end

  // Branch enables change only while their clock is low, except when cleared
  always @(enable0) begin
    if (armed) begin
      a_enable0_low_phase : assert (!i_clk0);
    end
  end

  always @(enable1) begin
    if (armed) begin
      a_enable1_low_phase : assert (!i_clk1 || !clear1_n);
    end
  end

  // Branch 1 is off while it is held cleared
  a_forced_off :
  assert property (@(negedge i_clk0) disable iff (!armed) i_arst_n && i_force_off |-> !enable1);

  // Branches settle on the selection
  a_sel0_settled :
  assert property (@(negedge i_clk0) disable iff (!armed) want0 [* SYNC_STAGES + 1] |-> enable0);

  a_sel1_settled :
  assert property (@(negedge i_clk1) disable iff (!armed || i_force_off || !i_arst_n)
    want1 [* SYNC_STAGES + 1] |-> enable1);
`endif
`endif

endmodule
