// ============================================================================
// wjr_tap_rst_sync.sv : TAP reset, asynchronous assert, synchronous release
// ============================================================================

module wjr_tap_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic i_clk,
  input  logic i_arst_n,
  output logic o_rst_n
);

  logic [STAGES-2:0] stage_r;

  // The output is an asynchronous reset, and the disable condition of the
  // assertions that read it counts as a synchronous use in Verilator.
  /* verilator lint_off SYNCASYNCNET */
  logic              rst_n_r;
  /* verilator lint_on SYNCASYNCNET */

  // TRST must act without a TCK edge, so the stages clear asynchronously and
  // only the release is taken through them.
  always_ff @(posedge i_clk or negedge i_arst_n) begin
    if (!i_arst_n) begin
      stage_r <= '0;
      rst_n_r <= 1'b0;
    end else begin
      stage_r <= (STAGES - 1)'({stage_r, 1'b1});
      rst_n_r <= stage_r[STAGES-2];
    end
  end

  assign o_rst_n = rst_n_r;

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (STAGES < 2) begin : g_stages_check
    $error("wjr_tap_rst_sync needs at least two stages");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  // Edges since the last assertion, which may fall between two edges
  int unsigned edges_since_reset;

  always_ff @(posedge i_clk or negedge i_arst_n) begin
    if (!i_arst_n) begin
      edges_since_reset <= 0;
    end else if (edges_since_reset < STAGES) begin
      edges_since_reset <= edges_since_reset + 1;
    end
  end

  // Released after exactly STAGES edges
  a_release :
  assert property (@(posedge i_clk) o_rst_n == (edges_since_reset >= STAGES));
`endif
`endif

endmodule
