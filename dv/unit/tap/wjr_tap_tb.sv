// ============================================================================
// wjr_tap_tb.sv : TAP, register network and access unit testbench
// ============================================================================

module wjr_tap_tb;

  timeunit 1ps; timeprecision 1ps;

  localparam int CORE_HALF_PS = 1042;
  localparam int TCK_HALF_PS = 10000;
  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int MAX_ERRORS = 20;
  localparam int NUM_RANDOM_ACCESSES = 60;

  // Values of the specification, typed here and not taken from the RTL
  localparam logic [31:0] SPEC_IDCODE = 32'h1574_A001;
  localparam logic [3:0] SPEC_IR_CAPTURE = 4'b0001;
  localparam logic [3:0] SPEC_IR_IDCODE = 4'h1;
  localparam logic [3:0] SPEC_IR_NETWORK = 4'h8;
  localparam logic [3:0] SPEC_IR_BYPASS = 4'hF;
  localparam int SPEC_STATUS_LEN = 8;
  localparam int SPEC_ACCESS_LEN = 48;
  localparam int SPEC_BUSY_TCK = 8;
  localparam int SPEC_RESET_SYNC_CORE = 3;
  localparam int FLUSH_BITS = 8;

  // Core reset sweep: lengths in core cycles, TCK phase steps in ps
  localparam int CORE_RESET_LENGTHS[9] = '{2, 3, 4, 6, 9, 13, 18, 24, 30};
  localparam int CORE_RESET_PHASES = 4;
  localparam int CORE_RESET_PHASE_PS = 521;
  localparam int CORE_RESET_WAIT_TCK = 24;

  // Late core reset sweep: reset starts in core cycles after the acknowledge.
  // A reset that reaches the core domain before BUSY falls is in flight, one
  // that begins SPEC_REDO_TCK or more after it never repeats the access.
  localparam int SPEC_REDO_TCK = 1;
  localparam int SPEC_GUARD_TCK = 3;
  localparam int LATE_RESET_FIRST = 40;
  localparam int LATE_RESET_LAST = 100;
  localparam int LATE_RESET_LENGTHS[2] = '{2, 9};
  localparam int LATE_RESET_WAIT_TCK = 40;

  // ==========================================================================
  // Errors
  // ==========================================================================
  int          errors = 0;
  int unsigned seed = 1;

  function automatic void fail(input string message);
    errors++;
    $display("[%0t] FAIL: %s", $realtime, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "FAIL tap: too many errors");
    end
  endfunction

  // ==========================================================================
  // Clocks and pins
  // ==========================================================================
  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_en;

  always #(CORE_HALF_PS) core_clk = ~core_clk;

  longint unsigned core_cycle = 0;

  always @(posedge core_clk) begin
    core_cycle <= core_cycle + 1;
    if (core_cycle > 64'(WATCHDOG_CYCLES)) begin
      $fatal(1, "FAIL tap: cycle watchdog expired");
    end
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic        tap_reset;
  logic        tap_req;
  logic        tap_write;
  logic [11:0] tap_addr;
  logic [31:0] tap_wdata;
  logic        tap_ack = 1'b0;
  logic [31:0] tap_rdata = '0;
  logic        tap_err = 1'b0;
  logic        busy_in = 1'b0;
  logic        start_ready_in = 1'b0;
  logic        started_in = 1'b0;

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
    .i_tap_ack    (tap_ack),
    .i_tap_rdata  (tap_rdata),
    .i_tap_err    (tap_err),
    .i_busy       (busy_in),
    .i_start_ready(start_ready_in),
    .i_started    (started_in)
  );

  // ==========================================================================
  // Register file model, core domain
  // ==========================================================================
  // Accesses are served after a programmable delay. Unaligned addresses and
  // addresses from 0x800 up answer with an error and change nothing.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    longint      cycle;
  } access_t;

  logic    [31:0] model_regs       [logic [11:0]];
  access_t        access_log       [$];
  int             serve_min = 1;
  int             serve_max = 4;
  bit             serving = 1'b0;
  int             serve_left = 0;
  bit             req_watch = 1'b0;

  function automatic bit model_error(input logic [11:0] addr);
    return (addr[1:0] != 2'b00) || (addr >= 12'h800);
  endfunction

  // Core accesses logged from index first on, made at or after a core cycle
  function automatic int accesses_since(input int first, input longint cycle);
    int count = 0;
    for (int i = first; i < access_log.size(); i++) begin
      if (access_log[i].cycle >= cycle) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] addr);
    if (model_regs.exists(addr)) begin
      return model_regs[addr];
    end
    return {20'hC0DE0, addr};
  endfunction

  always @(posedge core_clk) begin
    tap_ack <= 1'b0;
    if (!core_rst_n) begin
      serving <= 1'b0;
    end else if (serving) begin
      if (!tap_req) begin
        fail("o_tap_req fell before the acknowledge");
        serving <= 1'b0;
      end else if (serve_left == 0) begin
        access_t entry;
        entry.write = tap_write;
        entry.addr  = tap_addr;
        entry.wdata = tap_wdata;
        entry.cycle = longint'(core_cycle);
        access_log.push_back(entry);
        tap_ack   <= 1'b1;
        tap_err   <= model_error(tap_addr);
        tap_rdata <= (tap_write || model_error(tap_addr)) ? $urandom : model_read(tap_addr);
        if (tap_write && !model_error(tap_addr)) begin
          model_regs[tap_addr] = tap_wdata;
        end
        serving <= 1'b0;
      end else begin
        serve_left <= serve_left - 1;
      end
    end else if (tap_req && !tap_ack) begin
      serving    <= 1'b1;
      serve_left <= $urandom_range(serve_max, serve_min);
    end
  end

  // No request may reach the core while the monitor says so
  always @(posedge core_clk) begin
    if (req_watch && core_rst_n && tap_req) begin
      fail("an access request reached the core during the TAP reset");
    end
  end

  // ==========================================================================
  // Reference TAP state, written from IEEE 1149.1
  // ==========================================================================
  typedef enum int {
    S_TLR,
    S_RTI,
    S_SEL_DR,
    S_CAP_DR,
    S_SH_DR,
    S_EX1_DR,
    S_PA_DR,
    S_EX2_DR,
    S_UPD_DR,
    S_SEL_IR,
    S_CAP_IR,
    S_SH_IR,
    S_EX1_IR,
    S_PA_IR,
    S_EX2_IR,
    S_UPD_IR
  } ref_state_e;

  ref_state_e ref_state = S_TLR;
  int         ref_hold = 2;

  function automatic ref_state_e ref_next(input ref_state_e s, input bit m);
    case (s)
      S_TLR:    return m ? S_TLR : S_RTI;
      S_RTI:    return m ? S_SEL_DR : S_RTI;
      S_SEL_DR: return m ? S_SEL_IR : S_CAP_DR;
      S_CAP_DR: return m ? S_EX1_DR : S_SH_DR;
      S_SH_DR:  return m ? S_EX1_DR : S_SH_DR;
      S_EX1_DR: return m ? S_UPD_DR : S_PA_DR;
      S_PA_DR:  return m ? S_EX2_DR : S_PA_DR;
      S_EX2_DR: return m ? S_UPD_DR : S_SH_DR;
      S_UPD_DR: return m ? S_SEL_DR : S_RTI;
      S_SEL_IR: return m ? S_TLR : S_CAP_IR;
      S_CAP_IR: return m ? S_EX1_IR : S_SH_IR;
      S_SH_IR:  return m ? S_EX1_IR : S_SH_IR;
      S_EX1_IR: return m ? S_UPD_IR : S_PA_IR;
      S_PA_IR:  return m ? S_EX2_IR : S_PA_IR;
      S_EX2_IR: return m ? S_UPD_IR : S_SH_IR;
      default:  return m ? S_SEL_DR : S_RTI;
    endcase
  endfunction

  always @(negedge trst_n) begin
    ref_state = S_TLR;
    ref_hold  = 2;
  end

  // TDO enable follows the shift states, TDO is zero while disabled
  bit tdo_checks = 1'b0;

  always @(posedge tck) begin
    if (tdo_checks && trst_n) begin
      if (tdo_en !== ((ref_state == S_SH_DR) || (ref_state == S_SH_IR))) begin
        fail($sformatf("o_tdo_en %0b in state %s", tdo_en, ref_state.name()));
      end
      if (!tdo_en && tdo) begin
        fail("o_tdo high while disabled");
      end
    end
    if (trst_n) begin
      if (ref_hold > 0) begin
        ref_hold = ref_hold - 1;
      end else begin
        ref_state = ref_next(ref_state, tms);
      end
    end
  end

  // ==========================================================================
  // TAP host
  // ==========================================================================
  task automatic tick(input bit t_ms, input bit t_di, output bit t_do);
    tms = t_ms;
    tdi = t_di;
    #(TCK_HALF_PS);
    t_do = tdo;
    tck  = 1'b1;
    #(TCK_HALF_PS);
    tck = 1'b0;
  endtask

  task automatic move(input bit t_ms);
    bit unused;
    tick(t_ms, 1'b0, unused);
  endtask

  task automatic idle(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      move(1'b0);
    end
  endtask

  task automatic to_reset_idle();
    for (int i = 0; i < 5; i++) begin
      move(1'b1);
    end
    move(1'b0);
  endtask

  // From Run-Test/Idle back to Run-Test/Idle
  task automatic scan_ir(input logic [3:0] code, output logic [3:0] captured);
    bit out_bit;
    move(1'b1);
    move(1'b1);
    move(1'b0);
    move(1'b0);
    for (int i = 0; i < 4; i++) begin
      tick(i == 3, code[i], out_bit);
      captured[i] = out_bit;
    end
    move(1'b1);
    move(1'b0);
  endtask

  // Enters Run-Test/Idle on the edge that leaves Update-DR, then stays there
  // for rti cycles (the edge that leaves it counts as the last)
  task automatic scan_dr(input logic [127:0] din, input int length, output logic [127:0] dout,
                         input int rti = 0);
    bit out_bit;
    dout = '0;
    move(1'b1);
    move(1'b0);
    move(1'b0);
    for (int i = 0; i < length; i++) begin
      tick(i == length - 1, din[i], out_bit);
      dout[i] = out_bit;
    end
    move(1'b1);
    move(1'b0);
    idle(rti > 0 ? rti - 1 : 0);
  endtask

  // ==========================================================================
  // Network scans with length check
  // ==========================================================================
  // Scans the chain with FLUSH_BITS extra bits: the flush pattern must leave
  // TDO exactly after len bits, and the last len bits shifted in are updated.
  task automatic scan_net(input int len, input logic [63:0] update_value,
                          output logic [63:0] captured, input int rti = 0);
    logic [         127:0] din;
    logic [         127:0] dout;
    logic [FLUSH_BITS-1:0] flush;
    flush               = FLUSH_BITS'($urandom);
    din                 = '0;
    din[FLUSH_BITS-1:0] = flush;
    for (int i = 0; i < len; i++) begin
      din[FLUSH_BITS+i] = update_value[i];
    end
    scan_dr(din, len + FLUSH_BITS, dout, rti);
    captured = '0;
    for (int i = 0; i < len; i++) begin
      captured[i] = dout[i];
    end
    for (int i = 0; i < FLUSH_BITS; i++) begin
      if (dout[len+i] !== flush[i]) begin
        fail($sformatf("network chain is not %0d bits long", len));
        break;
      end
    end
  endtask

  // Chain positions of the specification
  function automatic int chain_len(input bit status_open, input bit access_open);
    return 2 + (status_open ? SPEC_STATUS_LEN : 0) + (access_open ? SPEC_ACCESS_LEN : 0);
  endfunction

  function automatic int sib1_pos(input bit status_open);
    return status_open ? 1 + SPEC_STATUS_LEN : 1;
  endfunction

  function automatic int access_pos(input bit status_open);
    return sib1_pos(status_open) + 1;
  endfunction

  function automatic logic [63:0] chain_value(input bit status_open, input bit access_open,
                                              input bit new_status, input bit new_access,
                                              input logic [47:0] access_bits);
    logic [63:0] v;
    v                        = '0;
    v[0]                     = new_status;
    v[sib1_pos(status_open)] = new_access;
    if (access_open) begin
      for (int i = 0; i < SPEC_ACCESS_LEN; i++) begin
        v[access_pos(status_open)+i] = access_bits[i];
      end
    end
    return v;
  endfunction

  function automatic logic [47:0] access_request(input bit start, input bit write,
                                                 input logic [11:0] addr, input logic [31:0] wdata);
    return {addr, wdata, 2'b00, write, start};
  endfunction

  bit net_status_open = 1'b0;
  bit net_access_open = 1'b0;

  // One scan of the network in its current configuration
  task automatic net_scan(input bit new_status, input bit new_access,
                          input logic [47:0] access_bits, output logic [7:0] status_seen,
                          output logic [47:0] access_seen, input int rti = 0);
    logic [63:0] captured;
    int          len;
    len = chain_len(net_status_open, net_access_open);
    scan_net(len, chain_value(net_status_open, net_access_open, new_status, new_access, access_bits
             ), captured, rti);
    if (captured[0] !== net_status_open) begin
      fail("SIB 0 captured a wrong update bit");
    end
    if (captured[sib1_pos(net_status_open)] !== net_access_open) begin
      fail("SIB 1 captured a wrong update bit");
    end
    status_seen = 'x;
    access_seen = 'x;
    if (net_status_open) begin
      status_seen = captured[1+:SPEC_STATUS_LEN];
    end
    if (net_access_open) begin
      access_seen = captured[access_pos(net_status_open)+:SPEC_ACCESS_LEN];
    end
    net_status_open = new_status;
    net_access_open = new_access;
  endtask

  task automatic select_network();
    logic [3:0] ir_captured;
    scan_ir(SPEC_IR_NETWORK, ir_captured);
    if (ir_captured !== SPEC_IR_CAPTURE) begin
      fail($sformatf("Capture-IR gave %b", ir_captured));
    end
  endtask

  // ==========================================================================
  // Access helpers
  // ==========================================================================

  task automatic check_result(input logic [47:0] seen, input bit busy, input bit error,
                              input bit overrun, input logic [31:0] rdata, input logic [11:0] addr,
                              input string what);
    if (seen[0] !== busy || seen[1] !== error || seen[2] !== overrun || seen[3] !== 1'b0
        || seen[35:4] !== rdata || seen[47:36] !== addr) begin
      fail($sformatf(
           "%s: captured busy %0b error %0b overrun %0b rdata %08h addr %03h, expected %0b %0b %0b %08h %03h",
           what,
           seen[0],
           seen[1],
           seen[2],
           seen[35:4],
           seen[47:36],
           busy,
           error,
           overrun,
           rdata,
           addr
           ));
    end
  endtask

  // One access: request, wait the specified RTI time, capture the result
  task automatic access_check(input bit write, input logic [11:0] addr, input logic [31:0] wdata);
    logic [ 7:0] status_seen;
    logic [47:0] access_seen;
    int          log_size;
    bit          exp_error;
    logic [31:0] exp_rdata;
    exp_error = model_error(addr);
    exp_rdata = (write || exp_error) ? 32'h0 : model_read(addr);
    log_size  = access_log.size();
    // BUSY must be low again 8 TCK edges after the update edge. The check
    // runs on into the next scan, which gives the edges.
    fork
      begin
        wait (ref_state == S_UPD_DR);
        @(posedge tck);
        repeat (SPEC_BUSY_TCK) @(posedge tck);
        #1;
        if (u_dut.access_busy !== 1'b0) begin
          fail("BUSY still high 8 TCK cycles after the update");
        end
      end
    join_none
    net_scan(net_status_open, 1'b1, access_request(1'b1, write, addr, wdata), status_seen,
             access_seen, SPEC_BUSY_TCK);
    net_scan(net_status_open, 1'b1, access_request(1'b0, 1'b0, 12'h0, 32'h0), status_seen,
             access_seen);
    check_result(access_seen, 1'b0, exp_error, 1'b0, exp_rdata, addr, "access result");
    if (access_log.size() != log_size + 1) begin
      fail($sformatf("%0d core accesses for one request", access_log.size() - log_size));
    end else if (access_log[log_size].write !== write || access_log[log_size].addr !== addr
                 || (write && access_log[log_size].wdata !== wdata)) begin
      fail("core access differs from the request");
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_power_up();
    bit ignored;
    // TCK is stopped and every register starts from its random value. TRST
    // falls shortly after power-up, the core leaves reset while it is low.
    #(1000);
    trst_n = 1'b0;
    repeat (20) @(posedge core_clk);
    core_rst_n = 1'b1;
    req_watch  = 1'b1;
    repeat (SPEC_RESET_SYNC_CORE) @(posedge core_clk);
    #1;
    repeat (400) begin
      @(posedge core_clk);
      #1;
      if (tap_reset !== 1'b1) begin
        fail("o_tap_reset low while TRST is low");
        break;
      end
      if (tdo_en !== 1'b0) begin
        fail("o_tdo_en high during TRST");
        break;
      end
    end

    // Release with TCK still stopped: the TAP stays in reset
    trst_n = 1'b1;
    repeat (400) begin
      @(posedge core_clk);
      #1;
      if (tap_reset !== 1'b1) begin
        fail("o_tap_reset fell without a TCK edge");
        break;
      end
    end

    // The controller follows TMS from the third edge after the release
    tdo_checks = 1'b1;
    move(1'b0);
    move(1'b0);
    repeat (10) @(posedge core_clk);
    if (tap_reset !== 1'b1) begin
      fail("controller left Test-Logic-Reset on the first two edges");
    end
    move(1'b0);
    repeat (SPEC_RESET_SYNC_CORE + 1) @(posedge core_clk);
    if (tap_reset !== 1'b0) begin
      fail("controller did not leave Test-Logic-Reset on the third edge");
    end
    req_watch = 1'b0;
    ignored   = 1'b0;
  endtask

  task automatic test_idcode_bypass();
    logic [127:0] dout;
    logic [  3:0] ir_captured;
    logic [  7:0] pattern;

    // IDCODE after reset
    to_reset_idle();
    scan_dr(128'h0, 32 + FLUSH_BITS, dout);
    if (dout[31:0] !== SPEC_IDCODE) begin
      fail($sformatf("IDCODE reads %08h", dout[31:0]));
    end

    // Bypass, also for codes not listed
    pattern = 8'($urandom);
    for (int code = 0; code < 16; code++) begin
      scan_ir(4'(code), ir_captured);
      if (ir_captured !== SPEC_IR_CAPTURE) begin
        fail($sformatf("Capture-IR gave %b", ir_captured));
      end
      scan_dr({120'h0, pattern}, 9, dout);
      if (4'(code) == SPEC_IR_IDCODE) begin
        if (dout[8:0] !== SPEC_IDCODE[8:0]) begin
          fail("IDCODE instruction does not select IDCODE");
        end
      end else if (4'(code) != SPEC_IR_NETWORK) begin
        if (dout[0] !== 1'b0 || dout[8:1] !== pattern) begin
          fail($sformatf("code %0h does not select the bypass register", code));
        end
      end
    end
    scan_ir(SPEC_IR_BYPASS, ir_captured);
    to_reset_idle();
  endtask

  task automatic test_network_layout();
    logic [ 7:0] status_seen;
    logic [47:0] access_seen;
    logic [ 3:0] status_drive;

    to_reset_idle();
    net_status_open = 1'b0;
    net_access_open = 1'b0;
    select_network();

    // Every configuration, in an order that passes through all four
    net_scan(1'b1, 1'b0, '0, status_seen, access_seen);
    for (int round = 0; round < 6; round++) begin
      status_drive   = 4'($urandom);
      busy_in        = status_drive[1];
      start_ready_in = status_drive[2];
      started_in     = status_drive[3];
      idle(4);
      net_scan(1'b1, 1'b0, '0, status_seen, access_seen);
      if (status_seen !== {3'b000, 1'b0, started_in, start_ready_in, busy_in, 1'b1}) begin
        fail($sformatf("status segment %b", status_seen));
      end
    end
    net_scan(1'b1, 1'b1, '0, status_seen, access_seen);
    net_scan(1'b0, 1'b1, '0, status_seen, access_seen);
    check_result(access_seen, 1'b0, 1'b0, 1'b0, 32'h0, 12'h0, "access segment after reset");
    net_scan(1'b1, 1'b1, '0, status_seen, access_seen);
    net_scan(1'b1, 1'b1, '0, status_seen, access_seen);
    net_scan(1'b0, 1'b0, '0, status_seen, access_seen);
    net_scan(1'b0, 1'b1, '0, status_seen, access_seen);
    net_scan(1'b0, 1'b1, '0, status_seen, access_seen);
  endtask

  task automatic test_random_accesses();
    logic [11:0] addr_pool[8];
    for (int i = 0; i < 8; i++) begin
      addr_pool[i] = 12'({$urandom_range(32'h7F, 0), 2'b00} | 12'h0);
    end
    addr_pool[6] = 12'h0FE;
    addr_pool[7] = 12'h804;
    serve_min    = 1;
    serve_max    = 4;
    for (int n = 0; n < NUM_RANDOM_ACCESSES; n++) begin
      access_check(1'($urandom), addr_pool[$urandom_range(7, 0)], $urandom);
      if (n == NUM_RANDOM_ACCESSES / 2) begin
        // The status segment stays readable next to the access segment
        logic [ 7:0] status_seen;
        logic [47:0] access_seen;
        net_scan(1'b1, 1'b1, '0, status_seen, access_seen);
      end
    end
  endtask

  task automatic test_overrun();
    logic [ 7:0] status_seen;
    logic [47:0] access_seen;
    int          log_size;
    logic [31:0] exp_rdata;

    // The core answers only after the next scan has ended
    serve_min = 1000;
    serve_max = 1000;
    log_size  = access_log.size();
    exp_rdata = model_read(12'h010);
    net_scan(net_status_open, 1'b1, access_request(1'b1, 1'b0, 12'h010, 32'h0), status_seen,
             access_seen);
    // Captured straight away: busy, and this request is ignored
    net_scan(net_status_open, 1'b1, access_request(1'b1, 1'b1, 12'h014, 32'h1234_5678), status_seen,
             access_seen);
    if (access_seen[0] !== 1'b1) begin
      fail("BUSY low right after a slow request");
    end
    idle(120);
    net_scan(net_status_open, 1'b1, '0, status_seen, access_seen);
    check_result(access_seen, 1'b0, 1'b0, 1'b1, exp_rdata, 12'h010, "overrun capture");
    net_scan(net_status_open, 1'b1, '0, status_seen, access_seen);
    check_result(access_seen, 1'b0, 1'b0, 1'b0, exp_rdata, 12'h010, "overrun cleared");
    if (access_log.size() != log_size + 1) begin
      fail("an ignored request reached the core");
    end
    serve_min = 1;
    serve_max = 4;
  endtask

  // A core reset while the core serves the request: it is performed again
  task automatic test_core_reset();
    logic [ 7:0] status_seen;
    logic [47:0] access_seen;
    int          log_size;

    // Reset before the acknowledge
    serve_min = 30;
    serve_max = 30;
    log_size  = access_log.size();
    net_scan(net_status_open, 1'b1, access_request(1'b1, 1'b1, 12'h020, 32'hA5A5_0001), status_seen,
             access_seen);
    wait (serving);
    repeat (5) @(posedge core_clk);
    core_rst_n = 1'b0;
    repeat (8) @(posedge core_clk);
    core_rst_n = 1'b1;
    serve_min  = 1;
    serve_max  = 1;
    idle(CORE_RESET_WAIT_TCK);
    net_scan(net_status_open, 1'b1, '0, status_seen, access_seen);
    check_result(access_seen, 1'b0, 1'b0, 1'b0, 32'h0, 12'h020, "access across a core reset");
    if (access_log.size() != log_size + 1) begin
      fail($sformatf(
           "%0d accesses across a core reset before the acknowledge", access_log.size() - log_size
           ));
    end

    // Reset just after the acknowledge, before TCK has seen it
    log_size = access_log.size();
    net_scan(net_status_open, 1'b1, access_request(1'b1, 1'b0, 12'h020, 32'h0), status_seen,
             access_seen);
    // The reset is applied in the acknowledge cycle, so TCK never sees it
    wait (tap_ack);
    #1;
    core_rst_n          = 1'b0;
    model_regs[12'h020] = 32'h0BAD_F00D;
    repeat (3) @(posedge core_clk);
    core_rst_n = 1'b1;
    idle(CORE_RESET_WAIT_TCK);
    net_scan(net_status_open, 1'b1, '0, status_seen, access_seen);
    check_result(access_seen, 1'b0, 1'b0, 1'b0, 32'h0BAD_F00D, 12'h020,
                 "access performed again after a core reset");
    if (access_log.size() != log_size + 2) begin
      fail("access not performed again after a core reset");
    end
  endtask

  // Core reset in every part of the handshake: a reset of length core
  // cycles starting offset core cycles after the Update-DR edge. The model
  // register file is reset with the core, so only an access made after the
  // reset gives the expected value.
  task automatic core_reset_point(input bit write, input int offset, input int length,
                                  input int phase, output bit point_failed);
    logic   [ 7:0] status_seen;
    logic   [47:0] access_seen;
    logic   [11:0] addr;
    logic   [31:0] wdata;
    logic   [31:0] after_value;
    longint        release_cycle;
    int            busy_edges;
    int            errors_before;
    int            log_size;
    int            performed;
    errors_before    = errors;
    addr             = write ? 12'h030 : 12'h000;
    wdata            = $urandom | 32'h1;
    after_value      = $urandom | 32'h1;
    model_regs[addr] = write ? 32'h0 : ~after_value;
    log_size         = access_log.size();

    // Shifts the TCK phase against the core clock
    #(phase);
    fork
      net_scan(net_status_open, 1'b1, access_request(1'b1, write, addr, wdata), status_seen,
               access_seen, CORE_RESET_WAIT_TCK);
      begin
        wait (ref_state == S_UPD_DR);
        @(posedge tck);
        repeat (offset) @(posedge core_clk);
        #1;
        core_rst_n       = 1'b0;
        model_regs[addr] = write ? 32'h0 : after_value;
        repeat (length) @(posedge core_clk);
        #1;
        core_rst_n    = 1'b1;
        release_cycle = longint'(core_cycle);
        busy_edges    = 0;
        while (u_dut.access_busy === 1'b1 && busy_edges < CORE_RESET_WAIT_TCK) begin
          @(posedge tck);
          #1;
          busy_edges++;
        end
        busy_edges_max = (busy_edges > busy_edges_max) ? busy_edges : busy_edges_max;
      end
    join
    net_scan(net_status_open, 1'b1, '0, status_seen, access_seen);

    performed = accesses_since(log_size, release_cycle);
    if (performed != 1) begin
      fail($sformatf("%0d accesses after the core reset", performed));
    end
    check_result(access_seen, 1'b0, 1'b0, 1'b0, write ? 32'h0 : after_value, addr,
                 "access in flight at a core reset");
    if (write && model_regs[addr] !== wdata) begin
      fail("write not performed after the core reset");
    end
    point_failed = (errors != errors_before);
  endtask

  int busy_edges_max = 0;

  // BUSY edges as captured, taken on every TCK edge
  logic busy_last = 1'b0;
  time  busy_falls[$];
  time  busy_rises[$];

  always @(posedge tck) begin
    #1;
    if (busy_last === 1'b1 && u_dut.access_busy === 1'b0) begin
      busy_falls.push_back($time - 1);
    end else if (busy_last === 1'b0 && u_dut.access_busy === 1'b1) begin
      busy_rises.push_back($time - 1);
    end
    busy_last = u_dut.access_busy;
  end

  task automatic test_core_reset_sweep();
    int points = 0;
    int failed_points = 0;
    bit point_failed;
    serve_min = 1;
    serve_max = 4;
    for (int write = 0; write < 2; write++) begin
      for (int offset = 0; offset <= 20; offset++) begin
        foreach (CORE_RESET_LENGTHS[l]) begin
          core_reset_point(1'(write), offset, CORE_RESET_LENGTHS[l],
                           CORE_RESET_PHASE_PS * (points % CORE_RESET_PHASES), point_failed);
          if (point_failed) begin
            failed_points++;
            $display("core reset sweep: %s, reset of %0d cycles at offset %0d failed",
                     (write != 0) ? "write" : "read", CORE_RESET_LENGTHS[l], offset);
          end
          points++;
        end
      end
    end
    $display(
        "core reset sweep: %0d of %0d points failed, BUSY low at most %0d TCK edges after the reset",
        failed_points, points, busy_edges_max);
  endtask

  // Core reset around the fall of BUSY. The reset starts offset core cycles
  // after the acknowledge, so that the core has dropped its acknowledge in
  // the normal way for most points.
  int late_busy_edges_max = 0;

  task automatic late_reset_point(input bit write, input int offset, input int length,
                                  input int phase, output int verdict);
    logic   [ 7:0] status_seen;
    logic   [47:0] access_seen;
    logic   [11:0] addr;
    logic   [31:0] wdata;
    logic   [31:0] before_value;
    logic   [31:0] after_value;
    time           reset_time;
    time           release_time;
    time           first_fall;
    time           last_fall;
    longint        release_cycle;
    int            busy_tck;
    int            log_size;
    int            performed;
    addr             = write ? 12'h030 : 12'h000;
    wdata            = $urandom | 32'h1;
    after_value      = $urandom | 32'h1;
    before_value     = write ? 32'h0 : ~after_value;
    model_regs[addr] = write ? 32'h0 : before_value;
    log_size         = access_log.size();
    reset_time       = 0;
    release_time     = 0;
    release_cycle    = 0;

    #(phase);
    fork
      net_scan(net_status_open, 1'b1, access_request(1'b1, write, addr, wdata), status_seen,
               access_seen, LATE_RESET_WAIT_TCK);
      begin
        // Past the sample of the update edge itself
        wait (ref_state == S_UPD_DR);
        @(posedge tck);
        #2;
        busy_falls.delete();
        busy_rises.delete();
        wait (tap_ack);
        repeat (offset) @(posedge core_clk);
        #1;
        core_rst_n       = 1'b0;
        model_regs[addr] = write ? 32'h0 : after_value;
        // The core edge that first samples the reset clears the core
        @(posedge core_clk);
        reset_time = $time;
        repeat (length - 1) @(posedge core_clk);
        #1;
        core_rst_n    = 1'b1;
        release_time  = $time;
        release_cycle = longint'(core_cycle);
      end
    join
    net_scan(net_status_open, 1'b1, '0, status_seen, access_seen);

    performed = accesses_since(log_size, release_cycle);
    if (busy_falls.size() == 0) begin
      fail("BUSY never fell in the late reset sweep");
      verdict = -1;
      return;
    end
    first_fall = busy_falls[0];
    last_fall  = busy_falls[$];

    // 0: reset before BUSY fell, 1: may repeat, 2: after the guard
    if (reset_time < first_fall) begin
      verdict = 0;
    end else if (reset_time < first_fall + time'(SPEC_REDO_TCK * 2 * TCK_HALF_PS)) begin
      verdict = 1;
    end else begin
      verdict = 2;
    end
    if (performed > 1 || (verdict == 0 && performed != 1) || (verdict == 2 && performed != 0)) begin
      fail($sformatf("%0d accesses after a core reset %0d ps after BUSY fell", performed,
                     longint'(reset_time) - longint'(first_fall)));
    end
    if (performed == 1) begin
      check_result(access_seen, 1'b0, 1'b0, 1'b0, write ? 32'h0 : after_value, addr,
                   "access repeated after a late core reset");
      if (write && model_regs[addr] !== wdata) begin
        fail("write not repeated after a late core reset");
      end
      // BUSY reads high again until the repeated access, and falls within
      // 16 TCK cycles of the release
      if (first_fall <= reset_time && busy_rises.size() == 0) begin
        fail("BUSY not high again for a repeated access");
      end
      busy_tck = int'((last_fall - release_time + time'(2 * TCK_HALF_PS) - 1)
                      / time'(2 * TCK_HALF_PS));
      late_busy_edges_max = (busy_tck > late_busy_edges_max) ? busy_tck : late_busy_edges_max;
      if (last_fall <= release_time
          || last_fall - release_time > time'(2 * 2 * SPEC_BUSY_TCK * TCK_HALF_PS)) begin
        fail($sformatf("BUSY fell %0d ps after the release of a late core reset",
                       longint'(last_fall) - longint'(release_time)));
      end
    end else begin
      check_result(access_seen, 1'b0, 1'b0, 1'b0, write ? 32'h0 : before_value, addr,
                   "access not repeated after a late core reset");
      if (busy_rises.size() != 0) begin
        fail("BUSY rose again without a repeated access");
      end
    end
  endtask

  task automatic test_late_core_reset();
    int points = 0;
    int verdict;
    int counts[3] = '{0, 0, 0};
    serve_min = 1;
    serve_max = 4;
    for (int write = 0; write < 2; write++) begin
      for (int offset = LATE_RESET_FIRST; offset <= LATE_RESET_LAST; offset++) begin
        foreach (LATE_RESET_LENGTHS[l]) begin
          late_reset_point(1'(write), offset, LATE_RESET_LENGTHS[l],
                           CORE_RESET_PHASE_PS * (points % CORE_RESET_PHASES), verdict);
          if (verdict >= 0) begin
            counts[verdict]++;
          end
          points++;
        end
      end
    end
    if (counts[0] == 0 || counts[2] == 0) begin
      fail("late reset sweep missed the fall of BUSY");
    end
    $display("late core reset sweep: %0d points, %0d before the fall of BUSY, %0d within %0d TCK",
             points, counts[0], counts[1], SPEC_REDO_TCK);
    $display("late core reset sweep: %0d later, BUSY low at most %0d TCK edges after the reset",
             counts[2], late_busy_edges_max);
  endtask

  // Update-DR edges around the fall of BUSY of a slow access. An update in
  // the SPEC_GUARD_TCK cycles after the fall is ignored and sets OVERRUN.
  task automatic test_guard_request();
    logic [ 7:0] status_seen;
    logic [47:0] access_seen;
    logic [31:0] first_rdata;
    time         update_time;
    time         fall_time;
    int          log_size;
    int          delay;
    int          edges;
    int          busy_tck;
    int          scan_tck;
    bit          refused;
    bit          seen_refused_guard = 1'b0;
    bit          seen_taken = 1'b0;
    int          refused_edges[$];

    serve_min = 1000;
    serve_max = 1000;

    // Calibration: BUSY length of the slow access and the update delay of a scan
    fork
      net_scan(net_status_open, 1'b1, access_request(1'b1, 1'b0, 12'h018, 32'h0), status_seen,
               access_seen);
      begin
        wait (ref_state == S_UPD_DR);
        @(posedge tck);
        update_time = $time;
        #2;
        busy_falls.delete();
      end
    join
    fork
      net_scan(net_status_open, 1'b1, '0, status_seen, access_seen);
      begin
        wait (ref_state == S_UPD_DR);
        @(posedge tck);
        scan_tck = int'(($time - update_time) / (2 * TCK_HALF_PS));
      end
    join
    // TCK runs only while the host moves
    for (int n = 0; n < 400 && busy_falls.size() == 0; n++) begin
      idle(1);
    end
    if (busy_falls.size() == 0) begin
      fail("BUSY of the slow access never fell");
      return;
    end
    busy_tck = int'((busy_falls[0] - update_time) / (2 * TCK_HALF_PS));
    idle(8);

    for (int shift = -2; shift <= SPEC_GUARD_TCK + 4; shift++) begin
      log_size    = access_log.size();
      first_rdata = model_read(12'h018);
      delay       = busy_tck - scan_tck + shift;
      fork
        net_scan(net_status_open, 1'b1, access_request(1'b1, 1'b0, 12'h018, 32'h0), status_seen,
                 access_seen, (delay > 0) ? delay : 0);
        begin
          wait (ref_state == S_UPD_DR);
          @(posedge tck);
          #2;
          busy_falls.delete();
        end
      join
      fork
        net_scan(net_status_open, 1'b1, access_request(1'b1, 1'b0, 12'h01C, 32'h0), status_seen,
                 access_seen);
        begin
          wait (ref_state == S_UPD_DR);
          @(posedge tck);
          update_time = $time;
        end
      join
      // A taken second request is slow too
      idle(2 * busy_tck);
      if (busy_falls.size() == 0) begin
        fail("BUSY never fell around a guard request");
        continue;
      end
      fall_time = busy_falls[0];
      edges     = int'((longint'(update_time) - longint'(fall_time)) / (2 * TCK_HALF_PS));
      refused   = (update_time <= fall_time) || (edges <= SPEC_GUARD_TCK);
      net_scan(net_status_open, 1'b1, '0, status_seen, access_seen);
      if (refused) begin
        check_result(access_seen, 1'b0, 1'b0, 1'b1, first_rdata, 12'h018,
                     $sformatf("request %0d TCK edges after BUSY fell", edges));
        if (access_log.size() != log_size + 1) begin
          fail($sformatf("a request %0d TCK edges after BUSY fell reached the core", edges));
        end
        if (update_time > fall_time) begin
          seen_refused_guard = 1'b1;
          refused_edges.push_back(edges);
        end
      end else begin
        check_result(access_seen, 1'b0, 1'b0, 1'b0, model_read(12'h01C), 12'h01C,
                     $sformatf("request %0d TCK edges after BUSY fell", edges));
        if (access_log.size() != log_size + 2) begin
          fail($sformatf("a request %0d TCK edges after BUSY fell was not performed", edges));
        end
        seen_taken = 1'b1;
      end
      // Clears a shown OVERRUN
      net_scan(net_status_open, 1'b1, '0, status_seen, access_seen);
    end
    if (!seen_refused_guard || !seen_taken) begin
      fail("guard request sweep missed the guard or its end");
    end
    $display("guard request sweep: refused %0d updates 1 to %0d TCK edges after BUSY fell (%p)",
             refused_edges.size(), SPEC_GUARD_TCK, refused_edges);
    serve_min = 1;
    serve_max = 4;
  endtask

  // A TAP reset while a request is in flight: at most one access, no result
  task automatic test_tap_reset();
    logic   [ 7:0] status_seen;
    logic   [47:0] access_seen;
    int            log_size;
    longint        trst_cycle;

    for (int variant = 0; variant < 2; variant++) begin
      serve_min = 20;
      serve_max = 20;
      log_size  = access_log.size();
      // Variant 0 resets right after the update edge, variant 1 once the
      // core side has raised its request
      fork
        net_scan(net_status_open, 1'b1, access_request(1'b1, 1'b1, 12'h030, 32'h5A5A_0000 + variant
                 ), status_seen, access_seen);
        begin
          if (variant == 0) begin
            wait (ref_state == S_UPD_DR);
            @(posedge tck);
            #(300);
          end else begin
            wait (tap_req);
            #(700);
          end
          trst_n = 1'b0;
        end
      join
      trst_cycle = longint'(core_cycle);
      repeat (SPEC_RESET_SYNC_CORE) @(posedge core_clk);
      #1;
      if (tap_reset !== 1'b1) begin
        fail("o_tap_reset late after TRST");
      end
      repeat (20) @(posedge core_clk);
      trst_n = 1'b1;
      idle(SPEC_BUSY_TCK + 2);
      if (access_log.size() > log_size + 1) begin
        fail("access performed twice across a TAP reset");
      end
      if (variant == 1 && access_log.size() != log_size + 1) begin
        fail("issued access not performed across a TAP reset");
      end
      foreach (access_log[i]) begin
        if (i >= log_size && access_log[i].cycle > trst_cycle + 8 * 2 * TCK_HALF_PS / (2 * CORE_HALF_PS)) begin
          fail("access performed late after a TAP reset");
        end
      end

      // The first access after the reset ends: the chain is closed again
      serve_min       = 1;
      serve_max       = 4;
      net_status_open = 1'b0;
      net_access_open = 1'b0;
      select_network();
      net_scan(1'b0, 1'b1, '0, status_seen, access_seen);
      net_scan(1'b0, 1'b1, '0, status_seen, access_seen);
      check_result(access_seen, 1'b0, 1'b0, 1'b0, 32'h0, 12'h0, "access segment after TRST");
      access_check(1'b0, 12'h030, 32'h0);
    end
  endtask

  // Test-Logic-Reset through TMS in mid-traffic
  task automatic test_tms_reset();
    logic [  7:0] status_seen;
    logic [ 47:0] access_seen;
    logic [127:0] dout;
    bit           seen_reset;

    // A slow read is still open when the controller reaches the reset state,
    // and its result must never be captured
    serve_min = 200;
    serve_max = 200;
    net_scan(1'b1, 1'b1, access_request(1'b1, 1'b0, 12'h044, 32'h0), status_seen, access_seen);
    seen_reset = 1'b0;
    fork
      begin
        move(1'b1);
        move(1'b1);
        move(1'b1);
        move(1'b1);
        move(1'b1);
        idle(2);
      end
      begin
        wait (ref_state == S_TLR);
        repeat (SPEC_RESET_SYNC_CORE) @(posedge core_clk);
        #1;
        seen_reset = tap_reset;
      end
    join
    if (!seen_reset) begin
      fail("o_tap_reset late after Test-Logic-Reset");
    end
    serve_min = 1;
    serve_max = 4;
    repeat (SPEC_RESET_SYNC_CORE + 1) @(posedge core_clk);
    if (tap_reset !== 1'b0) begin
      fail("o_tap_reset stays high after leaving Test-Logic-Reset");
    end
    scan_dr(128'h0, 32, dout);
    if (dout[31:0] !== SPEC_IDCODE) begin
      fail("Test-Logic-Reset did not select IDCODE");
    end
    net_status_open = 1'b0;
    net_access_open = 1'b0;
    select_network();
    net_scan(1'b0, 1'b1, '0, status_seen, access_seen);
    net_scan(1'b0, 1'b1, '0, status_seen, access_seen);
    check_result(access_seen, 1'b0, 1'b0, 1'b0, 32'h0, 12'h0, "access segment after TLR");
    access_check(1'b0, 12'h040, 32'h0);
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    test_power_up();
    test_idcode_bypass();
    test_network_layout();
    test_random_accesses();
    test_overrun();
    test_core_reset();
    test_core_reset_sweep();
    test_late_core_reset();
    test_guard_request();
    test_tap_reset();
    test_tms_reset();
    if (errors != 0) begin
      $fatal(1, "FAIL tap seed=%0d errors=%0d", seed, errors);
    end
    $display("PASS tap seed=%0d accesses=%0d", seed, access_log.size());
    $finish;
  end

endmodule
