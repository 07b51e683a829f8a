// ============================================================================
// wjr_start_check.sv : Session start configuration checks
// ============================================================================

module wjr_start_check
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
#(
  parameter bit CAMERA = 1'b0
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                        i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [SNAP_COUNT_WIDTH-1:0] i_snap_count,
  output logic                        o_config_bad,
  output logic                        o_restart_bad,
  output logic                        o_pins_bad
);

  // ==========================================================================
  // Chain lengths and capture slots
  // ==========================================================================
  logic [NUM_PARTITIONS-1:0] len_bad;
  logic                      capture_bad;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      len_bad[p] = i_cfg.part_en[p]
                 & ((i_cfg.chain_len[p] == '0)
                 | (i_cfg.chain_len[p] > CHAIN_LEN_WIDTH'(MAX_CHAIN_LEN)));
    end
  end

  // Enabled slots must be 0 to n-1 and name different domains
  always_comb begin
    capture_bad = ~i_cfg.capture[0].enable;
    for (int unsigned s = 1; s < NUM_CAPTURE_SLOTS; s++) begin
      if (i_cfg.capture[s].enable && !i_cfg.capture[s-1].enable) begin
        capture_bad = 1'b1;
      end
      for (int unsigned t = 0; t < s; t++) begin
        if (i_cfg.capture[s].enable && i_cfg.capture[t].enable
            && (i_cfg.capture[s].domain == i_cfg.capture[t].domain)) begin
          capture_bad = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Tester pin ranges
  // ==========================================================================
  wjr_pin_check u_pin_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_part_en  (i_cfg.part_en),
    .i_pin_base (i_cfg.pin_base),
    .i_chan_mode(i_cfg.chan_mode),
    .o_bad      (o_pins_bad)
  );

  // ==========================================================================
  // Registered results
  // ==========================================================================
  // The configuration changes only by APB writes, and a start arrives at
  // least one cycle after the last one, so the checks take one register
  // stage.
  logic config_bad_r;
  logic restart_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_bad_r  <= 1'b1;
      restart_bad_r <= 1'b1;
    end else begin
      config_bad_r  <= (i_cfg.part_en == '0)
                     | (|len_bad)
                     | capture_bad
                     | (i_cfg.shift_div == shift_div_e'(2'd3))
                     | (i_cfg.chan_mode == chan_mode_e'(2'd3))
                     | ((i_cfg.mode == MODE_STREAM) & CAMERA)
                     | ((i_cfg.mode == MODE_TESTER) & ~CAMERA)
                     | (i_cfg.compare & (i_cfg.mode != MODE_STREAM))
                     | ((i_cfg.mode == MODE_TESTER) & (i_cfg.window_min <= i_cfg.warmup))
                     | (((i_cfg.mode == MODE_LBIST) | (i_cfg.mode == MODE_TESTER))
                        & (i_cfg.pattern_count == '0));
      restart_bad_r <= (i_cfg.mode != MODE_LBIST)
                     | (SNAP_COUNT_WIDTH'(i_cfg.snap_select) >= i_snap_count);
    end
  end

  assign o_config_bad  = config_bad_r;
  assign o_restart_bad = restart_bad_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic check_off;

  wjr_assert_off #(
    .LOOK_BACK(1'b1)
  ) u_assert_off (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  // Compare only in a stream session
  a_compare_stream :
  assert property (@(posedge i_clk) disable iff (check_off) !o_config_bad |-> !$past(
      i_cfg.compare
  ) || $past(
      i_cfg.mode
  ) == MODE_STREAM);

  // A restart is only valid in LBIST mode
  a_restart_lbist :
  assert property (@(posedge i_clk) disable iff (check_off) !o_restart_bad |-> $past(
      i_cfg.mode
  ) == MODE_LBIST);
`endif

endmodule
