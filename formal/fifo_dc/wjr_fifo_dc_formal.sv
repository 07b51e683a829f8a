// ============================================================================
// wjr_fifo_dc_formal.sv : Formal harness for dual-clock FIFO ordering
// ============================================================================

module wjr_fifo_dc_formal #(
  parameter  int unsigned WIDTH       = 2,
  parameter  int unsigned DEPTH       = 2,
  parameter  bit          ALLOW_FLUSH = 1'b0,
  localparam int unsigned PTR_WIDTH   = $clog2(DEPTH) + 1
) (
  input logic             i_wr_clk,
  input logic             i_wr_rst_n,
  input logic             i_wr_valid,
  input logic [WIDTH-1:0] i_wr_data,
  input logic             i_rd_clk,
  input logic             i_rd_rst_n,
  input logic             i_rd_ready,
  input logic             i_rd_flush
);

  localparam int unsigned COUNT_WIDTH = PTR_WIDTH + 2;

  // Two marked words, distinct from every other word written
  localparam logic [WIDTH-1:0] TAG_A = WIDTH'(2);
  localparam logic [WIDTH-1:0] TAG_B = WIDTH'(3);

  logic                 wr_ready;
  logic [PTR_WIDTH-1:0] wr_level;
  logic                 wr_empty;
  logic                 rd_valid;
  logic [    WIDTH-1:0] rd_data;
  logic [PTR_WIDTH-1:0] rd_level;

  wjr_fifo_dc #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_fifo (
    .i_wr_clk  (i_wr_clk),
    .i_wr_rst_n(i_wr_rst_n),
    .i_wr_valid(i_wr_valid),
    .o_wr_ready(wr_ready),
    .i_wr_data (i_wr_data),
    .o_wr_level(wr_level),
    .o_wr_empty(wr_empty),
    .i_rd_clk  (i_rd_clk),
    .i_rd_rst_n(i_rd_rst_n),
    .o_rd_valid(rd_valid),
    .i_rd_ready(i_rd_ready),
    .o_rd_data (rd_data),
    .o_rd_level(rd_level),
    .i_rd_flush(i_rd_flush)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic                   wr_reset_seen = 1'b0;
  logic                   rd_reset_seen = 1'b0;
  logic                   tag_a_written = 1'b0;
  logic                   tag_b_written = 1'b0;
  logic                   tag_a_read = 1'b0;
  logic                   tag_b_read = 1'b0;
  logic [COUNT_WIDTH-1:0] write_count = '0;
  logic [COUNT_WIDTH-1:0] read_count = '0;
  logic                   push;
  logic                   pop;
  logic                   running;

  assign push    = i_wr_valid && wr_ready;
  assign pop     = rd_valid && i_rd_ready;
  assign running = wr_reset_seen && rd_reset_seen;

  // Both sides start in reset together and stay out of it afterwards
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_reset_seen <= 1'b1;
    end
  end

  always_comb begin
    assume (i_wr_rst_n == running);
    assume (i_rd_rst_n == running);
    if (!ALLOW_FLUSH) begin
      assume (!i_rd_flush);
    end
  end

  // Each tag is written once, A before B
  always_comb begin
    if (push && (i_wr_data == TAG_A)) begin
      assume (!tag_a_written);
    end
    if (push && (i_wr_data == TAG_B)) begin
      assume (tag_a_written && !tag_b_written);
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (running && push) begin
      write_count <= write_count + 1'b1;
      if (i_wr_data == TAG_A) begin
        tag_a_written <= 1'b1;
      end
      if (i_wr_data == TAG_B) begin
        tag_b_written <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (running && pop) begin
      read_count <= read_count + 1'b1;
      if (rd_data == TAG_A) begin
        tag_a_read <= 1'b1;
      end
      if (rd_data == TAG_B) begin
        tag_b_read <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge i_rd_clk) begin
    if (running && pop) begin
      // A leaves once, only after it was written, and never after B
      if (rd_data == TAG_A) begin
        assert (tag_a_written && !tag_a_read && !tag_b_read);
      end

      // B leaves once, only after it was written, and A was not lost
      if (rd_data == TAG_B) begin
        assert (tag_b_written && !tag_b_read);
        if (!ALLOW_FLUSH) begin
          assert (tag_a_read);
        end
      end

      // Never read from an empty FIFO
      if (!ALLOW_FLUSH) begin
        assert (read_count != write_count);
      end
    end
  end

  // Reachability
  always_comb begin
    if (running) begin
      cover (pop && (rd_data == TAG_B) && tag_a_read);
      cover (pop && (rd_data == TAG_B) && (write_count > COUNT_WIDTH'(2 * DEPTH)));
      cover (!wr_ready && (wr_level == PTR_WIDTH'(DEPTH)));
      cover (i_rd_flush && wr_empty && (rd_level == '0) && tag_a_written);
    end
  end

endmodule
