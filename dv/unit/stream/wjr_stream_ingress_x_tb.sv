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
  localparam int CORE_HALF_PS = 1042;
  localparam int WARMUP = 4;
  localparam int CHAIN_LEN = 20;
  localparam int CHANNELS = 8;
  localparam int PATTERNS = 3;
  localparam int BEATS = ((WARMUP + CHAIN_LEN) * CHANNELS + 63) / 64;
  localparam int WORDS = PATTERNS * (1 + BEATS);
  localparam int WATCHDOG_CYCLES = 4000;

  localparam logic [3:0] TYPE_PATTERN = 4'd1;
  localparam logic [3:0] TYPE_END = 4'd2;
  localparam logic [1:0] MODE_CHAN_8 = 2'd2;

  int                          errors = 0;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        session_open = 1'b0;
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

  always #(CORE_HALF_PS) clk = ~clk;

  assign chain_len  = {PARTS{LEN_WIDTH'(CHAIN_LEN)}};
  assign fifo_level = '0;

  wjr_stream_ingress u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_s_axis_tvalid(tvalid),
    .o_s_axis_tready(tready),
    .i_s_axis_tdata (tdata),
    .i_s_axis_tlast (tlast),
    .i_part_en      ({PARTS{1'b1}}),
    .i_chan_mode    (MODE_CHAN_8),
    .i_warmup       (6'(WARMUP)),
    .i_chain_len    (chain_len),
    .i_compare      (1'b0),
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

  // ==========================================================================
  // Expected FIFO words
  // ==========================================================================
  logic [63:0] expected        [PARTS] [WORDS];
  logic        is_mask         [PARTS] [WORDS];
  int          written         [PARTS];
  int          end_seen = 0;
  bit          checking = 1'b0;

  function automatic logic [63:0] payload_beat(int part, int pattern, int beat);
    return {16'(part), 16'(pattern), 16'(beat), 16'hA55A ^ 16'(part * 977 + pattern * 31 + beat)};
  endfunction

  function automatic logic [31:0] group_mask(int part, int pattern);
    return 32'h0101_0101 << (part + pattern);
  endfunction

  initial begin
    for (int p = 0; p < PARTS; p++) begin
      written[p] = 0;
      for (int k = 0; k < PATTERNS; k++) begin
        expected[p][k*(1+BEATS)] = {31'd0, k == PATTERNS - 1, group_mask(p, k)};
        is_mask[p][k*(1+BEATS)]  = 1'b1;
        for (int b = 0; b < BEATS; b++) begin
          expected[p][k*(1+BEATS)+1+b] = payload_beat(p, k, b);
          is_mask[p][k*(1+BEATS)+1+b]  = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  // Every output is known from the first cycle after reset. A mask word is
  // checked in its mask and last-pattern flag, and a payload word whole.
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
          if (written[p] >= WORDS) begin
            errors++;
            $display("ERROR: partition %0d: extra FIFO word %h", p, fifo_data);
          end else if (is_mask[p][written[p]] ? (fifo_data[32:0] !== expected[p][written[p]][32:0])
                                              : (fifo_data !== expected[p][written[p]])) begin
            errors++;
            $display("ERROR: partition %0d word %0d: %h, expected %h", p, written[p], fifo_data,
                     expected[p][written[p]]);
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

  task automatic send_pattern(int part, int pattern);
    send_beat(
        {32'(pattern), 3'd0, pattern == PATTERNS - 1, 12'(BEATS), 5'd0, 3'(part), 4'd0, TYPE_PATTERN
        }, 1'b0);
    send_beat({32'd0, group_mask(part, pattern)}, 1'b0);
    for (int b = 0; b < BEATS; b++) begin
      send_beat(payload_beat(part, pattern, b), b == BEATS - 1);
    end
  endtask

  initial begin
    int seed;
    int state;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    state = seed;
    void'($urandom(state));

    // Inputs known from power-up, the design state unknown until reset
    repeat (4) @(posedge clk);
    checking <= 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    session_open <= 1'b1;
    repeat (2) @(posedge clk);

    for (int k = 0; k < PATTERNS; k++) begin
      for (int p = 0; p < PARTS; p++) begin
        send_pattern(p, k);
      end
    end
    send_beat({32'(PATTERNS), 16'd0, 12'd0, TYPE_END}, 1'b0);
    send_beat(64'd0, 1'b1);
    repeat (8) @(posedge clk);

    for (int p = 0; p < PARTS; p++) begin
      if (written[p] != WORDS) begin
        errors++;
        $display("ERROR: partition %0d: %0d FIFO words, expected %0d", p, written[p], WORDS);
      end
    end
    if (end_seen != 1) begin
      errors++;
      $display("ERROR: end of set seen %0d times, expected once", end_seen);
    end
    if (errors == 0) begin
      $display("PASS stream_ingress_x: %0d packets, seed %0d", PATTERNS * PARTS, seed);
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
