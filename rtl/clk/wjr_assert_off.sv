// ============================================================================
// wjr_assert_off.sv : Assertion disable until the first reset
// ============================================================================

`ifndef SYNTHESIS
module wjr_assert_off (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_off
);

  // Power-up register values are not checked, so assertions start after the
  // first cycle of reset and pause while reset is asserted
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
  end

  assign o_off = !i_rst_n || !reset_seen;

endmodule
`endif
