// ============================================================================
// wjr_cov_mask.sv : Mask kinds and all-X chain groups at the compactor
// ============================================================================

module wjr_cov_mask
  import wjr_lbist_pkg::NUM_DOMAINS;
#(
  parameter int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS,
  parameter int unsigned NUM_CHAINS     = wjr_lbist_pkg::NUM_CHAINS
) (
  input logic        [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] i_part_clk,
  input int unsigned                                       i_mode,
  input logic        [ NUM_CHAINS/16-1:0]                  i_step_static [NUM_PARTITIONS],
  input logic        [ NUM_CHAINS/16-1:0]                  i_step_pattern[NUM_PARTITIONS],
  input logic        [    NUM_CHAINS-1:0]                  i_step_unknown[NUM_PARTITIONS],
  input int unsigned                                       i_step_count  [NUM_PARTITIONS]
);

  localparam int unsigned NUM_GROUPS = NUM_CHAINS / 16;

  // Every observation step of the X monitor: which masks are in use, and
  // whether a group with all 16 chains unknown is held by the static mask or
  // by the pattern mask alone
  covergroup cg_mask_step with function sample (
      int unsigned mode, bit static_used, bit pattern_used, bit all_x_static, bit all_x_pattern
  );
    cp_static: coverpoint mode iff (static_used) {
      bins lbist = {1}; bins stream = {2}; bins tester = {3};
    }
    cp_pattern: coverpoint mode iff (pattern_used) {
      bins lbist = {1}; bins stream = {2}; bins tester = {3};
    }
    cp_all_x_static: coverpoint all_x_static {bins held = {1};}
    cp_all_x_pattern: coverpoint all_x_pattern {bins held = {1};}
  endgroup

  cg_mask_step mask_cov = new();

  function automatic void sample_step(int unsigned p);
    bit all_x_static = 1'b0;
    bit all_x_pattern = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (i_step_unknown[p][16*g+:16] != '1) continue;
      if (i_step_static[p][g]) all_x_static = 1'b1;
      else if (i_step_pattern[p][g]) all_x_pattern = 1'b1;
    end
    mask_cov.sample(i_mode, i_step_static[p] != '0, i_step_pattern[p] != '0, all_x_static,
                    all_x_pattern);
  endfunction

  // The monitor observes on the rising edge of the domain-0 clock, and the
  // step is taken one time unit later
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    int unsigned seen = 0;

    always @(posedge i_part_clk[p][0]) begin
      #1;
      if (i_step_count[p] != seen) begin
        seen = i_step_count[p];
        sample_step(p);
      end
    end
  end

endmodule

bind wjr_tb_x_mon wjr_cov_mask #(
  .NUM_PARTITIONS(NUM_PARTITIONS),
  .NUM_CHAINS    (NUM_CHAINS)
) u_cov_mask (
  .i_part_clk    (i_part_clk),
  .i_mode        (mode),
  .i_step_static (step_static),
  .i_step_pattern(step_pattern),
  .i_step_unknown(step_unknown),
  .i_step_count  (step_count)
);
