// ============================================================================
// wjr_compare_tb.sv : Random run of the expected-bit order check
// ============================================================================

`timescale 1ns / 1ps

module wjr_compare_tb;
  import wjr_lbist_pkg::*;
  import wjr_stream_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned MAX_LOAD = 40;
  localparam int unsigned MAX_WARMUP = 8;
  localparam int unsigned MAX_PATTERNS = 6;
  localparam int unsigned SESSIONS = 3000;
  localparam int unsigned SESSION_LIMIT = 20_000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned COUNT_WIDTH = $clog2(MAX_PATTERNS + 4);
  localparam int unsigned COMPARE_WIDTH = $clog2(MAX_PATTERNS * MAX_LOAD + 1);

  // ==========================================================================
  // Harness
  // ==========================================================================
  logic                             clk = 1'b0;
  logic                             rst_n;
  chan_mode_e                       chan_mode;
  logic       [CHAIN_LEN_WIDTH-1:0] chain_len;
  logic       [CHAIN_LEN_WIDTH-1:0] load_len;
  logic       [   WARMUP_WIDTH-1:0] warmup;
  logic       [    COUNT_WIDTH-1:0] patterns;
  logic       [    COUNT_WIDTH-1:0] track_packet;
  logic       [CHAIN_LEN_WIDTH-1:0] track_step;
  logic       [   MAX_CHANNELS-1:0] track_value;
  logic                             fifo_valid;
  beat_t                            fifo_data;
  level_t                           fifo_level;
  logic                             mask_room;
  logic                             stall;
  logic                             done;
  logic       [  COMPARE_WIDTH-1:0] compares;

  always #5 clk = ~clk;

  wjr_compare_check #(
    .MAX_LOAD    (MAX_LOAD),
    .MAX_PATTERNS(MAX_PATTERNS)
  ) u_check (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_chan_mode   (chan_mode),
    .i_chain_len   (chain_len),
    .i_load_len    (load_len),
    .i_warmup      (warmup),
    .i_patterns    (patterns),
    .i_track_packet(track_packet),
    .i_track_step  (track_step),
    .i_track_value (track_value),
    .i_fifo_valid  (fifo_valid),
    .i_fifo_data   (fifo_data),
    .i_fifo_level  (fifo_level),
    .i_mask_room   (mask_room),
    .i_stall       (stall),
    .o_done        (done),
    .o_compares    (compares)
  );

  // ==========================================================================
  // Random read side and stalls
  // ==========================================================================
  int unsigned valid_percent;
  int unsigned stall_percent;
  int unsigned room_percent;

  always @(negedge clk) begin
    fifo_valid <= ($urandom_range(99) < valid_percent);
    fifo_data  <= {$urandom, $urandom};
    fifo_level <= level_t'($urandom);
    mask_room  <= ($urandom_range(99) < room_percent);
    stall      <= ($urandom_range(99) < stall_percent);
  end

  // ==========================================================================
  // Events seen
  // ==========================================================================
  longint      compares_total = 0;
  int unsigned straddles = 0;
  int unsigned held_stalls = 0;
  int unsigned tracked_unload = 0;
  int unsigned pad_sessions = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_check.cmp_en) compares_total <= compares_total + 1;
      if (u_check.exp_pop && u_check.stim_pop && u_check.u_unpack.straddle) begin
        straddles <= straddles + 1;
      end
      if (u_check.cmp_en && u_check.at_tracked_count && u_check.tag_stalled_r) begin
        held_stalls <= held_stalls + 1;
      end
    end
  end

  // ==========================================================================
  // Sessions
  // ==========================================================================
  task automatic pick_session();
    int unsigned length;
    chan_mode     = chan_mode_e'($urandom_range(2));
    length        = $urandom_range(MAX_LOAD, 1);
    load_len      = CHAIN_LEN_WIDTH'(length);
    chain_len     = ($urandom_range(1)) ? load_len : CHAIN_LEN_WIDTH'($urandom_range(length, 1));
    warmup        = WARMUP_WIDTH'($urandom_range(MAX_WARMUP));
    patterns      = COUNT_WIDTH'($urandom_range(MAX_PATTERNS, 1));
    track_packet  = COUNT_WIDTH'($urandom_range(patterns, 1));
    track_step    = CHAIN_LEN_WIDTH'($urandom_range(chain_len - 1));
    track_value   = MAX_CHANNELS'($urandom);
    valid_percent = $urandom_range(100, 20);
    stall_percent = $urandom_range(60);
    room_percent  = $urandom_range(100, 30);
    if (track_packet == patterns) tracked_unload++;
    if (chain_len != load_len) pad_sessions++;
  endtask

  initial begin
    int unsigned cycles;
    int unsigned failures = 0;
    valid_percent = 100;
    stall_percent = 0;
    room_percent  = 100;
    rst_n         = 1'b0;
    for (int s = 0; s < int'(SESSIONS); s++) begin
      @(negedge clk);
      rst_n = 1'b0;
      pick_session();
      repeat (RESET_CYCLES) @(negedge clk);
      rst_n  = 1'b1;
      cycles = 0;
      while (!done && cycles < SESSION_LIMIT) begin
        @(negedge clk);
        cycles++;
      end
      if (!done) begin
        $display("FAIL compare_sva: session %0d not done within %0d cycles", s, SESSION_LIMIT);
        failures++;
      end else if (int'(compares) != int'(patterns) * int'(chain_len)) begin
        $display("FAIL compare_sva: session %0d made %0d compares, expected %0d", s, compares,
                 int'(patterns) * int'(chain_len));
        failures++;
      end
    end

    if (failures != 0) begin
      $display("FAIL compare_sva: %0d sessions failed", failures);
    end else if (straddles == 0 || held_stalls == 0 || tracked_unload == 0
                 || pad_sessions == 0) begin
      $display(
          "FAIL compare_sva: straddled pairs %0d, stalls under a held compare %0d, %s%0d, %s%0d",
          straddles, held_stalls, "tracked in an unload packet ", tracked_unload,
          "sessions with pad cycles ", pad_sessions);
    end else begin
      $display("PASS compare_sva: %0d sessions, %0d compares, %0d straddled pairs, %0d %s",
               SESSIONS, compares_total, straddles, held_stalls, "tracked compares after a stall");
    end
    $finish;
  end

endmodule
