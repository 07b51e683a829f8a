// ============================================================================
// wjr_tb_tester.sv : Tester pins with per-pin drive and strobe skew
// ============================================================================

`timescale 1ps / 1ps

module wjr_tb_tester
  import wjr_tb_pkg::wjr_tb_random;
#(
  parameter int unsigned NUM_PINS = 16
) (
  input  logic                i_tester_clk,
  output logic [NUM_PINS-1:0] o_si,
  input  logic [NUM_PINS-1:0] i_so
);

  typedef logic [NUM_PINS-1:0] pins_t;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Cycles are numbered by the rising edges of the tester clock. The bit of
  // a scan-in pin in cycle c is the one sampled at edge c, so pin i drives it
  // drive_skew[i] ps after edge c - 1. The bit of a scan-out pin in cycle c
  // is strobed strobe_skew[i] ps after edge c.
  int unsigned  drive_skew                     [NUM_PINS];
  int unsigned  strobe_skew                    [NUM_PINS];
  wjr_tb_random generator = new(32'h7E57_0001);

  initial begin
    o_si = '0;
    for (int i = 0; i < NUM_PINS; i++) begin
      drive_skew[i]  = 1000;
      strobe_skew[i] = 6000;
    end
  end

  function automatic void seed(logic [31:0] value);
    generator = new(value);
  endfunction

  // Skews drawn from the generator: drives in the first 4 ns after an edge,
  // strobes in the 5 ns before the next one
  function automatic void draw_skews();
    for (int i = 0; i < NUM_PINS; i++) begin
      drive_skew[i]  = generator.range(300, 4000);
      strobe_skew[i] = generator.range(5000, 9700);
    end
  endfunction

  // ==========================================================================
  // Cycle count
  // ==========================================================================
  // Counted on the falling edge, so every process that starts on rising edge
  // n reads n without a race.
  longint cycle = 0;

  always @(negedge i_tester_clk) cycle++;

  task automatic wait_cycle(longint target);
    while (cycle < target) @(negedge i_tester_clk);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Bits that are not programmed carry random data, so a pin sampled in the
  // wrong cycle shows in the response. Pin 0 stays low before the marker
  // until one is placed.
  pins_t  stim_value                                 [longint];
  pins_t  stim_defined                               [longint];
  pins_t  filler                                     [longint];
  longint marker_low_until = 64'h7FFF_FFFF_FFFF_FFFF;

  function automatic void set_bit(longint n, int unsigned pin, logic value);
    if (!stim_defined.exists(n)) begin
      stim_defined[n] = '0;
      stim_value[n]   = '0;
    end
    stim_defined[n][pin] = 1'b1;
    stim_value[n][pin]   = value;
  endfunction

  // Marker in cycle n: pin 0 low before it and high in it
  function automatic void place_marker(longint n);
    marker_low_until = n;
    set_bit(n, 0, 1'b1);
  endfunction

  function automatic void hold_marker_low();
    marker_low_until = 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  function automatic logic pin_value(longint n, int unsigned pin);
    if (stim_defined.exists(n) && stim_defined[n][pin]) return stim_value[n][pin];
    if (pin == 0 && n < marker_low_until) return 1'b0;
    if (!filler.exists(n)) filler[n] = pins_t'(generator.next());
    return filler[n][pin];
  endfunction

  // ==========================================================================
  // Pins
  // ==========================================================================
  pins_t strobes[longint];

  for (genvar i = 0; i < NUM_PINS; i++) begin : g_pin
    // Block variables of an always block are static, so they are assigned
    // on every edge rather than initialized.
    always @(posedge i_tester_clk) begin
      longint n;
      logic   value;
      n     = cycle;
      value = pin_value(n + 1, i);
      #(drive_skew[i]);
      o_si[i] = value;
    end

    always @(posedge i_tester_clk) begin
      longint n;
      n = cycle;
      #(strobe_skew[i]);
      if (!strobes.exists(n)) strobes[n] = '0;
      strobes[n][i] = i_so[i];
    end
  end

  function automatic pins_t strobe_word(longint n);
    return strobes.exists(n) ? strobes[n] : '0;
  endfunction

  // Forgets the program and the strobes, keeps pin 0 low
  function automatic void clear();
    strobes.delete();
    filler.delete();
    stim_value.delete();
    stim_defined.delete();
    hold_marker_low();
  endfunction

endmodule
