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
  // Gated clock rises and falls only together with the input clock
  always @(o_clk) begin
    a_no_glitch : assert (o_clk == i_clk);
  end

  // Enable stable while the clock is high
  always @(enable_latched) begin
    a_enable_low_phase : assert (!i_clk);
  end
`endif
`endif

`endif

endmodule
