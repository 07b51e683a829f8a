// ============================================================================
// wjr_lbist_cc_tb.sv : Central-compute build top-level testbench
// ============================================================================

`timescale 1ps / 1ps

module wjr_lbist_cc_tb;

  import wjr_lbist_pkg::NUM_DOMAINS;
  import wjr_lbist_pkg::MAX_CHAIN_LEN;
  import wjr_tb_pkg::*;
  import wjr_tb_predict_pkg::*;

  localparam int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS;
  localparam int unsigned NUM_CHAINS = wjr_lbist_pkg::NUM_CHAINS;

  // ==========================================================================
  // Clocks, resets and watchdog
  // ==========================================================================
  logic                   core_clk;
  logic [NUM_DOMAINS-1:0] func_clk;
  logic                   tester_clk;
  logic                   tck;
  logic                   core_rst_n = 1'b0;
  logic [NUM_DOMAINS-1:0] func_rst_n = '0;

  wjr_tb_clk_src u_clk (
    .o_core_clk  (core_clk),
    .o_func_clk  (func_clk),
    .o_tester_clk(tester_clk),
    .o_tck       (tck)
  );

  longint core_cycle = 0;
  longint watchdog_limit = 400000;

  always @(posedge core_clk) begin
    core_cycle++;
    if (core_cycle > watchdog_limit) begin
      $display("FAIL %s: cycle watchdog expired after %0d core cycles", test_name, watchdog_limit);
      $finish;
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                                       apb_psel;
  logic                                       apb_penable;
  logic                                       apb_pwrite;
  logic [              11:0]                  apb_paddr;
  logic [              31:0]                  apb_pwdata;
  logic [               3:0]                  apb_pstrb;
  logic [               2:0]                  apb_pprot;
  logic [              31:0]                  apb_prdata;
  logic                                       apb_pready;
  logic                                       apb_pslverr;
  logic                                       sm_req;
  logic                                       sm_gnt;
  logic                                       sm_done;
  logic                                       sm_pass;
  logic                                       irq;
  logic                                       s_tvalid;
  logic                                       s_tready;
  logic [              63:0]                  s_tdata;
  logic                                       s_tlast;
  logic                                       m_tvalid;
  logic                                       m_tready;
  logic [              63:0]                  m_tdata;
  logic                                       m_tlast;
  logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] part_clk;
  logic [NUM_PARTITIONS-1:0]                  scan_en;
  logic [NUM_PARTITIONS-1:0]                  test_mode;
  logic [NUM_PARTITIONS-1:0][ NUM_CHAINS-1:0] scan_in;
  logic [NUM_PARTITIONS-1:0][ NUM_CHAINS-1:0] scan_out;

  wjr_lbist_cc u_dut (
    .i_core_clk     (core_clk),
    .i_core_rst_n   (core_rst_n),
    .i_func_clk     (func_clk),
    .i_func_rst_n   (func_rst_n),
    .i_apb_psel     (apb_psel),
    .i_apb_penable  (apb_penable),
    .i_apb_pwrite   (apb_pwrite),
    .i_apb_paddr    (apb_paddr),
    .i_apb_pwdata   (apb_pwdata),
    .i_apb_pstrb    (apb_pstrb),
    .i_apb_pprot    (apb_pprot),
    .o_apb_prdata   (apb_prdata),
    .o_apb_pready   (apb_pready),
    .o_apb_pslverr  (apb_pslverr),
    .o_sm_req       (sm_req),
    .i_sm_gnt       (sm_gnt),
    .o_sm_done      (sm_done),
    .o_sm_pass      (sm_pass),
    .o_irq          (irq),
    .i_s_axis_tvalid(s_tvalid),
    .o_s_axis_tready(s_tready),
    .i_s_axis_tdata (s_tdata),
    .i_s_axis_tlast (s_tlast),
    .o_m_axis_tvalid(m_tvalid),
    .i_m_axis_tready(m_tready),
    .o_m_axis_tdata (m_tdata),
    .o_m_axis_tlast (m_tlast),
    .o_part_clk     (part_clk),
    .o_scan_en      (scan_en),
    .o_test_mode    (test_mode),
    .o_scan_in      (scan_in),
    .i_scan_out     (scan_out)
  );

  // ==========================================================================
  // Outside devices
  // ==========================================================================
  wjr_tb_apb_master u_apb (
    .i_clk    (core_clk),
    .o_psel   (apb_psel),
    .o_penable(apb_penable),
    .o_pwrite (apb_pwrite),
    .o_paddr  (apb_paddr),
    .o_pwdata (apb_pwdata),
    .o_pstrb  (apb_pstrb),
    .o_pprot  (apb_pprot),
    .i_prdata (apb_prdata),
    .i_pready (apb_pready),
    .i_pslverr(apb_pslverr)
  );

  wjr_tb_safety_mgr u_sm (
    .i_clk  (core_clk),
    .i_rst_n(core_rst_n),
    .i_req  (sm_req),
    .o_gnt  (sm_gnt),
    .i_done (sm_done),
    .i_pass (sm_pass)
  );

  wjr_tb_dma_src u_src (
    .i_clk   (core_clk),
    .i_rst_n (core_rst_n),
    .o_tvalid(s_tvalid),
    .i_tready(s_tready),
    .o_tdata (s_tdata),
    .o_tlast (s_tlast)
  );

  wjr_tb_dma_sink u_sink (
    .i_clk   (core_clk),
    .i_rst_n (core_rst_n),
    .i_tvalid(m_tvalid),
    .o_tready(m_tready),
    .i_tdata (m_tdata),
    .i_tlast (m_tlast)
  );

  logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] scan_out_unknown;
  logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] model_scan_out;
  logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] model_scan_out_unknown;

  wjr_tb_x_mon #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .NUM_CHAINS    (NUM_CHAINS)
  ) u_xmon (
    .i_part_clk        (part_clk),
    .i_scan_en         (scan_en),
    .i_test_mode       (test_mode),
    .i_scan_out_unknown(scan_out_unknown)
  );

  wjr_tb_clk_mon #(
    .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_mon (
    .i_part_clk (part_clk),
    .i_scan_en  (scan_en),
    .i_test_mode(test_mode)
  );

  wjr_tb_irq_mon u_irqmon (
    .i_clk    (core_clk),
    .i_rst_n  (core_rst_n),
    .i_psel   (apb_psel),
    .i_penable(apb_penable),
    .i_pwrite (apb_pwrite),
    .i_paddr  (apb_paddr),
    .i_prdata (apb_prdata),
    .i_pready (apb_pready),
    .i_irq    (irq)
  );

  // ==========================================================================
  // Partitions and their window records
  // ==========================================================================
  // The state of every partition is copied when scan enable falls (the load
  // just completed) and when it rises again (the capture just taken).
  wjr_tb_part_state part_state      [NUM_PARTITIONS];
  wjr_tb_stream_set x_plan = null;
  int unsigned      load_advances   [NUM_PARTITIONS];
  bit               edge_log = 1'b0;
  longint           edge_times      [NUM_PARTITIONS] [NUM_DOMAINS] [$];
  wjr_tb_part_state loaded          [NUM_PARTITIONS] [          $];
  wjr_tb_part_state captured        [NUM_PARTITIONS] [          $];

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    wjr_tb_partition #(
      .NUM_CHAINS(NUM_CHAINS)
    ) u_part (
      .i_part_clk        (part_clk[p]),
      .i_scan_en         (scan_en[p]),
      .i_test_mode       (test_mode[p]),
      .i_scan_in         (scan_in[p]),
      .o_scan_out        (model_scan_out[p]),
      .o_scan_out_unknown(model_scan_out_unknown[p])
    );

    bit window_open = 1'b0;

    initial part_state[p] = u_part.state;

    // The X sources of a window are set when it opens, before any pulse
    always @(negedge scan_en[p]) begin
      if (test_mode[p]) begin
        wjr_tb_part_state copy;
        copy = new(NUM_CHAINS);
        copy.copy_from(u_part.state);
        loaded[p].push_back(copy);
        window_open = 1'b1;
        if (x_plan != null && loaded[p].size() <= x_plan.patterns)
          x_plan.window_x(p, loaded[p].size() - 1, u_part.state);
      end
      load_advances[p] = 0;
    end

    always @(posedge part_clk[p][0]) begin
      if (test_mode[p] && scan_en[p]) load_advances[p]++;
    end

    always @(posedge test_mode[p]) load_advances[p] = 0;

    // Rising edges of every partition clock while a test logs them
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_edge
      always @(posedge part_clk[p][d]) begin
        if (edge_log) edge_times[p][d].push_back($time);
      end
    end

    always @(posedge scan_en[p]) begin
      if (window_open) begin
        wjr_tb_part_state copy;
        copy = new(NUM_CHAINS);
        copy.copy_from(u_part.state);
        captured[p].push_back(copy);
        note($sformatf("partition %0d window %0d done", p, captured[p].size() - 1));
      end
      window_open = 1'b0;
    end

    always @(negedge test_mode[p]) window_open = 1'b0;
  end

  // ==========================================================================
  // Fixture core on partition 0
  // ==========================================================================
  // With +FIXTURE the fixture core takes the clocks of partition 0 and drives
  // its scan-out instead of the partition model, with every unknown flag low,
  // because all its cells are known after a load. Without it the core gets no
  // clock edge, so its assertions cannot react to an abort of another test,
  // where scan enable falls on a shift edge in zero-delay simulation.
  localparam int unsigned FIXTURE_CHAINS_PER_DOMAIN = 128;
  localparam int unsigned FIXTURE_DOMAIN_CELLS[NUM_DOMAINS] = '{
      wjr_fixture_pkg::DOMAIN_CELLS[0],
      wjr_fixture_pkg::DOMAIN_CELLS[1],
      wjr_fixture_pkg::DOMAIN_CELLS[2],
      wjr_fixture_pkg::DOMAIN_CELLS[3]
  };
  localparam int unsigned FIXTURE_CELLS = FIXTURE_DOMAIN_CELLS[0] + FIXTURE_DOMAIN_CELLS[1] +
      FIXTURE_DOMAIN_CELLS[2] + FIXTURE_DOMAIN_CELLS[3];
  localparam int unsigned FIXTURE_STUCK_CHOICES = 16;

  bit                       fixture_on = 1'b0;
  logic                     fixture_rst_n = 1'b0;
  logic [  NUM_DOMAINS-1:0] fixture_clk;
  logic [   NUM_CHAINS-1:0] fixture_scan_out;
  logic [FIXTURE_CELLS-1:0] fixture_banks;
  logic [FIXTURE_CELLS-1:0] fixture_loaded             [$];
  logic [FIXTURE_CELLS-1:0] fixture_captured           [$];
  bit                       fixture_window_open = 1'b0;

  initial fixture_on = $test$plusargs("FIXTURE");

  assign fixture_clk = fixture_on ? part_clk[0] : '0;

  // The core has 128 chains per domain, so only builds of 512 chains can
  // carry it. A reduced build leaves partition 0 to its model.
  localparam bit FIXTURE_FITS = NUM_CHAINS == NUM_DOMAINS * FIXTURE_CHAINS_PER_DOMAIN;

  // Candidate cells for a stuck-at, spread over chains and cell positions
  function automatic int unsigned fixture_stuck_cell(int unsigned domain, int unsigned choice);
    return (choice * 41 + domain * 7) % FIXTURE_DOMAIN_CELLS[domain];
  endfunction

  int unsigned fixture_stuck_domain = 0;
  int unsigned fixture_stuck_index = 0;
  logic        fixture_stuck_level = 1'b0;
  bit          fixture_stuck_on = 1'b0;
  event        fixture_stuck_apply;

  if (FIXTURE_FITS) begin : g_fixture
    wjr_fixture_core u_fixture (
      .i_clk          (fixture_clk),
      .i_rst_n        (fixture_rst_n),
      .i_test_mode    (test_mode[0]),
      .i_scan_en      (scan_en[0]),
      .i_scan_in      (scan_in[0]),
      .o_scan_out     (fixture_scan_out),
      .i_req_valid    ('0),
      .i_req_id       ('0),
      .i_req_negate   ('0),
      .i_req_load     ('0),
      .i_req_tag      ('0),
      .i_req_a        ('0),
      .i_req_b        ('0),
      .o_req_ready    (),
      .o_res_valid    (),
      .o_res_id       (),
      .o_res_tag      (),
      .o_res_value    (),
      .o_res_saturated()
    );

    assign fixture_banks = {
      u_fixture.u_bank3.cells_r,
      u_fixture.u_bank2.cells_r,
      u_fixture.u_bank1.cells_r,
      u_fixture.u_bank0.cells_r
    };

    // Bank state at the end of every load and after every capture
    always @(negedge scan_en[0]) begin
      if (fixture_on && test_mode[0]) begin
        fixture_loaded.push_back(fixture_banks);
        fixture_window_open = 1'b1;
      end
    end

    always @(posedge scan_en[0]) begin
      if (fixture_on && fixture_window_open) fixture_captured.push_back(fixture_banks);
      fixture_window_open = 1'b0;
    end

    // The stuck cell is written 1 ps after the stuck-at is set and after
    // every edge of its bank. A force would make Verilator evaluate the
    // fixture core's logic on every core edge of every test, at about half
    // the run time.
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_stuck
      always @(fixture_stuck_apply or posedge fixture_clk[d]) begin
        if (fixture_stuck_on && fixture_stuck_domain == d) begin
          #1;
          case (d)
            0:       u_fixture.u_bank0.cells_r[fixture_stuck_index] <= fixture_stuck_level;
            1:       u_fixture.u_bank1.cells_r[fixture_stuck_index] <= fixture_stuck_level;
            2:       u_fixture.u_bank2.cells_r[fixture_stuck_index] <= fixture_stuck_level;
            default: u_fixture.u_bank3.cells_r[fixture_stuck_index] <= fixture_stuck_level;
          endcase
        end
      end
    end

  end else begin : g_no_fixture
    assign fixture_scan_out = '0;
    assign fixture_banks    = '0;

    initial begin
      if ($test$plusargs("FIXTURE"))
        $fatal(1, "the fixture core needs %0d chains", NUM_DOMAINS * FIXTURE_CHAINS_PER_DOMAIN);
    end
  end

  always_comb begin
    scan_out         = model_scan_out;
    scan_out_unknown = model_scan_out_unknown;
    if (fixture_on) begin
      scan_out[0]         = fixture_scan_out;
      scan_out_unknown[0] = '0;
    end
  end

  always @(negedge test_mode[0]) fixture_window_open = 1'b0;

  function automatic void fixture_clear_records();
    fixture_loaded.delete();
    fixture_captured.delete();
  endfunction

  // The design's assertions are off while a cell is stuck, because the shift
  // assertion of the bank reports the stuck cell and $assertoff in this
  // simulator ignores a scope.
  task automatic fixture_stuck_set(int unsigned domain, int unsigned choice, logic level);
    $assertoff(0);
    fixture_stuck_domain = domain;
    fixture_stuck_index  = fixture_stuck_cell(domain, choice);
    fixture_stuck_level  = level;
    fixture_stuck_on     = 1'b1;
    ->fixture_stuck_apply;
    #1;
  endtask

  task automatic fixture_stuck_clear();
    fixture_stuck_on = 1'b0;
    #1;
    $asserton(0);
  endtask

  // ==========================================================================
  // Snooped accesses
  // ==========================================================================
  // Monitors learn the configuration from the register and stream ports, so
  // they check every test without being set up by it.
  longint        abort_time = -1;
  longint        ingress_headers = 0;
  int            ingress_beat = 0;
  logic   [63:0] ingress_beat0;

  always @(posedge core_clk) begin
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr) begin
      u_xmon.register_write(apb_paddr, apb_pwdata);
      u_mon.register_write(apb_paddr, apb_pwdata);
      if (apb_paddr == REG_CMD && apb_pwdata[1]) abort_time = $time;
    end
    if (s_tvalid && s_tready) begin
      if (ingress_beat == 0) ingress_beat0 = s_tdata;
      if (ingress_beat == 1) begin
        u_xmon.pattern_header(ingress_beat0, s_tdata);
        ingress_headers++;
      end
      ingress_beat = s_tlast ? 0 : ingress_beat + 1;
    end
    if (!core_rst_n) ingress_beat = 0;
  end

  // Handshake trace for debugging
  always @(sm_req or sm_gnt or sm_done or sm_pass) begin
    if (verbose) note($sformatf("req %b gnt %b done %b pass %b", sm_req, sm_gnt, sm_done, sm_pass));
  end

  // ==========================================================================
  // Common test steps
  // ==========================================================================
  string       test_name = "wjr_lbist_cc_tb";
  int unsigned test_seed = 1;
  bit          verbose = 1'b0;
  int unsigned failures = 0;
  int unsigned checks = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= ERROR_PRINT_LIMIT) begin
        $display("ERROR %s: %s", test_name, what);
      end else if (failures == ERROR_PRINT_LIMIT + 1) begin
        $display("ERROR %s: more than %0d failed checks, later ones are counted but not printed",
                 test_name, ERROR_PRINT_LIMIT);
      end
    end
  endfunction

  // The clock monitor starts once reset has been applied for a few cycles,
  // because before that the design holds random state that the power-up
  // reset clears. The design assertions start from each module's own reset.
  task automatic apply_reset(int unsigned cycles);
    core_rst_n    = 1'b0;
    func_rst_n    = '0;
    fixture_rst_n = 1'b0;
    repeat (cycles) @(posedge core_clk);
    u_mon.enable = 1'b1;
    u_mon.clear_results();
    repeat (4) @(posedge core_clk);
    @(negedge core_clk);
    core_rst_n    = 1'b1;
    func_rst_n    = '1;
    fixture_rst_n = 1'b1;
  endtask

  // A register access without PREADY ends the test, because every later
  // step depends on it.
  task automatic read_reg(logic [11:0] address, output logic [31:0] data);
    u_apb.read(address, data);
    if (u_apb.hung) finish_test("");
  endtask

  task automatic write_reg(logic [11:0] address, logic [31:0] data);
    u_apb.write(address, data);
    if (u_apb.hung) finish_test("");
  endtask

  // Generator seed of one model in this run. Every +SEED gives every model
  // its own sequence, so stimulus, masks, valid and ready all change.
  function automatic logic [31:0] seed_of(logic [31:0] salt);
    logic [31:0] mixed = salt ^ (test_seed * 32'h9E37_79B9);
    mixed ^= mixed >> 15;
    mixed *= 32'h2C1B_3C6D;
    mixed ^= mixed >> 12;
    return (mixed == 0) ? 32'h1 : mixed;
  endfunction

  function automatic void note(string text);
    if (verbose) $display("INFO %s: cycle %0d: %s", test_name, core_cycle, text);
  endfunction

  // Polls STATUS until BUSY reads low
  task automatic wait_idle(int unsigned poll_cycles, output logic [31:0] status);
    forever begin
      read_reg(REG_STATUS, status);
      if (!status[0]) break;
      repeat (poll_cycles) @(posedge core_clk);
    end
  endtask

  function automatic void clear_records();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      loaded[p].delete();
      captured[p].delete();
    end
    u_mon.clear_results();
  endfunction

  // Models every functional clock at one period, phases spread
  task automatic set_func_clocks(int unsigned period);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      u_clk.set_func(d, period, 211 + 263 * d);
      u_mon.func_high[d] = (period + 1) / 2;
      u_mon.func_low[d]  = period / 2;
    end
  endtask

  // Shift clock at core / ratio, high and low phases of ratio/2 core cycles
  function automatic void set_shift_ratio(int unsigned ratio);
    int unsigned core_period = u_clk.core_high + u_clk.core_low;
    u_mon.shift_high = core_period * ratio / 2;
    u_mon.shift_low  = core_period * ratio / 2;
  endfunction

  function automatic int unsigned monitor_errors();
    return u_mon.errors + u_apb.errors + u_sm.errors + u_sink.protocol_errors + u_xmon.errors +
        u_irqmon.errors;
  endfunction

  `include "wjr_irq_probe.svh"

  task automatic finish_test(string measured);
    string verdict;
    repeat (20) @(posedge core_clk);
    irq_probe();
    // Printed past the limit of check, so that a failing run shows the counts
    checks++;
    if (monitor_errors() != 0) begin
      failures++;
      $display(
          "ERROR %s: models reported errors: clock %0d, APB %0d, SM %0d, AXIS %0d, X %0d, IRQ %0d",
          test_name, u_mon.errors, u_apb.errors, u_sm.errors, u_sink.protocol_errors,
          u_xmon.errors, u_irqmon.errors);
    end
    $display("INFO %s: X monitor: %s", test_name, u_xmon.summary());
    $display("INFO %s: interrupt monitor: %s", test_name, u_irqmon.summary());
    $display("INFO %s: clock monitor: %0d windows checked against the capture program", test_name,
             u_mon.windows_checked);
    verdict = (failures == 0) ? "PASS" : "FAIL";
    $display("%s %s: %0d checks, %0d failed, %0d core cycles%s", verdict, test_name, checks,
             failures, core_cycle, measured);
    $finish;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  bit test_claimed = 1'b0;

  `include "wjr_test_dispatch.svh"

  `include "wjr_tests_stream.svh"
  `include "wjr_tests_lbist.svh"
  `include "wjr_tests_regs.svh"
  `include "wjr_tests_compare.svh"

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "stream_single";
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = 1;
    if ($value$plusargs("WATCHDOG=%d", watchdog_limit)) begin
    end
    verbose   = $test$plusargs("VERBOSE");
    test_name = name;
    #2;
    if (!test_claimed) begin
      $display("FAIL %s: unknown test", name);
      $finish;
    end
  end

endmodule
