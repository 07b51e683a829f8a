// ============================================================================
// wjr_rst_sync.sv : Reset synchronizer, synchronous assert and release
// ============================================================================

module wjr_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_rst_n
);

  // The raw reset is treated as data, so both edges reach o_rst_n after
  // STAGES clocks and no flop sees an asynchronous reset.
  logic [STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[STAGES-2:0], i_rst_n};
  end

  assign o_rst_n = stage_r[STAGES-1];

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (STAGES < 2) begin : g_stages_check
    $error("wjr_rst_sync needs at least two stages");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  // Reset reaches the output exactly STAGES clocks after the input
  a_latency :
  assert property (@(posedge i_clk) 1'b1 ##STAGES 1'b1 |-> o_rst_n == $past(i_rst_n, STAGES));
`endif
`endif

endmodule
