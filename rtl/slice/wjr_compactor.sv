// ============================================================================
// wjr_compactor.sv : X-masking XOR compactor with channel fold
// ============================================================================

module wjr_compactor
  import wjr_lbist_pkg::CHAINS_PER_GROUP, wjr_lbist_pkg::COMPACT_WIDTH, wjr_lbist_pkg::chan_mode_e;
  import wjr_lbist_pkg::CHAN_8, wjr_lbist_pkg::CHAN_4;
#(
  parameter  int unsigned NUM_CHAINS = 512,
  localparam int unsigned NUM_GROUPS = NUM_CHAINS / CHAINS_PER_GROUP
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic                           i_obs_capture,
  input  logic       [   NUM_CHAINS-1:0] i_scan_out,
  input  logic       [   NUM_GROUPS-1:0] i_static_mask,
  input  logic       [   NUM_GROUPS-1:0] i_pattern_mask,
  input  logic                           i_mask_all,
  input  chan_mode_e                     i_chan_mode,
  output logic       [COMPACT_WIDTH-1:0] o_compact,
  output logic       [COMPACT_WIDTH-1:0] o_fold
);

  localparam int unsigned LANE_DEPTH = NUM_CHAINS / COMPACT_WIDTH;
  localparam int unsigned FOLD4_WIDTH = COMPACT_WIDTH / 2;
  localparam int unsigned FOLD2_WIDTH = COMPACT_WIDTH / 4;

  logic [   NUM_CHAINS-1:0]                 scan_out_r;
  logic [   NUM_GROUPS-1:0]                 group_masked;
  logic [   NUM_CHAINS-1:0]                 observed;
  logic [COMPACT_WIDTH-1:0][LANE_DEPTH-1:0] lane;
  logic [COMPACT_WIDTH-1:0]                 compact;
  logic [  FOLD4_WIDTH-1:0]                 fold4;
  logic [  FOLD2_WIDTH-1:0]                 fold2;

  // ==========================================================================
  // Scan-out register
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_out_r <= '0;
    end else if (i_obs_capture) begin
      scan_out_r <= i_scan_out;
    end
  end

  // ==========================================================================
  // Group masks
  // ==========================================================================
  assign group_masked = i_static_mask | i_pattern_mask | {NUM_GROUPS{i_mask_all}};

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_observe
    assign observed[chain] = scan_out_r[chain] & ~group_masked[chain/CHAINS_PER_GROUP];
  end

  // ==========================================================================
  // XOR trees
  // ==========================================================================
  for (genvar out = 0; out < COMPACT_WIDTH; out++) begin : g_lane
    for (genvar row = 0; row < LANE_DEPTH; row++) begin : g_row
      assign lane[out][row] = observed[row*COMPACT_WIDTH+out];
    end
    assign compact[out] = ^lane[out];
  end

  // ==========================================================================
  // Fold to 4 or 2 outputs
  // ==========================================================================
  assign fold4 = compact[FOLD4_WIDTH-1:0] ^ compact[COMPACT_WIDTH-1:FOLD4_WIDTH];
  assign fold2 = fold4[FOLD2_WIDTH-1:0] ^ fold4[FOLD4_WIDTH-1:FOLD2_WIDTH];

  // Encoding 3 of the channel mode is reserved and folds like 2 channels.
  always_comb begin
    case (i_chan_mode)
      CHAN_8:  o_fold = compact;
      CHAN_4:  o_fold = {{(COMPACT_WIDTH - FOLD4_WIDTH) {1'b0}}, fold4};
      default: o_fold = {{(COMPACT_WIDTH - FOLD2_WIDTH) {1'b0}}, fold2};
    endcase
  end

  assign o_compact = compact;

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

  a_mask_all_silent :
  assert property (@(posedge i_clk) disable iff (check_off)
    i_mask_all |-> (o_compact == '0) && (o_fold == '0));

  a_masked_groups_silent :
  assert property (@(posedge i_clk) disable iff (check_off) (&group_masked) |-> (o_compact == '0));

  // Folding keeps the overall parity of the unmasked chains
  a_parity_kept :
  assert property (@(posedge i_clk) disable iff (check_off)
    (^o_compact == ^observed) && (^o_fold == ^observed));
`endif

endmodule
