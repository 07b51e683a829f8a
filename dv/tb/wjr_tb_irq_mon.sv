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
  // A copy holds the value that a read returned and the setup cycle it
  // belongs to. An interval runs from one write to the three registers, core
  // reset cycle or TAP write window to the next. Within it ERROR and EVENT
  // bits can only be set and IRQ_ENABLE does not change, and from its second
  // cycle on o_irq follows them one cycle late.
  logic        [31:0] copy_value           [NUM_WORDS];
  longint             copy_cycle           [NUM_WORDS];
  bit                 copy_valid           [NUM_WORDS];

  longint             cycle = 0;
  longint             write_cycle = 0;
  longint             setup_cycle = -1;

  // o_irq in the interval, from its second cycle on
  longint             first_high = -1;
  longint             last_low = -1;

  // First cycle of the interval in which o_irq must be high, and the last
  // cycle of the previous interval that still must be
  longint             high_from = -1;
  longint             hold_last = -1;
  bit                 high_failed = 1'b0;
  bit                 low_failed = 1'b0;

  // TAP write window and its settle times in ps (camera build)
  bit                 tap_open = 1'b0;
  bit                 tap_sent = 1'b0;
  longint             tap_deadline = 0;
  longint             tap_settle = 0;
  longint             tap_reset_settle = 0;

  initial begin
    for (int w = 0; w < NUM_WORDS; w++) begin
      copy_value[w] = '0;
      copy_cycle[w] = 0;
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

  // A write keeps o_irq high for one more cycle, because the bits it changes
  // reach o_irq one cycle after its access edge. A reset or a TAP window
  // ends the hold at once.
  function automatic void close_interval(bit write);
    for (int w = 0; w < NUM_WORDS; w++) copy_valid[w] = 1'b0;
    hold_last   = (write && high_from >= 0) ? cycle + 1 : -1;
    high_from   = -1;
    first_high  = -1;
    last_low    = -1;
    high_failed = 1'b0;
    low_failed  = 1'b0;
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
  // TAP writes
  // ==========================================================================
  // The edge at which a TAP write is performed is not seen at the ports. The
  // testbench opens a window before the request scan and marks the scan
  // done, and the window closes tap_settle ps after that, or
  // tap_reset_settle ps after a core reset that falls inside it.
  function automatic void tap_write_begin(logic [11:0] address, longint settle,
                                          longint reset_settle);
    if (word_of(address) < 0) return;
    close_interval(1'b0);
    tap_open         = 1'b1;
    tap_sent         = 1'b0;
    tap_deadline     = 0;
    tap_settle       = settle;
    tap_reset_settle = reset_settle;
  endfunction

  function automatic void tap_write_sent();
    if (!tap_open) return;
    tap_sent = 1'b1;
    if (tap_deadline < $time + tap_settle) tap_deadline = $time + tap_settle;
  endfunction

  // ==========================================================================
  // Check at every completed read
  // ==========================================================================
  // An enabled bit seen set in a copy was set from that copy's setup cycle s
  // to the end of the interval, so o_irq must be high from cycle s + 1. With
  // no enabled bit in the copies, no enabled bit was set from the start of
  // the interval to the older of the ERROR and EVENT setup cycles m, so
  // o_irq must be low from the second cycle of the interval to m + 1.
  function automatic void check_copies();
    logic   [17:0] bits;
    longint        from = -1;
    longint        low_until;
    for (int w = 0; w < NUM_WORDS; w++) if (!copy_valid[w]) return;
    bits = pending();

    if (bits != '0) begin
      high_checks++;
      if (bits[15:0] != '0) from = copy_cycle[WORD_ERROR] + 1;
      if (bits[17:16] != '0 && (from < 0 || copy_cycle[WORD_EVENT] + 1 < from))
        from = copy_cycle[WORD_EVENT] + 1;
      if (!high_failed && last_low >= from) begin
        high_failed = 1'b1;
        report($sformatf("o_irq low at cycle %0d with enabled bits 0x%05h set from cycle %0d in %s",
                         last_low, bits, from - 1, copies_text()));
      end
      if (!high_failed && (high_from < 0 || from < high_from)) high_from = from;
    end else begin
      low_checks++;
      low_until = copy_cycle[WORD_ERROR] < copy_cycle[WORD_EVENT] ? copy_cycle[WORD_ERROR] + 1 :
          copy_cycle[WORD_EVENT] + 1;
      if (!low_failed && first_high >= 0 && first_high <= low_until) begin
        low_failed = 1'b1;
        report($sformatf("o_irq high at cycle %0d with no enabled bit set up to cycle %0d in %s",
                         first_high, low_until - 1, copies_text()));
      end
    end
  endfunction

  always @(posedge i_clk) begin
    int word;
    cycle++;

    // o_irq in the cycle that ends at this edge
    if (cycle >= write_cycle + 2) begin
      if (i_irq) begin
        if (first_high < 0) first_high = cycle;
      end else begin
        last_low = cycle;
      end
    end
    if (cycle <= hold_last || (high_from >= 0 && cycle >= high_from)) begin
      high_cycles++;
      if (!i_irq) begin
        report($sformatf("o_irq fell at cycle %0d with enabled bits 0x%05h set in %s", cycle,
                         pending(), copies_text()));
        hold_last   = -1;
        high_from   = -1;
        high_failed = 1'b1;
      end
    end

    // TAP window
    if (tap_open) begin
      if (!i_rst_n && tap_deadline < $time + tap_reset_settle)
        tap_deadline = $time + tap_reset_settle;
      if (tap_sent && $time > tap_deadline) tap_open = 1'b0;
      else close_interval(1'b0);
    end

    word = word_of(i_paddr);
    if (!i_rst_n) begin
      close_interval(1'b0);
    end else if (i_psel && !i_penable) begin
      setup_cycle = cycle;
    end else if (i_psel && i_penable && i_pready && word >= 0) begin
      // A read held by wait states gives no copy, because its value may
      // belong to a later cycle than its setup cycle.
      if (i_pwrite) begin
        close_interval(1'b1);
      end else if (cycle == setup_cycle + 1 && setup_cycle > write_cycle) begin
        copy_value[word] = i_prdata;
        copy_cycle[word] = setup_cycle;
        copy_valid[word] = 1'b1;
        check_copies();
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
