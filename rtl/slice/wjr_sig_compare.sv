// ============================================================================
// wjr_sig_compare.sv : Registered signature compare
// ============================================================================

module wjr_sig_compare
  import wjr_lbist_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_strobe,
  input  logic [MISR_WIDTH-1:0] i_signature,
  input  logic [MISR_WIDTH-1:0] i_expected,
  output logic                  o_valid,
  output logic                  o_match,
  output logic [MISR_WIDTH-1:0] o_signature
);

  logic                  valid_r;
  logic                  match_r;
  logic [MISR_WIDTH-1:0] signature_r;

  // The 64-bit compare fits one cycle of the fastest shift clock (240 MHz),
  // so it takes a single register stage here rather than a pipeline.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= 1'b0;
      match_r     <= 1'b0;
      signature_r <= '0;
    end else begin
      valid_r <= i_strobe;
      if (i_strobe) begin
        match_r     <= (i_signature == i_expected);
        signature_r <= i_signature;
      end
    end
  end

  assign o_valid     = valid_r;
  assign o_match     = match_r;
  assign o_signature = signature_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic check_off;

  wjr_assert_off u_assert_off (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  // The golden signature comes from a core register, and a core edge that
  // raises i_clk can update it before or after match_r takes it. This copy
  // is taken by this clock as match_r is, so the check holds under either
  // order.
  logic [MISR_WIDTH-1:0] sva_expected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_expected_r <= '0;
    end else begin
      sva_expected_r <= i_expected;
    end
  end

  a_valid_follows_strobe :
  assert property (@(posedge i_clk) disable iff (check_off)
    i_strobe |=> o_valid && (o_match == ($past(
      i_signature
  ) == sva_expected_r)));

  a_result_held :
  assert property (@(posedge i_clk) disable iff (check_off) !i_strobe |=> !o_valid && $stable(
      o_match
  ) && $stable(
      o_signature
  ));
`endif

endmodule
