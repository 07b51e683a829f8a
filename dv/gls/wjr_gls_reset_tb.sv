// ============================================================================
// wjr_gls_reset_tb.sv : Gate-level reset release from unknown state
// ============================================================================

`timescale 1ps / 1ps

module wjr_gls_reset_tb;

  localparam int unsigned NUM_PARTITIONS = 8;
  localparam int unsigned NUM_DOMAINS = 4;
  localparam int unsigned NUM_CHAINS = 512;
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;
  localparam int unsigned AXIS_WIDTH = 64;
  localparam int unsigned NUM_TESTER_PINS = 16;

  localparam int unsigned CORE_HALF = 1042;
  localparam int unsigned FUNC_HALF = 1042;
  localparam int unsigned TESTER_HALF = 5000;
  localparam int unsigned TCK_HALF = 10000;

  localparam int unsigned PIN_HIGH_CYCLES = 8;
  localparam int unsigned RESET_CYCLES = 64;
  localparam int unsigned READY_TIMEOUT = 200;
  localparam int unsigned CHECK_CYCLES = 400;
  localparam int unsigned RESET_LOW_EDGE = 4;
  localparam int unsigned RELEASE_MAX = 16;

  localparam logic [APB_ADDR_WIDTH-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] ADDR_CTRL = 12'h008;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic                   core_clk = 1'b0;
  logic [NUM_DOMAINS-1:0] func_clk = '0;
  logic                   tester_clk = 1'b0;
  logic                   tck = 1'b0;
  logic                   core_rst_n;
  logic [NUM_DOMAINS-1:0] func_rst_n = '0;
  logic                   trst_n = 1'b0;

  always #(CORE_HALF) core_clk = ~core_clk;
  always #(TESTER_HALF) tester_clk = ~tester_clk;
  always #(TCK_HALF) tck = ~tck;

  // Functional clocks start at staggered phases
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_func_clk
    initial begin
      #(150 * (d + 1));
      forever #(FUNC_HALF) func_clk[d] = ~func_clk[d];
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                                  apb_psel = 1'b0;
  logic                                  apb_penable = 1'b0;
  logic                                  apb_pwrite = 1'b0;
  logic [            APB_ADDR_WIDTH-1:0] apb_paddr = '0;
  logic [            APB_DATA_WIDTH-1:0] apb_prdata;
  logic                                  apb_pready;
  logic                                  apb_pslverr;
  logic                                  sm_req;
  logic                                  sm_done;
  logic                                  sm_pass;
  logic                                  irq;
  logic [NUM_PARTITIONS*NUM_DOMAINS-1:0] part_clk;
  logic [            NUM_PARTITIONS-1:0] scan_en;
  logic [            NUM_PARTITIONS-1:0] test_mode;
  logic [ NUM_PARTITIONS*NUM_CHAINS-1:0] scan_in;

`ifdef WJR_GLS_CAM
  logic                       tdo;
  logic                       tdo_en;
  logic [NUM_TESTER_PINS-1:0] tester_so;

  wjr_lbist_cam u_dut (
    .i_core_clk   (core_clk),
    .i_core_rst_n (core_rst_n),
    .i_func_clk   (func_clk),
    .i_func_rst_n (func_rst_n),
    .i_apb_psel   (apb_psel),
    .i_apb_penable(apb_penable),
    .i_apb_pwrite (apb_pwrite),
    .i_apb_paddr  (apb_paddr),
    .i_apb_pwdata ('0),
    .i_apb_pstrb  ('0),
    .i_apb_pprot  ('0),
    .o_apb_prdata (apb_prdata),
    .o_apb_pready (apb_pready),
    .o_apb_pslverr(apb_pslverr),
    .o_sm_req     (sm_req),
    .i_sm_gnt     (1'b0),
    .o_sm_done    (sm_done),
    .o_sm_pass    (sm_pass),
    .o_irq        (irq),
    .i_tck        (tck),
    .i_trst_n     (trst_n),
    .i_tms        (1'b1),
    .i_tdi        (1'b0),
    .o_tdo        (tdo),
    .o_tdo_en     (tdo_en),
    .i_tester_clk (tester_clk),
    .i_tester_si  ('0),
    .o_tester_so  (tester_so),
    .o_part_clk   (part_clk),
    .o_scan_en    (scan_en),
    .o_test_mode  (test_mode),
    .o_scan_in    (scan_in),
    .i_scan_out   ('0)
  );
`else
  logic                  s_axis_tready;
  logic                  m_axis_tvalid;
  logic [AXIS_WIDTH-1:0] m_axis_tdata;
  logic                  m_axis_tlast;

  wjr_lbist_cc u_dut (
    .i_core_clk     (core_clk),
    .i_core_rst_n   (core_rst_n),
    .i_func_clk     (func_clk),
    .i_func_rst_n   (func_rst_n),
    .i_apb_psel     (apb_psel),
    .i_apb_penable  (apb_penable),
    .i_apb_pwrite   (apb_pwrite),
    .i_apb_paddr    (apb_paddr),
    .i_apb_pwdata   ('0),
    .i_apb_pstrb    ('0),
    .i_apb_pprot    ('0),
    .o_apb_prdata   (apb_prdata),
    .o_apb_pready   (apb_pready),
    .o_apb_pslverr  (apb_pslverr),
    .o_sm_req       (sm_req),
    .i_sm_gnt       (1'b0),
    .o_sm_done      (sm_done),
    .o_sm_pass      (sm_pass),
    .o_irq          (irq),
    .i_s_axis_tvalid(1'b0),
    .o_s_axis_tready(s_axis_tready),
    .i_s_axis_tdata ('0),
    .i_s_axis_tlast (1'b0),
    .o_m_axis_tvalid(m_axis_tvalid),
    .i_m_axis_tready(1'b1),
    .o_m_axis_tdata (m_axis_tdata),
    .o_m_axis_tlast (m_axis_tlast),
    .o_part_clk     (part_clk),
    .o_scan_en      (scan_en),
    .o_test_mode    (test_mode),
    .o_scan_in      (scan_in),
    .i_scan_out     ('0)
  );
`endif

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned errors = 0;
  int unsigned checks = 0;
  string       unknown_names;
  string       checked_names;
  string       reported_names = "";
  string       hold_names;
  string       reported_hold_names = "";
  bit          in_hold = 1'b0;

  // Control outputs of the build. The list of unknown ones is printed each
  // time it changes. Within RELEASE_MAX cycles of the pin release the
  // internal reset may still run, so only the outputs that the core reset
  // holds low must be known there. Other unknown outputs are listed as INFO.
  task automatic check_controls(input string when);
    unknown_names = "";
    hold_names    = "";
    checked_names = "";
    check_bits("o_sm_req", sm_req, 1'b1);
    check_bits("o_sm_done", sm_done, 1'b0);
    check_bits("o_sm_pass", sm_pass, 1'b0);
    check_bits("o_irq", irq, 1'b0);
    check_bits("o_apb_pready", apb_pready, 1'b1);
    check_bits("o_apb_pslverr", apb_pslverr, 1'b1);
    check_bits("o_part_clk", part_clk, 1'b0);
    check_bits("o_scan_en", scan_en, 1'b0);
    check_bits("o_test_mode", test_mode, 1'b0);
`ifdef WJR_GLS_CAM
    check_bits("o_tdo_en", tdo_en, 1'b0);
    check_valid_bits("o_tdo", tdo, "o_tdo_en", tdo_en);
`else
    check_bits("o_s_axis_tready", s_axis_tready, 1'b1);
    check_bits("o_m_axis_tvalid", m_axis_tvalid, 1'b1);
    check_valid_bits("o_m_axis_tlast", m_axis_tlast, "o_m_axis_tvalid", m_axis_tvalid);
`endif
    checks++;
    if (unknown_names != "") begin
      errors++;
    end
    if (unknown_names != reported_names) begin
      if (unknown_names == "") begin
        $display("INFO %0t: every checked output known %s", $time, when);
      end else begin
        $display("ERROR %0t: unknown outputs %s:%s", $time, when, unknown_names);
      end
      reported_names = unknown_names;
    end
    if (hold_names != reported_hold_names) begin
      if (hold_names != "") begin
        $display("INFO %0t: unknown while the internal reset may run %s:%s", $time, when,
                 hold_names);
      end else begin
        $display("INFO %0t: known again %s:%s", $time, when, reported_hold_names);
      end
      reported_hold_names = hold_names;
    end
  endtask

  task automatic check_bits(input string name, input logic [NUM_PARTITIONS*NUM_DOMAINS-1:0] value,
                            input bit held);
    checked_names = {checked_names, " ", name};
    if ($isunknown(value)) begin
      if (in_hold && !held) begin
        hold_names = {hold_names, " ", name};
      end else begin
        unknown_names = {unknown_names, " ", name};
      end
    end
  endtask

  // Payload signals count only while their qualifier is high, as the
  // protocol defines them
  task automatic check_valid_bits(input string name, input logic value, input string qualifier,
                                  input logic valid);
    checked_names = {checked_names, " ", name, "(", qualifier, ")"};
    if ($isunknown(valid) || (valid && $isunknown(value))) begin
      if (in_hold) begin
        hold_names = {hold_names, " ", name};
      end else begin
        unknown_names = {unknown_names, " ", name};
      end
    end
  endtask

  // Outputs that the core reset holds low, from edge RESET_LOW_EDGE of the
  // pin reset on
  int unsigned reset_checks = 0;
`ifdef WJR_GLS_CAM
  string reset_low_names = "o_apb_pready o_sm_req";
`else
  string reset_low_names = "o_apb_pready o_sm_req o_s_axis_tready o_m_axis_tvalid";
`endif

  task automatic check_reset_low();
    string high_names;
    high_names = "";
    if (apb_pready !== 1'b0) high_names = {high_names, " o_apb_pready"};
    if (sm_req !== 1'b0) high_names = {high_names, " o_sm_req"};
`ifndef WJR_GLS_CAM
    if (s_axis_tready !== 1'b0) high_names = {high_names, " o_s_axis_tready"};
    if (m_axis_tvalid !== 1'b0) high_names = {high_names, " o_m_axis_tvalid"};
`endif
    reset_checks++;
    if (high_names != "") begin
      errors++;
      $display("ERROR %0t: not low in the pin reset:%s", $time, high_names);
    end
  endtask

  // APB read in the first cycle the port accepts one
  task automatic apb_read(input logic [APB_ADDR_WIDTH-1:0] addr, input string name);
    int unsigned waited = 0;
    @(negedge core_clk);
    apb_psel  = 1'b1;
    apb_paddr = addr;
    @(negedge core_clk);
    apb_penable = 1'b1;
    while (apb_pready !== 1'b1 && waited < READY_TIMEOUT) begin
      check_controls($sformatf("while reading %s", name));
      @(negedge core_clk);
      waited++;
    end
    if (apb_pready !== 1'b1) begin
      errors++;
      $display("ERROR %0t: no o_apb_pready for the read of %s", $time, name);
    end else if ($isunknown(apb_prdata) || $isunknown(apb_pslverr)) begin
      errors++;
      $display("ERROR %0t: read of %s returned unknown data %h (PSLVERR %b)", $time, name,
               apb_prdata, apb_pslverr);
    end else begin
      $display("read %s = %h after %0d wait cycles", name, apb_prdata, waited);
    end
    @(negedge core_clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Two starts, each from unknown register values. With +pin_low the core
  // reset pin is low from time zero. Otherwise it is sampled high a few times
  // before it is asserted, which gives the divider a known phase from the
  // first edge of the reset.
  string start_name;

  initial begin
    if ($test$plusargs("pin_low")) begin
      start_name = "pin low from time zero";
      core_rst_n = 1'b0;
    end else begin
      start_name = "pin high first";
      core_rst_n = 1'b1;
      repeat (PIN_HIGH_CYCLES) @(negedge core_clk);
      core_rst_n = 1'b0;
    end
    $display("start: %s", start_name);
    repeat (RESET_LOW_EDGE + 1) @(negedge core_clk);
    for (int cycle = RESET_LOW_EDGE + 1; cycle < RESET_CYCLES; cycle++) begin
      check_reset_low();
      @(negedge core_clk);
    end
    check_reset_low();
    core_rst_n = 1'b1;
    func_rst_n = '1;
    trst_n     = 1'b1;
    in_hold    = 1'b1;
    $display("%0t: resets released", $time);

    fork
      begin
        repeat (RELEASE_MAX + 1) @(negedge core_clk);
        in_hold = 1'b0;
      end
    join_none

    apb_read(ADDR_STATUS, "STATUS");
    apb_read(ADDR_CTRL, "CTRL");

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge core_clk);
      check_controls($sformatf("in check cycle %0d", cycle));
    end

    $display("checked outputs:%s", checked_names);
    $display("checked low in the pin reset: %s over %0d core cycles", reset_low_names,
             reset_checks);
    if (checks == 0 || reset_checks == 0) begin
      $display("FAIL gls-reset: no check ran");
    end else if (errors == 0) begin
      $display("PASS gls-reset: every control output known over %0d core cycles, %s", CHECK_CYCLES,
               start_name);
    end else begin
      $display("FAIL gls-reset: %0d failed checks, %s", errors, start_name);
    end
    $finish;
  end

endmodule
