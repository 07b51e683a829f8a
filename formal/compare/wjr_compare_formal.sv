// ============================================================================
// wjr_compare_formal.sv : Proof top for expected-bit order
// ============================================================================

module wjr_compare_formal
  import wjr_lbist_pkg::*;
  import wjr_stream_pkg::*;
#(
  parameter  int unsigned MAX_LOAD     = 15,
  parameter  int unsigned MAX_WARMUP   = 3,
  parameter  int unsigned MAX_PATTERNS = 3,
  localparam int unsigned COUNT_WIDTH  = $clog2(MAX_PATTERNS + 4)
) (
  input logic                             i_clk,
  // Sizes and tracked cycle, free but held from the first cycle
  input chan_mode_e                       i_chan_mode,
  input logic       [CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input logic       [CHAIN_LEN_WIDTH-1:0] i_load_len,
  input logic       [   WARMUP_WIDTH-1:0] i_warmup,
  input logic       [    COUNT_WIDTH-1:0] i_patterns,
  input logic       [    COUNT_WIDTH-1:0] i_track_packet,
  input logic       [CHAIN_LEN_WIDTH-1:0] i_track_step,
  input logic       [   MAX_CHANNELS-1:0] i_track_value,
  // Packet source and sequencer freedom
  input logic                             i_fifo_valid,
  input beat_t                            i_fifo_data,
  input level_t                           i_fifo_level,
  input logic                             i_mask_room,
  input logic                             i_stall
);

  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned CONFIG_WIDTH = 2 + 3 * CHAIN_LEN_WIDTH + WARMUP_WIDTH + 2 * COUNT_WIDTH
                                       + MAX_CHANNELS;

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================
  // Three reset cycles let the unpacker's size registers settle, as the
  // configuration does long before a real session
  logic [             1:0] reset_count_r = '0;
  logic                    first_r = 1'b1;
  logic                    rst_n;
  logic [CONFIG_WIDTH-1:0] config_now;
  logic [CONFIG_WIDTH-1:0] config_r;

  assign config_now = {
    i_chan_mode,
    i_chain_len,
    i_load_len,
    i_warmup,
    i_patterns,
    i_track_packet,
    i_track_step,
    i_track_value
  };

  always_ff @(posedge i_clk) begin
    first_r  <= 1'b0;
    config_r <= config_now;
    if (reset_count_r != 2'(RESET_CYCLES)) begin
      reset_count_r <= reset_count_r + 1'b1;
    end
  end

  assign rst_n = (reset_count_r == 2'(RESET_CYCLES));

  always_comb begin
    assume (i_chan_mode inside {CHAN_2, CHAN_4, CHAN_8});
    assume (i_chain_len != '0 && i_chain_len <= i_load_len);
    assume (i_load_len <= CHAIN_LEN_WIDTH'(MAX_LOAD));
    assume (i_warmup <= WARMUP_WIDTH'(MAX_WARMUP));
    assume (i_patterns != '0 && i_patterns <= COUNT_WIDTH'(MAX_PATTERNS));
    assume (i_track_packet != '0 && i_track_packet <= i_patterns);
    assume (i_track_step < i_chain_len);
    if (!first_r) begin
      assume (config_now == config_r);
    end
  end

  // ==========================================================================
  // Check
  // ==========================================================================
  wjr_compare_check #(
    .MAX_LOAD    (MAX_LOAD),
    .MAX_PATTERNS(MAX_PATTERNS)
  ) u_check (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_chan_mode   (i_chan_mode),
    .i_chain_len   (i_chain_len),
    .i_load_len    (i_load_len),
    .i_warmup      (i_warmup),
    .i_patterns    (i_patterns),
    .i_track_packet(i_track_packet),
    .i_track_step  (i_track_step),
    .i_track_value (i_track_value),
    .i_fifo_valid  (i_fifo_valid),
    .i_fifo_data   (i_fifo_data),
    .i_fifo_level  (i_fifo_level),
    .i_mask_room   (i_mask_room),
    .i_stall       (i_stall),
    .o_done        (),
    .o_compares    ()
  );

endmodule
