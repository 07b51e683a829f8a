// ============================================================================
// wjr_tap_powerup_tb.sv : Four-state TAP power-up with TRST and TCK static
// ============================================================================

module wjr_tap_powerup_tb;

  timeunit 1ps; timeprecision 1ps;

  localparam int CORE_HALF_PS = 1042;
  localparam int TCK_HALF_PS = 10000;
  localparam int CORE_RESET_CYCLES = 20;
  localparam int QUIET_CYCLES = 3000;
  localparam int ERROR_PRINT_LIMIT = 100;

  // Value of the specification, typed here and not taken from the RTL
  localparam logic [31:0] SPEC_IDCODE = 32'h1574_A001;

  int          errors = 0;
  bit          trst_first;
  int          seed = 1;

  // ==========================================================================
  // Clocks and pins
  // ==========================================================================
  // TRST, TCK, TMS and TDI stay unknown until 1 ns after power-up
  logic        core_clk = 1'b0;
  logic        core_rst_n = 1'b0;
  logic        tck;
  logic        trst_n;
  logic        tms;
  logic        tdi;
  logic        tdo;
  logic        tdo_en;
  logic        tap_reset;
  logic        tap_req;
  logic        tap_write;
  logic [11:0] tap_addr;
  logic [31:0] tap_wdata;

  always #(CORE_HALF_PS) core_clk = ~core_clk;

  wjr_tap u_dut (
    .i_tck        (tck),
    .i_trst_n     (trst_n),
    .i_tms        (tms),
    .i_tdi        (tdi),
    .o_tdo        (tdo),
    .o_tdo_en     (tdo_en),
    .i_core_clk   (core_clk),
    .i_core_rst_n (core_rst_n),
    .o_tap_reset  (tap_reset),
    .o_tap_req    (tap_req),
    .o_tap_write  (tap_write),
    .o_tap_addr   (tap_addr),
    .o_tap_wdata  (tap_wdata),
    .i_tap_ack    (1'b0),
    .i_tap_rdata  (32'h0),
    .i_tap_err    (1'b0),
    .i_busy       (1'b0),
    .i_start_ready(1'b0),
    .i_started    (1'b0)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  // The access fields (o_tap_write, o_tap_addr, o_tap_wdata) have no reset
  // and are read only with o_tap_req, so they are not checked for X here.
  bit   watch_request = 1'b0;
  bit   watch_static = 1'b0;
  logic core_rst_seen = 1'b0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("[%0t] FAIL: %s", $realtime, message);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("[%0t] FAIL: more than %0d errors, later ones are counted but not printed",
               $realtime, ERROR_PRINT_LIMIT);
    end
  endfunction

  always @(posedge core_clk) begin
    if (!core_rst_n) core_rst_seen <= 1'b1;
  end

  // No access request, known or unknown, at the core port or arriving in the
  // core domain, once the core has seen its reset
  always @(posedge core_clk) begin
    if (watch_request && core_rst_seen &&
        (tap_req !== 1'b0 || u_dut.u_access.req_core !== 1'b0)) begin
      fail($sformatf(
           "o_tap_req is %b, request in the core domain %b", tap_req, u_dut.u_access.req_core));
    end
  end

  // TDO must not move while TCK is static, so every change is an error and
  // not only the values seen at the core edges.
  always @(tdo or tdo_en) begin
    if (watch_static) begin
      fail($sformatf("o_tdo %b o_tdo_en %b changed with TCK static", tdo, tdo_en));
    end
  end

  task automatic check_quiet(input string phase, input int cycles);
    repeat (cycles) begin
      @(posedge core_clk);
      #1;
      if (tap_reset !== 1'b1 || tdo !== 1'b0 || tdo_en !== 1'b0) begin
        fail($sformatf("%s: o_tap_reset %b o_tdo %b o_tdo_en %b", phase, tap_reset, tdo, tdo_en));
        break;
      end
    end
  endtask

  // ==========================================================================
  // TMS and TDI wander while TCK is static
  // ==========================================================================
  bit wander = 1'b0;

  initial begin
    int unsigned gap;
    wait (wander);
    while (wander) begin
      gap = 3000 + $unsigned($random(seed)) % 87000;
      #(gap);
      if (wander) begin
        tms = 1'($random(seed));
        tdi = 1'($random(seed));
      end
    end
  end

  // ==========================================================================
  // TCK
  // ==========================================================================
  task automatic tick(input bit t_ms, input bit t_di, output logic t_do);
    tms = t_ms;
    tdi = t_di;
    #(TCK_HALF_PS);
    t_do = tdo;
    tck  = 1'b1;
    #(TCK_HALF_PS);
    tck = 1'b0;
  endtask

  task automatic read_idcode();
    logic        out_bit;
    logic [31:0] idcode;

    // Test-Logic-Reset, then IDCODE in the first scan
    for (int i = 0; i < 6; i++) begin
      tick(1'b1, 1'b0, out_bit);
    end
    tick(1'b0, 1'b0, out_bit);
    tick(1'b1, 1'b0, out_bit);
    tick(1'b0, 1'b0, out_bit);
    tick(1'b0, 1'b0, out_bit);
    for (int i = 0; i < 32; i++) begin
      tick(i == 31, 1'b0, out_bit);
      idcode[i] = out_bit;
    end
    tick(1'b1, 1'b0, out_bit);
    tick(1'b0, 1'b0, out_bit);
    if (idcode !== SPEC_IDCODE) begin
      fail($sformatf("first IDCODE scan %h", idcode));
    end
    repeat (10) @(posedge core_clk);
    if (tap_reset !== 1'b0) begin
      fail($sformatf("o_tap_reset %b after leaving Test-Logic-Reset", tap_reset));
    end
  endtask

  // ==========================================================================
  // Power-up
  // ==========================================================================
  // With +TRST_FIRST, TRST is released while the core is still in reset, as
  // in the camera test cam_trst_powerup on odd seeds. Otherwise the core
  // leaves reset first and TRST is released afterwards.
  initial begin
    trst_first = $test$plusargs("TRST_FIRST");
    void'($value$plusargs("SEED=%d", seed));

    #(1000);
    trst_n = 1'b0;
    tck    = 1'b0;
    tms    = 1'b1;
    tdi    = 1'b0;
    wander = 1'b1;
    repeat (3) @(posedge core_clk);
    watch_request = 1'b1;
    #1;
    if (tdo !== 1'b0 || tdo_en !== 1'b0) begin
      fail($sformatf("TRST low: o_tdo %b o_tdo_en %b", tdo, tdo_en));
    end
    watch_static = 1'b1;

    if (trst_first) begin
      check_quiet("TRST low, core in reset", CORE_RESET_CYCLES - 3);
      trst_n = 1'b1;
      check_quiet("TRST released, core in reset", 4);
      @(negedge core_clk);
      core_rst_n = 1'b1;
      check_quiet("TRST released first, TCK static", QUIET_CYCLES);
    end else begin
      check_quiet("TRST low, core in reset", CORE_RESET_CYCLES - 3);
      @(negedge core_clk);
      core_rst_n = 1'b1;
      check_quiet("TRST low, TCK static", QUIET_CYCLES);
      trst_n = 1'b1;
      check_quiet("TRST released, TCK static", QUIET_CYCLES);
    end

    watch_static = 1'b0;
    wander       = 1'b0;
    read_idcode();

    if (errors != 0) begin
      $display("FAIL tap_powerup errors=%0d", errors);
      $fatal(1);
    end
    if (trst_first) $display("PASS tap_powerup: TRST released before the core reset");
    else $display("PASS tap_powerup: TRST released after the core reset");
    $finish;
  end

endmodule
