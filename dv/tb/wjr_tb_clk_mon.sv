// ============================================================================
// wjr_tb_clk_mon.sv : Partition clock pulse counter and width checker
// ============================================================================

`timescale 1ps / 1ps

module wjr_tb_clk_mon
  import wjr_lbist_pkg::NUM_DOMAINS;
  import wjr_tb_pkg::ERROR_PRINT_LIMIT;
#(
  parameter int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS
) (
  input logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] i_part_clk,
  input logic [NUM_PARTITIONS-1:0]                  i_scan_en,
  input logic [NUM_PARTITIONS-1:0]                  i_test_mode
);

  typedef int unsigned counts_t[NUM_DOMAINS];

  // ==========================================================================
  // Expected widths in picoseconds
  // ==========================================================================
  int unsigned func_high            [   NUM_DOMAINS];
  int unsigned func_low             [   NUM_DOMAINS];
  int unsigned shift_high = 2083;
  int unsigned shift_low = 2083;
  int unsigned tolerance = 2;
  int unsigned core_period = 2083;

  // Rise of a source phase that a stopped clock holds high. A pulse that
  // rises with it lasts until the clock runs again.
  longint      stretch_rise         [   NUM_DOMAINS];

  // Access edge of an abort, set by a test that allows it. A shift pulse
  // still high after that edge may be cut short by the stopping divider, but
  // never below one core period. Test mode can fall at the edge of that
  // pulse, so it may also read as a pulse outside the session.
  longint      abort_cut = -1;
  int unsigned cut_shift_pulses = 0;

  // Checking starts once the clocks are defined after reset
  bit          enable = 1'b0;

  // Capture program seen on the register port
  int unsigned program_pulses       [   NUM_DOMAINS];
  bit          program_known = 1'b0;
  int unsigned windows_checked = 0;
  int unsigned scan_enable_changes = 0;

  // ==========================================================================
  // Results
  // ==========================================================================
  int unsigned errors = 0;
  counts_t     window_counts        [NUM_PARTITIONS] [          $];
  longint      window_start         [NUM_PARTITIONS] [          $];
  longint      window_end           [NUM_PARTITIONS] [          $];
  int unsigned shift_pulses         [NUM_PARTITIONS] [NUM_DOMAINS];
  int unsigned idle_pulses          [NUM_PARTITIONS] [NUM_DOMAINS];
  int unsigned held_pulses          [NUM_PARTITIONS] [NUM_DOMAINS];
  longint      idle_time            [NUM_PARTITIONS] [NUM_DOMAINS];
  int unsigned total_pulses         [NUM_PARTITIONS] [NUM_DOMAINS];
  longint      first_shift_edge     [NUM_PARTITIONS] [          $];

  int unsigned current              [NUM_PARTITIONS] [NUM_DOMAINS];
  bit          in_window            [NUM_PARTITIONS];
  bit          shifting             [NUM_PARTITIONS];
  bit          awaiting_first       [NUM_PARTITIONS];
  longint      last_rise            [NUM_PARTITIONS];
  int unsigned last_rise_domain     [NUM_PARTITIONS];
  longint      last_scan_enable     [NUM_PARTITIONS];

  initial begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      func_high[d]      = 1042;
      func_low[d]       = 1041;
      program_pulses[d] = 0;
      stretch_rise[d]   = -1;
    end
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      last_rise[p]        = -1;
      last_rise_domain[p] = 0;
      last_scan_enable[p] = -1;
      in_window[p]      = 1'b0;
      shifting[p]       = 1'b0;
      awaiting_first[p] = 1'b0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        current[p][d]      = 0;
        shift_pulses[p][d] = 0;
        idle_pulses[p][d]  = 0;
        held_pulses[p][d]  = 0;
        total_pulses[p][d] = 0;
      end
    end
  end

  // CAPTURE_CFG write that completed without PSLVERR
  function automatic void register_write(logic [11:0] address, logic [31:0] data);
    if (address != 12'h02C) return;
    for (int d = 0; d < NUM_DOMAINS; d++) program_pulses[d] = 0;
    for (int s = 0; s < 4; s++) begin
      if (data[8*s+4]) program_pulses[data[8*s+:2]] = 32'(data[8*s+2+:2]) + 1;
    end
    program_known = 1'b1;
  endfunction

  function automatic void clear_results();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      window_counts[p].delete();
      window_start[p].delete();
      window_end[p].delete();
      first_shift_edge[p].delete();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        shift_pulses[p][d] = 0;
        idle_pulses[p][d]  = 0;
      end
    end
  endfunction

  // A session shifts while any partition has scan enable high under test.
  // Scan enable also falls at the end of a session, after which the clocks
  // return, so pulses seen after a fall count only once the window closes
  // with scan enable rising again.
  function automatic bit any_shifting();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (i_test_mode[p] && i_scan_en[p]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit any_in_window();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (i_test_mode[p] && in_window[p]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void settle_held(bit keep);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (keep) idle_pulses[p][d] += held_pulses[p][d];
        held_pulses[p][d] = 0;
      end
    end
  endfunction

  function automatic bit near(longint measured, int unsigned expected);
    return measured + 64'(tolerance) >= 64'(expected) && measured <= 64'(expected) + 64'(tolerance);
  endfunction

  function automatic void report(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR Clock %s", message);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("ERROR Clock: more than %0d errors, later ones are counted but not printed",
               ERROR_PRINT_LIMIT);
    end
  endfunction

  // ==========================================================================
  // Windows
  // ==========================================================================
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    always @(negedge i_scan_en[p]) begin
      if (i_test_mode[p]) begin
        in_window[p] = 1'b1;
        shifting[p]  = 1'b0;
        window_start[p].push_back($time);
        for (int d = 0; d < NUM_DOMAINS; d++) current[p][d] = 0;
      end
    end

    always @(posedge i_scan_en[p]) begin
      if (in_window[p]) begin
        counts_t counts;
        for (int d = 0; d < NUM_DOMAINS; d++) counts[d] = current[p][d];
        window_counts[p].push_back(counts);
        window_end[p].push_back($time);
        if (enable && program_known) begin
          windows_checked++;
          for (int d = 0; d < NUM_DOMAINS; d++) begin
            if (counts[d] != program_pulses[d]) begin
              report($sformatf(
                     "p%0d d%0d: %0d capture pulses in the window ending at %0t, programmed %0d",
                     p,
                     d,
                     counts[d],
                     $time,
                     program_pulses[d]
                     ));
            end
          end
        end
        settle_held(1'b1);
      end
      in_window[p]      = 1'b0;
      shifting[p]       = 1'b1;
      awaiting_first[p] = 1'b1;
    end

    // No clock of the partition rises less than one core period before or
    // after a change of its scan enable. Exactly one period is allowed.
    always @(i_scan_en[p]) begin
      last_scan_enable[p] = $time;
      if (enable) scan_enable_changes++;
      if (enable && last_rise[p] >= 0 && $time - last_rise[p] < 64'(core_period)) begin
        report($sformatf(
               "p%0d: scan enable changed to %0b at %0t, %0d ps after a rising edge of domain %0d",
               p,
               i_scan_en[p],
               $time,
               $time - last_rise[p],
               last_rise_domain[p]
               ));
      end
    end

    always @(negedge i_test_mode[p]) begin
      if (in_window[p]) settle_held(1'b0);
      in_window[p] = 1'b0;
      shifting[p]  = 1'b0;
    end

    // ========================================================================
    // Pulses and widths
    // ========================================================================
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
      longint rise_time = 0;
      longint fall_time = 0;
      bit     seen_fall = 1'b0;
      int     kind = 0;

      // kind: 0 functional or hand-over, 1 shift, 2 capture
      always @(posedge i_part_clk[p][d]) begin
        if (!enable) seen_fall = 1'b0;
        rise_time = $time;
        if (enable && last_scan_enable[p] >= 0 && $time - last_scan_enable[p] < 64'(core_period)) begin
          report($sformatf(
                 "p%0d d%0d: rising edge at %0t, %0d ps after scan enable changed to %0b",
                 p,
                 d,
                 $time,
                 $time - last_scan_enable[p],
                 i_scan_en[p]
                 ));
        end
        last_rise[p]        = $time;
        last_rise_domain[p] = d;
        total_pulses[p][d]++;
        if (enable && seen_fall && rise_time - fall_time + 64'(tolerance) < 64'(func_low[d])
            && rise_time - fall_time + 64'(tolerance) < 64'(shift_low)) begin
          report($sformatf(
                 "p%0d d%0d: low phase of %0d ps at %0t is shorter than any source clock",
                 p,
                 d,
                 rise_time - fall_time,
                 $time
                 ));
        end
        if (i_test_mode[p] && i_scan_en[p] && shifting[p]) begin
          kind = 1;
          if (awaiting_first[p] && d == 0) begin
            first_shift_edge[p].push_back($time);
            awaiting_first[p] = 1'b0;
          end
          shift_pulses[p][d]++;
        end else if (i_test_mode[p] && in_window[p]) begin
          kind = 2;
          current[p][d]++;
        end else begin
          kind = 0;
          if (!enable) begin
          end else if (!i_test_mode[p] && any_shifting()) begin
            if (idle_pulses[p][d] == 0) idle_time[p][d] = $time;
            idle_pulses[p][d]++;
          end else if (!i_test_mode[p] && any_in_window()) held_pulses[p][d]++;
        end
      end

      always @(negedge i_part_clk[p][d]) begin
        longint width;
        fall_time = $time;
        seen_fall = 1'b1;
        width     = fall_time - rise_time;
        if (!enable) begin
        end else if (stretch_rise[d] >= 0 && rise_time + 64'(tolerance) >= stretch_rise[d]
                     && rise_time <= stretch_rise[d] + 64'(tolerance)) begin
        end else if (kind != 2 && abort_cut >= 0 && fall_time > abort_cut &&
                     width + 64'(tolerance) >= 64'(core_period) &&
                     width + 64'(tolerance) < 64'(shift_high)) begin
          cut_shift_pulses++;
        end else if (kind == 1 && !near(width, shift_high)) begin
          report($sformatf(
                 "p%0d d%0d: shift pulse of %0d ps at %0t, expected %0d ps",
                 p,
                 d,
                 width,
                 $time,
                 shift_high
                 ));
        end else if (kind == 2 && !near(width, func_high[d])) begin
          report($sformatf(
                 "p%0d d%0d: capture pulse of %0d ps at %0t, expected %0d ps",
                 p,
                 d,
                 width,
                 $time,
                 func_high[d]
                 ));
        end else if (kind == 0 && !near(width, func_high[d]) && !near(width, shift_high)) begin
          report($sformatf(
                 "p%0d d%0d: pulse of %0d ps at %0t matches no source clock", p, d, width, $time));
        end
      end
    end
  end

endmodule
