// ============================================================================
// wjr_partition_slice.sv : Decompressor, compactor, MISR and compare of one partition
// ============================================================================

module wjr_partition_slice
  import wjr_lbist_pkg::RING_WIDTH, wjr_lbist_pkg::TOGGLE_WIDTH, wjr_lbist_pkg::MAX_CHANNELS;
  import wjr_lbist_pkg::LP_WEIGHT_WIDTH, wjr_lbist_pkg::chan_mode_e, wjr_lbist_pkg::CHAINS_PER_GROUP;
  import wjr_lbist_pkg::COMPACT_WIDTH, wjr_lbist_pkg::MISR_WIDTH, wjr_lbist_pkg::NUM_PARTITIONS;
  import wjr_lbist_pkg::weight_code_e, wjr_lbist_pkg::CHAN_8, wjr_lbist_pkg::CHAN_4;
  import wjr_lbist_tables_pkg::*;
#(
  parameter  int unsigned NUM_CHAINS      = 512,
  parameter  int unsigned PARTITION_INDEX = 0,
  localparam int unsigned NUM_GROUPS      = NUM_CHAINS / CHAINS_PER_GROUP
) (
  input logic i_clk,
  input logic i_rst_n,

  // Decompressor
  input  logic                               i_ring_clear,
  input  logic                               i_state_load,
  input  logic         [     RING_WIDTH-1:0] i_ring_state_in,
  input  logic         [   TOGGLE_WIDTH-1:0] i_toggle_state_in,
  input  logic                               i_seed_load,
  input  logic         [     RING_WIDTH-1:0] i_seed_entry,
  input  logic                               i_ring_advance,
  input  logic                               i_inject,
  input  chan_mode_e                         i_chan_mode,
  input  logic         [   MAX_CHANNELS-1:0] i_channel,
  input  logic         [LP_WEIGHT_WIDTH-1:0] i_lp_weight,
  input  logic                               i_weight_on,
  input  weight_code_e [     NUM_GROUPS-1:0] i_weight_code,
  output logic         [     NUM_CHAINS-1:0] o_scan_in,
  output logic         [     RING_WIDTH-1:0] o_ring_state,
  output logic         [   TOGGLE_WIDTH-1:0] o_toggle_state,

  // Compactor
  input  logic                     i_obs_capture,
  input  logic [   NUM_CHAINS-1:0] i_scan_out,
  input  logic [   NUM_GROUPS-1:0] i_static_mask,
  input  logic [   NUM_GROUPS-1:0] i_pattern_mask,
  input  logic                     i_mask_all,
  output logic [COMPACT_WIDTH-1:0] o_compact,
  output logic [COMPACT_WIDTH-1:0] o_fold,

  // MISR
  input  logic                  i_misr_clear,
  input  logic                  i_misr_load,
  input  logic [MISR_WIDTH-1:0] i_misr_value,
  input  logic                  i_misr_absorb,
  output logic [MISR_WIDTH-1:0] o_misr,

  // Compare
  input  logic                  i_compare_strobe,
  input  logic [MISR_WIDTH-1:0] i_expected,
  output logic                  o_compare_valid,
  output logic                  o_compare_match,
  output logic [MISR_WIDTH-1:0] o_compare_signature,

  // Expected-response compare
  input  logic                     i_cmp_en,
  input  logic [COMPACT_WIDTH-1:0] i_cmp_expected,
  output logic                     o_cmp_valid,
  output logic [COMPACT_WIDTH-1:0] o_cmp_diff
);

  if (PARTITION_INDEX >= NUM_PARTITIONS) begin : g_index_check
    $error("wjr_partition_slice: PARTITION_INDEX out of range");
  end

  // ==========================================================================
  // Per-partition seeds
  // ==========================================================================
  localparam logic [RING_WIDTH-1:0] SALT = PART_SALT[PARTITION_INDEX];

  logic [  RING_WIDTH-1:0] ring_seed;
  logic [TOGGLE_WIDTH-1:0] toggle_seed;

  assign ring_seed = (i_seed_entry ^ SALT) | RING_WIDTH'(1);
  assign toggle_seed = (i_seed_entry[RING_WIDTH-1-:TOGGLE_WIDTH] ^ SALT[RING_WIDTH-1-:TOGGLE_WIDTH])
      | TOGGLE_WIDTH'(1);

  logic [NUM_CHAINS-1:0] plain_scan_in;

  // ==========================================================================
  // Units
  // ==========================================================================
  wjr_decompressor #(
    .NUM_CHAINS(NUM_CHAINS)
  ) u_decompressor (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_ring_clear     (i_ring_clear),
    .i_state_load     (i_state_load),
    .i_ring_state_in  (i_ring_state_in),
    .i_toggle_state_in(i_toggle_state_in),
    .i_seed_load      (i_seed_load),
    .i_seed           (ring_seed),
    .i_toggle_seed    (toggle_seed),
    .i_ring_advance   (i_ring_advance),
    .i_inject         (i_inject),
    .i_chan_mode      (i_chan_mode),
    .i_channel        (i_channel),
    .i_lp_weight      (i_lp_weight),
    .o_scan_in        (plain_scan_in),
    .o_ring_state     (o_ring_state),
    .o_toggle_state   (o_toggle_state)
  );

  wjr_weight_fill #(
    .NUM_CHAINS(NUM_CHAINS)
  ) u_weight_fill (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ring_state   (o_ring_state),
    .i_plain_scan_in(plain_scan_in),
    .i_weight_on    (i_weight_on),
    .i_weight_code  (i_weight_code),
    .o_scan_in      (o_scan_in)
  );

  wjr_compactor #(
    .NUM_CHAINS(NUM_CHAINS)
  ) u_compactor (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_obs_capture (i_obs_capture),
    .i_scan_out    (i_scan_out),
    .i_static_mask (i_static_mask),
    .i_pattern_mask(i_pattern_mask),
    .i_mask_all    (i_mask_all),
    .i_chan_mode   (i_chan_mode),
    .o_compact     (o_compact),
    .o_fold        (o_fold)
  );

  wjr_misr u_misr (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_clear     (i_misr_clear),
    .i_load      (i_misr_load),
    .i_load_value(i_misr_value),
    .i_absorb    (i_misr_absorb),
    .i_data      (o_compact),
    .o_signature (o_misr)
  );

  wjr_sig_compare u_sig_compare (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_strobe   (i_compare_strobe),
    .i_signature(o_misr),
    .i_expected (i_expected),
    .o_valid    (o_compare_valid),
    .o_match    (o_compare_match),
    .o_signature(o_compare_signature)
  );

  // ==========================================================================
  // Expected-response compare
  // ==========================================================================
  localparam logic [COMPACT_WIDTH-1:0] USED_8 = '1;
  localparam logic [COMPACT_WIDTH-1:0] USED_4 = COMPACT_WIDTH'((1 << (COMPACT_WIDTH / 2)) - 1);
  localparam logic [COMPACT_WIDTH-1:0] USED_2 = COMPACT_WIDTH'((1 << (COMPACT_WIDTH / 4)) - 1);

  logic [COMPACT_WIDTH-1:0] cmp_used;
  logic [COMPACT_WIDTH-1:0] cmp_diff_nxt;
  logic                     cmp_valid_r;
  logic [COMPACT_WIDTH-1:0] cmp_diff_r;

  // Channel mode encoding 3 folds like 2 channels, so it compares 2 bits
  always_comb begin
    case (i_chan_mode)
      CHAN_8:  cmp_used = USED_8;
      CHAN_4:  cmp_used = USED_4;
      default: cmp_used = USED_2;
    endcase
  end

  assign cmp_diff_nxt = i_cmp_en ? ((o_fold ^ i_cmp_expected) & cmp_used) : '0;

  // Both registers follow i_cmp_en in every cycle, so they are empty one
  // cycle into the clear step, which issues no observation step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
      cmp_diff_r  <= '0;
    end else begin
      cmp_valid_r <= i_cmp_en;
      cmp_diff_r  <= cmp_diff_nxt;
    end
  end

  assign o_cmp_valid = cmp_valid_r;
  assign o_cmp_diff  = cmp_diff_r;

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

  a_seed_never_zero :
  assert property (@(posedge i_clk) disable iff (check_off)
    i_seed_load && !i_ring_clear && !i_state_load |=> (o_ring_state != '0) && (o_toggle_state != '0));

  // The weight select is registered, so the core must hold i_weight_on and
  // i_weight_code for one cycle before every advance. A core reset clears
  // both at once while advances go on until this domain's own reset, which
  // follows within SETTLE_GRACE edges. A difference is therefore reported
  // SETTLE_GRACE edges late, and only if no reset has come in between.
  localparam int unsigned SETTLE_GRACE = 4;

  logic [SETTLE_GRACE-1:0] sva_unsettled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_unsettled_r <= '0;
    end else begin
      sva_unsettled_r <= {
        sva_unsettled_r[SETTLE_GRACE-2:0],
        i_ring_advance && (u_weight_fill.select_r != u_weight_fill.select_nxt)
      };
    end
  end

  a_weight_select_settled :
  assert property (@(posedge i_clk) disable iff (check_off) !sva_unsettled_r[SETTLE_GRACE-1]);

  // The compare runs only on observation steps that the MISR absorbs
  a_cmp_on_absorb :
  assert property (@(posedge i_clk) disable iff (check_off) i_cmp_en |-> i_misr_absorb);

  a_cmp_valid_follows :
  assert property (@(posedge i_clk) disable iff (check_off) i_cmp_en |=> o_cmp_valid);

  a_cmp_empty_without_en :
  assert property (@(posedge i_clk) disable iff (check_off)
    !i_cmp_en |=> !o_cmp_valid && (o_cmp_diff == '0));

  // No difference above the C folded outputs. The channel mode comes from a
  // core register, so its mask is taken by this clock as cmp_diff_r takes it.
  logic [COMPACT_WIDTH-1:0] sva_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_used_r <= '0;
    end else begin
      sva_used_r <= cmp_used;
    end
  end

  a_cmp_diff_in_used :
  assert property (@(posedge i_clk) disable iff (check_off) (o_cmp_diff & ~sva_used_r) == '0);

  a_no_weight_with_channels :
  assert property (@(posedge i_clk) disable iff (check_off) i_ring_advance && i_inject |-> !i_weight_on);

`endif

endmodule
