// ============================================================================
// wjr_pin_check.sv : Pipelined tester pin-map start check
// ============================================================================

module wjr_pin_check
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
(
  input  logic                                                i_clk,
  input  logic                                                i_rst_n,
  input  logic       [NUM_PARTITIONS-1:0]                     i_part_en,
  input  logic       [NUM_PARTITIONS-1:0][PIN_BASE_WIDTH-1:0] i_pin_base,
  input  chan_mode_e                                          i_chan_mode,
  output logic                                                o_bad
);

  localparam int unsigned SPAN_WIDTH = NUM_TESTER_PINS + MAX_CHANNELS;
  localparam int unsigned NUM_PAIRS = (NUM_PARTITIONS + 1) / 2;
  localparam int unsigned NUM_QUADS = (NUM_PAIRS + 1) / 2;

  typedef logic [SPAN_WIDTH-1:0] span_t;
  typedef logic [NUM_TESTER_PINS-1:0] pins_t;

  // Pins used at least once and at least twice by a group of partitions
  typedef struct packed {
    pins_t once;
    pins_t twice;
  } usage_t;

  function automatic usage_t merge(input usage_t a, input usage_t b);
    usage_t result;
    result.once  = a.once | b.once;
    result.twice = a.twice | b.twice | (a.once & b.once);
    return result;
  endfunction

  // ==========================================================================
  // Stage 1: pin span of each active partition
  // ==========================================================================
  // Each span is the channel mask shifted to the pin base, so every range
  // check becomes a bitwise test and no adder or comparator is needed.
  span_t                      channel_mask;
  span_t [NUM_PARTITIONS-1:0] span_r;

  always_comb begin
    unique case (i_chan_mode)
      CHAN_2:  channel_mask = span_t'(8'h03);
      CHAN_4:  channel_mask = span_t'(8'h0F);
      default: channel_mask = span_t'(8'hFF);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_r <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        span_r[p] <= i_part_en[p] ? (channel_mask << i_pin_base[p]) : '0;
      end
    end
  end

  // ==========================================================================
  // Stage 2: pairs and quads
  // ==========================================================================
  usage_t [NUM_PARTITIONS-1:0] leaf;
  usage_t [     NUM_PAIRS-1:0] pair;
  usage_t [     NUM_QUADS-1:0] quad_r;
  logic                        beyond_r;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      leaf[p].once  = span_r[p][NUM_TESTER_PINS-1:0];
      leaf[p].twice = '0;
    end
    for (int unsigned i = 0; i < NUM_PAIRS; i++) begin
      if (2 * i + 1 < NUM_PARTITIONS) begin
        pair[i] = merge(leaf[2*i], leaf[2*i+1]);
      end else begin
        pair[i] = leaf[2*i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quad_r   <= '0;
      beyond_r <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < NUM_QUADS; i++) begin
        if (2 * i + 1 < NUM_PAIRS) begin
          quad_r[i] <= merge(pair[2*i], pair[2*i+1]);
        end else begin
          quad_r[i] <= pair[2*i];
        end
      end
      beyond_r <= 1'b0;
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        if (|span_r[p][SPAN_WIDTH-1:NUM_TESTER_PINS]) begin
          beyond_r <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Stage 3: overlap and result
  // ==========================================================================
  usage_t all_parts;
  logic   bad_r;

  always_comb begin
    all_parts = quad_r[0];
    for (int unsigned i = 1; i < NUM_QUADS; i++) begin
      all_parts = merge(all_parts, quad_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= 1'b0;
    end else begin
      bad_r <= beyond_r | (|all_parts.twice);
    end
  end

  assign o_bad = bad_r;

endmodule
