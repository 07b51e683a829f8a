// ============================================================================
// wjr_fifo_dc_tb.sv : Dual-clock FIFO random testbench
// ============================================================================

module wjr_fifo_dc_tb #(
  parameter int unsigned WIDTH  = 64,
  parameter int unsigned DEPTH  = 128,
  parameter int unsigned EPOCHS = 24
);

  localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH) + 1;
  localparam int unsigned EPOCH_CYCLES = 1500;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned SEQ_WIDTH = (WIDTH < 16) ? WIDTH : 16;

  typedef logic [WIDTH-1:0] word_t;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic        wr_clk = 1'b0;
  logic        rd_clk = 1'b0;
  int unsigned wr_half_ps = 1001;
  int unsigned rd_half_ps = 1001;

  logic        wr_rst_n = 1'b0;
  logic        rd_rst_n = 1'b0;

  always #(wr_half_ps) wr_clk = ~wr_clk;
  always #(rd_half_ps) rd_clk = ~rd_clk;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                    wr_valid;
  logic                    wr_ready;
  word_t                   wr_data;
  logic  [LEVEL_WIDTH-1:0] wr_level;
  logic                    wr_empty;
  logic                    rd_valid;
  logic                    rd_ready;
  word_t                   rd_data;
  logic  [LEVEL_WIDTH-1:0] rd_level;
  logic                    rd_flush;

  wjr_fifo_dc #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .i_wr_clk  (wr_clk),
    .i_wr_rst_n(wr_rst_n),
    .i_wr_valid(wr_valid),
    .o_wr_ready(wr_ready),
    .i_wr_data (wr_data),
    .o_wr_level(wr_level),
    .o_wr_empty(wr_empty),
    .i_rd_clk  (rd_clk),
    .i_rd_rst_n(rd_rst_n),
    .o_rd_valid(rd_valid),
    .i_rd_ready(rd_ready),
    .o_rd_data (rd_data),
    .o_rd_level(rd_level),
    .i_rd_flush(rd_flush)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  word_t       expected_q             [$];
  longint      push_count = 0;
  longint      pop_count = 0;
  longint      discard_count = 0;
  longint      ignored_pops = 0;
  int unsigned full_hits = 0;
  int unsigned empty_hits = 0;
  int unsigned flush_count = 0;
  int unsigned reset_count = 0;
  int unsigned first_cycle_pushes = 0;
  int unsigned seq_number = 0;

  // Traffic controls, set by the sequencer
  int unsigned wr_rate;
  int unsigned rd_rate;
  bit          wr_stop;
  bit          reset_window;
  bit          flushing;
  bit          wr_first_cycle;

  // Words pushed and popped as seen by this testbench
  function automatic longint occupancy();
    return push_count - pop_count - discard_count;
  endfunction

  function automatic word_t next_word();
    word_t word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | word_t'($urandom);
    end
    word[SEQ_WIDTH-1:0] = seq_number[SEQ_WIDTH-1:0];
    seq_number++;
    return word;
  endfunction

  // ==========================================================================
  // Write side driver and checks
  // ==========================================================================
  always @(posedge wr_clk) begin
    // Checks use the values from before this edge
    if (!wr_rst_n) begin
      if (wr_ready) begin
        $fatal(1, "FAIL: o_wr_ready high during write reset");
      end
    end else begin
      if (wr_first_cycle) begin
        wr_first_cycle = 1'b0;
        if (!(wr_valid && wr_ready)) begin
          $fatal(1, "FAIL: write not accepted in the first cycle after reset");
        end
        first_cycle_pushes++;
      end

      if (!reset_window && !flushing) begin
        if (int'(wr_level) > DEPTH) begin
          $fatal(1, "FAIL: o_wr_level %0d above depth", wr_level);
        end
        if (longint'(wr_level) < occupancy()) begin
          $fatal(1, "FAIL: o_wr_level %0d below occupancy %0d", wr_level, occupancy());
        end
        if (!wr_ready && (int'(wr_level) != DEPTH)) begin
          $fatal(1, "FAIL: not ready with o_wr_level %0d", wr_level);
        end
        if (wr_empty && (occupancy() != 0)) begin
          $fatal(1, "FAIL: o_wr_empty with %0d words unread", occupancy());
        end
      end

      if (wr_valid && wr_ready) begin
        if (occupancy() >= longint'(DEPTH)) begin
          $fatal(1, "FAIL: write accepted with %0d words stored", occupancy());
        end
        expected_q.push_back(wr_data);
        push_count++;
      end
      if (wr_valid && !wr_ready) begin
        full_hits++;
      end
    end

    // Hold a word until it is taken, and through reset
    if (wr_stop) begin
      wr_valid <= 1'b0;
    end else if (!wr_rst_n) begin
      if (!wr_valid) begin
        wr_valid <= 1'b1;
        wr_data  <= next_word();
      end
    end else if (!wr_valid || wr_ready) begin
      wr_valid <= ($urandom_range(99) < wr_rate);
      wr_data  <= next_word();
    end
  end

  // ==========================================================================
  // Read side driver and checks
  // ==========================================================================
  always @(posedge rd_clk) begin
    word_t expected;

    if (!rd_rst_n) begin
      if (rd_valid) begin
        $fatal(1, "FAIL: o_rd_valid high during read reset");
      end
    end else begin
      if (rd_flush && rd_valid) begin
        $fatal(1, "FAIL: o_rd_valid high during flush");
      end

      if (!reset_window && (longint'(rd_level) > occupancy())) begin
        $fatal(1, "FAIL: o_rd_level %0d above occupancy %0d", rd_level, occupancy());
      end

      if (rd_valid && rd_ready) begin
        if (reset_window) begin
          // One side is already in reset, so the other side's view is void
          ignored_pops++;
        end else begin
          if (expected_q.size() == 0) begin
            $fatal(1, "FAIL: read %h from an empty FIFO", rd_data);
          end
          expected = expected_q.pop_front();
          if (rd_data !== expected) begin
            $fatal(1, "FAIL: read %h, expected %h (pop %0d)", rd_data, expected, pop_count);
          end
          pop_count++;
        end
      end

      if (!rd_valid && (occupancy() == 0) && !reset_window) begin
        empty_hits++;
      end
    end

    rd_ready <= ($urandom_range(99) < rd_rate);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  int unsigned stall_cycles = 0;
  longint      total_rd_cycles = 0;

  always @(posedge rd_clk) begin
    total_rd_cycles++;
    if ((occupancy() > 0) && !rd_valid && !reset_window && !rd_flush && rd_rst_n) begin
      stall_cycles++;
    end else begin
      stall_cycles = 0;
    end
    if (stall_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: watchdog, %0d words stuck for %0d read cycles", occupancy(), stall_cycles);
    end
    if (total_rd_cycles > (longint'(EPOCHS) + 2) * longint'(EPOCH_CYCLES) * 40) begin
      $fatal(1, "FAIL: watchdog, run exceeded its cycle limit");
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  task automatic pick_clocks();
    // Odd half periods keep the two clocks from sharing most edges
    wr_half_ps = 2 * $urandom_range(200, 3000) + 1;
    rd_half_ps = 2 * $urandom_range(200, 3000) + 1;
  endtask

  task automatic pick_rates();
    case ($urandom_range(
        3
    ))
      0: begin
        wr_rate = 100;
        rd_rate = $urandom_range(5, 30);
      end
      1: begin
        wr_rate = $urandom_range(5, 30);
        rd_rate = 100;
      end
      2: begin
        wr_rate = 100;
        rd_rate = 100;
      end
      default: begin
        wr_rate = $urandom_range(20, 90);
        rd_rate = $urandom_range(20, 90);
      end
    endcase
  endtask

  task automatic wait_wr(int unsigned cycles);
    repeat (cycles) @(posedge wr_clk);
  endtask

  task automatic wait_rd(int unsigned cycles);
    repeat (cycles) @(posedge rd_clk);
  endtask

  // Clear protocol: stop writing, flush until both sides report empty
  task automatic do_flush();
    int unsigned cycles;

    wr_stop  = 1'b1;
    flushing = 1'b1;
    wait_wr(2);
    @(posedge rd_clk);
    rd_flush <= 1'b1;
    cycles = 0;
    do begin
      @(posedge rd_clk);
      cycles++;
      if (cycles > 4 * DEPTH + 64) begin
        $fatal(1, "FAIL: watchdog, flush did not complete");
      end
    end while (!(wr_empty && (rd_level == '0)));
    rd_flush <= 1'b0;
    @(posedge rd_clk);

    discard_count += longint'(expected_q.size());
    expected_q.delete();
    flush_count++;
    flushing = 1'b0;
    wr_stop  = 1'b0;
  endtask

  // Both sides reset in mid-traffic with overlapping resets
  task automatic do_reset();
    reset_window = 1'b1;
    if ($urandom_range(1) != 0) begin
      @(posedge wr_clk);
      wr_rst_n <= 1'b0;
      wait_rd($urandom_range(0, 3));
      @(posedge rd_clk);
      rd_rst_n <= 1'b0;
    end else begin
      @(posedge rd_clk);
      rd_rst_n <= 1'b0;
      wait_wr($urandom_range(0, 3));
      @(posedge wr_clk);
      wr_rst_n <= 1'b0;
    end
    wait_wr(3);
    wait_rd(3);

    // Both sides are in reset here
    discard_count += longint'(expected_q.size());
    expected_q.delete();
    reset_count++;
    pick_clocks();
    wait_wr(2);
    wait_rd(2);

    // A write is waiting for the first cycle after reset
    wr_stop = 1'b0;
    if ($urandom_range(1) != 0) begin
      release_wr();
      wait_wr($urandom_range(0, 4));
      release_rd();
    end else begin
      release_rd();
      wait_rd($urandom_range(0, 4));
      release_wr();
    end
  endtask

  task automatic release_wr();
    @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    wr_first_cycle = 1'b1;
    reset_window   = !rd_rst_n;
  endtask

  task automatic release_rd();
    @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    reset_window = !wr_rst_n;
    @(posedge rd_clk);
    if (rd_valid) begin
      $fatal(1, "FAIL: data visible in the first read cycle after reset");
    end
  endtask

  task automatic drain();
    int unsigned cycles;

    wr_stop = 1'b1;
    rd_rate = 100;
    cycles  = 0;
    while (occupancy() > 0) begin
      @(posedge rd_clk);
      cycles++;
      if (cycles > 8 * DEPTH + 64) begin
        $fatal(1, "FAIL: watchdog, %0d words never arrived", occupancy());
      end
    end
    wait_wr(8);
    if (!wr_empty || (expected_q.size() != 0)) begin
      $fatal(1, "FAIL: FIFO not empty after drain");
    end
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    wr_valid       = 1'b0;
    wr_data        = '0;
    rd_ready       = 1'b0;
    rd_flush       = 1'b0;
    wr_stop        = 1'b1;
    reset_window   = 1'b1;
    flushing       = 1'b0;
    wr_first_cycle = 1'b0;
    pick_clocks();
    pick_rates();

    // Power-on reset
    wait_wr(4);
    wait_rd(4);
    wr_stop = 1'b0;
    release_wr();
    release_rd();

    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      pick_rates();
      wait_wr(EPOCH_CYCLES);
      case (epoch % 3)
        0:       do_flush();
        1:       do_reset();
        default: ;
      endcase
    end
    drain();

    if ((full_hits == 0) || (empty_hits == 0) || (flush_count == 0) || (reset_count == 0)) begin
      $fatal(1, "FAIL: coverage hole, full %0d empty %0d flush %0d reset %0d", full_hits,
             empty_hits, flush_count, reset_count);
    end

    $display("PASS fifo_dc WIDTH=%0d DEPTH=%0d seed=%0d pushed=%0d popped=%0d discarded=%0d",
             WIDTH, DEPTH, seed, push_count, pop_count, discard_count);
    $display("PASS fifo_dc full=%0d empty=%0d flushes=%0d resets=%0d first_cycle_writes=%0d",
             full_hits, empty_hits, flush_count, reset_count, first_cycle_pushes);
    $display("PASS fifo_dc reads during reset entry, not checked=%0d", ignored_pops);
    $finish;
  end

endmodule
