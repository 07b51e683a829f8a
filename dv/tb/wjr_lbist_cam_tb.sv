// ============================================================================
// wjr_lbist_cam_tb.sv : Camera build top-level testbench
// ============================================================================

`timescale 1ps / 1ps

module wjr_lbist_cam_tb;

  import wjr_lbist_pkg::NUM_DOMAINS;
  import wjr_lbist_pkg::MAX_CHAIN_LEN;
  import wjr_tb_pkg::*;
  import wjr_tb_predict_pkg::*;

  localparam int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS;
  localparam int unsigned NUM_CHAINS = wjr_lbist_pkg::NUM_CHAINS;
  localparam int unsigned NUM_PINS = 16;
  localparam int unsigned TAP_SCAN = 512;

  // Registers of the camera build and the read windows
  localparam logic [11:0] REG_SNAP_SELECT = 12'h060;
  localparam logic [11:0] REG_SNAP_STATUS = 12'h064;
  localparam logic [11:0] REG_FAIL_SELECT = 12'h068;
  localparam logic [11:0] REG_PIN_MAP = 12'h070;
  localparam logic [11:0] REG_DESKEW = 12'h0C0;
  localparam logic [11:0] REG_SNAP_DATA = 12'h400;
  localparam logic [11:0] REG_FAIL_DATA = 12'h500;

  // ==========================================================================
  // Clocks, resets and watchdog
  // ==========================================================================
  logic                   core_clk;
  logic [NUM_DOMAINS-1:0] func_clk;
  logic                   tester_clk;
  logic                   unused_tck;
  logic                   core_rst_n = 1'b0;
  logic [NUM_DOMAINS-1:0] func_rst_n = '0;

  wjr_tb_clk_src u_clk (
    .o_core_clk  (core_clk),
    .o_func_clk  (func_clk),
    .o_tester_clk(tester_clk),
    .o_tck       (unused_tck)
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
  logic                                       tck;
  logic                                       trst_n;
  logic                                       tms;
  logic                                       tdi;
  logic                                       tdo;
  logic                                       tdo_en;
  logic [      NUM_PINS-1:0]                  tester_si;
  logic [      NUM_PINS-1:0]                  tester_so;
  logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] part_clk;
  logic [NUM_PARTITIONS-1:0]                  scan_en;
  logic [NUM_PARTITIONS-1:0]                  test_mode;
  logic [NUM_PARTITIONS-1:0][ NUM_CHAINS-1:0] scan_in;
  logic [NUM_PARTITIONS-1:0][ NUM_CHAINS-1:0] scan_out;
  logic [NUM_PARTITIONS-1:0][ NUM_CHAINS-1:0] scan_out_unknown;

  wjr_lbist_cam u_dut (
    .i_core_clk   (core_clk),
    .i_core_rst_n (core_rst_n),
    .i_func_clk   (func_clk),
    .i_func_rst_n (func_rst_n),
    .i_apb_psel   (apb_psel),
    .i_apb_penable(apb_penable),
    .i_apb_pwrite (apb_pwrite),
    .i_apb_paddr  (apb_paddr),
    .i_apb_pwdata (apb_pwdata),
    .i_apb_pstrb  (apb_pstrb),
    .i_apb_pprot  (apb_pprot),
    .o_apb_prdata (apb_prdata),
    .o_apb_pready (apb_pready),
    .o_apb_pslverr(apb_pslverr),
    .o_sm_req     (sm_req),
    .i_sm_gnt     (sm_gnt),
    .o_sm_done    (sm_done),
    .o_sm_pass    (sm_pass),
    .o_irq        (irq),
    .i_tck        (tck),
    .i_trst_n     (trst_n),
    .i_tms        (tms),
    .i_tdi        (tdi),
    .o_tdo        (tdo),
    .o_tdo_en     (tdo_en),
    .i_tester_clk (tester_clk),
    .i_tester_si  (tester_si),
    .o_tester_so  (tester_so),
    .o_part_clk   (part_clk),
    .o_scan_en    (scan_en),
    .o_test_mode  (test_mode),
    .o_scan_in    (scan_in),
    .i_scan_out   (scan_out)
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

  wjr_tb_tap_host #(
    .MAX_SCAN(TAP_SCAN)
  ) u_tap (
    .o_tck   (tck),
    .o_trst_n(trst_n),
    .o_tms   (tms),
    .o_tdi   (tdi),
    .i_tdo   (tdo),
    .i_tdo_en(tdo_en)
  );

  wjr_tb_tester #(
    .NUM_PINS(NUM_PINS)
  ) u_tester (
    .i_tester_clk(tester_clk),
    .o_si        (tester_si),
    .i_so        (tester_so)
  );

  wjr_tb_clk_mon #(
    .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_mon (
    .i_part_clk (part_clk),
    .i_scan_en  (scan_en),
    .i_test_mode(test_mode)
  );

  wjr_tb_x_mon #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .NUM_CHAINS    (NUM_CHAINS)
  ) u_xmon (
    .i_part_clk        (part_clk),
    .i_scan_en         (scan_en),
    .i_test_mode       (test_mode),
    .i_scan_out_unknown(scan_out_unknown)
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
  wjr_tb_part_state part_state[NUM_PARTITIONS];
  wjr_tb_part_state loaded    [NUM_PARTITIONS] [$];
  wjr_tb_part_state captured  [NUM_PARTITIONS] [$];

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    wjr_tb_partition #(
      .NUM_CHAINS(NUM_CHAINS)
    ) u_part (
      .i_part_clk        (part_clk[p]),
      .i_scan_en         (scan_en[p]),
      .i_test_mode       (test_mode[p]),
      .i_scan_in         (scan_in[p]),
      .o_scan_out        (scan_out[p]),
      .o_scan_out_unknown(scan_out_unknown[p])
    );

    bit window_open = 1'b0;

    initial part_state[p] = u_part.state;

    always @(negedge scan_en[p]) begin
      if (test_mode[p]) begin
        wjr_tb_part_state copy;
        copy = new(NUM_CHAINS);
        copy.copy_from(u_part.state);
        loaded[p].push_back(copy);
        window_open = 1'b1;
        note($sformatf("partition %0d load %0d done", p, loaded[p].size() - 1));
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
  // Common test steps
  // ==========================================================================
  string        test_name = "wjr_lbist_cam_tb";
  int unsigned  seed = 1;
  bit           verbose = 1'b0;
  int unsigned  failures = 0;
  int unsigned  checks = 0;
  wjr_tb_random generator = new(32'h1);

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

  function automatic void note(string text);
    if (verbose) $display("INFO %s: cycle %0d: %s", test_name, core_cycle, text);
  endfunction

  // The clock monitor starts once reset has been applied for a few cycles,
  // because before that the design holds random state that the power-up
  // reset clears. The design assertions start from each module's own reset.

  // Core, functional and TAP reset together, TCK running
  task automatic apply_reset(int unsigned cycles);
    core_rst_n    = 1'b0;
    func_rst_n    = '0;
    u_tap.tck_run = 1'b1;
    fork
      u_tap.pulse_trst(60000);
    join_none
    repeat (cycles) @(posedge core_clk);
    u_mon.enable = 1'b1;
    clear_records();
    repeat (4) @(posedge core_clk);
    @(negedge core_clk);
    core_rst_n = 1'b1;
    func_rst_n = '1;
    wait (trst_n);
  endtask

  // APB accesses run in one server process, like the TAP operations below,
  // so that the transfer code is inlined once. An access without PREADY ends
  // the test, because every later step depends on it.
  bit            apb_op_write;
  logic   [11:0] apb_op_address;
  logic   [31:0] apb_op_data;
  bit            apb_op_expect_error;
  logic   [31:0] apb_op_result;
  longint        apb_ops_posted = 0;
  longint        apb_ops_done = 0;

  initial begin
    forever begin
      wait (apb_ops_done != apb_ops_posted);
      if (apb_op_write) u_apb.write(apb_op_address, apb_op_data, apb_op_expect_error);
      else u_apb.read(apb_op_address, apb_op_result, apb_op_expect_error);
      apb_ops_done++;
    end
  end

  task automatic apb_op(bit write, logic [11:0] address, logic [31:0] data, bit expect_error);
    apb_op_write        = write;
    apb_op_address      = address;
    apb_op_data         = data;
    apb_op_expect_error = expect_error;
    apb_ops_posted++;
    wait (apb_ops_done == apb_ops_posted);
    if (u_apb.hung) finish_test("");
  endtask

  task automatic read_reg(logic [11:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    apb_op(1'b0, address, 32'h0, expect_error);
    data = apb_op_result;
  endtask

  // The monitors take their configuration from every register write that
  // completed without an error, over APB or the TAP.
  function automatic void snoop_write(logic [11:0] address, logic [31:0] data);
    u_xmon.register_write(address, data);
    u_mon.register_write(address, data);
  endfunction

  task automatic write_reg(logic [11:0] address, logic [31:0] data, bit expect_error = 1'b0);
    int unsigned errors_before = u_apb.errors;
    apb_op(1'b1, address, data, expect_error);
    if (!expect_error && u_apb.errors == errors_before) snoop_write(address, data);
  endtask

  task automatic write_reg64(logic [11:0] address, logic [63:0] data);
    write_reg(address, data[31:0]);
    write_reg(address + 12'h4, data[63:32]);
  endtask

  task automatic read_reg64(logic [11:0] address, output logic [63:0] data);
    logic [31:0] low, high;
    read_reg(address, low);
    read_reg(address + 12'h4, high);
    data = {high, low};
  endtask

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

  // Changes the functional clocks of a running simulation. The clock monitor
  // is off while the old and the new periods meet, because the phase in
  // which the change lands has neither width.
  task automatic change_func_clocks(int unsigned period);
    int unsigned longest = period;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (u_clk.func_high[d] + u_clk.func_low[d] > longest)
        longest = u_clk.func_high[d] + u_clk.func_low[d];
    end
    u_mon.enable = 1'b0;
    set_func_clocks(period);
    #(3 * longest);
    u_mon.enable = 1'b1;
  endtask

  // Shift clock at core / ratio, or the tester clock for ratio 0
  function automatic void set_shift_ratio(int unsigned ratio);
    int unsigned core_period = u_clk.core_high + u_clk.core_low;
    if (ratio == 0) begin
      u_mon.shift_high = u_clk.tester_half;
      u_mon.shift_low  = u_clk.tester_half;
    end else begin
      u_mon.shift_high = core_period * ratio / 2;
      u_mon.shift_low  = core_period * ratio / 2;
    end
  endfunction

  // A capture program of one to four slots in a random domain order
  function automatic program_t random_program();
    program_t    capture_program;
    int unsigned order                         [4] = '{0, 1, 2, 3};
    int unsigned slots = generator.range(1, 4);
    for (int i = 3; i > 0; i--) begin
      int unsigned j = generator.range(0, i);
      int unsigned swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    for (int s = 0; s < 4; s++) begin
      capture_program[s] = '{s < slots, order[s], generator.range(1, 4)};
    end
    return capture_program;
  endfunction

  function automatic int unsigned monitor_errors();
    return u_mon.errors + u_apb.errors + u_sm.errors + u_tap.errors + u_xmon.errors +
        u_irqmon.errors;
  endfunction

  `include "wjr_irq_probe.svh"

  task automatic finish_test(string measured);
    string verdict;
    irq_probe();
    repeat (20) @(posedge core_clk);
    // Printed past the limit of check, so that a failing run shows the counts
    checks++;
    if (monitor_errors() != 0) begin
      failures++;
      $display("ERROR %s: models reported errors: clock %0d, APB %0d, SM %0d, TAP %0d, X %0d",
               test_name, u_mon.errors, u_apb.errors, u_sm.errors, u_tap.errors, u_xmon.errors);
    end
    note(u_xmon.summary());
    $display("INFO %s: interrupt monitor: %0d errors, %s", test_name, u_irqmon.errors,
             u_irqmon.summary());
    verdict = (failures == 0) ? "PASS" : "FAIL";
    $display("%s %s: %0d checks, %0d failed, %0d core cycles%s", verdict, test_name, checks,
             failures, core_cycle, measured);
    $finish;
  endtask

  // ==========================================================================
  // Register access through the TAP
  // ==========================================================================
  localparam int unsigned IR_LENGTH = 4;
  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_NETWORK = 4'h8;
  localparam logic [3:0] IR_BYPASS = 4'hF;
  localparam logic [3:0] IR_CAPTURE = 4'b0001;
  localparam logic [31:0] IDCODE_VALUE = 32'h1574_A001;
  localparam int unsigned STATUS_BITS = 8;
  localparam int unsigned ACCESS_BITS = 48;
  localparam int unsigned ACCESS_WAIT = 8;

  // Status segment fields
  localparam int unsigned ST_CORE_READY = 0;
  localparam int unsigned ST_BUSY = 1;
  localparam int unsigned ST_START_READY = 2;
  localparam int unsigned ST_STARTED = 3;
  localparam int unsigned ST_ACCESS_BUSY = 4;

  typedef logic [ACCESS_BITS-1:0] access_t;
  typedef logic [TAP_SCAN-1:0] scan_t;

  // SIB update bits as the host last set them, and whether NETWORK is the
  // instruction
  bit          network_selected = 1'b0;
  bit          sib_status = 1'b0;
  bit          sib_access = 1'b0;

  // An access whose result the next scan captures
  bit          pending_valid = 1'b0;
  bit          pending_write;
  logic [11:0] pending_address;
  bit          pending_error;
  logic [31:0] pending_data;

  // After a TAP reset the instruction is IDCODE and both SIBs are closed
  function automatic void tap_forget();
    pending_valid    = 1'b0;
    network_selected = 1'b0;
    sib_status       = 1'b0;
    sib_access       = 1'b0;
  endfunction

  function automatic int unsigned chain_length();
    return 2 + (sib_status ? STATUS_BITS : 0) + (sib_access ? ACCESS_BITS : 0);
  endfunction

  // Checks the captured result of the pending access. The host has waited
  // ACCESS_WAIT TCK cycles in Run-Test/Idle since its request, so BUSY must
  // be low.
  function automatic void check_result(access_t result);
    if (!pending_valid) return;
    pending_valid = 1'b0;
    check(!result[0], $sformatf(
          "TAP access to 0x%03h still busy after %0d TCK cycles", pending_address, ACCESS_WAIT));
    check(!result[2], $sformatf("TAP access to 0x%03h reports OVERRUN", pending_address));
    check(result[47:36] == pending_address, $sformatf(
          "TAP access captured ADDR 0x%03h, requested 0x%03h", result[47:36], pending_address));
    check(result[1] == pending_error, $sformatf(
          "TAP %s of 0x%03h: ERROR %0b, expected %0b",
          pending_write ? "write" : "read",
          pending_address,
          result[1],
          pending_error
          ));
    if (pending_write || result[1]) begin
      check(result[35:4] == 0, $sformatf(
            "TAP access to 0x%03h captured RDATA 0x%08h after a write or error, expected zero",
            pending_address,
            result[35:4]
            ));
    end
    if (pending_write && !result[1] && !pending_error) snoop_write(pending_address, pending_data);
  endfunction

  // ==========================================================================
  // TAP operations
  // ==========================================================================
  // Every TAP operation runs in one server process, and the tasks that the
  // tests call only post it and wait. Verilator inlines a task at every call
  // site, so this keeps the scan code in one copy.
  typedef enum int {
    OP_SELECT,
    OP_DR,
    OP_NETWORK,
    OP_OPEN,
    OP_REQUEST,
    OP_STEPS,
    OP_GO_IDLE,
    OP_TMS_RESET
  } tap_op_e;

  tap_op_e                       op_kind;
  int unsigned                   op_length;
  logic                          op_tms;
  scan_t                         op_in;
  scan_t                         op_out;
  bit                            op_next_status;
  bit                            op_next_access;
  access_t                       op_access_in;
  logic        [STATUS_BITS-1:0] op_status;
  access_t                       op_access_out;
  bit                            op_write;
  logic        [           11:0] op_address;
  logic        [           31:0] op_data;
  bit                            op_expect_error;
  longint                        ops_posted = 0;
  longint                        ops_done = 0;

  task automatic tap_op(tap_op_e kind);
    op_kind = kind;
    ops_posted++;
    wait (ops_done == ops_posted);
  endtask

  task automatic server_select(logic [3:0] instruction);
    scan_t tap_out;
    u_tap.scan_ir(IR_LENGTH, scan_t'(instruction), tap_out);
    check(tap_out[IR_LENGTH-1:0] == IR_CAPTURE, $sformatf(
          "Capture-IR shifted out %04b", tap_out[IR_LENGTH-1:0]));
    network_selected = instruction == IR_NETWORK;
  endtask

  // One scan of the network. The SIB bits shifted in take effect at the next
  // Capture-DR, and the captured SIB bits must show the current settings.
  task automatic server_network(bit next_status, bit next_access, access_t access_in,
                                output logic [STATUS_BITS-1:0] status_out,
                                output access_t access_out);
    scan_t       shifted = '0;
    scan_t       tap_out;
    int unsigned length;
    int unsigned sib1;
    if (!network_selected) server_select(IR_NETWORK);
    length        = chain_length();
    sib1          = sib_status ? 1 + STATUS_BITS : 1;
    shifted[0]    = next_status;
    shifted[sib1] = next_access;
    if (sib_access) shifted[sib1+1+:ACCESS_BITS] = access_in;

    // A TAP write is performed within 8 TCK cycles of its Update-DR edge, or
    // within 16 of the end of a core reset that it meets. The interrupt
    // monitor is given twice each.
    if (sib_access && access_in[0] && access_in[1])
      u_irqmon.tap_write_begin(access_in[47:36], 32 * u_tap.tck_half, 64 * u_tap.tck_half);
    u_tap.scan_dr(length, shifted, tap_out);
    u_irqmon.tap_write_sent();
    check(tap_out[0] == sib_status && tap_out[sib1] == sib_access, $sformatf(
          "network scan of %0d bits captured SIB bits %b %b, expected %b %b",
          length,
          tap_out[0],
          tap_out[sib1],
          sib_status,
          sib_access
          ));
    status_out = sib_status ? tap_out[1+:STATUS_BITS] : '0;
    access_out = sib_access ? tap_out[sib1+1+:ACCESS_BITS] : '0;
    if (sib_access) check_result(access_out);
    sib_status = next_status;
    sib_access = next_access;
  endtask

  // Opens both segments, so every later scan has 58 bits
  task automatic server_open();
    logic    [STATUS_BITS-1:0] status;
    access_t                   access;
    if (!network_selected) server_select(IR_NETWORK);
    if (!(sib_status && sib_access)) server_network(1'b1, 1'b1, '0, status, access);
  endtask

  // Requests one access and waits ACCESS_WAIT TCK cycles in Run-Test/Idle.
  // The result is checked by the next scan.
  task automatic server_request(bit write, logic [11:0] address, logic [31:0] wdata,
                                bit expect_error);
    logic    [STATUS_BITS-1:0] status;
    access_t                   request = '0;
    access_t                   result;
    server_open();
    request[0]     = 1'b1;
    request[1]     = write;
    request[35:4]  = wdata;
    request[47:36] = address;
    server_network(1'b1, 1'b1, request, status, result);
    pending_valid   = 1'b1;
    pending_write   = write;
    pending_address = address;
    pending_error   = expect_error;
    pending_data    = wdata;
    u_tap.idle(ACCESS_WAIT);
  endtask

  initial begin
    forever begin
      wait (ops_done != ops_posted);
      case (op_kind)
        OP_SELECT: server_select(op_in[3:0]);
        OP_DR: u_tap.scan_dr(op_length, op_in, op_out);
        OP_NETWORK:
        server_network(op_next_status, op_next_access, op_access_in, op_status, op_access_out);
        OP_OPEN: server_open();
        OP_REQUEST: server_request(op_write, op_address, op_data, op_expect_error);
        OP_STEPS: u_tap.steps(op_length, op_tms);
        OP_GO_IDLE: u_tap.go_idle();
        OP_TMS_RESET: u_tap.reset_by_tms();
        default: ;
      endcase
      ops_done++;
    end
  end

  // ==========================================================================
  // TAP steps for the tests
  // ==========================================================================
  task automatic tap_select(logic [3:0] instruction);
    op_in = scan_t'(instruction);
    tap_op(OP_SELECT);
  endtask

  task automatic tap_dr(int unsigned length, scan_t data_in, output scan_t data_out);
    op_length = length;
    op_in     = data_in;
    tap_op(OP_DR);
    data_out = op_out;
  endtask

  task automatic tap_steps(int unsigned count, logic tms_level);
    op_length = count;
    op_tms    = tms_level;
    tap_op(OP_STEPS);
  endtask

  task automatic tap_go_idle();
    tap_op(OP_GO_IDLE);
  endtask

  task automatic tap_reset_by_tms();
    tap_op(OP_TMS_RESET);
  endtask

  task automatic network_scan(bit next_status, bit next_access, access_t access_in,
                              output logic [STATUS_BITS-1:0] status_out,
                              output access_t access_out);
    op_next_status = next_status;
    op_next_access = next_access;
    op_access_in   = access_in;
    tap_op(OP_NETWORK);
    status_out = op_status;
    access_out = op_access_out;
  endtask

  task automatic network_open();
    tap_op(OP_OPEN);
  endtask

  task automatic tap_status(output logic [STATUS_BITS-1:0] status);
    access_t access;
    network_open();
    network_scan(1'b1, 1'b1, '0, status, access);
  endtask

  task automatic tap_request(bit write, logic [11:0] address, logic [31:0] wdata, bit expect_error);
    op_write        = write;
    op_address      = address;
    op_data         = wdata;
    op_expect_error = expect_error;
    tap_op(OP_REQUEST);
  endtask

  task automatic tap_write(logic [11:0] address, logic [31:0] data, bit expect_error = 1'b0);
    tap_request(1'b1, address, data, expect_error);
  endtask

  task automatic tap_read(logic [11:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic    [STATUS_BITS-1:0] status;
    access_t                   result;
    tap_request(1'b0, address, 32'h0, expect_error);
    network_scan(1'b1, 1'b1, '0, status, result);
    data = result[35:4];
  endtask

  task automatic tap_write64(logic [11:0] address, logic [63:0] data);
    tap_write(address, data[31:0]);
    tap_write(address + 12'h4, data[63:32]);
  endtask

  task automatic tap_read64(logic [11:0] address, output logic [63:0] data);
    logic [31:0] low, high;
    tap_read(address, low);
    tap_read(address + 12'h4, high);
    data = {high, low};
  endtask

  // Polls the status segment until a bit reads the given level
  task automatic tap_wait_status(int unsigned field, bit level, int unsigned polls,
                                 output logic [STATUS_BITS-1:0] status);
    for (int unsigned n = 0; n < polls; n++) begin
      tap_status(status);
      if (status[field] == level) return;
    end
    check(1'b0, $sformatf(
          "status segment bit %0d did not read %0b in %0d scans, last 0x%02h",
          field,
          level,
          polls,
          status
          ));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  bit test_claimed = 1'b0;

  `include "wjr_test_dispatch.svh"

  `include "wjr_tests_cam.svh"

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "cam_lbist";
    if ($value$plusargs("SEED=%d", seed)) begin
    end
    if ($value$plusargs("WATCHDOG=%d", watchdog_limit)) begin
    end
    verbose   = $test$plusargs("VERBOSE");
    test_name = name;
    generator = new(32'h9E37_79B9 * (seed + 1));
    u_tester.seed(generator.next());
    #2;
    if (!test_claimed) begin
      $display("FAIL %s: unknown test", name);
      $finish;
    end
  end

endmodule
