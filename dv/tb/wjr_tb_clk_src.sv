// ============================================================================
// wjr_tb_clk_src.sv : Core, functional, tester and TAP clock source
// ============================================================================

`timescale 1ps / 1ps

module wjr_tb_clk_src
  import wjr_lbist_pkg::NUM_DOMAINS;
(
  output logic                   o_core_clk,
  output logic [NUM_DOMAINS-1:0] o_func_clk,
  output logic                   o_tester_clk,
  output logic                   o_tck
);

  // ==========================================================================
  // Settings in picoseconds
  // ==========================================================================
  // 480 MHz is 2083.3 ps, rounded to 1042 + 1041
  int unsigned core_high = 1042;
  int unsigned core_low = 1041;
  int unsigned tester_half = 5000;
  int unsigned tck_half = 10000;

  int unsigned func_high          [NUM_DOMAINS];
  int unsigned func_low           [NUM_DOMAINS];
  int unsigned func_phase         [NUM_DOMAINS];
  bit          func_run           [NUM_DOMAINS];
  bit          func_hold_high     [NUM_DOMAINS];
  bit          tester_run = 1'b1;

  // Last edges of every functional clock
  longint      func_last_rise     [NUM_DOMAINS];
  longint      func_last_fall     [NUM_DOMAINS];

  initial begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      func_high[d]  = 1042;
      func_low[d]   = 1041;
      func_phase[d] = 211 + 263 * d;
      func_run[d]   = 1'b1;
      func_hold_high[d] = 1'b0;
      func_last_rise[d] = -1;
      func_last_fall[d] = -1;
    end
  end

  // Period and phase of one functional clock, applied from its next start
  function automatic void set_func(int unsigned domain, int unsigned period, int unsigned phase);
    func_high[domain]  = (period + 1) / 2;
    func_low[domain]   = period / 2;
    func_phase[domain] = phase;
  endfunction

  // A clock stopped high holds the high phase that it is in, or the next
  // one. A clock stopped low completes its cycle and stays low.
  function automatic void stop_func(int unsigned domain, bit high);
    if (high) func_hold_high[domain] = 1'b1;
    else func_run[domain] = 1'b0;
  endfunction

  function automatic void start_func(int unsigned domain);
    func_hold_high[domain] = 1'b0;
    func_run[domain]       = 1'b1;
  endfunction

  // ==========================================================================
  // Generators
  // ==========================================================================
  initial begin
    o_core_clk = 1'b0;
    forever begin
      #(core_low);
      o_core_clk = 1'b1;
      #(core_high);
      o_core_clk = 1'b0;
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_func
    initial begin
      o_func_clk[d] = 1'b0;
      #1;
      #(func_phase[d]);
      forever begin
        if (func_run[d]) begin
          o_func_clk[d]     = 1'b1;
          func_last_rise[d] = $time;
          #(func_high[d]);
          if (func_hold_high[d]) wait (!func_hold_high[d]);
          o_func_clk[d]     = 1'b0;
          func_last_fall[d] = $time;
          #(func_low[d]);
        end else begin
          #(func_low[d]);
        end
      end
    end
  end

  initial begin
    o_tester_clk = 1'b0;
    #3;
    forever begin
      if (tester_run) o_tester_clk = ~o_tester_clk;
      #(tester_half);
    end
  end

  initial begin
    o_tck = 1'b0;
    #7;
    forever begin
      #(tck_half);
      o_tck = ~o_tck;
    end
  end

endmodule
