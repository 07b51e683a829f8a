// ============================================================================
// wjr_fail_log.sv : Fail record log with APB read port
// ============================================================================

module wjr_fail_log
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  // Records from the shift domain
  input  logic                             i_rec_valid,
  output logic                             o_rec_ready,
  input  fail_rec_t                        i_rec_data,
  // Session control
  input  logic                             i_log_clear,
  input  logic                             i_flush,
  output logic                             o_idle,
  // APB read window
  input  logic                             i_rd_en,
  input  logic      [ FAIL_ADDR_WIDTH-1:0] i_rd_addr,
  output logic      [ FAIL_WORD_WIDTH-1:0] o_rd_data,
  // Counters and events
  output logic      [FAIL_COUNT_WIDTH-1:0] o_count,
  output logic      [                31:0] o_lost,
  output logic                             o_event_fail,
  output logic                             o_overflow
);

  localparam int unsigned LOG_WORDS = 2 * FAIL_LOG_RECORDS;
  localparam logic [31:0] LOST_MAX = '1;

  // ==========================================================================
  // Record writer
  // ==========================================================================
  // A record takes two cycles, low word first, through the single write
  // port. The count moves on the second word, so the read window never
  // shows a half-written record. A record of kind NONE carries the number of
  // records the collector dropped, and a record that arrives with the log
  // full or during the clear step is counted in the same way.
  logic [FAIL_COUNT_WIDTH-1:0] count_r;
  logic [                31:0] lost_r;
  logic [                32:0] lost_sum;
  logic [                31:0] lost_add;
  logic                        second_r;
  logic [ FAIL_WORD_WIDTH-1:0] high_word_r;
  logic                        full;
  logic                        lost_count;
  logic                        pop;
  logic                        store;
  logic                        wr_en;
  logic [ FAIL_ADDR_WIDTH-1:0] wr_addr;
  logic [ FAIL_WORD_WIDTH-1:0] wr_data;

  assign full        = count_r[FAIL_COUNT_WIDTH-1];
  assign lost_count  = (i_rec_data.kind == FAIL_KIND_NONE);
  assign o_rec_ready = ~second_r & ~i_log_clear;
  assign pop         = i_rec_valid & o_rec_ready;
  assign store       = pop & ~full & ~lost_count & ~i_flush;

  assign lost_add    = (pop & ~store) ? (lost_count ? 32'(i_rec_data.pattern) : 32'd1) : 32'd0;
  assign lost_sum    = {1'b0, lost_r} + {1'b0, lost_add};

  assign wr_en       = store | second_r;
  assign wr_addr     = {count_r[FAIL_SEL_WIDTH-1:0], second_r};
  assign wr_data     = second_r ? high_word_r : i_rec_data[FAIL_WORD_WIDTH-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      lost_r   <= '0;
      second_r <= 1'b0;
    end else if (i_log_clear) begin
      count_r  <= '0;
      lost_r   <= '0;
      second_r <= 1'b0;
    end else begin
      second_r <= store;
      if (second_r) begin
        count_r <= count_r + 1'b1;
      end
      lost_r <= lost_sum[32] ? LOST_MAX : lost_sum[31:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (store) begin
      high_word_r <= i_rec_data[2*FAIL_WORD_WIDTH-1:FAIL_WORD_WIDTH];
    end
  end

  // ==========================================================================
  // Log storage
  // ==========================================================================
  wjr_ram_1r1w #(
    .WIDTH(FAIL_WORD_WIDTH),
    .DEPTH(LOG_WORDS)
  ) u_ram (
    .i_wr_clk (i_clk),
    .i_wr_en  (wr_en),
    .i_wr_addr(wr_addr),
    .i_wr_data(wr_data),
    .i_rd_clk (i_clk),
    .i_rd_en  (i_rd_en),
    .i_rd_addr(i_rd_addr),
    .o_rd_data(o_rd_data)
  );

  assign o_count      = count_r;
  assign o_lost       = lost_r;
  // Events reach the register file with the count they belong to
  assign o_event_fail = second_r;
  assign o_overflow   = pop & ~store;
  assign o_idle       = ~i_rec_valid & ~second_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic check_off;

  wjr_assert_off u_assert_off (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  // Every record taken since the log clear is stored, being stored or lost.
  // A collector count of kind NONE can be as large as FAIL_LOST itself.
  logic [63:0] sva_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_log_clear) begin
      sva_taken <= '0;
    end else if (pop) begin
      sva_taken <= sva_taken + (lost_count ? 64'(i_rec_data.pattern) : 64'd1);
    end
  end

  a_records_accounted :
  assert property (@(posedge i_clk) disable iff (check_off || i_log_clear)
    (lost_r != LOST_MAX) |-> sva_taken == 64'(count_r) + 64'(second_r) + 64'(lost_r));

  // Saturated only when the records taken reach the limit
  a_lost_saturated :
  assert property (@(posedge i_clk) disable iff (check_off || i_log_clear)
    (lost_r == LOST_MAX) |-> sva_taken >= 64'(LOST_MAX));

  // Stored records are of kinds 1 to 3, and a compare record carries its
  // difference in the low bits only
  a_stored_kind :
  assert property (@(posedge i_clk) disable iff (check_off) store |-> !lost_count);

  a_compare_record :
  assert property (@(posedge i_clk) disable iff (check_off)
    store && (i_rec_data.kind == FAIL_KIND_COMPARE)
      |-> (i_rec_data.signature[MISR_WIDTH-1:COMPACT_WIDTH] == '0));

  a_count_max :
  assert property (@(posedge i_clk) disable iff (check_off)
    count_r <= FAIL_COUNT_WIDTH'(FAIL_LOG_RECORDS));

  // Writes stay inside the stored records
  a_write_in_log :
  assert property (@(posedge i_clk) disable iff (check_off) wr_en |-> !full);

  // The second word always follows the first
  a_second_follows :
  assert property (@(posedge i_clk) disable iff (check_off || i_log_clear) store |=> second_r);
`endif

endmodule
