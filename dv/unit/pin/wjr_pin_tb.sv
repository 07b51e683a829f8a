// ============================================================================
// wjr_pin_tb.sv : Pin router unit testbench
// ============================================================================

module wjr_pin_tb;

  timeunit 1ps; timeprecision 1ps;

  import wjr_lbist_pkg::*;

  localparam int NP = NUM_PARTITIONS;
  localparam int NPINS = NUM_TESTER_PINS;
  localparam int SHIFT_HALF_PS = 5000;
  localparam int NUM_SESSIONS = 40;
  localparam int HISTORY = 1 << 16;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MAX_ERRORS = 20;

  // Values of the specification, typed here and not taken from the RTL
  localparam int SPEC_START_OFFSET = 8;
  localparam int SPEC_PIN_TO_RING = 2;
  localparam int SPEC_COMPACTOR_TO_PIN = 1;
  localparam int SPEC_MARKER_PIN = 0;

  int          errors = 0;
  int unsigned seed = 1;

  function automatic void fail(input string message);
    errors++;
    $display("[%0t] FAIL: %s", $realtime, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "FAIL pin: too many errors");
    end
  endfunction

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;

  always #(SHIFT_HALF_PS) clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL pin: cycle watchdog expired");
    end
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic       [NPINS-1:0]                                         si = '0;
  logic       [NPINS-1:0]                                         so;
  mode_e                                                          mode = MODE_FUNCTIONAL;
  logic       [   NP-1:0]                                         part_en = '0;
  chan_mode_e                                                     chan_mode = CHAN_2;
  logic       [   NP-1:0][wjr_lbist_regs_pkg::PIN_BASE_WIDTH-1:0] pin_base = '0;
  logic       [NPINS-1:0][  wjr_lbist_regs_pkg::DESKEW_WIDTH-1:0] deskew = '0;
  logic                                                           start_wait = 1'b0;
  logic                                                           go;
  logic                                                           start_ready;
  logic                                                           started;
  logic       [   NP-1:0]                                         stim_pop = '0;
  logic       [   NP-1:0][                      MAX_CHANNELS-1:0] stim_data;
  logic       [   NP-1:0]                                         stim_ok;
  logic       [   NP-1:0]                                         next_ok;
  logic       [   NP-1:0]                                         last;
  logic       [   NP-1:0]                                         resp_push = '0;
  logic       [   NP-1:0][                     COMPACT_WIDTH-1:0] resp_data = '0;
  logic       [   NP-1:0]                                         resp_ok;
  logic       [   NP-1:0][                        MAX_GROUPS-1:0] mask;
  logic                                                           stream_clear = 1'b0;
  logic                                                           clear_done;

  wjr_pin_router u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_tester_si        (si),
    .o_tester_so        (so),
    .i_mode             (mode),
    .i_part_en          (part_en),
    .i_chan_mode        (chan_mode),
    .i_pin_base         (pin_base),
    .i_deskew           (deskew),
    .i_start_wait       (start_wait),
    .o_tester_go        (go),
    .o_start_ready      (start_ready),
    .o_started          (started),
    .i_stim_pop         (stim_pop),
    .o_stim_data        (stim_data),
    .o_stim_ok          (stim_ok),
    .o_next_ok          (next_ok),
    .o_last             (last),
    .i_resp_push        (resp_push),
    .i_resp_data        (resp_data),
    .o_resp_ok          (resp_ok),
    .o_mask             (mask),
    .i_mask_pop         ('0),
    .i_stream_clear     (stream_clear),
    .o_stream_clear_done(clear_done)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================
  // Pin values by the edge that samples them, and the pushes of each cycle
  logic [NPINS-1:0]                    pin_hist             [HISTORY];
  logic [   NP-1:0]                    push_hist            [HISTORY];
  logic [   NP-1:0][COMPACT_WIDTH-1:0] data_hist            [HISTORY];

  int                                  channels;
  bit                                  tester;
  bit                                  marker_seen;
  int                                  marker_cycle;
  int                                  check_from;
  int                                  go_cycles;

  function automatic int chan_count(input chan_mode_e m);
    case (m)
      CHAN_2:  return 2;
      CHAN_4:  return 4;
      default: return 8;
    endcase
  endfunction

  // Owner of scan-out pin n, or -1
  function automatic int pin_owner(input int n);
    for (int p = 0; p < NP; p++) begin
      if (part_en[p] && n >= int'(pin_base[p]) && n < int'(pin_base[p]) + channels) begin
        return p;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Checks, once per cycle after the outputs have settled
  // ==========================================================================
  task automatic check_cycle(input int c);
    // Constant channel interface
    if (stim_ok !== '1 || resp_ok !== '1 || next_ok !== '1 || last !== '0 || mask !== '0) begin
      fail("channel interface constants wrong");
    end

    if (!rst_n || c < check_from) begin
      return;
    end

    // Scan-in: a bit sampled at edge e enters the ring at e + 2 + D, so it is
    // presented in cycle e + 1 + D
    for (int p = 0; p < NP; p++) begin
      if (!part_en[p]) continue;
      for (int ch = 0; ch < channels; ch++) begin
        int n;
        int e;
        n = int'(pin_base[p]) + ch;
        e = c - (SPEC_PIN_TO_RING - 1) - int'(deskew[n]);
        if (stim_data[p][ch] !== pin_hist[e%HISTORY][n]) begin
          fail($sformatf(
               "cycle %0d partition %0d channel %0d: %0b, pin %0d at edge %0d was %0b",
               c,
               p,
               ch,
               stim_data[p][ch],
               n,
               e,
               pin_hist[e%HISTORY][n]
               ));
        end
      end
    end

    // Scan-out: the outputs of a push in cycle x are on the pins in x + 1
    for (int n = 0; n < NPINS; n++) begin
      int   p;
      logic expected;
      p        = pin_owner(n);
      expected = 1'b0;
      if (tester && p >= 0 && push_hist[(c-SPEC_COMPACTOR_TO_PIN)%HISTORY][p]) begin
        expected = data_hist[(c-SPEC_COMPACTOR_TO_PIN)%HISTORY][p][n-int'(pin_base[p])];
      end
      if (so[n] !== expected) begin
        fail($sformatf("cycle %0d scan-out pin %0d is %0b, expected %0b", c, n, so[n], expected));
      end
    end

    // Start: go in the cycle marker + 7, so the session starts at marker + 8
    if (go !== (marker_seen && c >= marker_cycle + SPEC_START_OFFSET - 1)) begin
      fail($sformatf("cycle %0d go %0b, marker %0b in %0d", c, go, marker_seen, marker_cycle));
    end
    if (started !== (marker_seen && c > marker_cycle)) begin
      fail($sformatf("cycle %0d started %0b", c, started));
    end
    if (start_ready !== ready_expected) begin
      fail($sformatf("cycle %0d start ready %0b", c, start_ready));
    end
  endtask

  // ==========================================================================
  // Stimulus, driven mid-cycle
  // ==========================================================================
  bit pin0_allowed;
  bit push_enable;
  int push_percent;

  always @(negedge clk) begin
    int c;
    c = cyc;
    check_cycle(c);

    // Pins for the next edge
    si = NPINS'($urandom);
    if (!pin0_allowed) begin
      si[SPEC_MARKER_PIN] = 1'b0;
    end
    pin_hist[(c+1)%HISTORY] = si;

    // Pushes and pops of this cycle
    resp_data               = (NP * COMPACT_WIDTH)'({NP{$urandom}});
    for (int p = 0; p < NP; p++) begin
      resp_data[p] = COMPACT_WIDTH'($urandom);
    end
    resp_push = '0;
    stim_pop  = '0;
    if (push_enable && go) begin
      for (int p = 0; p < NP; p++) begin
        resp_push[p] = ($urandom_range(99, 0) < push_percent);
        stim_pop[p]  = 1'($urandom);
      end
    end
    push_hist[c%HISTORY] = resp_push;
    data_hist[c%HISTORY] = resp_data;

  end

  // Inputs of cycle c as the DUT samples them at the edge that ends it
  bit ready_expected = 1'b0;

  always @(posedge clk) begin
    int c;
    c         = cyc;
    if (!rst_n || stream_clear) begin
      marker_seen    = 1'b0;
      ready_expected = 1'b0;
    end else begin
      // Marker: pin 0 sampled at edge c high while the sequencer waits
      if (tester && start_wait && !marker_seen && pin_hist[c%HISTORY][SPEC_MARKER_PIN]) begin
        marker_seen  = 1'b1;
        marker_cycle = c;
      end
      ready_expected = tester && start_wait && !marker_seen;
      if (start_wait && go) begin
        go_cycles++;
      end
    end
  end

  // ==========================================================================
  // Sessions
  // ==========================================================================
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic new_config(input bit tester_mode);
    int slots;
    int order [$];
    chan_mode = chan_mode_e'($urandom_range(2, 0));
    channels  = chan_count(chan_mode);
    slots     = NPINS / channels;
    order.delete();
    for (int s = 0; s < slots; s++) begin
      order.push_back(s);
    end
    order.shuffle();
    part_en = '0;
    for (int p = 0; p < NP; p++) begin
      pin_base[p] = 4'($urandom);
      if (p < slots && $urandom_range(3, 0) != 0) begin
        part_en[p]  = 1'b1;
        pin_base[p] = 4'(order[p] * channels);
      end
    end
    for (int n = 0; n < NPINS; n++) begin
      deskew[n] = 3'($urandom);
    end
    mode   = tester_mode ? MODE_TESTER : MODE_LBIST;
    tester = tester_mode;
  endtask

  task automatic clear_step();
    @(negedge clk);
    start_wait   = 1'b0;
    push_enable  = 1'b0;
    stream_clear = 1'b1;
    wait_cycles(1);
    @(negedge clk);
    if (clear_done !== 1'b1) begin
      fail("clear not acknowledged one cycle after the request");
    end
    stream_clear = 1'b0;
    wait_cycles(1);
    @(negedge clk);
    if (go || started || start_ready || clear_done) begin
      fail("start state survives the clear step");
    end
  endtask

  // One session: configure, wait, marker, traffic, clear
  task automatic run_session(input int index);
    bit tester_mode;
    int early;
    tester_mode = (index % 5) != 4;
    @(negedge clk);
    pin0_allowed = 1'b0;
    new_config(tester_mode);
    check_from = cyc + 4;
    wait_cycles(6);

    // A pin-0 pulse before the wait is ignored
    @(negedge clk);
    pin0_allowed = 1'b1;
    wait_cycles(3);
    @(negedge clk);
    pin0_allowed = 1'b0;
    wait_cycles(12);

    // Wait for the marker. Some sessions hold pin 0 high already.
    early = 32'($urandom_range(3, 0) == 0);
    @(negedge clk);
    pin0_allowed = 1'(early);
    start_wait   = tester_mode;
    wait_cycles($urandom_range(30, 2));
    @(negedge clk);
    pin0_allowed = 1'b1;
    push_enable  = 1'b1;
    push_percent = $urandom_range(100, 20);
    if (tester_mode) begin
      // The sequencer leaves its wait in the cycle after the first one with go
      wait (go);
      @(negedge clk);
      @(negedge clk);
      start_wait = 1'b0;
    end
    wait_cycles($urandom_range(200, 50));
    if (index % 7 == 3) begin
      // Shift reset in mid-session, then a new wait in the first cycle after
      @(negedge clk);
      rst_n       = 1'b0;
      start_wait  = 1'b0;
      push_enable = 1'b0;
      wait_cycles(4);
      @(negedge clk);
      rst_n      = 1'b1;
      check_from = cyc + 2;
      start_wait = tester_mode;
      wait_cycles(20);
      if (tester_mode && !go) begin
        fail("no start after a reset in mid-session");
      end
    end
    clear_step();
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    pin0_allowed = 1'b0;
    push_enable  = 1'b0;
    channels     = 2;
    tester       = 1'b0;
    marker_seen  = 1'b0;
    check_from   = 1 << 30;
    go_cycles    = 0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      run_session(s);
    end
    if (go_cycles == 0) begin
      fail("no session started");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL pin seed=%0d errors=%0d", seed, errors);
    end
    $display("PASS pin seed=%0d sessions=%0d", seed, NUM_SESSIONS);
    $finish;
  end

endmodule
