// ============================================================================
// wjr_cov_weight_slice.sv : Weight select of the partition slices
// ============================================================================

// Every slice takes the same select, so each one copies it into the shared
// session state on every change
module wjr_cov_weight_slice (
  input logic i_weight_on
);

  always @(i_weight_on) wjr_cov_pkg::weight_on = i_weight_on;

endmodule

bind wjr_partition_slice wjr_cov_weight_slice u_cov_weight_slice (.i_weight_on(i_weight_on));
