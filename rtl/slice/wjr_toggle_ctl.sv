// ============================================================================
// wjr_toggle_ctl.sv : Toggle-control LFSR and ring hold decision
// ============================================================================

module wjr_toggle_ctl
  import wjr_lbist_pkg::*;
  import wjr_lbist_tables_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_state_load,
  input  logic [   TOGGLE_WIDTH-1:0] i_state,
  input  logic                       i_seed_load,
  input  logic [   TOGGLE_WIDTH-1:0] i_seed,
  input  logic                       i_advance,
  input  logic                       i_inject,
  input  logic [LP_WEIGHT_WIDTH-1:0] i_lp_weight,
  output logic                       o_hold,
  output logic [   TOGGLE_WIDTH-1:0] o_toggle_state
);

  logic [TOGGLE_WIDTH-1:0] toggle_r;
  logic [TOGGLE_WIDTH-1:0] toggle_nxt;
  logic [TOGGLE_WIDTH-1:0] toggle_step;
  logic                    fill_enable;

  // ==========================================================================
  // Hold decision
  // ==========================================================================
  // Advances that inject channel data belong to compression mode, where the
  // fill must have no effect whatever the weight input holds.
  assign fill_enable = (i_lp_weight != '0) && !i_inject;
  assign o_hold = fill_enable && (toggle_r[LP_WEIGHT_WIDTH-1:0] < i_lp_weight);

  // ==========================================================================
  // Galois LFSR
  // ==========================================================================
  assign toggle_step = {toggle_r[TOGGLE_WIDTH-2:0], 1'b0}
      ^ (toggle_r[TOGGLE_WIDTH-1] ? TOGGLE_POLY_LOW : '0);

  always_comb begin
    toggle_nxt = toggle_r;
    if (i_state_load) begin
      toggle_nxt = i_state;
    end else if (i_seed_load) begin
      toggle_nxt = i_seed;
    end else if (i_advance && fill_enable) begin
      toggle_nxt = toggle_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      toggle_r <= '0;
    end else begin
      toggle_r <= toggle_nxt;
    end
  end

  assign o_toggle_state = toggle_r;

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

  a_state_load :
  assert property (@(posedge i_clk) disable iff (check_off) i_state_load |=> (toggle_r == $past(
      i_state
  )));

  // The seed and LP_WEIGHT come from core registers, and a core edge that
  // raises i_clk can update them before or after the LFSR takes them. These
  // copies are taken by this clock as the LFSR is, so the checks below hold
  // under either order.
  logic                    sva_seed_load_r;
  logic [TOGGLE_WIDTH-1:0] sva_seed_r;
  logic                    sva_still_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_seed_load_r <= 1'b0;
      sva_seed_r      <= '0;
      sva_still_r     <= 1'b0;
    end else begin
      sva_seed_load_r <= !i_state_load && i_seed_load;
      sva_seed_r      <= i_seed;
      sva_still_r     <= !i_state_load && !i_seed_load && !(i_advance && fill_enable);
    end
  end

  a_seed_load :
  assert property (@(posedge i_clk) disable iff (check_off) sva_seed_load_r |-> (toggle_r == sva_seed_r));

  a_no_fill_no_step :
  assert property (@(posedge i_clk) disable iff (check_off) sva_still_r |-> $stable(toggle_r));

  // An all-zero LFSR would hold the ring for the rest of the run
  a_fill_seeded :
  assert property (@(posedge i_clk) disable iff (check_off)
    i_advance && fill_enable |-> (toggle_r != '0));

  a_no_hold_without_fill :
  assert property (@(posedge i_clk) disable iff (check_off) !fill_enable |-> !o_hold);
`endif

endmodule
