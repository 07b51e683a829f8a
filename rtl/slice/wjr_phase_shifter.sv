// ============================================================================
// wjr_phase_shifter.sv : XOR3 phase shifter from ring to chains
// ============================================================================

module wjr_phase_shifter
  import wjr_lbist_pkg::RING_WIDTH;
  import wjr_lbist_tables_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = 512
) (
  input  logic [RING_WIDTH-1:0] i_ring_state,
  output logic [NUM_CHAINS-1:0] o_scan_in
);

  if (NUM_CHAINS > PS_ROWS) begin : g_size_check
    $error("wjr_phase_shifter: NUM_CHAINS exceeds the phase-shifter table");
  end

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_chain
    assign o_scan_in[chain] = i_ring_state[PS_TAPS[chain][0]]
        ^ i_ring_state[PS_TAPS[chain][1]]
        ^ i_ring_state[PS_TAPS[chain][2]];
  end

endmodule
