// ============================================================================
// wjr_slice_race_tb.sv : Slice checks under core-register changes and resets
// ============================================================================

`timescale 1ns / 1ps

module wjr_slice_race_tb;
  import wjr_lbist_pkg::RING_WIDTH, wjr_lbist_pkg::TOGGLE_WIDTH, wjr_lbist_pkg::MISR_WIDTH;
  import wjr_lbist_pkg::COMPACT_WIDTH, wjr_lbist_pkg::CHAINS_PER_GROUP, wjr_lbist_pkg::MAX_CHANNELS;
  import wjr_lbist_pkg::LP_WEIGHT_WIDTH, wjr_lbist_pkg::chan_mode_e, wjr_lbist_pkg::CHAN_8;
  import wjr_lbist_pkg::weight_code_e;

  parameter int unsigned NUM_CHAINS = 128;
  parameter int unsigned PARTITION_INDEX = 2;

  localparam int unsigned NUM_GROUPS = NUM_CHAINS / CHAINS_PER_GROUP;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned ERROR_PRINT_LIMIT = 20;
  localparam int unsigned RESET_DELAY_MAX = 2;

  // ==========================================================================
  // Clocks
  // ==========================================================================
  // clk_shift is a flop of the core clock, as in the clock controller, so
  // core registers and the shift domain move in the same time step at every
  // core edge that raises it.
  int unsigned ratio = 2;
  int unsigned divide_count = 0;
  logic        core_clk = 1'b0;
  logic        clk_shift = 1'b0;
  logic        shift_rise_next;

  always #1 core_clk = ~core_clk;

  assign shift_rise_next = divide_count == ratio - 1;

  always @(posedge core_clk) begin
    divide_count <= shift_rise_next ? 0 : divide_count + 1;
    clk_shift    <= shift_rise_next || (divide_count + 1 < ratio / 2);
  end

  // ==========================================================================
  // Core registers
  // ==========================================================================
  logic                               core_clear;
  logic                               weight_on_set;
  logic                               weight_on_value;
  logic                               weight_on;
  weight_code_e [     NUM_GROUPS-1:0] weight_code;
  logic         [LP_WEIGHT_WIDTH-1:0] lp_weight;
  logic         [     RING_WIDTH-1:0] seed_entry;
  logic         [     MISR_WIDTH-1:0] expected;

  weight_code_e [     NUM_GROUPS-1:0] code_value;
  logic         [LP_WEIGHT_WIDTH-1:0] lp_weight_value;
  logic         [     RING_WIDTH-1:0] seed_value;
  logic         [     MISR_WIDTH-1:0] expected_value;
  logic                               config_load;

  // A clear stands for the register-file reset, which clears every field at
  // one core edge
  always @(posedge core_clk) begin
    if (core_clear) begin
      weight_on   <= 1'b0;
      weight_code <= '{default: wjr_lbist_pkg::WEIGHT_HALF};
      lp_weight   <= '0;
      seed_entry  <= '0;
      expected    <= '0;
    end else begin
      if (weight_on_set) weight_on <= weight_on_value;
      if (config_load) begin
        weight_code <= code_value;
        lp_weight   <= lp_weight_value;
        seed_entry  <= seed_value;
        expected    <= expected_value;
      end
    end
  end

  // ==========================================================================
  // Shift-domain controls
  // ==========================================================================
  logic                  rst_n;
  logic                  seed_load;
  logic                  ring_advance;
  logic                  misr_absorb;
  logic                  compare_strobe;
  logic [NUM_CHAINS-1:0] scan_out;

  logic                  rst_n_next = 1'b0;
  logic                  seed_load_next = 1'b0;
  logic                  advance_next = 1'b0;
  logic                  absorb_next = 1'b0;
  logic                  strobe_next = 1'b0;

  always @(posedge clk_shift) begin
    rst_n          <= rst_n_next;
    seed_load      <= seed_load_next;
    ring_advance   <= advance_next;
    misr_absorb    <= absorb_next;
    compare_strobe <= strobe_next;
    scan_out       <= {NUM_CHAINS / 32{$urandom()}};
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic [   NUM_CHAINS-1:0] scan_in;
  logic [   RING_WIDTH-1:0] ring_state;
  logic [ TOGGLE_WIDTH-1:0] toggle_state;
  logic [COMPACT_WIDTH-1:0] fold;
  logic [   MISR_WIDTH-1:0] misr;
  logic                     compare_valid;
  logic                     compare_match;
  logic [   MISR_WIDTH-1:0] compare_signature;
  logic                     cmp_valid;
  logic [COMPACT_WIDTH-1:0] cmp_diff;

  wjr_partition_slice #(
    .NUM_CHAINS     (NUM_CHAINS),
    .PARTITION_INDEX(PARTITION_INDEX)
  ) u_dut (
    .i_clk              (clk_shift),
    .i_rst_n            (rst_n),
    .i_ring_clear       (1'b0),
    .i_state_load       (1'b0),
    .i_ring_state_in    ('0),
    .i_toggle_state_in  ('0),
    .i_seed_load        (seed_load),
    .i_seed_entry       (seed_entry),
    .i_ring_advance     (ring_advance),
    .i_inject           (1'b0),
    .i_chan_mode        (CHAN_8),
    .i_channel          ('0),
    .i_lp_weight        (lp_weight),
    .i_weight_on        (weight_on),
    .i_weight_code      (weight_code),
    .o_scan_in          (scan_in),
    .o_ring_state       (ring_state),
    .o_toggle_state     (toggle_state),
    .i_obs_capture      (1'b1),
    .i_scan_out         (scan_out),
    .i_static_mask      ('0),
    .i_pattern_mask     ('0),
    .i_mask_all         (1'b0),
    .o_compact          (),
    .o_fold             (fold),
    .i_misr_clear       (1'b0),
    .i_misr_load        (1'b0),
    .i_misr_value       ('0),
    .i_misr_absorb      (misr_absorb),
    .o_misr             (misr),
    .i_compare_strobe   (compare_strobe),
    .i_expected         (expected),
    .o_compare_valid    (compare_valid),
    .o_compare_match    (compare_match),
    .o_compare_signature(compare_signature),
    .i_cmp_en           (1'b0),
    .i_cmp_expected     ('0),
    .o_cmp_valid        (cmp_valid),
    .o_cmp_diff         (cmp_diff)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int unsigned errors = 0;
  int unsigned cycles = 0;
  int unsigned same_edge_changes = 0;
  int unsigned same_edge_loads = 0;
  int unsigned same_edge_holds = 0;

  always @(posedge core_clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL wjr_slice_race_tb: cycle watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Core register changes at an edge that also raises clk_shift
  logic clear_seen = 1'b1;
  logic clear_edge;

  assign clear_edge = core_clear && !clear_seen;

  always @(posedge core_clk) begin
    clear_seen <= core_clear;
    if (shift_rise_next && (clear_edge || weight_on_set || config_load)) begin
      same_edge_changes <= same_edge_changes + 1;
      if (clear_edge && seed_load) same_edge_loads <= same_edge_loads + 1;
      if (clear_edge && !seed_load && ring_advance && u_dut.u_decompressor.hold) begin
        same_edge_holds <= same_edge_holds + 1;
      end
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      if (errors <= ERROR_PRINT_LIMIT) begin
        $display("ERROR %0t: %s", $time, what);
      end else if (errors == ERROR_PRINT_LIMIT + 1) begin
        $display("ERROR %0t: more than %0d errors, later ones are counted but not printed", $time,
                 ERROR_PRINT_LIMIT);
      end
    end
  endtask

  task automatic core_cycles(input int unsigned count);
    repeat (count) @(posedge core_clk);
  endtask

  // Waits for a low phase of the core clock before an edge that raises
  // clk_shift, with the ring held there when need_hold is set, and then for
  // offset more core cycles
  task automatic core_align(input int unsigned offset, input bit need_hold);
    do @(negedge core_clk); while (!shift_rise_next || (need_hold && !u_dut.u_decompressor.hold));
    repeat (offset) @(negedge core_clk);
  endtask

  // Each cycle takes one rising edge of clk_shift and returns in its low phase
  task automatic shift_cycles(input int unsigned count);
    repeat (count) begin
      @(posedge clk_shift);
      @(negedge clk_shift);
    end
  endtask

  // ==========================================================================
  // Weight enable written while idle
  // ==========================================================================
  // The enable rises and falls at every core phase of clk_shift while the
  // weight codes are already nonzero and no advance runs.
  task automatic idle_weight_enable();
    for (int unsigned offset = 0; offset < ratio; offset++) begin
      core_align(offset, 1'b0);
      weight_on_value = 1'b1;
      weight_on_set   = 1'b1;
      @(negedge core_clk);
      weight_on_set = 1'b0;
      shift_cycles(3);
      check(u_dut.u_weight_fill.select_r != '0, "weighted fill not selected after the enable");
      core_align(offset, 1'b0);
      weight_on_value = 1'b0;
      weight_on_set   = 1'b1;
      @(negedge core_clk);
      weight_on_set = 1'b0;
      shift_cycles(3);
      check(scan_in == u_dut.plain_scan_in, "plain fill not back after WEIGHT_ENABLE cleared");
    end
  endtask

  // ==========================================================================
  // Core reset in a load
  // ==========================================================================
  // Advances run with low-power fill and weights on, a seed load is issued
  // for the edge of the clear, and the shift reset follows after delay shift
  // edges, as the reset synchronizer delivers it.
  task automatic reset_in_load(input int unsigned offset, input int unsigned delay,
                               input bit weighted);
    seed_value      = {$urandom(), $urandom()};
    lp_weight_value = '1;
    expected_value  = {$urandom(), $urandom()};
    foreach (code_value[g]) code_value[g] = weight_code_e'($urandom_range(1, 4));
    @(negedge core_clk);
    config_load     = 1'b1;
    weight_on_value = weighted;
    weight_on_set   = 1'b1;
    @(negedge core_clk);
    config_load    = 1'b0;
    weight_on_set  = 1'b0;

    // Session with a seed load, advances and a signature compare
    rst_n_next     = 1'b1;
    seed_load_next = 1'b1;
    shift_cycles(1);
    seed_load_next = 1'b0;
    shift_cycles(1);
    advance_next = 1'b1;
    absorb_next  = 1'b1;
    shift_cycles($urandom_range(4, 20));

    // With offset zero the clear lands on the edge that samples a compare
    // and either a seed load or a held advance
    seed_load_next = delay == 1;
    strobe_next    = 1'b1;
    shift_cycles(1);
    core_align(offset, delay != 1);
    core_clear = 1'b1;
    @(negedge core_clk);
    shift_cycles(delay);
    rst_n_next = 1'b0;
    shift_cycles(3);
    seed_load_next = 1'b0;
    strobe_next    = 1'b0;
    advance_next   = 1'b0;
    absorb_next    = 1'b0;
    shift_cycles(4);
    core_clear = 1'b0;
    check(ring_state == '0 && toggle_state == '0 && misr == '0, "slice not reset");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    void'($value$plusargs("RATIO=%d", ratio));
    if (ratio != 2 && ratio != 4 && ratio != 8) begin
      $display("FAIL wjr_slice_race_tb: ratio %0d is not 2, 4 or 8", ratio);
      $finish;
    end
    core_clear      = 1'b1;
    weight_on_set   = 1'b0;
    weight_on_value = 1'b0;
    config_load     = 1'b0;
    code_value      = '{default: wjr_lbist_pkg::WEIGHT_HALF};
    lp_weight_value = '0;
    seed_value      = '0;
    expected_value  = '0;
    core_cycles(4 * ratio);
    shift_cycles(4);
    core_clear = 1'b0;
    rst_n_next = 1'b1;
    shift_cycles(4);

    // Idle after a plain session, with nonzero weight codes
    seed_value = {$urandom(), $urandom()};
    foreach (code_value[g]) code_value[g] = weight_code_e'(1 + g % 4);
    @(negedge core_clk);
    config_load = 1'b1;
    @(negedge core_clk);
    config_load    = 1'b0;
    seed_load_next = 1'b1;
    shift_cycles(1);
    seed_load_next = 1'b0;
    advance_next   = 1'b1;
    shift_cycles(20);
    advance_next = 1'b0;
    shift_cycles(2);
    idle_weight_enable();

    // Core reset in a load, at every core phase and reset delay
    for (int unsigned weighted = 0; weighted < 2; weighted++) begin
      for (int unsigned offset = 0; offset < ratio; offset++) begin
        for (int unsigned delay = 1; delay <= RESET_DELAY_MAX; delay++) begin
          reset_in_load(offset, delay, weighted[0]);
        end
      end
    end
    shift_cycles(4);

    // Every case must have met the edge it was written for
    check(same_edge_changes >= 2 + 2 * RESET_DELAY_MAX, $sformatf(
          "%0d register changes at a rising shift edge", same_edge_changes));
    check(same_edge_loads == 2, $sformatf(
          "%0d clears at a rising shift edge with a seed load", same_edge_loads));
    check(same_edge_holds == 2, $sformatf(
          "%0d clears at a rising shift edge with a held advance", same_edge_holds));
    if (errors == 0) begin
      $display("PASS wjr_slice_race_tb: ratio %0d, %0d same-edge changes, %0d loads, %0d holds",
               ratio, same_edge_changes, same_edge_loads, same_edge_holds);
    end else begin
      $display("FAIL wjr_slice_race_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
