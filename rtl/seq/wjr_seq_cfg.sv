// ============================================================================
// wjr_seq_cfg.sv : Sequencer static configuration
// ============================================================================

module wjr_seq_cfg
  import wjr_lbist_pkg::*;
(
  input  logic                                             i_clk,
  input  logic                                             i_rst_n,
  input  mode_e                                            i_mode,
  input  logic                                             i_compare,
  input  logic  [ NUM_PARTITIONS-1:0]                      i_part_en,
  input  logic  [ NUM_PARTITIONS-1:0][CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input  logic  [  PATTERN_WIDTH-1:0]                      i_pattern_count,
  output logic                                             o_lbist,
  output logic                                             o_stream,
  output logic                                             o_tester,
  output logic                                             o_compress,
  output logic                                             o_compare,
  output logic  [CHAIN_LEN_WIDTH-1:0]                      o_len,
  output logic  [CHAIN_LEN_WIDTH-1:0]                      o_last_adv,
  output logic  [  PATTERN_WIDTH-1:0]                      o_last_index
);

  logic                       lbist_r;
  logic                       stream_r;
  logic                       tester_r;
  logic                       compress_r;
  logic                       compare_r;
  logic [CHAIN_LEN_WIDTH-1:0] len_r;
  logic [CHAIN_LEN_WIDTH-1:0] last_adv_r;
  logic [  PATTERN_WIDTH-1:0] last_index_r;
  logic [CHAIN_LEN_WIDTH-1:0] len_max;

  // Longest active chain by a balanced tree, node n above 2n+1 and 2n+2
  localparam int unsigned LEN_LEAVES = 1 << $clog2(NUM_PARTITIONS);

  logic [CHAIN_LEN_WIDTH-1:0] len_node[2*LEN_LEAVES-1];

  always_comb begin
    for (int unsigned leaf = 0; leaf < LEN_LEAVES; leaf++) begin
      len_node[LEN_LEAVES-1+leaf] = '0;
      if ((leaf < NUM_PARTITIONS) && i_part_en[leaf]) begin
        len_node[LEN_LEAVES-1+leaf] = i_chain_len[leaf];
      end
    end
    for (int node = int'(LEN_LEAVES) - 2; node >= 0; node--) begin
      len_node[node] = (len_node[2*node+1] > len_node[2*node+2]) ? len_node[2*node+1]
                                                                 : len_node[2*node+2];
    end
  end

  assign len_max = len_node[0];

  // Configuration is locked while a session runs, so these run free and are
  // settled long before the run request crosses into this domain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lbist_r      <= 1'b0;
      stream_r     <= 1'b0;
      tester_r     <= 1'b0;
      compress_r   <= 1'b0;
      compare_r    <= 1'b0;
      len_r        <= '0;
      last_adv_r   <= '0;
      last_index_r <= '0;
    end else begin
      lbist_r      <= (i_mode == MODE_LBIST);
      stream_r     <= (i_mode == MODE_STREAM);
      tester_r     <= (i_mode == MODE_TESTER);
      compress_r   <= (i_mode == MODE_STREAM) || (i_mode == MODE_TESTER);
      compare_r    <= (i_mode == MODE_STREAM) && i_compare;
      len_r        <= len_max;
      last_adv_r   <= len_r - 1'b1;
      last_index_r <= i_pattern_count - 1'b1;
    end
  end

  assign o_lbist      = lbist_r;
  assign o_stream     = stream_r;
  assign o_tester     = tester_r;
  assign o_compress   = compress_r;
  assign o_compare    = compare_r;
  assign o_len        = len_r;
  assign o_last_adv   = last_adv_r;
  assign o_last_index = last_index_r;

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

  // One mode at a time
  a_one_mode :
  assert property (@(posedge i_clk) disable iff (check_off) $onehot0(
      {lbist_r, stream_r, tester_r}
  ));

  // Compression is stream or tester mode
  a_compress_mode :
  assert property (@(posedge i_clk) disable iff (check_off) compress_r == (stream_r || tester_r));

  a_compare_stream :
  assert property (@(posedge i_clk) disable iff (check_off) compare_r |-> stream_r);
`endif

endmodule
