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
  logic                   want0;
  logic                   want1;

  // Branch clears, asynchronous and active low
  logic                   clear0_n;
  logic                   clear1_n;

  // Enable synchronizers on the falling edge of their own clock
  logic [SYNC_STAGES-1:0] enable0_r;
  logic [SYNC_STAGES-1:0] enable1_r;

  logic                   enable0;
  logic                   enable1;

  assign enable0  = enable0_r[SYNC_STAGES-1];
  assign enable1  = enable1_r[SYNC_STAGES-1];

  // Reset forces the selection to clk0, and each branch waits for the other
  // to be off before it turns on.
  assign want0    = ~(i_sel & i_arst_n) & ~enable1;
  assign want1    = (i_sel & i_arst_n) & ~enable0;

  // Reset clears only the clk1 branch. The clk0 branch is never reset,
  // so a running clk0 is not cut short and it takes over on its own edges.
  assign clear0_n = ~i_force_off;
  assign clear1_n = ~i_force_off & i_arst_n;

  // Branch 0
  always_ff @(negedge i_clk0 or negedge clear0_n) begin
    if (!clear0_n) begin
      enable0_r <= '0;
    end else begin
      enable0_r <= {enable0_r[SYNC_STAGES-2:0], want0};
    end
  end

  // Branch 1
  always_ff @(negedge i_clk1 or negedge clear1_n) begin
    if (!clear1_n) begin
      enable1_r <= '0;
    end else begin
      enable1_r <= {enable1_r[SYNC_STAGES-2:0], want1};
    end
  end

  assign o_clk         = (i_clk0 & enable0) | (i_clk1 & enable1);
  assign o_sel0_active = enable0;
  assign o_sel1_active = enable1;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  // Checks start once branch 1 has been cleared, because the flops hold no
  // defined value before the first reset.
  logic cleared_once;

  initial begin
    cleared_once = 1'b0;
  end

  always @(negedge clear1_n) begin
    cleared_once <= 1'b1;
  end

  // A release without a clear means the simulation never applied the reset.
  // Transitions at time zero are initialization and are skipped.
  always @(posedge i_arst_n) begin
    if ($time > 0) begin
      a_cleared_before_release : assert (cleared_once);
    end
  end

  // Never both branches on
  always @(enable0 or enable1) begin
    if (cleared_once) begin
      a_one_branch : assert (!(enable0 && enable1));
    end
  end

  // The selection may change only once the previous switch has completed
  always @(i_sel) begin
    if (cleared_once && i_arst_n && !i_force_off) begin
      a_sel_settled : assert (i_sel ? (enable0 && !enable1) : (enable1 && !enable0));
    end
  end

  // Branch enables change only while their clock is low, except when cleared
  always @(enable0) begin
    a_enable0_low_phase : assert (!i_clk0 || !clear0_n);
  end

  always @(enable1) begin
    a_enable1_low_phase : assert (!i_clk1 || !clear1_n);
  end

  // Branches settle on the selection
  a_sel0_settled :
  assert property (@(negedge i_clk0) disable iff (i_force_off)
    want0 [* SYNC_STAGES + 1] |-> enable0);

  a_sel1_settled :
  assert property (@(negedge i_clk1) disable iff (i_force_off || !i_arst_n)
    want1 [* SYNC_STAGES + 1] |-> enable1);
`endif
`endif

endmodule
