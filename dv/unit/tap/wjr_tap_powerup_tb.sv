// ============================================================================
// wjr_tap_powerup_tb.sv : Four-state TAP power-up with TRST and TCK static
// ============================================================================

module wjr_tap_powerup_tb;

  timeunit 1ps; timeprecision 1ps;

  localparam int CORE_HALF_PS = 1042;
  localparam int TCK_HALF_PS = 10000;
  localparam int QUIET_CYCLES = 1000;

  // Value of the specification, typed here and not taken from the RTL
  localparam logic [31:0] SPEC_IDCODE = 32'h1574_A001;

  int          errors = 0;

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
  bit watch_request = 1'b0;

  // No access request, known or unknown, at the core port or arriving in the
  // core domain, once the core is out of reset
  always @(posedge core_clk) begin
    if (watch_request && (tap_req !== 1'b0 || u_dut.u_access.req_core !== 1'b0)) begin
      errors++;
      $display("[%0t] FAIL: o_tap_req is %b, request in the core domain %b", $realtime, tap_req,
               u_dut.u_access.req_core);
    end
  end

  task automatic check_quiet(input string phase);
    repeat (QUIET_CYCLES) begin
      @(posedge core_clk);
      #1;
      if (tap_reset !== 1'b1 || tdo !== 1'b0 || tdo_en !== 1'b0) begin
        errors++;
        $display("[%0t] FAIL: %s: o_tap_reset %b o_tdo %b o_tdo_en %b", $realtime, phase,
                 tap_reset, tdo, tdo_en);
        break;
      end
    end
  endtask

  task automatic tick(input bit t_ms, input bit t_di, output logic t_do);
    tms = t_ms;
    tdi = t_di;
    #(TCK_HALF_PS);
    t_do = tdo;
    tck  = 1'b1;
    #(TCK_HALF_PS);
    tck = 1'b0;
  endtask

  initial begin
    logic        out_bit;
    logic [31:0] idcode;

    #(1000);
    trst_n = 1'b0;
    tck    = 1'b0;
    tms    = 1'b1;
    tdi    = 1'b0;
    repeat (20) @(posedge core_clk);
    core_rst_n    = 1'b1;
    watch_request = 1'b1;
    repeat (3) @(posedge core_clk);
    check_quiet("TRST low, TCK static");

    // Released with TCK still static: the TAP stays in reset
    trst_n = 1'b1;
    check_quiet("TRST released, TCK static");

    // TCK starts, Test-Logic-Reset, then IDCODE in the first scan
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
      errors++;
      $display("[%0t] FAIL: first IDCODE scan %h", $realtime, idcode);
    end
    repeat (10) @(posedge core_clk);
    if (tap_reset !== 1'b0) begin
      errors++;
      $display("[%0t] FAIL: o_tap_reset %b after leaving Test-Logic-Reset", $realtime, tap_reset);
    end

    if (errors != 0) begin
      $display("FAIL tap_powerup errors=%0d", errors);
      $fatal(1);
    end
    $display("PASS tap_powerup");
    $finish;
  end

endmodule
