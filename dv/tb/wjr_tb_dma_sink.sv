// ============================================================================
// wjr_tb_dma_sink.sv : AXI4-Stream DMA sink with random ready
// ============================================================================

module wjr_tb_dma_sink
  import wjr_tb_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_tvalid,
  output logic        o_tready,
  input  logic [63:0] i_tdata,
  input  logic        i_tlast
);

  typedef logic [63:0] words_t[$];

  int unsigned         ready_percent = 100;
  bit                  hold_off = 1'b0;
  int unsigned         stall_permille = 0;
  int unsigned         stall_min = 0;
  int unsigned         stall_max = 0;
  int unsigned         stall_left = 0;
  longint              long_stalls = 0;
  wjr_tb_random        generator = new(32'h5EED_0002);
  words_t              packets                        [$];
  logic         [63:0] current                        [$];
  longint              beats_received = 0;
  longint              ready_cycles = 0;
  longint              stalled_beats = 0;
  int unsigned         protocol_errors = 0;

  initial o_tready = 1'b0;

  function automatic void seed(logic [31:0] value);
    generator = new(value);
  endfunction

  // ==========================================================================
  // Collector
  // ==========================================================================
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tready <= 1'b0;
    end else begin
      if (i_tvalid && o_tready) begin
        current.push_back(i_tdata);
        beats_received++;
        if (i_tlast) begin
          packets.push_back(current);
          current.delete();
        end
      end
      if (i_tvalid && !o_tready) stalled_beats++;
      // Long stalls start at random, on top of the random ready
      if (stall_left == 0 && stall_permille != 0 && generator.next() % 1000 < stall_permille) begin
        stall_left = generator.range(stall_min, stall_max);
        long_stalls++;
      end
      if (stall_left != 0) stall_left--;
      o_tready <= !hold_off && stall_left == 0 && generator.percent(ready_percent);
      if (o_tready) ready_cycles++;
    end
  end

  // ==========================================================================
  // Stream rules
  // ==========================================================================
  // A beat that is offered stays offered, unchanged, until it is taken.
  logic        stalled_r;
  logic [63:0] stalled_data_r;
  logic        stalled_last_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= 1'b0;
    end else begin
      if (stalled_r && (!i_tvalid || i_tdata !== stalled_data_r || i_tlast !== stalled_last_r)) begin
        protocol_errors++;
        if (protocol_errors <= ERROR_PRINT_LIMIT) begin
          $display("ERROR AXIS egress: offered beat changed or withdrawn before it was taken");
        end else if (protocol_errors == ERROR_PRINT_LIMIT + 1) begin
          $display(
              "ERROR AXIS egress: more than %0d errors, later ones are counted but not printed",
              ERROR_PRINT_LIMIT);
        end
      end
      stalled_r      <= i_tvalid && !o_tready;
      stalled_data_r <= i_tdata;
      stalled_last_r <= i_tlast;
    end
  end

endmodule
