// ============================================================================
// wjr_tb_selftest.sv : Standalone check of the testbench models
// ============================================================================

`timescale 1ps / 1ps

module wjr_tb_selftest;

  import wjr_lbist_pkg::NUM_DOMAINS;
  import wjr_lbist_pkg::MAX_CHAIN_LEN;
  import wjr_tb_pkg::*;

  localparam int unsigned CHAINS = 64;
  localparam int unsigned LENGTH = 40;
  localparam int unsigned PACKETS = 200;
  localparam longint WATCHDOG = 200000;

  int unsigned                   failures = 0;
  int unsigned                   checks = 0;

  // ==========================================================================
  // Clocks
  // ==========================================================================
  logic                          core_clk;
  logic        [NUM_DOMAINS-1:0] func_clk;
  logic                          tester_clk;
  logic                          tck;
  logic                          rst_n = 1'b0;

  wjr_tb_clk_src u_clk (
    .o_core_clk  (core_clk),
    .o_func_clk  (func_clk),
    .o_tester_clk(tester_clk),
    .o_tck       (tck)
  );

  longint cycle = 0;
  always @(posedge core_clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("FAIL wjr_tb_selftest: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ==========================================================================
  // DMA source into DMA sink
  // ==========================================================================
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;

  wjr_tb_dma_src u_src (
    .i_clk   (core_clk),
    .i_rst_n (rst_n),
    .o_tvalid(tvalid),
    .i_tready(tready),
    .o_tdata (tdata),
    .o_tlast (tlast)
  );

  wjr_tb_dma_sink u_sink (
    .i_clk   (core_clk),
    .i_rst_n (rst_n),
    .i_tvalid(tvalid),
    .o_tready(tready),
    .i_tdata (tdata),
    .i_tlast (tlast)
  );

  // ==========================================================================
  // Partition under a generated clock
  // ==========================================================================
  logic [NUM_DOMAINS-1:0] part_clk = '0;
  logic                   scan_en = 1'b0;
  logic                   test_mode = 1'b0;
  logic [     CHAINS-1:0] scan_in = '0;
  logic [     CHAINS-1:0] scan_out;

  wjr_tb_partition #(
    .NUM_CHAINS(CHAINS)
  ) u_part (
    .i_part_clk (part_clk),
    .i_scan_en  (scan_en),
    .i_test_mode(test_mode),
    .i_scan_in  (scan_in),
    .o_scan_out (scan_out)
  );

  wjr_tb_clk_mon #(
    .NUM_PARTITIONS(1)
  ) u_mon (
    .i_part_clk (part_clk),
    .i_scan_en  (scan_en),
    .i_test_mode(test_mode)
  );

  // ==========================================================================
  // APB master against a small slave
  // ==========================================================================
  // The slave inserts one wait state on odd words below 0x010 and errors
  // above 0x800.
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic [31:0] slave_mem           [1024];
  logic        slave_waited = 1'b0;

  wjr_tb_apb_master u_apb (
    .i_clk    (core_clk),
    .o_psel   (psel),
    .o_penable(penable),
    .o_pwrite (pwrite),
    .o_paddr  (paddr),
    .o_pwdata (pwdata),
    .o_pstrb  (pstrb),
    .o_pprot  (pprot),
    .i_prdata (prdata),
    .i_pready (pready),
    .i_pslverr(pslverr)
  );

  always_comb begin
    pready  = psel && penable && (!paddr[2] || paddr[11:4] != 8'h00 || slave_waited);
    pslverr = pready && paddr[11];
    prdata  = pready ? slave_mem[paddr[11:2]] : 32'h0;
  end

  always @(posedge core_clk) begin
    slave_waited <= psel && penable && !pready;
    if (pready && pwrite && !paddr[11]) slave_mem[paddr[11:2]] <= pwdata;
  end

  // ==========================================================================
  // Safety manager against a scripted requester
  // ==========================================================================
  logic sm_req = 1'b0;
  logic sm_gnt;
  logic sm_done = 1'b0;
  logic sm_pass = 1'b0;

  wjr_tb_safety_mgr u_sm (
    .i_clk  (core_clk),
    .i_rst_n(rst_n),
    .i_req  (sm_req),
    .o_gnt  (sm_gnt),
    .i_done (sm_done),
    .i_pass (sm_pass)
  );

  // ==========================================================================
  // Interrupt monitor against the slave's words
  // ==========================================================================
  // Words 5 to 7 of the slave stand for ERROR, EVENT and IRQ_ENABLE, and the
  // interrupt follows them one cycle later. The broken modes tie it low,
  // ignore the enables, or follow the words in the same cycle or two cycles
  // later.
  typedef enum int unsigned {
    IRQ_GOOD,
    IRQ_TIED_LOW,
    IRQ_NO_ENABLE,
    IRQ_EARLY,
    IRQ_LATE
  } irq_mode_e;

  logic      irq;
  logic      irq_level;
  logic      irq_registered = 1'b0;
  logic      irq_late = 1'b0;
  irq_mode_e irq_mode = IRQ_GOOD;

  always_comb begin
    logic [31:0] error;
    logic [31:0] event_bits;
    logic [31:0] enable;
    error      = slave_mem[REG_ERROR[11:2]];
    event_bits = slave_mem[REG_EVENT[11:2]];
    enable     = slave_mem[REG_IRQ_ENABLE[11:2]];
    case (irq_mode)
      IRQ_TIED_LOW:  irq_level = 1'b0;
      IRQ_NO_ENABLE: irq_level = |{event_bits[1:0], error[15:0]};
      default:       irq_level = |{event_bits[1:0] & enable[17:16], error[15:0] & enable[15:0]};
    endcase
  end

  always @(posedge core_clk) begin
    irq_registered <= irq_level;
    irq_late       <= irq_registered;
  end

  assign irq = (irq_mode == IRQ_EARLY) ? irq_level : (irq_mode == IRQ_LATE) ? irq_late :
      irq_registered;

  wjr_tb_irq_mon u_irqmon (
    .i_clk    (core_clk),
    .i_rst_n  (rst_n),
    .i_psel   (psel),
    .i_penable(penable),
    .i_pwrite (pwrite),
    .i_paddr  (paddr),
    .i_prdata (prdata),
    .i_pready (pready),
    .i_irq    (irq)
  );

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= ERROR_PRINT_LIMIT) begin
        $display("ERROR selftest: %s", what);
      end else if (failures == ERROR_PRINT_LIMIT + 1) begin
        $display(
            "ERROR selftest: more than %0d failed checks, later ones are counted but not printed",
            ERROR_PRINT_LIMIT);
      end
    end
  endtask

  // ==========================================================================
  // Stream loopback
  // ==========================================================================
  task automatic stream_loopback();
    logic         [63:0] sent                        [$][$];
    wjr_tb_random        generator = new(32'hC0FFEE);
    u_src.valid_percent  = 60;
    u_sink.ready_percent = 70;
    for (int n = 0; n < PACKETS; n++) begin
      logic        [63:0] words                          [$];
      int unsigned        beats = generator.range(1, 12);
      words.delete();
      for (int i = 0; i < beats; i++) words.push_back({generator.next(), generator.next()});
      sent.push_back(words);
      u_src.send(words);
    end
    wait (u_sink.packets.size() == PACKETS);
    repeat (4) @(posedge core_clk);
    for (int n = 0; n < PACKETS; n++) begin
      check(u_sink.packets[n] == sent[n], $sformatf("packet %0d differs", n));
    end
    check(u_sink.protocol_errors == 0, "sink saw a stream rule broken");
    $display("selftest: %0d packets, %0d beats, %0d valid cycles, %0d stalls", PACKETS,
             u_sink.beats_received, u_src.cycles_valid, u_sink.stalled_beats);
  endtask

  // ==========================================================================
  // Partition shift and capture
  // ==========================================================================
  task automatic advance();
    #1000;
    part_clk = '1;
    #1000;
    part_clk = '0;
  endtask

  task automatic pulse(int unsigned domain);
    #1100;
    part_clk[domain] = 1'b1;
    #1042;
    part_clk[domain] = 1'b0;
  endtask

  task automatic partition_check();
    wjr_tb_random                  generator = new(32'hBEEF);
    wjr_tb_part_state              expected = new(CHAINS);
    wjr_tb_part_state              initial_state = new(CHAINS);
    logic             [CHAINS-1:0] stimulus                    [$];
    program_t                      capture_program;
    string                         first;
    int unsigned                   mismatches;

    for (int c = 0; c < CHAINS; c++) begin
      int unsigned cells = (c % 5 == 0) ? LENGTH - (c % 7) : LENGTH;
      u_part.state.set_length(c, cells);
    end
    u_part.state.scramble(generator);
    for (int c = 0; c < CHAINS; c++) begin
      u_part.state.value[c] &= length_mask(u_part.state.length[c]);
      u_part.state.unknown[c] = '0;
    end
    u_part.state.add_x_source(3, 5);
    u_part.state.add_stuck_at(9, 0, 1'b1);
    u_part.refresh();
    initial_state.copy_from(u_part.state);
    #10;

    // Load, with the unload checked against the initial content
    test_mode = 1'b1;
    scan_en   = 1'b1;
    for (int i = 0; i < LENGTH; i++) begin
      logic [CHAINS-1:0] bits;
      for (int w = 0; w < CHAINS / 32; w++) bits[32*w+:32] = generator.next();
      stimulus.push_back(bits);
      scan_in = bits;
      for (int c = 0; c < CHAINS; c++) begin
        logic        leaving;
        int unsigned len = initial_state.length[c];
        leaving = (i < len) ? initial_state.value[c][i] : stimulus[i-len][c];
        if (scan_out[c] !== leaving) begin
          check(1'b0, $sformatf("unload chain %0d advance %0d", c, i));
        end
      end
      advance();
    end
    checks++;

    // Expected load from the stimulus alone
    expected.copy_from(initial_state);
    for (int c = 0; c < CHAINS; c++) begin
      int unsigned len = expected.length[c];
      expected.unknown[c] = '0;
      for (int j = 0; j < LENGTH; j++) begin
        if (j >= LENGTH - len) expected.value[c][j-(LENGTH-len)] = stimulus[j][c];
      end
    end
    mismatches = expected.compare(u_part.state, first);
    check(mismatches == 0, $sformatf("load: %0d cells, first %s", mismatches, first));

    // Capture capture_program 2, 0 x2, 3 x3
    capture_program[0] = '{1'b1, 2, 1};
    capture_program[1] = '{1'b1, 0, 2};
    capture_program[2] = '{1'b1, 3, 3};
    capture_program[3] = '{1'b0, 0, 1};
    scan_en            = 1'b0;
    #500;
    for (int s = 0; s < 3; s++) begin
      for (int n = 0; n < capture_program[s].pulses; n++) pulse(capture_program[s].domain);
    end
    #500;
    scan_en = 1'b1;
    #10;
    expected.capture(capture_program);
    mismatches = expected.compare(u_part.state, first);
    check(mismatches == 0, $sformatf("capture: %0d cells, first %s", mismatches, first));
    check(u_part.state.unknown[3][5] && !u_part.state.unknown[9][0] && u_part.state.value[9][0],
          "X source or stuck-at not applied");

    // Monitor counts
    check(u_mon.window_counts[0].size() == 1, $sformatf(
          "monitor window count %0d", u_mon.window_counts[0].size()));
    if (u_mon.window_counts[0].size() == 1) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        check(u_mon.window_counts[0][0][d] == program_pulses(capture_program, d), $sformatf(
              "monitor pulses of domain %0d", d));
      end
    end

    // A second capture pulse must change the state
    expected.copy_from(u_part.state);
    expected.pulse(0);
    mismatches = expected.compare(u_part.state, first);
    check(mismatches != 0, "second pulse left the state unchanged");
    test_mode = 1'b0;
    scan_en   = 1'b0;
  endtask

  task automatic apb_check();
    logic [31:0] data;
    for (int i = 0; i < 8; i++) u_apb.write(12'(4 * i), 32'hA5A5_0000 + i);
    for (int i = 0; i < 8; i++) begin
      u_apb.read(12'(4 * i), data);
      check(data == 32'hA5A5_0000 + i, $sformatf("APB readback of word %0d", i));
    end
    u_apb.write(12'h804, 32'h1, 1'b1);
    u_apb.read(12'h800, data, 1'b1);
    check(u_apb.errors == 0, "APB master flagged an error");
    u_apb.write(12'h808, 32'h1);
    check(u_apb.errors == 1, "APB master missed an unexpected PSLVERR");
    u_apb.errors = 0;
  endtask

  task automatic irq_read_all();
    logic [31:0] data;
    u_apb.read(REG_ERROR, data);
    u_apb.read(REG_EVENT, data);
    u_apb.read(REG_IRQ_ENABLE, data);
  endtask

  task automatic irq_check();
    u_apb.write(REG_ERROR, 32'h0000_1000);
    u_apb.write(REG_EVENT, 32'h0000_0002);
    u_apb.write(REG_IRQ_ENABLE, 32'h0000_1000);
    irq_read_all();
    u_apb.write(REG_IRQ_ENABLE, 32'h0002_0000);
    irq_read_all();
    u_apb.write(REG_IRQ_ENABLE, 32'h0001_0FFF);
    irq_read_all();
    check(u_irqmon.errors == 0 && u_irqmon.high_checks != 0 && u_irqmon.low_checks != 0,
          "interrupt monitor against a correct interrupt");

    // Each broken mode must be reported
    irq_mode = IRQ_NO_ENABLE;
    irq_read_all();
    check(u_irqmon.errors != 0, "interrupt monitor missed an interrupt that ignores its enables");
    u_irqmon.errors = 0;
    irq_mode        = IRQ_TIED_LOW;
    u_apb.write(REG_IRQ_ENABLE, 32'h0000_1000);
    irq_read_all();
    check(u_irqmon.errors != 0, "interrupt monitor missed an interrupt tied low");
    u_irqmon.errors = 0;
    irq_mode        = IRQ_GOOD;

    // A pending bit cleared by a write and the registers read back-to-back
    // after it. The mode changes while every mode gives the same level.
    for (int mode = IRQ_GOOD; mode <= IRQ_LATE; mode++) begin
      if (mode == IRQ_TIED_LOW || mode == IRQ_NO_ENABLE) continue;
      u_apb.write(REG_EVENT, 32'h0);
      u_apb.write(REG_ERROR, 32'h0000_1000);
      repeat (4) @(posedge core_clk);
      irq_mode = irq_mode_e'(mode);
      irq_read_all();
      u_apb.write(REG_ERROR, 32'h0);
      irq_read_all();
      repeat (4) @(posedge core_clk);
      check((u_irqmon.errors == 0) == (mode == IRQ_GOOD), $sformatf(
            "interrupt monitor gave %0d errors for mode %s of a cleared bit",
            u_irqmon.errors,
            irq_mode.name()
            ));
      u_irqmon.errors = 0;
      irq_mode        = IRQ_GOOD;
    end
  endtask

  task automatic sm_check();
    u_sm.grant_delay   = 5;
    u_sm.release_delay = 3;
    @(negedge core_clk);
    sm_req = 1'b1;
    wait (sm_gnt);
    repeat (10) @(negedge core_clk);
    sm_done = 1'b1;
    sm_pass = 1'b1;
    wait (!sm_gnt);
    @(posedge core_clk);
    @(negedge core_clk);
    sm_req  = 1'b0;
    sm_done = 1'b0;
    sm_pass = 1'b0;
    repeat (4) @(negedge core_clk);
    check(u_sm.grants == 1 && u_sm.dones == 1 && u_sm.last_pass, "SM handshake record");
    check(u_sm.errors == 0, "SM flagged a correct handshake");

    // Revocation
    u_sm.revoke_after = 6;
    sm_req            = 1'b1;
    wait (sm_gnt);
    wait (!sm_gnt);
    repeat (3) @(negedge core_clk);
    sm_req = 1'b0;
    repeat (4) @(negedge core_clk);
    check(u_sm.revocations == 1 && u_sm.errors == 0, "SM revocation");
    u_sm.revoke_after = 0;

    // A request that rises with the grant still high must be flagged
    sm_req            = 1'b1;
    wait (sm_gnt);
    @(negedge core_clk);
    sm_done = 1'b1;
    @(negedge core_clk);
    sm_req  = 1'b0;
    sm_done = 1'b0;
    @(negedge core_clk);
    sm_req = 1'b1;
    repeat (2) @(negedge core_clk);
    check(u_sm.errors != 0, "SM missed a broken handshake");
    u_sm.errors = 0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    u_mon.shift_high = 1000;
    u_mon.shift_low  = 1000;
    repeat (5) @(posedge core_clk);
    rst_n = 1'b1;
    stream_loopback();
    apb_check();
    irq_check();
    sm_check();
    partition_check();
    if (failures == 0 && u_mon.errors == 0 && u_apb.errors == 0) begin
      $display("PASS wjr_tb_selftest: %0d checks", checks);
    end else begin
      $display("FAIL wjr_tb_selftest: %0d of %0d checks failed, %0d clock errors", failures,
               checks, u_mon.errors);
    end
    $finish;
  end

endmodule
