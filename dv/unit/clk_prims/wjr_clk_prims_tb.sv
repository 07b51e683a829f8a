// ============================================================================
// wjr_clk_prims_tb.sv : Clock gate, clock mux and synchronizer testbench
// ============================================================================

module wjr_clk_prims_tb;

  localparam int unsigned SYNC_STAGES = 2;

  int unsigned seed;
  int unsigned errors = 0;

  // Clock edges fall on even picoseconds and asynchronous inputs change on odd
  // ones, so no input ever races a clock edge.
  function automatic int unsigned even_ps(int unsigned low, int unsigned high);
    return 2 * $urandom_range(low / 2, high / 2);
  endfunction

  function automatic int unsigned odd_ps(int unsigned low, int unsigned high);
    return 2 * $urandom_range(low / 2, high / 2) + 1;
  endfunction

  task automatic fail(string message);
    $display("[%0t] FAIL: %s", $realtime, message);
    errors++;
    if (errors > 10) begin
      $fatal(1, "FAIL: too many errors");
    end
  endtask

  // ==========================================================================
  // Clock gate
  // ==========================================================================
  logic        gate_clk = 1'b0;
  logic        gate_en = 1'b0;
  logic        gate_test_en = 1'b0;
  logic        gate_out;
  int unsigned gate_half_ps = 1000;
  bit          gate_run = 1'b0;
  bit          gate_expected = 1'b0;
  realtime     gate_rise_time;
  realtime     gate_fall_time;
  int unsigned gate_pulses = 0;
  int unsigned gate_cycles = 0;
  int unsigned gate_high_changes = 0;

  wjr_clk_gate u_gate (
    .i_clk    (gate_clk),
    .i_en     (gate_en),
    .i_test_en(gate_test_en),
    .o_clk    (gate_out)
  );

  // Expected state is the enable seen just before each rising edge
  initial begin
    wait (gate_run);
    while (gate_run) begin
      #(gate_half_ps);
      gate_expected  = gate_en | gate_test_en;
      gate_rise_time = $realtime;
      gate_clk       = 1'b1;
      #(gate_half_ps);
      if (gate_out !== gate_expected) begin
        fail($sformatf("clock gate output %b, expected %b", gate_out, gate_expected));
      end
      gate_fall_time = $realtime;
      gate_clk       = 1'b0;
      gate_cycles++;
    end
  end

  always @(posedge gate_out) begin
    if (gate_run && ($realtime != gate_rise_time)) begin
      fail("clock gate output rose away from a clock edge");
    end
    gate_pulses++;
  end

  always @(negedge gate_out) begin
    if (gate_run && ($realtime != gate_fall_time)) begin
      fail("clock gate output fell away from a clock edge");
    end
  end

  always @(gate_en) begin
    if (gate_clk) begin
      gate_high_changes++;
    end
  end

  task automatic test_clk_gate();
    gate_half_ps = even_ps(400, 2000);
    gate_run     = 1'b1;
    #1;
    repeat (4000) begin
      #(even_ps(2, 3 * gate_half_ps));
      if ($urandom_range(15) == 0) begin
        gate_test_en = ~gate_test_en;
      end else begin
        gate_en = ~gate_en;
      end
    end
    gate_test_en = 1'b0;
    #(4 * gate_half_ps + 1);
    gate_run = 1'b0;
    #(4 * gate_half_ps + 1);
    if ((gate_high_changes == 0) || (gate_pulses == 0) || (gate_pulses == gate_cycles)) begin
      fail($sformatf(
           "clock gate coverage: pulses %0d of %0d cycles, %0d changes in high phase",
           gate_pulses,
           gate_cycles,
           gate_high_changes
           ));
    end
    $display("clk_gate: cycles=%0d pulses=%0d enable_changes_in_high_phase=%0d", gate_cycles,
             gate_pulses, gate_high_changes);
  endtask

  // ==========================================================================
  // Clock mux
  // ==========================================================================
  logic        mux_clk0 = 1'b0;
  logic        mux_clk1 = 1'b0;
  logic        mux_sel = 1'b0;
  logic        mux_arst_n = 1'b1;
  logic        mux_force_off = 1'b0;
  logic        mux_out;
  logic        mux_sel0_active;
  logic        mux_sel1_active;
  int unsigned mux_half0_ps = 1000;
  int unsigned mux_half1_ps = 1000;
  bit          mux_run0 = 1'b0;
  bit          mux_run1 = 1'b0;
  bit          mux_stop0_high = 1'b0;
  bit          mux_stop1_high = 1'b0;
  bit          mux_check_width = 1'b0;
  realtime     mux_last_edge;
  realtime     mux_rise0_time;
  realtime     mux_rise1_time;
  realtime     mux_min_width;
  int unsigned mux_switches = 0;
  int unsigned mux_edges = 0;

  wjr_clk_mux2 u_mux (
    .i_clk0       (mux_clk0),
    .i_clk1       (mux_clk1),
    .i_sel        (mux_sel),
    .i_arst_n     (mux_arst_n),
    .i_force_off  (mux_force_off),
    .o_clk        (mux_out),
    .o_sel0_active(mux_sel0_active),
    .o_sel1_active(mux_sel1_active)
  );

  // Both clocks tick on even picoseconds whether running or not, and a
  // stopped clock rests at its stop level.
  logic mux_phase0 = 1'b0;
  logic mux_phase1 = 1'b0;

  initial begin
    forever begin
      #(mux_half0_ps);
      mux_phase0 = ~mux_phase0;
      if (mux_run0 && mux_phase0 && !mux_clk0) begin
        mux_rise0_time = $realtime;
      end
      mux_clk0 = mux_run0 ? mux_phase0 : mux_stop0_high;
    end
  end

  initial begin
    forever begin
      #(mux_half1_ps);
      mux_phase1 = ~mux_phase1;
      if (mux_run1 && mux_phase1 && !mux_clk1) begin
        mux_rise1_time = $realtime;
      end
      mux_clk1 = mux_run1 ? mux_phase1 : mux_stop1_high;
    end
  end

  // Every high and low phase of the output is at least the shorter half period
  always @(mux_out) begin
    if (mux_check_width && (($realtime - mux_last_edge) < mux_min_width)) begin
      fail(
          $sformatf(
          "clock mux phase of %0t ps, shorter than %0t ps", $realtime - mux_last_edge, mux_min_width
          ));
    end
    mux_last_edge = $realtime;
    mux_edges++;
  end

  // After settling, the output rises with the selected clock edge for edge
  task automatic mux_check_follow(bit select);
    repeat (8) begin
      @(posedge mux_out);
      if ($realtime != (select ? mux_rise1_time : mux_rise0_time)) begin
        fail($sformatf("clock mux output rose without clk%0d", select));
      end
    end
    if ((mux_sel0_active != !select) || (mux_sel1_active != select)) begin
      fail($sformatf(
           "clock mux status %b%b for select %0d", mux_sel1_active, mux_sel0_active, select));
    end
  endtask

  task automatic mux_settle();
    #(8 * (mux_half0_ps + mux_half1_ps));
  endtask

  // Asynchronous inputs change on odd picoseconds only
  task automatic mux_async_point();
    if (($time % 2) == 0) begin
      #1;
    end
  endtask

  task automatic test_clk_mux();
    mux_half0_ps  = even_ps(300, 3000);
    mux_half1_ps  = even_ps(300, 3000);
    mux_min_width = (mux_half0_ps < mux_half1_ps) ? mux_half0_ps : mux_half1_ps;

    // Power-on reset with clk1 never started
    #1;
    mux_arst_n = 1'b0;
    mux_run0   = 1'b1;
    #(6 * mux_half0_ps);
    mux_async_point();
    if (!mux_sel0_active || mux_sel1_active) begin
      fail("clock mux did not take clk0 in reset with clk1 stopped");
    end
    mux_arst_n = 1'b1;
    mux_run1   = 1'b1;
    mux_settle();
    mux_check_follow(1'b0);
    mux_async_point();
    mux_check_width = 1'b1;

    // Random switching, each after the previous one has completed
    repeat (200) begin
      mux_async_point();
      mux_sel = ~mux_sel;
      mux_switches++;
      wait ((mux_sel1_active == mux_sel) && (mux_sel0_active != mux_sel));
      if ($urandom_range(3) == 0) begin
        mux_check_follow(mux_sel);
      end
      #(odd_ps(1, 4 * (mux_half0_ps + mux_half1_ps)));
    end
    mux_async_point();
    mux_sel = 1'b1;
    mux_settle();
    mux_check_follow(1'b1);

    // Asynchronous reset with clk1 stopped, low then high
    for (int stop_high = 0; stop_high < 2; stop_high++) begin
      mux_check_width = 1'b0;
      mux_async_point();
      mux_sel = 1'b1;
      mux_settle();
      mux_stop1_high = (stop_high != 0);
      mux_run1       = 1'b0;
      #(4 * mux_half1_ps);
      mux_async_point();
      mux_arst_n = 1'b0;
      #2;
      if (mux_sel1_active || (mux_out && !mux_clk0)) begin
        fail("clock mux kept clk1 after asynchronous reset");
      end
      #(6 * mux_half0_ps);
      if (!mux_sel0_active) begin
        fail("clock mux did not return to clk0 with clk1 stopped");
      end
      mux_check_follow(1'b0);
      mux_async_point();
      mux_sel = 1'b0;
      #2;
      mux_arst_n = 1'b1;
      mux_run1   = 1'b1;
      mux_settle();
      mux_check_follow(1'b0);
    end

    // Forced release of branch 1 with clk1 stopped low or high. Branch 1
    // turns off without an edge, clk0 takes over on its own edges, and the
    // selection returns to clk1 once the force is lifted.
    for (int stop_high = 0; stop_high < 2; stop_high++) begin
      mux_async_point();
      mux_sel = 1'b1;
      mux_settle();
      mux_check_follow(1'b1);
      mux_stop1_high = (stop_high != 0);
      mux_run1       = 1'b0;
      #(4 * mux_half1_ps);
      mux_async_point();
      mux_force_off = 1'b1;
      #2;
      if (mux_sel1_active || (mux_out && !mux_clk0)) begin
        fail("clock mux kept clk1 under force with clk1 stopped");
      end
      #(6 * mux_half0_ps);
      mux_check_follow(1'b0);
      mux_run1 = 1'b1;
      mux_settle();
      if (mux_sel1_active) begin
        fail("clock mux turned clk1 on under force");
      end
      mux_async_point();
      mux_force_off = 1'b0;
      mux_settle();
      mux_check_follow(1'b1);
    end
    mux_async_point();
    mux_sel = 1'b0;
    mux_settle();
    mux_check_follow(1'b0);

    if (mux_switches < 100) begin
      fail("clock mux coverage: too few switches");
    end
    $display("clk_mux2: half_periods=%0d/%0d ps switches=%0d output_edges=%0d", mux_half0_ps,
             mux_half1_ps, mux_switches, mux_edges);
  endtask

  // ==========================================================================
  // Clock mux held in reset from time zero
  // ==========================================================================
  // The reset never has an edge and clk1 never runs, so only the random
  // initial state decides where the flops start.
  logic        cold_clk0 = 1'b0;
  logic        cold_arst_n = 1'b0;
  logic        cold_sel = 1'b0;
  logic        cold_out;
  logic        cold_sel0_active;
  logic        cold_sel1_active;
  int unsigned cold_half_ps = 700;

  wjr_clk_mux2 u_cold_mux (
    .i_clk0       (cold_clk0),
    .i_clk1       (1'b0),
    .i_sel        (cold_sel),
    .i_arst_n     (cold_arst_n),
    .i_force_off  (1'b0),
    .o_clk        (cold_out),
    .o_sel0_active(cold_sel0_active),
    .o_sel1_active(cold_sel1_active)
  );

  initial begin
    forever begin
      #(cold_half_ps);
      cold_clk0 = ~cold_clk0;
    end
  end

  task automatic test_cold_mux();
    // Branch 0 on within the reset, after a few clk0 cycles
    #(8 * cold_half_ps + 1);
    if (!cold_sel0_active || cold_sel1_active) begin
      fail($sformatf("cold clock mux status %b%b in reset", cold_sel1_active, cold_sel0_active));
    end
    repeat (4) begin
      @(cold_clk0);
      #1;
      if (cold_out != cold_clk0) fail("cold clock mux output does not follow clk0 in reset");
    end

    // Still on clk0 after the release
    cold_arst_n = 1'b1;
    #(8 * cold_half_ps + 1);
    if (!cold_sel0_active || cold_sel1_active) begin
      fail($sformatf("cold clock mux status %b%b after reset", cold_sel1_active, cold_sel0_active));
    end
    repeat (4) begin
      @(cold_clk0);
      #1;
      if (cold_out != cold_clk0) fail("cold clock mux output does not follow clk0 after reset");
    end
    $display("clk_mux2 cold: reset from time zero, clk1 never started, clk0 selected");
  endtask

  // ==========================================================================
  // Synchronizers
  // ==========================================================================
  logic              src_clk = 1'b0;
  logic              dst_clk = 1'b0;
  logic              src_rst_n = 1'b0;
  logic              dst_rst_n = 1'b0;
  int unsigned       src_half_ps = 1000;
  int unsigned       dst_half_ps = 1000;

  logic              src_pulse;
  logic              dst_pulse;
  logic              src_toggle;
  logic              dst_toggle;
  logic              dst_toggle_pulse;
  logic        [3:0] src_level;
  logic        [3:0] dst_level;
  logic              raw_rst_n;
  logic              synced_rst_n;

  // The destination clock starts 1 ps late, so its edges never meet the source
  always #(src_half_ps) src_clk = ~src_clk;

  initial begin
    #1;
    forever #(dst_half_ps) dst_clk = ~dst_clk;
  end

  wjr_sync_pulse #(
    .STAGES     (SYNC_STAGES),
    .SRC_MIN_GAP(2)
  ) u_sync_pulse (
    .i_src_clk  (src_clk),
    .i_src_rst_n(src_rst_n),
    .i_src_pulse(src_pulse),
    .i_dst_clk  (dst_clk),
    .i_dst_rst_n(dst_rst_n),
    .o_dst_pulse(dst_pulse)
  );

  wjr_sync_toggle #(
    .STAGES(SYNC_STAGES)
  ) u_sync_toggle (
    .i_clk   (dst_clk),
    .i_rst_n (dst_rst_n),
    .i_toggle(src_toggle),
    .o_toggle(dst_toggle),
    .o_pulse (dst_toggle_pulse)
  );

  wjr_sync_bit #(
    .WIDTH      (4),
    .STAGES     (SYNC_STAGES),
    .RESET_VALUE(4'h0)
  ) u_sync_bit (
    .i_clk  (dst_clk),
    .i_rst_n(dst_rst_n),
    .i_d    (src_level),
    .o_q    (dst_level)
  );

  wjr_rst_sync #(
    .STAGES(SYNC_STAGES)
  ) u_rst_sync (
    .i_clk  (dst_clk),
    .i_rst_n(raw_rst_n),
    .o_rst_n(synced_rst_n)
  );

  int unsigned src_pulses = 0;
  int unsigned dst_pulses = 0;
  int unsigned src_toggles = 0;
  int unsigned dst_toggle_pulses = 0;

  always @(posedge dst_clk) begin
    if (dst_rst_n && dst_pulse) begin
      dst_pulses++;
      if (dst_pulses > src_pulses) begin
        fail("pulse synchronizer produced an extra pulse");
      end
    end
    if (dst_rst_n && dst_toggle_pulse) begin
      dst_toggle_pulses++;
    end
  end

  // Spacing rule: three destination periods plus one source period
  function automatic int unsigned pulse_gap_cycles();
    return (6 * dst_half_ps + 2 * src_half_ps) / (2 * src_half_ps) + 1;
  endfunction

  task automatic wait_src(int unsigned cycles);
    repeat (cycles) @(posedge src_clk);
  endtask

  task automatic wait_dst(int unsigned cycles);
    repeat (cycles) @(posedge dst_clk);
  endtask

  task automatic test_sync_pulse();
    int unsigned gap;
    int unsigned waited;

    gap = pulse_gap_cycles();
    repeat (300) begin
      @(posedge src_clk);
      src_pulse <= 1'b1;
      src_pulses++;
      @(posedge src_clk);
      src_pulse <= 1'b0;
      wait_src(gap - 1 + $urandom_range(0, 3));
    end
    wait_dst(SYNC_STAGES + 3);
    if (dst_pulses != src_pulses) begin
      fail($sformatf("pulse synchronizer gave %0d pulses for %0d", dst_pulses, src_pulses));
    end

    // Each pulse arrives within STAGES + 2 destination cycles
    for (int n = 0; n < 20; n++) begin
      @(posedge src_clk);
      src_pulse <= 1'b1;
      src_pulses++;
      @(posedge src_clk);
      src_pulse <= 1'b0;
      waited = 0;
      while (dst_pulses != src_pulses) begin
        @(posedge dst_clk);
        waited++;
        if (waited > SYNC_STAGES + 2) begin
          fail("pulse synchronizer latency above bound");
          break;
        end
      end
      wait_src(gap);
    end
    $display("sync_pulse: src_half=%0d dst_half=%0d ps pulses=%0d/%0d", src_half_ps, dst_half_ps,
             dst_pulses, src_pulses);
  endtask

  task automatic test_sync_toggle();
    int unsigned gap;

    gap = pulse_gap_cycles();
    repeat (200) begin
      @(posedge src_clk);
      src_toggle <= ~src_toggle;
      src_toggles++;
      wait_src(gap + $urandom_range(0, 3));
      if (dst_toggle != src_toggle) begin
        fail("toggle synchronizer level did not follow");
      end
    end
    if (dst_toggle_pulses != src_toggles) begin
      fail($sformatf(
           "toggle synchronizer gave %0d pulses for %0d changes", dst_toggle_pulses, src_toggles));
    end
    $display("sync_toggle: changes=%0d pulses=%0d", src_toggles, dst_toggle_pulses);
  endtask

  // Levels change one bit at a time, as Gray codes do
  task automatic test_sync_bit();
    int unsigned gap;
    int unsigned checks;
    int unsigned bit_index;

    gap    = pulse_gap_cycles();
    checks = 0;
    repeat (200) begin
      bit_index = $urandom_range(3);
      @(posedge src_clk);
      src_level[bit_index] <= ~src_level[bit_index];
      @(posedge src_clk);
      wait_dst(SYNC_STAGES + 1);
      if (dst_level != src_level) begin
        fail($sformatf("level synchronizer %h, expected %h", dst_level, src_level));
      end
      checks++;
      wait_src(gap);
    end
    $display("sync_bit: checks=%0d", checks);
  endtask

  // Both reset edges reach the output after exactly STAGES clocks
  task automatic test_rst_sync();
    int unsigned edges;

    repeat (50) begin
      @(posedge src_clk);
      raw_rst_n <= ~raw_rst_n;
      edges = 0;
      do begin
        @(posedge dst_clk);
        #1;
        edges++;
      end while ((synced_rst_n != raw_rst_n) && (edges <= SYNC_STAGES));
      if ((synced_rst_n != raw_rst_n) || (edges != SYNC_STAGES)) begin
        fail($sformatf("reset synchronizer took %0d edges", edges));
      end
      wait_src(pulse_gap_cycles() + $urandom_range(0, 5));
    end
    $display("rst_sync: transitions=50");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    src_half_ps = even_ps(300, 3000);
    dst_half_ps = even_ps(300, 3000);
    src_pulse   = 1'b0;
    src_toggle  = 1'b0;
    src_level   = 4'h0;
    raw_rst_n   = 1'b0;

    fork
      test_clk_gate();
      test_clk_mux();
      test_cold_mux();
      begin
        wait_src(4);
        wait_dst(4);
        @(posedge src_clk);
        src_rst_n <= 1'b1;
        @(posedge dst_clk);
        dst_rst_n <= 1'b1;
        wait_dst(2);
        test_sync_pulse();
        test_sync_toggle();
        test_sync_bit();
        test_rst_sync();
      end
    join

    if (errors != 0) begin
      $fatal(1, "FAIL clk_prims seed=%0d errors=%0d", seed, errors);
    end
    $display("PASS clk_prims seed=%0d", seed);
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd5_000_000_000);
    $fatal(1, "FAIL: watchdog, clk_prims did not finish");
  end

endmodule
