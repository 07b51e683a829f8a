// ============================================================================
// wjr_tb_irq_mon.sv : Interrupt monitor on register reads
// ============================================================================

`timescale 1ps / 1ps

module wjr_tb_irq_mon
  import wjr_tb_pkg::*;
(
  input logic        i_clk,
  input logic        i_rst_n,
  input logic        i_psel,
  input logic        i_penable,
  input logic        i_pwrite,
  input logic [11:0] i_paddr,
  input logic [31:0] i_prdata,
  input logic        i_pready,
  input logic        i_irq
);

  localparam int unsigned WORD_ERROR = 0;
  localparam int unsigned WORD_EVENT = 1;
  localparam int unsigned WORD_ENABLE = 2;
  localparam int unsigned NUM_WORDS = 3;

  // ==========================================================================
  // Results
  // ==========================================================================
  int unsigned        errors = 0;
  int unsigned        high_checks = 0;
  int unsigned        low_checks = 0;
  longint             high_cycles = 0;

  // ==========================================================================
  // Copies of the latest reads
  // ==========================================================================
  // A copy holds the value that a read returned, the setup cycle it belongs
  // to and o_irq in that cycle. Between two writes to the three registers
  // and outside reset, ERROR and EVENT bits can only be set and IRQ_ENABLE
  // does not change. Every copy is dropped at such a write or a core reset.
  logic        [31:0] copy_value       [NUM_WORDS];
  longint             copy_cycle       [NUM_WORDS];
  logic               copy_irq         [NUM_WORDS];
  bit                 copy_valid       [NUM_WORDS];

  longint             cycle = 0;
  longint             write_cycle = 0;
  longint             setup_cycle = -1;
  logic               setup_irq = 1'b0;
  bit                 hold_high = 1'b0;

  initial begin
    for (int w = 0; w < NUM_WORDS; w++) begin
      copy_value[w] = '0;
      copy_cycle[w] = 0;
      copy_irq[w]   = 1'b0;
      copy_valid[w] = 1'b0;
    end
  end

  function automatic void report(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR IRQ: %s", message);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("ERROR IRQ: more than %0d errors, later ones are counted but not printed",
               ERROR_PRINT_LIMIT);
    end
  endfunction

  function automatic int word_of(logic [11:0] address);
    case (address)
      REG_ERROR:      return WORD_ERROR;
      REG_EVENT:      return WORD_EVENT;
      REG_IRQ_ENABLE: return WORD_ENABLE;
      default:        return -1;
    endcase
  endfunction

  function automatic void drop_copies();
    for (int w = 0; w < NUM_WORDS; w++) copy_valid[w] = 1'b0;
    hold_high   = 1'b0;
    write_cycle = cycle;
  endfunction

  function automatic string copies_text();
    return $sformatf(
        "ERROR 0x%08h (cycle %0d), EVENT 0x%08h (cycle %0d), IRQ_ENABLE 0x%08h (cycle %0d)",
        copy_value[WORD_ERROR],
        copy_cycle[WORD_ERROR],
        copy_value[WORD_EVENT],
        copy_cycle[WORD_EVENT],
        copy_value[WORD_ENABLE],
        copy_cycle[WORD_ENABLE]
    );
  endfunction

  // Enabled bits set in the copies
  function automatic logic [17:0] pending();
    logic [31:0] enable = copy_value[WORD_ENABLE];
    return {
      copy_value[WORD_EVENT][1:0] & enable[17:16], copy_value[WORD_ERROR][15:0] & enable[15:0]
    };
  endfunction

  // ==========================================================================
  // Check at every completed read
  // ==========================================================================
  // An enabled bit seen set in a copy stays set until the next write, so
  // o_irq must be high from the access cycle of the read that completes the
  // set until that write. With no enabled bit in the copies, no enabled bit
  // was set in the setup cycle of the oldest copy or in the cycle before it,
  // so o_irq must have been low in that setup cycle. Both rules hold for
  // o_irq following the bits in the same cycle or one cycle later.
  function automatic void check_copies(logic irq_now);
    int oldest = WORD_ERROR;
    for (int w = 0; w < NUM_WORDS; w++) begin
      if (!copy_valid[w]) return;
      if (copy_cycle[w] < copy_cycle[oldest]) oldest = w;
    end

    if (pending() != '0) begin
      high_checks++;
      hold_high = 1'b1;
      if (!irq_now) begin
        report($sformatf(
               "o_irq low at cycle %0d with enabled bits 0x%05h set in %s",
               cycle,
               pending(),
               copies_text()
               ));
      end
    end else begin
      low_checks++;
      if (copy_irq[oldest]) begin
        report($sformatf(
               "o_irq high at cycle %0d with no enabled bit set in %s",
               copy_cycle[oldest],
               copies_text()
               ));
      end
    end
  endfunction

  always @(posedge i_clk) begin
    int word;
    cycle++;

    // o_irq in the cycle that ends at this edge
    if (hold_high) begin
      high_cycles++;
      if (!i_irq) begin
        report($sformatf(
               "o_irq fell at cycle %0d with enabled bits 0x%05h set in %s",
               cycle,
               pending(),
               copies_text()
               ));
        hold_high = 1'b0;
      end
    end

    word = word_of(i_paddr);
    if (!i_rst_n) begin
      drop_copies();
    end else if (i_psel && !i_penable) begin
      setup_cycle = cycle;
      setup_irq   = i_irq;
    end else if (i_psel && i_penable && i_pready && word >= 0) begin
      // A read held by wait states or set up in the cycle after a write
      // gives no copy, because the bits may have changed around its setup
      // cycle.
      if (i_pwrite) begin
        drop_copies();
      end else if (cycle == setup_cycle + 1 && setup_cycle >= write_cycle + 2) begin
        copy_value[word] = i_prdata;
        copy_cycle[word] = setup_cycle;
        copy_irq[word]   = setup_irq;
        copy_valid[word] = 1'b1;
        check_copies(i_irq);
      end
    end
  end

  function automatic string summary();
    return $sformatf(
        "%0d reads with an enabled bit set, %0d without, o_irq held high for %0d cycles",
        high_checks,
        low_checks,
        high_cycles
    );
  endfunction

endmodule
