// ============================================================================
// wjr_decompressor.sv : Ring generator, toggle control and phase shifter
// ============================================================================

module wjr_decompressor
  import wjr_lbist_pkg::RING_WIDTH, wjr_lbist_pkg::TOGGLE_WIDTH, wjr_lbist_pkg::MAX_CHANNELS;
  import wjr_lbist_pkg::LP_WEIGHT_WIDTH, wjr_lbist_pkg::chan_mode_e;
#(
  parameter int unsigned NUM_CHAINS = 512
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_ring_clear,
  input  logic                             i_state_load,
  input  logic       [     RING_WIDTH-1:0] i_ring_state_in,
  input  logic       [   TOGGLE_WIDTH-1:0] i_toggle_state_in,
  input  logic                             i_seed_load,
  input  logic       [     RING_WIDTH-1:0] i_seed,
  input  logic       [   TOGGLE_WIDTH-1:0] i_toggle_seed,
  input  logic                             i_ring_advance,
  input  logic                             i_inject,
  input  chan_mode_e                       i_chan_mode,
  input  logic       [   MAX_CHANNELS-1:0] i_channel,
  input  logic       [LP_WEIGHT_WIDTH-1:0] i_lp_weight,
  output logic       [     NUM_CHAINS-1:0] o_scan_in,
  output logic       [     RING_WIDTH-1:0] o_ring_state,
  output logic       [   TOGGLE_WIDTH-1:0] o_toggle_state
);

  logic hold;

  wjr_toggle_ctl u_toggle_ctl (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_state_load  (i_state_load),
    .i_state       (i_toggle_state_in),
    .i_seed_load   (i_seed_load),
    .i_seed        (i_toggle_seed),
    .i_advance     (i_ring_advance),
    .i_inject      (i_inject),
    .i_lp_weight   (i_lp_weight),
    .o_hold        (hold),
    .o_toggle_state(o_toggle_state)
  );

  wjr_ring_gen u_ring_gen (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ring_clear(i_ring_clear),
    .i_state_load(i_state_load),
    .i_state     (i_ring_state_in),
    .i_seed_load (i_seed_load),
    .i_seed      (i_seed),
    .i_advance   (i_ring_advance),
    .i_hold      (hold),
    .i_inject    (i_inject),
    .i_chan_mode (i_chan_mode),
    .i_channel   (i_channel),
    .o_ring_state(o_ring_state)
  );

  wjr_phase_shifter #(
    .NUM_CHAINS(NUM_CHAINS)
  ) u_phase_shifter (
    .i_ring_state(o_ring_state),
    .o_scan_in   (o_scan_in)
  );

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

  // A held advance repeats the scan-in bits of the cycle before. The hold
  // decision reads LP_WEIGHT from a core register, which a core edge that
  // raises i_clk can update before or after the ring takes it, so the
  // antecedent is taken by this clock as the ring takes it.
  logic sva_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_held_r <= 1'b0;
    end else begin
      sva_held_r <= i_ring_advance && hold && !(i_ring_clear || i_state_load || i_seed_load);
    end
  end

  a_hold_repeats :
  assert property (@(posedge i_clk) disable iff (check_off) sva_held_r |-> $stable(o_scan_in));

  a_fill_keeps_ring_alive :
  assert property (@(posedge i_clk) disable iff (check_off)
    i_ring_advance && (i_lp_weight != '0) && !i_inject |-> (o_ring_state != '0));
`endif

endmodule
