// ============================================================================
// wjr_clk_gate.sv : Latch-based integrated clock gate
// ============================================================================

module wjr_clk_gate (
  input  logic i_clk,
  input  logic i_en,
  input  logic i_test_en,
  output logic o_clk
);

`ifdef WJR_ASAP7

  // Platform ICG, test enable ORed ahead of its latch
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (i_clk),
    .ENA (i_en),
    .SE  (i_test_en),
    .GCLK(o_clk)
  );

`else

  logic enable_latched;

  // Transparent while the clock is low
  always_latch begin
    if (!i_clk) begin
      enable_latched = i_en | i_test_en;
    end
  end

  assign o_clk = i_clk & enable_latched;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  // The latch holds no defined value before the first low phase, so the
  // checks start at the first rising edge of the clock
  bit   armed;
  logic enable_at_rise;

  initial armed = 1'b0;

  always @(posedge i_clk) begin
    armed          <= 1'b1;
    enable_at_rise <= enable_latched;
  end

  // Gated clock rises and falls only together with the input clock
  always @(o_clk) begin
    if (armed) begin
      a_no_glitch : assert (o_clk == i_clk);
    end
  end

  // The enable seen by the gate changes only in the low phase of its clock
  a_enable_low_phase :
  assert property (@(negedge i_clk) disable iff (!armed) enable_latched == enable_at_rise);
`endif
`endif

`endif

endmodule
