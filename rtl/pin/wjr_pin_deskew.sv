// ============================================================================
// wjr_pin_deskew.sv : Scan-in pin registers and per-pin delay lines
// ============================================================================

module wjr_pin_deskew #(
  parameter int unsigned NUM_PINS    = 16,
  parameter int unsigned DELAY_WIDTH = 3
) (
  input  logic                                 i_clk,
  input  logic [NUM_PINS-1:0]                  i_pins,
  input  logic [NUM_PINS-1:0][DELAY_WIDTH-1:0] i_delay,
  output logic [NUM_PINS-1:0]                  o_sampled,
  output logic [NUM_PINS-1:0]                  o_aligned
);

  localparam int unsigned MAX_DELAY = 2 ** DELAY_WIDTH - 1;

  // Pin data only, so the stages need no reset
  logic [NUM_PINS-1:0]                sample_r;
  logic [NUM_PINS-1:0][MAX_DELAY-1:0] line_r;

  always_ff @(posedge i_clk) begin
    sample_r <= i_pins;
    for (int unsigned n = 0; n < NUM_PINS; n++) begin
      line_r[n] <= {line_r[n][MAX_DELAY-2:0], sample_r[n]};
    end
  end

  // Tap 0 is the pin register itself
  logic [NUM_PINS-1:0][MAX_DELAY:0] taps;

  always_comb begin
    for (int unsigned n = 0; n < NUM_PINS; n++) begin
      taps[n]      = {line_r[n], sample_r[n]};
      o_aligned[n] = taps[n][i_delay[n]];
    end
  end

  assign o_sampled = sample_r;

endmodule
