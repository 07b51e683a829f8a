// ============================================================================
// wjr_fail_collect_tb.sv : Fail collector and log with compare records
// ============================================================================

module wjr_fail_collect_tb;

  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;

  localparam int P = NUM_PARTITIONS;
  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int SETTLE_WAIT = 20_000;
  localparam int ERROR_PRINT_LIMIT = 30;
  // A mismatch sampled at a shift edge shows in o_settled within two core
  // synchronizer edges, and the monitor reads it one core edge later
  localparam realtime SETTLE_LAG = 15.0;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic clk_s;
  logic clk_c;
  logic rst_s_n;
  logic rst_c_n;

  initial clk_s = 1'b0;
  always #5 clk_s = ~clk_s;
  initial clk_c = 1'b0;
  always #2.1 clk_c = ~clk_c;

  int unsigned core_cycles;
  always @(posedge clk_c) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > CYCLE_LIMIT) begin
      $display("FAIL wjr_fail_collect_tb: cycle watchdog after %0d core cycles", core_cycles);
      $finish;
    end
  end

  // ==========================================================================
  // Units under test
  // ==========================================================================
  logic        [P-1:0]                      part_en;
  logic        [P-1:0][CHAIN_LEN_WIDTH-1:0] chain_len;
  logic        [P-1:0]                      ckpt_valid;
  logic        [P-1:0]                      ckpt_match;
  logic        [P-1:0][  PATTERN_WIDTH-1:0] ckpt_pattern;
  logic        [P-1:0][     STEP_WIDTH-1:0] ckpt_step;
  logic        [P-1:0][     MISR_WIDTH-1:0] ckpt_signature;
  logic                                     compare;
  logic        [  PATTERN_WIDTH-1:0]        unload_index;
  logic        [SHIFT_CNT_WIDTH-1:0]        obs_step;
  logic        [P-1:0]                      cmp_valid;
  logic        [P-1:0][  COMPACT_WIDTH-1:0] cmp_diff;
  logic        [P-1:0]                      golden_pass;
  logic        [P-1:0]                      golden_fail;
  cmp_status_t [P-1:0]                      cmp_status;
  logic        [P-1:0]                      cmp_fail;
  logic                                     settled;
  logic                                     clear;
  logic                                     clear_ack;
  logic                                     rec_valid;
  logic                                     rec_ready;
  fail_rec_t                                rec_data;
  logic                                     stall;

  logic                                     log_clear;
  logic                                     log_idle;
  logic                                     rd_en;
  logic        [FAIL_ADDR_WIDTH-1:0]        rd_addr;
  logic        [FAIL_WORD_WIDTH-1:0]        rd_data;
  logic        [FAIL_COUNT_WIDTH-1:0]       fail_count;
  logic        [               31:0]        fail_lost;
  logic                                     event_fail;
  logic                                     overflow;

  wjr_fail_collect u_dut (
    .i_clk           (clk_s),
    .i_rst_n         (rst_s_n),
    .i_core_clk      (clk_c),
    .i_core_rst_n    (rst_c_n),
    .i_mode          (MODE_STREAM),
    .i_part_en       (part_en),
    .i_chain_len     (chain_len),
    .i_pattern_count (32'd1),
    .i_compare_valid ('0),
    .i_compare_match ('0),
    .i_misr          ('0),
    .i_ckpt_valid    (ckpt_valid),
    .i_ckpt_match    (ckpt_match),
    .i_ckpt_pattern  (ckpt_pattern),
    .i_ckpt_step     (ckpt_step),
    .i_ckpt_signature(ckpt_signature),
    .i_compare       (compare),
    .i_unload_index  (unload_index),
    .i_obs_step      (obs_step),
    .i_cmp_valid     (cmp_valid),
    .i_cmp_diff      (cmp_diff),
    .o_golden_pass   (golden_pass),
    .o_golden_fail   (golden_fail),
    .o_cmp_status    (cmp_status),
    .o_cmp_fail      (cmp_fail),
    .o_settled       (settled),
    .i_clear         (clear),
    .o_clear_ack     (clear_ack),
    .o_rec_valid     (rec_valid),
    .i_rec_ready     (rec_ready & ~stall),
    .o_rec_data      (rec_data)
  );

  wjr_fail_log u_log (
    .i_clk       (clk_c),
    .i_rst_n     (rst_c_n),
    .i_rec_valid (rec_valid & ~stall),
    .o_rec_ready (rec_ready),
    .i_rec_data  (rec_data),
    .i_log_clear (log_clear),
    .i_flush     (clear),
    .o_idle      (log_idle),
    .i_rd_en     (rd_en),
    .i_rd_addr   (rd_addr),
    .o_rd_data   (rd_data),
    .o_count     (fail_count),
    .o_lost      (fail_lost),
    .o_event_fail(event_fail),
    .o_overflow  (overflow)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Every mismatch driven, in the order in which the log may receive it:
  // by the shift edge that samples it, then by partition
  typedef struct {
    int          edge_index;
    realtime     at;
    int          part;
    int          kind;
    logic [31:0] pattern;
    int          step;
    logic [63:0] signature;
  } mismatch_t;

  mismatch_t   driven         [$];
  mismatch_t   seen           [$];
  longint      none_sum;
  longint      none_max;
  cmp_status_t model          [P];
  realtime     last_drive_at;
  int          shift_edges;
  int          errors;
  bit          monitor_on;
  bit          slow_sink;

  int          fail_events;
  int          overflows;
  int          total_records;
  int          total_lost;
  int          settled_checks;
  int          state_checks;
  int          fifo_full_cycles;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR %0t: %s", $time, message);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("ERROR %0t: more than %0d errors, later ones are counted but not printed", $time,
               ERROR_PRINT_LIMIT);
    end
  endfunction

  // Mismatches sampled SETTLE_LAG or more ago
  int due;

  function automatic void reset_model();
    due         = 0;
    fail_events = 0;
    overflows   = 0;
    driven.delete();
    seen.delete();
    none_sum = 0;
    for (int p = 0; p < P; p++) model[p] = '0;
  endfunction

  function automatic string key(input mismatch_t m);
    return $sformatf("p%0d kind %0d pattern %0d step %0d sig %h", m.part, m.kind, m.pattern,
                     m.step, m.signature);
  endfunction

  // ==========================================================================
  // Shift-side drivers
  // ==========================================================================
  // The sequencer shows step (pattern, step) in one cycle, and the slices
  // present its difference in the next, as the registered compare does
  logic [31:0] shown_pattern;
  int          shown_step;

  task automatic drive_idle();
    ckpt_valid   <= '0;
    ckpt_match   <= '0;
    cmp_valid    <= '0;
    cmp_diff     <= '0;
    shown_pattern = unload_index;
    shown_step    = int'(obs_step);
    @(posedge clk_s);
    shift_edges++;
  endtask

  // One shift cycle: the differences of the step shown last cycle, the
  // checkpoint results and the next step
  task automatic drive_cycle(input logic [P-1:0] valid, input logic [P-1:0][7:0] diff,
                             input logic [P-1:0] ckpt, input logic [31:0] next_pattern,
                             input int next_step);
    mismatch_t m;
    realtime   edge_time;
    // Rising shift edges are at 10k + 5
    edge_time = 10.0 * ($floor(($realtime - 5.0) / 10.0) + 1.0) + 5.0;
    for (int p = 0; p < P; p++) begin
      ckpt_valid[p] <= ckpt[p];
      ckpt_match[p] <= 1'b0;
      if (ckpt[p]) begin
        m.edge_index = shift_edges;
        m.at         = edge_time;
        m.part       = p;
        m.kind       = int'(FAIL_KIND_CHECKPOINT);
        m.pattern    = $urandom;
        m.step       = $urandom_range(0, 255);
        m.signature  = {$urandom, $urandom};
        ckpt_pattern[p]   <= m.pattern;
        ckpt_step[p]      <= 8'(m.step);
        ckpt_signature[p] <= m.signature;
        if (part_en[p]) driven.push_back(m);
      end
    end
    for (int p = 0; p < P; p++) begin
      cmp_valid[p] <= valid[p];
      cmp_diff[p]  <= valid[p] ? diff[p] : 8'h00;
      if (valid[p] && (diff[p] != 0) && part_en[p] && compare) begin
        m.edge_index = shift_edges;
        m.at         = edge_time;
        m.part       = p;
        m.kind       = int'(FAIL_KIND_COMPARE);
        m.pattern    = shown_pattern;
        m.step       = shown_step;
        m.signature  = 64'(diff[p]);
        driven.push_back(m);
        if (!model[p].found) begin
          model[p].found   = 1'b1;
          model[p].pattern = shown_pattern;
          model[p].step    = 8'(shown_step);
        end
        if (model[p].count != '1) model[p].count = model[p].count + 1;
        last_drive_at = edge_time;
      end
      if (ckpt[p] && part_en[p]) last_drive_at = edge_time;
    end
    unload_index <= next_pattern;
    obs_step     <= SHIFT_CNT_WIDTH'(next_step);
    shown_pattern = next_pattern;
    shown_step    = next_step;
    @(posedge clk_s);
    shift_edges++;
  endtask

  // ==========================================================================
  // Record monitor and settle checks
  // ==========================================================================
  always @(posedge clk_c) begin
    stall <= slow_sink ? ($urandom_range(0, 3) != 0) : 1'b0;
    if (rst_c_n && rec_valid && rec_ready && !stall) begin
      mismatch_t r;
      if (rec_data.kind == FAIL_KIND_NONE) begin
        none_sum += longint'(rec_data.pattern);
        if (longint'(rec_data.pattern) > none_max) none_max = longint'(rec_data.pattern);
      end else begin
        r.part      = int'(rec_data.part);
        r.kind      = int'(rec_data.kind);
        r.pattern   = rec_data.pattern;
        r.step      = int'(rec_data.step);
        r.signature = rec_data.signature;
        seen.push_back(r);
      end
    end
    if (rst_s_n && !u_dut.wr_ready && u_dut.out_valid_r) fifo_full_cycles++;
    if (rst_c_n && event_fail) fail_events++;
    if (rst_c_n && overflow) overflows++;
    if (rst_c_n && rst_s_n && (golden_pass != '0 || golden_fail != '0)) begin
      fail("golden result outside an LBIST session");
    end

    // A settled flag covers every mismatch sampled SETTLE_LAG before it
    while ((due < driven.size()) && (driven[due].at <= $realtime - SETTLE_LAG)) due++;
    if (monitor_on && rst_c_n && rst_s_n && settled) begin
      settled_checks++;
      if (longint'(seen.size()) + none_sum < longint'(due)) begin
        fail($sformatf("settled with %0d records and %0d lost of %0d mismatches", seen.size(),
                       none_sum, due));
      end
      if (last_drive_at <= $realtime - SETTLE_LAG) begin
        state_checks++;
        for (int p = 0; p < P; p++) begin
          if (cmp_status[p] != model[p]) begin
            fail($sformatf("settled with partition %0d compare state %h, want %h", p,
                           cmp_status[p], model[p]));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  // Records of one kind leave in the order of their compares, and only lost
  // ones may be missing
  task automatic check_order(input string label, input int kind, input bit lossless);
    int next;
    int kept;
    int total;
    next  = 0;
    kept  = 0;
    total = 0;
    foreach (driven[n]) if (driven[n].kind == kind) total++;
    foreach (seen[n]) begin
      if (seen[n].kind != kind) continue;
      kept++;
      while ((next < driven.size())
             && ((driven[next].kind != kind) || (key(driven[next]) != key(seen[n])))) begin
        if (lossless && (driven[next].kind == kind)) begin
          fail($sformatf("%s: record %s missing in a run that loses none", label,
                         key(driven[next])));
        end
        next++;
      end
      if (next >= driven.size()) begin
        fail($sformatf("%s: record %s out of order or never driven", label, key(seen[n])));
        break;
      end
      next++;
    end
    if (lossless && (kept != total)) begin
      fail($sformatf("%s: %0d of %0d kind %0d records", label, kept, total, kind));
    end
  endtask

  task automatic read_word(input int address, output logic [63:0] data);
    @(posedge clk_c);
    rd_en   <= 1'b1;
    rd_addr <= FAIL_ADDR_WIDTH'(address);
    @(posedge clk_c);
    rd_en <= 1'b0;
    @(posedge clk_c);
    data = rd_data;
  endtask

  // The log holds the first records that reached it, with kind 3 stored
  // like the others
  task automatic check_log(input string label);
    logic [63:0] low;
    logic [63:0] high;
    longint      stored;
    stored = longint'(fail_count);
    if (stored + longint'(fail_lost) != longint'(driven.size())) begin
      fail($sformatf("%s: FAIL_COUNT %0d + FAIL_LOST %0d, want %0d mismatches", label,
                     fail_count, fail_lost, driven.size()));
    end
    if (stored != ((seen.size() < int'(FAIL_LOG_RECORDS)) ? longint'(seen.size())
                                                          : longint'(FAIL_LOG_RECORDS))) begin
      fail($sformatf("%s: %0d records stored of %0d received", label, stored, seen.size()));
    end
    if (!log_idle) fail({label, ": log busy after the session settled"});
    if (fail_events != int'(stored)) begin
      fail($sformatf("%s: %0d fail events for %0d stored records", label, fail_events, stored));
    end
    if ((overflows != 0) != (fail_lost != 0)) begin
      fail($sformatf("%s: %0d overflow pulses with FAIL_LOST %0d", label, overflows, fail_lost));
    end
    for (int n = 0; n < int'(stored); n++) begin
      if ((n % 5 != 0) && (n != int'(stored) - 1)) continue;
      read_word(2 * n, low);
      read_word(2 * n + 1, high);
      if ((int'(low[2:0]) != seen[n].part) || (int'(low[5:4]) != seen[n].kind)
          || (int'(low[23:16]) != seen[n].step) || (low[63:32] != seen[n].pattern)
          || (high != seen[n].signature)) begin
        fail($sformatf("%s: log record %0d %h_%h, want %s", label, n, high, low, key(seen[n])));
      end
    end
  endtask

  task automatic wait_settled(input string label);
    int waited;
    waited = 0;
    repeat (8) @(posedge clk_c);
    while (!settled && (waited < SETTLE_WAIT)) begin
      @(posedge clk_c);
      waited++;
    end
    if (!settled) fail({label, ": never settled"});
    repeat (4) @(posedge clk_c);
  endtask

  task automatic check_state(input string label);
    for (int p = 0; p < P; p++) begin
      if ((cmp_status[p] != model[p]) || (cmp_fail[p] != model[p].found)) begin
        fail($sformatf("%s: partition %0d compare state %h, want %h", label, p, cmp_status[p],
                       model[p]));
      end
    end
  endtask

  // Clear step as the session controller runs it
  task automatic clear_step(input string label);
    int waited;
    @(posedge clk_c);
    clear  <= 1'b1;
    waited = 0;
    while (!clear_ack && (waited < SETTLE_WAIT)) begin
      @(posedge clk_c);
      waited++;
    end
    if (!clear_ack) fail({label, ": clear never acknowledged"});
    for (int p = 0; p < P; p++) begin
      if ((cmp_status[p] != '0) || cmp_fail[p]) fail({label, ": compare state after the clear"});
    end
    clear <= 1'b0;
    waited = 0;
    while (clear_ack && (waited < 100)) begin
      @(posedge clk_c);
      waited++;
    end
    if (clear_ack) fail({label, ": acknowledge stays high"});
  endtask

  task automatic log_clear_pulse();
    @(posedge clk_c);
    log_clear <= 1'b1;
    @(posedge clk_c);
    log_clear <= 1'b0;
    @(posedge clk_c);
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================
  typedef enum int {
    RUN_SPARSE,
    RUN_BURST,
    RUN_MIXED,
    RUN_LAST_STEP,
    RUN_ABORT,
    RUN_RESET,
    RUN_SATURATE
  } run_e;

  // Walks patterns of len steps and calls drive_cycle for each step
  logic [31:0] walk_pattern;
  int          walk_step;
  int          walk_len;

  task automatic walk(input logic [P-1:0] valid, input logic [P-1:0][7:0] diff,
                      input logic [P-1:0] ckpt);
    walk_step++;
    if (walk_step == walk_len) begin
      walk_step = 0;
      walk_pattern++;
    end
    drive_cycle(valid, diff, ckpt, walk_pattern, walk_step);
  endtask

  function automatic logic [7:0] random_diff(input int percent);
    if ($urandom_range(1, 100) > percent) return 8'h00;
    return 8'($urandom_range(1, 255));
  endfunction

  task automatic run(input run_e kind, input string label);
    logic [P-1:0][7:0] diff;
    logic [P-1:0]      valid;
    logic [P-1:0]      ckpt;
    int                steps;
    int                reset_at;
    bit                lossless;

    log_clear_pulse();
    reset_model();
    monitor_on   = 1'b1;
    walk_pattern = $urandom_range(0, 1000);
    walk_step    = 0;
    walk_len     = $urandom_range(3, 256);
    lossless     = 1'b0;
    part_en      = '1;
    if (kind == RUN_MIXED) part_en = P'($urandom) | P'(1);

    unique case (kind)
      // One partition at a time, each partition P cycles apart
      RUN_SPARSE: begin
        lossless = 1'b1;
        steps    = 600;
        for (int t = 0; t < steps; t++) begin
          diff  = '0;
          valid = '1;
          diff[t%P] = random_diff(60);
          walk(valid, diff, '0);
        end
      end

      // Every partition fails on every step of several patterns, so most
      // compare records are lost and the lost count passes 255
      RUN_BURST: begin
        steps = 400 + $urandom_range(0, 300);
        for (int t = 0; t < steps; t++) begin
          valid = '1;
          for (int p = 0; p < P; p++) diff[p] = random_diff(97);
          walk(valid, diff, '0);
        end
      end

      // Compare and checkpoint mismatches together under backpressure
      RUN_MIXED: begin
        steps = 800;
        for (int t = 0; t < steps; t++) begin
          valid = P'($urandom);
          for (int p = 0; p < P; p++) diff[p] = random_diff(30);
          ckpt = '0;
          if ($urandom_range(0, 9) == 0) ckpt = P'($urandom);
          walk(valid, diff, ckpt);
        end
      end

      // Mismatches on the first and last step only, in three partitions
      RUN_LAST_STEP: begin
        lossless = 1'b1;
        walk_len = 16;
        for (int t = 0; t < 4 * walk_len; t++) begin
          valid = '1;
          diff  = '0;
          if ((walk_step == 0) || (t == 4 * walk_len - 1)) begin
            for (int p = 0; p < 3; p++) diff[(p*3)%P] = random_diff(100);
          end
          walk(valid, diff, '0);
        end
      end

      // Records still queued when the clear step of an aborted session begins
      RUN_ABORT: begin
        steps = 200;
        for (int t = 0; t < steps; t++) begin
          valid = '1;
          for (int p = 0; p < P; p++) diff[p] = random_diff(90);
          walk(valid, diff, P'($urandom_range(0, 1)));
        end
      end

      // Both resets in mid-traffic, then a mismatch in the first cycle after them
      RUN_RESET: begin
        reset_at = $urandom_range(50, 150);
        for (int t = 0; t < reset_at; t++) begin
          valid = '1;
          for (int p = 0; p < P; p++) diff[p] = random_diff(90);
          walk(valid, diff, '0);
        end
        monitor_on = 1'b0;
        rst_s_n    <= 1'b0;
        rst_c_n    <= 1'b0;
        drive_idle();
        drive_idle();
        reset_model();
        last_drive_at = 0.0;
        valid = '0;
        diff  = '0;
        walk(valid, diff, '0);
        rst_s_n <= 1'b1;
        rst_c_n <= 1'b1;
        // First shift cycle after the reset carries a difference
        valid = '1;
        diff  = '0;
        diff[$urandom_range(0, P - 1)] = random_diff(100);
        walk(valid, diff, '0);
        monitor_on = 1'b1;
        for (int t = 0; t < 40; t++) walk('1, '0, '0);
      end

      // Counts preset near the limit, because four billion steps take too
      // long to simulate. The preset is forced with the checks off, since
      // the state may not move without a mismatch.
      RUN_SATURATE: begin
        cmp_status_t [P-1:0] preset;
        for (int p = 0; p < P; p++) begin
          preset[p].found   = 1'b1;
          preset[p].pattern = $urandom;
          preset[p].step    = 8'($urandom);
          preset[p].count   = 32'hFFFF_FFFF - 32'($urandom_range(0, 3));
        end
        monitor_on = 1'b0;
        @(negedge clk_s);
        $assertoff;
        force u_dut.cmp_status_r = preset;
        @(negedge clk_s);
        release u_dut.cmp_status_r;
        for (int p = 0; p < P; p++) model[p] = preset[p];
        @(negedge clk_s);
        monitor_on = 1'b1;
        $asserton;
        for (int t = 0; t < 40; t++) begin
          valid = '1;
          for (int p = 0; p < P; p++) diff[p] = random_diff(50);
          walk(valid, diff, '0);
        end
        for (int p = 0; p < P; p++) begin
          if (model[p].count != 32'hFFFF_FFFF) fail({label, ": model count below the limit"});
        end
      end

      default: begin
      end
    endcase
    drive_idle();

    if (kind == RUN_ABORT) begin
      monitor_on = 1'b0;
      clear_step(label);
      repeat (8) @(posedge clk_c);
      if (longint'(fail_count) + longint'(fail_lost) != longint'(driven.size())) begin
        fail($sformatf("%s: FAIL_COUNT %0d + FAIL_LOST %0d after the clear, want %0d", label,
                       fail_count, fail_lost, driven.size()));
      end
      check_order(label, int'(FAIL_KIND_COMPARE), 1'b0);
      check_order(label, int'(FAIL_KIND_CHECKPOINT), 1'b0);
    end else begin
      wait_settled(label);
      check_state(label);
      if (longint'(seen.size()) + none_sum != longint'(driven.size())) begin
        fail($sformatf("%s: %0d records and %0d lost, want %0d", label, seen.size(), none_sum,
                       driven.size()));
      end
      check_order(label, int'(FAIL_KIND_COMPARE), lossless);
      check_order(label, int'(FAIL_KIND_CHECKPOINT), lossless);
      check_log(label);
      monitor_on = 1'b0;
      clear_step(label);
    end
    total_records += seen.size();
    total_lost += int'(none_sum);
    if ((kind == RUN_BURST) && (none_sum <= 255)) begin
      fail($sformatf("%s: only %0d records lost", label, none_sum));
    end
    monitor_on = 1'b0;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int seed;
    run_e order[$];

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors           = 0;
    core_cycles      = 0;
    shift_edges      = 0;
    total_records    = 0;
    total_lost       = 0;
    settled_checks   = 0;
    state_checks     = 0;
    fifo_full_cycles = 0;
    none_max         = 0;
    monitor_on       = 1'b0;
    slow_sink        = 1'b0;
    last_drive_at    = 0.0;
    part_en          = '1;
    chain_len        = '0;
    compare          = 1'b1;
    clear            = 1'b0;
    log_clear        = 1'b0;
    rd_en            = 1'b0;
    rd_addr          = '0;
    ckpt_valid       = '0;
    ckpt_match       = '0;
    ckpt_pattern     = '0;
    ckpt_step        = '0;
    ckpt_signature   = '0;
    cmp_valid        = '0;
    cmp_diff         = '0;
    unload_index     = '0;
    obs_step         = '0;
    shown_pattern    = '0;
    shown_step       = 0;
    rst_s_n          = 1'b0;
    rst_c_n          = 1'b0;
    reset_model();
    repeat (4) @(posedge clk_s);
    rst_s_n <= 1'b1;
    rst_c_n <= 1'b1;
    repeat (4) @(posedge clk_s);

    for (int round = 0; round < 2; round++) begin
      order.push_back(RUN_SPARSE);
      order.push_back(RUN_BURST);
      order.push_back(RUN_MIXED);
      order.push_back(RUN_LAST_STEP);
      order.push_back(RUN_ABORT);
      order.push_back(RUN_RESET);
    end
    order.push_back(RUN_SATURATE);
    foreach (order[n]) begin
      slow_sink = (order[n] != RUN_SPARSE) && (order[n] != RUN_LAST_STEP) && (n % 2 == 1);
      run(order[n], $sformatf("%s round %0d", order[n].name(), n / 6));
    end

    if (fifo_full_cycles == 0) fail("the record FIFO was never full");
    if (none_max <= 255) fail("no lost count above 255 left the collector");
    if (settled_checks == 0 || state_checks == 0) fail("the settle monitor never checked");
    if (errors == 0) begin
      $display(
          "PASS wjr_fail_collect_tb: %0d records, %0d lost (largest count %0d), %0d settled checks, %0d full-FIFO cycles, seed %0d",
          total_records, total_lost, none_max, settled_checks, fifo_full_cycles, seed);
    end else begin
      $display("FAIL wjr_fail_collect_tb: %0d errors, seed %0d", errors, seed);
    end
    $finish;
  end

endmodule
