// ============================================================================
// wjr_ring_gen.sv : 64-stage ring generator with channel injectors
// ============================================================================

module wjr_ring_gen
  import wjr_lbist_pkg::*;
  import wjr_lbist_tables_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_ring_clear,
  input  logic                          i_state_load,
  input  logic       [  RING_WIDTH-1:0] i_state,
  input  logic                          i_seed_load,
  input  logic       [  RING_WIDTH-1:0] i_seed,
  input  logic                          i_advance,
  input  logic                          i_hold,
  input  logic                          i_inject,
  input  chan_mode_e                    i_chan_mode,
  input  logic       [MAX_CHANNELS-1:0] i_channel,
  output logic       [  RING_WIDTH-1:0] o_ring_state
);

  logic [RING_WIDTH-1:0] ring_r;
  logic [RING_WIDTH-1:0] ring_nxt;
  logic [RING_WIDTH-1:0] ring_step;
  logic [RING_WIDTH-1:0] injection;

  // ==========================================================================
  // Shift and feedback taps
  // ==========================================================================
  always_comb begin
    ring_step = {ring_r[RING_WIDTH-2:0], ring_r[RING_WIDTH-1]};
    for (int tap = 0; tap < RING_NUM_TAPS; tap++) begin
      ring_step[RING_TAP_DST[tap]] = ring_step[RING_TAP_DST[tap]] ^ ring_r[RING_TAP_SRC[tap]];
    end
  end

  // ==========================================================================
  // Channel injectors
  // ==========================================================================
  // Encoding 3 of the channel mode is reserved and injects like 2 channels.
  always_comb begin
    injection = '0;
    if (i_inject) begin
      case (i_chan_mode)
        CHAN_8: begin
          for (int channel = 0; channel < 8; channel++) begin
            injection[INJ_STAGES_8[channel]] = i_channel[channel];
          end
        end
        CHAN_4: begin
          for (int channel = 0; channel < 4; channel++) begin
            injection[INJ_STAGES_4[channel]] = i_channel[channel];
          end
        end
        default: begin
          for (int channel = 0; channel < 2; channel++) begin
            injection[INJ_STAGES_2[channel]] = i_channel[channel];
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Ring register
  // ==========================================================================
  always_comb begin
    ring_nxt = ring_r;
    if (i_ring_clear) begin
      ring_nxt = '0;
    end else if (i_state_load) begin
      ring_nxt = i_state;
    end else if (i_seed_load) begin
      ring_nxt = i_seed;
    end else if (i_advance && !i_hold) begin
      ring_nxt = ring_step ^ injection;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_r <= '0;
    end else begin
      ring_r <= ring_nxt;
    end
  end

  assign o_ring_state = ring_r;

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
  assert property (@(posedge i_clk) disable iff (check_off) i_ring_clear |=> (ring_r == '0));

  a_state_load :
  assert property (@(posedge i_clk) disable iff (check_off)
    !i_ring_clear && i_state_load |=> (ring_r == $past(
      i_state
  )));

  // The seed and the hold decision come from core registers, and a core edge
  // that raises i_clk can update them before or after the ring takes them.
  // These copies are taken by this clock as the ring is, so the checks below
  // hold under either order.
  logic                  sva_seed_load_r;
  logic [RING_WIDTH-1:0] sva_seed_r;
  logic                  sva_still_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_seed_load_r <= 1'b0;
      sva_seed_r      <= '0;
      sva_still_r     <= 1'b0;
    end else begin
      sva_seed_load_r <= !i_ring_clear && !i_state_load && i_seed_load;
      sva_seed_r      <= i_seed;
      sva_still_r     <= !(i_ring_clear || i_state_load || i_seed_load || (i_advance && !i_hold));
    end
  end

  a_seed_load :
  assert property (@(posedge i_clk) disable iff (check_off) sva_seed_load_r |-> (ring_r == sva_seed_r));

  a_still_without_event :
  assert property (@(posedge i_clk) disable iff (check_off) sva_still_r |-> $stable(ring_r));

  // A nonzero ring never steps into zero without channel data, because the
  // transition matrix is invertible.
  a_free_run_nonzero :
  assert property (@(posedge i_clk) disable iff (check_off)
    (ring_r != '0) && i_advance && !i_inject
    && !(i_ring_clear || i_state_load || i_seed_load) |=> (ring_r != '0));

  a_chan_mode_known :
  assert property (@(posedge i_clk) disable iff (check_off) i_inject |-> (i_chan_mode != 2'd3));
`endif

endmodule
