// ============================================================================
// wjr_tb_partition.sv : Scan partition model with X sources and defects
// ============================================================================

module wjr_tb_partition
  import wjr_lbist_pkg::NUM_DOMAINS;
  import wjr_tb_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = wjr_lbist_pkg::NUM_CHAINS
) (
  input  logic [NUM_DOMAINS-1:0] i_part_clk,
  input  logic                   i_scan_en,
  input  logic                   i_test_mode,
  input  logic [ NUM_CHAINS-1:0] i_scan_in,
  output logic [ NUM_CHAINS-1:0] o_scan_out,
  output logic [ NUM_CHAINS-1:0] o_scan_out_unknown
);

  wjr_tb_part_state                  state = new(NUM_CHAINS);

  // Edges seen while under test, per domain
  int unsigned                       shift_edges             [NUM_DOMAINS];
  int unsigned                       capture_edges           [NUM_DOMAINS];

  logic             [NUM_CHAINS-1:0] domain_out              [NUM_DOMAINS];
  logic             [NUM_CHAINS-1:0] domain_unknown          [NUM_DOMAINS];

  // ==========================================================================
  // Cells of each domain
  // ==========================================================================
  // Each domain owns its chains, so the four clocks never write the same
  // cell. A capture reads cells of every domain, which is race-free because
  // the capture program pulses one domain at a time.
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    initial begin
      shift_edges[d]    = 0;
      capture_edges[d]  = 0;
      domain_unknown[d] = '1;
    end

    always @(posedge i_part_clk[d]) begin
      if (i_test_mode) begin
        if (i_scan_en) begin
          state.shift(d, chain_bits_t'(i_scan_in));
          shift_edges[d]++;
        end else begin
          state.pulse(d);
          capture_edges[d]++;
        end
        domain_out[d]     <= NUM_CHAINS'(state.scan_out());
        domain_unknown[d] <= NUM_CHAINS'(state.scan_out_unknown());
      end
    end
  end

  // Scan-out bit of each chain from the flop of its last cell, with the
  // unknown flag of that flop beside it
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    assign o_scan_out[c]         = domain_out[chain_domain(c)][c];
    assign o_scan_out_unknown[c] = domain_unknown[chain_domain(c)][c];
  end

  // ==========================================================================
  // Scan-in statistics
  // ==========================================================================
  // With fill_enable set, every load that ends while the partition is under
  // test leaves one record of the bits its chains took on the real load
  // cycles, which are the last L_p advances of the load. A run of N
  // patterns leaves N + 1 records, the last one of its final pass.
  bit              fill_enable = 1'b0;
  chain_bits_t     fill_cycles        [$];
  wjr_tb_fill_load fill_loads         [$];

  always @(posedge i_part_clk[0]) begin
    if (fill_enable && i_test_mode && i_scan_en) fill_cycles.push_back(chain_bits_t'(i_scan_in));
  end

  always @(negedge i_scan_en) begin
    if (fill_enable && i_test_mode && fill_cycles.size() != 0) begin
      automatic int unsigned     real_cycles = 0;
      wjr_tb_fill_load           record;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (state.length[c] > real_cycles) real_cycles = state.length[c];
      end
      while (fill_cycles.size() > real_cycles) void'(fill_cycles.pop_front());
      record = new(fill_cycles);
      fill_loads.push_back(record);
    end
    fill_cycles.delete();
  end

  // ==========================================================================
  // Test control
  // ==========================================================================
  // Reloads the scan-out flops after the test changes the state directly
  function automatic void refresh();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      domain_out[d]     = NUM_CHAINS'(state.scan_out());
      domain_unknown[d] = NUM_CHAINS'(state.scan_out_unknown());
    end
  endfunction

  function automatic void fill_clear();
    fill_cycles.delete();
    fill_loads.delete();
  endfunction

  function automatic void reset_counts();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      shift_edges[d]   = 0;
      capture_edges[d] = 0;
    end
  endfunction

endmodule
