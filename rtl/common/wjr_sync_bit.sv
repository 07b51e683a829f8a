// ============================================================================
// wjr_sync_bit.sv : Multi-flop level synchronizer
// ============================================================================

module wjr_sync_bit #(
  parameter int unsigned             WIDTH       = 1,
  parameter int unsigned             STAGES      = 2,
  parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_q
);

  logic [WIDTH-1:0] stage_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        stage_r[s] <= RESET_VALUE;
      end
    end else begin
      stage_r[0] <= i_d;
      for (int unsigned s = 1; s < STAGES; s++) begin
        stage_r[s] <= stage_r[s-1];
      end
    end
  end

  assign o_q = stage_r[STAGES-1];

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (STAGES < 2) begin : g_stages_check
    $error("wjr_sync_bit needs at least two stages");
  end

endmodule
