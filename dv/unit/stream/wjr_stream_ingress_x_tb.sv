// ============================================================================
// wjr_stream_ingress_x_tb.sv : Four-state ingress parser run on its netlist
// ============================================================================

module wjr_stream_ingress_x_tb;

  timeunit 1ps; timeprecision 1ps;

  // Sizes of the shipped build and the packet fields of the specification,
  // typed here and not taken from the RTL
  localparam int PARTS = 8;
  localparam int LEN_WIDTH = 9;
  localparam int LEVEL_BITS = 8;
  localparam int FIFO_WORDS = 128;
  localparam int CORE_HALF_PS = 1042;
  localparam int CHANNELS = 8;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int WAIT_CYCLES = 300;
  localparam int SESSION_WORDS = 256;

  localparam logic [3:0] TYPE_PATTERN = 4'd1;
  localparam logic [3:0] TYPE_END = 4'd2;
  localparam logic [3:0] TYPE_UNLOAD = 4'd3;
  localparam logic [1:0] MODE_CHAN_8 = 2'd2;

  int                          errors = 0;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        session_open = 1'b0;
  logic                        compare = 1'b0;
  logic [                 5:0] warmup = 6'd4;
  logic                        tvalid = 1'b0;
  logic                        tready;
  logic [                63:0] tdata = '0;
  logic                        tlast = 1'b0;
  logic [           PARTS-1:0] fifo_valid;
  logic [                63:0] fifo_data;
  logic                        proto_error;
  logic [                 3:0] proto_code;
  logic [                 2:0] proto_part;
  logic [                15:0] proto_headers;
  logic                        end_of_set;
  logic [                31:0] dropped;
  logic                        stray;
  logic [ PARTS*LEN_WIDTH-1:0] chain_len;
  logic [PARTS*LEVEL_BITS-1:0] fifo_level;
  int                          len                 [PARTS];
  int                          level               [PARTS];

  always #(CORE_HALF_PS) clk = ~clk;

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      chain_len[p*LEN_WIDTH+:LEN_WIDTH]    = LEN_WIDTH'(len[p]);
      fifo_level[p*LEVEL_BITS+:LEVEL_BITS] = LEVEL_BITS'(level[p]);
    end
  end

  wjr_stream_ingress u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_s_axis_tvalid(tvalid),
    .o_s_axis_tready(tready),
    .i_s_axis_tdata (tdata),
    .i_s_axis_tlast (tlast),
    .i_part_en      ({PARTS{1'b1}}),
    .i_chan_mode    (MODE_CHAN_8),
    .i_warmup       (warmup),
    .i_chain_len    (chain_len),
    .i_compare      (compare),
    .i_session_open (session_open),
    .o_fifo_valid   (fifo_valid),
    .i_fifo_ready   ({PARTS{1'b1}}),
    .o_fifo_data    (fifo_data),
    .i_fifo_level   (fifo_level),
    .i_mask_free    ({PARTS{1'b0}}),
    .o_proto_error  (proto_error),
    .o_proto_code   (proto_code),
    .o_proto_part   (proto_part),
    .o_proto_headers(proto_headers),
    .o_end_of_set   (end_of_set),
    .o_dropped      (dropped),
    .o_stray        (stray)
  );

  // FIFO write-side level with no reads: the words written in the session,
  // registered as the FIFO's own level is
  always @(posedge clk) begin
    for (int p = 0; p < PARTS; p++) begin
      if (!session_open) begin
        level[p] <= 0;
      end else if (fifo_valid[p] === 1'b1) begin
        level[p] <= level[p] + 1;
      end
    end
  end

  // ==========================================================================
  // Expected FIFO words
  // ==========================================================================
  logic [63:0] expected_words  [PARTS] [SESSION_WORDS];
  int          expected_count  [PARTS];
  int          read_count      [PARTS];
  int          written         [PARTS];
  int          end_seen = 0;
  bit          checking = 1'b0;

  function automatic logic [63:0] payload_beat(int part, int pattern, int beat);
    return {16'(part), 16'(pattern), 16'(beat), 16'hA55A ^ 16'(part * 977 + pattern * 31 + beat)};
  endfunction

  function automatic logic [31:0] group_mask(int part, int pattern);
    return 32'h0101_0101 << (part + pattern);
  endfunction

  function automatic int ceil_beats(int cycles);
    return (cycles * CHANNELS + 63) / 64;
  endfunction

  // Packet sizes of the specification
  function automatic int pattern_beats(int part, int pattern);
    return (compare && pattern >= 1) ? ceil_beats(int'(warmup) + 2 * len[part]) :
        ceil_beats(int'(warmup) + len[part]);
  endfunction

  function automatic int unload_beats(int part);
    return ceil_beats(len[part]);
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  // Every output is known from the first cycle after reset, and every FIFO
  // word is the next one expected for its partition
  always @(posedge clk) begin
    if (checking) begin
      if ((^{tready, fifo_valid, proto_error, end_of_set, stray}) === 1'bx) begin
        errors++;
        $display("ERROR at %0t ps: unknown output: tready %b fifo_valid %b error %b end %b", $time,
                 tready, fifo_valid, proto_error, end_of_set);
      end
      if (errors > 10) begin
        $display("FAIL stream_ingress_x: %0d errors", errors);
        $finish;
      end
      if (proto_error === 1'b1) begin
        errors++;
        $display("ERROR: protocol error code %0d partition %0d", proto_code, proto_part);
      end
      if (end_of_set === 1'b1) begin
        end_seen++;
      end
      for (int p = 0; p < PARTS; p++) begin
        if (fifo_valid[p] === 1'b1) begin
          if (level[p] >= FIFO_WORDS) begin
            errors++;
            $display("ERROR: partition %0d: write into a full FIFO", p);
          end
          if (read_count[p] >= expected_count[p]) begin
            errors++;
            $display("ERROR: partition %0d: extra FIFO word %h", p, fifo_data);
          end else begin
            logic [63:0] expected;
            expected = expected_words[p][read_count[p]];
            read_count[p]++;
            if (fifo_data !== expected) begin
              errors++;
              $display("ERROR: partition %0d word %0d: %h, expected %h", p, written[p], fifo_data,
                       expected);
            end
          end
          written[p]++;
        end
      end
    end
  end

  // ==========================================================================
  // Source
  // ==========================================================================
  // The beat is offered after the edge and taken at the first edge that
  // samples tready high
  task automatic send_beat(input logic [63:0] data, input logic last);
    repeat ($urandom_range(0, 1)) @(posedge clk);
    tdata  <= data;
    tlast  <= last;
    tvalid <= 1'b1;
    do @(posedge clk); while (tready !== 1'b1);
    tvalid <= 1'b0;
  endtask

  task automatic expect_word(int part, logic [63:0] word);
    expected_words[part][expected_count[part]] = word;
    expected_count[part]++;
  endtask

  // Header word: mask, last flag, expected bits (33) or unload (34)
  task automatic send_pattern(int part, int pattern, bit last_flag);
    int beats;
    beats = pattern_beats(part, pattern);
    expect_word(part, {29'd0, 1'b0, compare && pattern >= 1, last_flag, group_mask(part, pattern)});
    for (int b = 0; b < beats; b++) expect_word(part, payload_beat(part, pattern, b));
    send_beat({32'(pattern), 3'd0, last_flag, 12'(beats), 5'd0, 3'(part), 4'd0, TYPE_PATTERN},
              1'b0);
    send_beat({32'd0, group_mask(part, pattern)}, 1'b0);
    for (int b = 0; b < beats; b++) begin
      send_beat(payload_beat(part, pattern, b), b == beats - 1);
    end
  endtask

  // Beat 1 and bit 28 are reserved in an unload packet and sent as ones
  task automatic send_unload(int part, int last, bit accepted);
    int beats;
    beats = unload_beats(part);
    if (accepted) begin
      expect_word(part, 64'h4_0000_0000);
      for (int b = 0; b < beats; b++) expect_word(part, payload_beat(part, last + 1, b));
    end
    send_beat({32'(last), 3'd0, 1'b1, 12'(beats), 5'd0, 3'(part), 4'd0, TYPE_UNLOAD}, 1'b0);
    send_beat('1, 1'b0);
    for (int b = 0; b < beats; b++) begin
      send_beat(payload_beat(part, last + 1, b), b == beats - 1);
    end
  endtask

  task automatic send_end(int patterns);
    send_beat({32'(patterns), 16'd0, 12'd0, TYPE_END}, 1'b0);
    send_beat(64'd0, 1'b1);
  endtask

  // Every expected word written and the end of set seen once
  task automatic check_session(string name, int ends);
    for (int p = 0; p < PARTS; p++) begin
      if (read_count[p] != expected_count[p]) begin
        errors++;
        $display("ERROR: %s: partition %0d: %0d FIFO words missing", name, p,
                 expected_count[p] - read_count[p]);
      end
    end
    if (end_seen != ends) begin
      errors++;
      $display("ERROR: %s: end of set seen %0d times, expected %0d", name, end_seen, ends);
    end
  endtask

  task automatic close_session();
    session_open <= 1'b0;
    repeat (4) @(posedge clk);
    end_seen = 0;
    foreach (expected_count[p]) begin
      expected_count[p] = 0;
      read_count[p]     = 0;
    end
    session_open <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  initial begin
    int seed;
    int state;
    int patterns;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    state = seed;
    void'($urandom(state));
    foreach (len[p]) begin
      len[p]            = 20;
      level[p]          = 0;
      written[p]        = 0;
      expected_count[p] = 0;
      read_count[p]     = 0;
    end

    // Inputs known from power-up, the design state unknown until reset
    repeat (4) @(posedge clk);
    checking <= 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    session_open <= 1'b1;
    repeat (2) @(posedge clk);

    // Stream session
    patterns = 3;
    for (int k = 0; k < patterns; k++) begin
      for (int p = 0; p < PARTS; p++) send_pattern(p, k, k == patterns - 1);
    end
    send_end(patterns);
    repeat (8) @(posedge clk);
    check_session("stream", 1);

    // Compare session of four patterns in the strict order. Every mask entry
    // is in use when the unload packets come, and they take none.
    compare = 1'b1;
    close_session();
    patterns = 4;
    for (int k = 0; k < patterns; k++) begin
      for (int p = 0; p < PARTS; p++) send_pattern((p + k) % PARTS, k, k == patterns - 1);
    end
    for (int p = PARTS - 1; p >= 0; p--) send_unload(p, patterns - 1, 1'b1);
    send_end(patterns);
    repeat (8) @(posedge clk);
    check_session("compare", 1);

    // Room for unload packets: partition 0 fills its FIFO to the last word,
    // and partition 1 is one word short, so its unload header must wait
    close_session();
    patterns = 2;
    len[0]   = 245;
    len[1]   = 247;
    repeat (4) @(posedge clk);
    for (int k = 0; k < patterns; k++) begin
      for (int p = 0; p < PARTS; p++) send_pattern(p, k, k == patterns - 1);
    end
    send_unload(0, patterns - 1, 1'b1);
    fork
      send_unload(1, patterns - 1, 1'b0);
    join_none
    repeat (WAIT_CYCLES) @(posedge clk);
    check_session("unload room", 0);
    if (level[0] != FIFO_WORDS) begin
      errors++;
      $display("ERROR: partition 0 holds %0d words, expected %0d", level[0], FIFO_WORDS);
    end
    if (tready !== 1'b0) begin
      errors++;
      $display("ERROR: unload header without room did not stop the port");
    end
    disable fork;
    tvalid       <= 1'b0;
    session_open <= 1'b0;
    repeat (8) @(posedge clk);

    if (errors == 0) begin
      $display("PASS stream_ingress_x: stream, compare and unload-room sessions, seed %0d", seed);
    end else begin
      $display("FAIL stream_ingress_x: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL stream_ingress_x: watchdog after %0d cycles, FIFO words %0d %0d %0d %0d",
             WATCHDOG_CYCLES, written[0], written[1], written[2], written[3]);
    $finish;
  end

endmodule
