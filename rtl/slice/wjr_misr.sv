// ============================================================================
// wjr_misr.sv : 64-bit Galois MISR with clear and load
// ============================================================================

module wjr_misr
  import wjr_lbist_pkg::*;
  import wjr_lbist_tables_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_clear,
  input  logic                     i_load,
  input  logic [   MISR_WIDTH-1:0] i_load_value,
  input  logic                     i_absorb,
  input  logic [COMPACT_WIDTH-1:0] i_data,
  output logic [   MISR_WIDTH-1:0] o_signature
);

  logic [MISR_WIDTH-1:0] misr_r;
  logic [MISR_WIDTH-1:0] misr_nxt;
  logic [MISR_WIDTH-1:0] misr_step;
  logic [MISR_WIDTH-1:0] injection;

  // ==========================================================================
  // Step
  // ==========================================================================
  always_comb begin
    injection = '0;
    for (int out = 0; out < COMPACT_WIDTH; out++) begin
      injection[MISR_INJ_STAGES[out]] = i_data[out];
    end
  end

  assign misr_step = {misr_r[MISR_WIDTH-2:0], 1'b0}
      ^ (misr_r[MISR_WIDTH-1] ? MISR_POLY_LOW : '0)
      ^ injection;

  // ==========================================================================
  // Signature register
  // ==========================================================================
  always_comb begin
    misr_nxt = misr_r;
    if (i_clear) begin
      misr_nxt = '0;
    end else if (i_load) begin
      misr_nxt = i_load_value;
    end else if (i_absorb) begin
      misr_nxt = misr_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      misr_r <= '0;
    end else begin
      misr_r <= misr_nxt;
    end
  end

  assign o_signature = misr_r;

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

  a_clear_first :
  assert property (@(posedge i_clk) disable iff (check_off) i_clear |=> (misr_r == '0));

  a_load :
  assert property (@(posedge i_clk) disable iff (check_off) !i_clear && i_load |=> (misr_r == $past(
      i_load_value
  )));

  a_still_without_event :
  assert property (@(posedge i_clk) disable iff (check_off)
    !(i_clear || i_load || i_absorb) |=> $stable(
      misr_r
  ));

  // A zero word into a zero MISR keeps it zero, so nothing else moves it.
  // The word passes the static masks of core registers, which a core edge
  // that raises i_clk can update before or after the MISR takes the word, so
  // the antecedent is taken by this clock as the MISR takes the word.
  logic sva_zero_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_zero_in_r <= 1'b0;
    end else begin
      sva_zero_in_r <= (misr_r == '0) && !i_load && (i_data == '0);
    end
  end

  a_zero_stays_zero :
  assert property (@(posedge i_clk) disable iff (check_off) sva_zero_in_r |-> (misr_r == '0));
`endif

endmodule
