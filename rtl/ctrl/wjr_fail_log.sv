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
  // shows a half-written record.
  logic [FAIL_COUNT_WIDTH-1:0] count_r;
  logic [                31:0] lost_r;
  logic                        second_r;
  logic [ FAIL_WORD_WIDTH-1:0] high_word_r;
  logic                        full;
  logic                        pop;
  logic                        wr_en;
  logic [ FAIL_ADDR_WIDTH-1:0] wr_addr;
  logic [ FAIL_WORD_WIDTH-1:0] wr_data;

  assign full        = count_r[FAIL_COUNT_WIDTH-1];
  assign o_rec_ready = ~second_r & ~i_flush & ~i_log_clear;
  assign pop         = i_rec_valid & o_rec_ready;

  assign wr_en       = (pop & ~full) | second_r;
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
      second_r <= pop & ~full;
      if (second_r) begin
        count_r <= count_r + 1'b1;
      end
      if (pop && full && (lost_r != LOST_MAX)) begin
        lost_r <= lost_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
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
  assign o_overflow   = pop & full;
  assign o_idle       = ~i_rec_valid & ~second_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_count_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= FAIL_COUNT_WIDTH'(FAIL_LOG_RECORDS));

  // Writes stay inside the stored records
  a_write_in_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> !full);

  // The second word always follows the first
  a_second_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_log_clear)
    pop && !full |=> second_r);
`endif

endmodule
