// ============================================================================
// wjr_ram_1r1w.sv : Dual-clock 1R1W RAM wrapper
// ============================================================================

module wjr_ram_1r1w #(
  parameter  int unsigned WIDTH      = 64,
  parameter  int unsigned DEPTH      = 128,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  // Write port
  input  logic                  i_wr_clk,
  input  logic                  i_wr_en,
  input  logic [ADDR_WIDTH-1:0] i_wr_addr,
  input  logic [     WIDTH-1:0] i_wr_data,
  // Read port
  input  logic                  i_rd_clk,
  input  logic                  i_rd_en,
  input  logic [ADDR_WIDTH-1:0] i_rd_addr,
  output logic [     WIDTH-1:0] o_rd_data
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

`ifdef WJR_ASAP7
  localparam bit TARGET_ASAP7 = 1'b1;
`else
  localparam bit TARGET_ASAP7 = 1'b0;
`endif

  localparam bit USE_MACRO = TARGET_ASAP7 && (WIDTH == 64) && (DEPTH == 128);

  if (USE_MACRO) begin : g_macro

`ifdef WJR_ASAP7
    // Write mask tied high, every write is a full word
    fakeregfile_128x64 u_macro (
      .wclk     (i_wr_clk),
      .wen_in   (i_wr_en),
      .waddr_in (i_wr_addr),
      .wdata_in (i_wr_data),
      .wmask_in ({WIDTH{1'b1}}),
      .rclk     (i_rd_clk),
      .ren_in   (i_rd_en),
      .raddr_in (i_rd_addr),
      .rdata_out(o_rd_data)
    );
`endif

  end else begin : g_flops

    if (TARGET_ASAP7 && (WIDTH * DEPTH > FLOP_MAX_BITS)) begin : g_size_check
      $error("wjr_ram_1r1w: no ASAP7 macro for this size");
    end

    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_wr_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_rd_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  localparam int unsigned ADDR_SPAN = 1 << ADDR_WIDTH;

  // Addresses past DEPTH exist only when DEPTH is not a power of two
  if (DEPTH < ADDR_SPAN) begin : g_addr_check
`ifdef FORMAL
    always_ff @(posedge i_wr_clk) begin
      if (i_wr_en) begin
        assert (int'(i_wr_addr) < DEPTH);
      end
    end

    always_ff @(posedge i_rd_clk) begin
      if (i_rd_en) begin
        assert (int'(i_rd_addr) < DEPTH);
      end
    end
`else
    a_wr_addr_range :
    assert property (@(posedge i_wr_clk) i_wr_en |-> int'(i_wr_addr) < DEPTH);

    a_rd_addr_range :
    assert property (@(posedge i_rd_clk) i_rd_en |-> int'(i_rd_addr) < DEPTH);
`endif
  end
`endif

endmodule
