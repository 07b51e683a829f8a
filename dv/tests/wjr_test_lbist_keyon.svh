// ============================================================================
// wjr_test_lbist_keyon.svh : Key-on LBIST of all eight partitions
// ============================================================================

// Scan-in toggles of every partition, sampled on the falling edge of its
// domain-0 clock while it shifts
bit          lbist_toggle_enable = 1'b0;
longint      lbist_toggle_bits   [NUM_PARTITIONS];
longint      lbist_toggle_steps  [NUM_PARTITIONS];

for (genvar toggle_part = 0; toggle_part < NUM_PARTITIONS; toggle_part++) begin : g_lbist_toggle
  logic [NUM_CHAINS-1:0] previous;
  bit                    have_previous = 1'b0;

  initial begin
    lbist_toggle_bits[toggle_part]  = 0;
    lbist_toggle_steps[toggle_part] = 0;
  end

  always @(negedge part_clk[toggle_part][0]) begin
    if (lbist_toggle_enable && test_mode[toggle_part] && scan_en[toggle_part]) begin
      if (have_previous) begin
        lbist_toggle_bits[toggle_part] += $countones(scan_in[toggle_part] ^ previous);
        lbist_toggle_steps[toggle_part]++;
      end
      previous      = scan_in[toggle_part];
      have_previous = 1'b1;
    end
  end
end

task automatic test_lbist_keyon();
  wjr_tb_random            generator = new(seed_of(32'h4B01_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  logic             [63:0] signature        [];
  logic             [31:0] status;
  bit                      pass_seen;
  int unsigned             patterns;
  int unsigned             reload;
  int unsigned             weight;
  int unsigned             forced           [$];
  int unsigned             worst = 0;
  int unsigned             shift_period;
  int unsigned             shift_div = 0;
  string                   label = "keyon";
  longint                  toggles = 0;
  longint                  samples = 0;
  string                   measured;

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  // +SHIFT_DIV=1 or 2 runs the same key-on at 120 or 60 MHz shift
  watchdog_limit = 200000;
  if ($value$plusargs("SHIFT_DIV=%d", shift_div) && shift_div != 0) begin
    label          = $sformatf("keyon_s%0d", 240 >> shift_div);
    watchdog_limit = 200000 << shift_div;
  end
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    int unsigned period = generator.range(2083, 4000);
    u_clk.set_func(d, period, generator.range(1, 2000));
    u_mon.func_high[d] = (period + 1) / 2;
    u_mon.func_low[d]  = period / 2;
  end
  set_shift_ratio(2 << shift_div);
  u_sm.grant_delay   = generator.range(2, 40);
  u_sm.release_delay = generator.range(1, 8);

  capture_program    = lbist_draw_program(generator, 4);
  capture_fn         = new(capture_program);
  patterns           = generator.range(64, 72);
  reload             = generator.range(5, 13);
  weight             = generator.range(1, 7);
  model = lbist_draw_model(generator, '1, 40, 72, patterns, reload, 0, weight, capture_fn);
  forced.push_back(reload);
  lbist_draw_masks(generator, model, 12, forced);

  // Goldens from the model's run
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.clear();
  model.run(capture_fn);

  // ==========================================================================
  // Run
  // ==========================================================================
  clear_records();
  apply_reset(20);
  lbist_program(model, capture_program, shift_div, {
                18'd0, 6'd0, 1'b0, 3'(generator.range(0, 2)), 1'b0, 3'(generator.range(0, 2))});
  lbist_toggle_enable = 1'b1;
  lbist_go(1'b0, "key-on run", pass_seen, status);
  lbist_toggle_enable = 1'b0;

  lbist_check_run(model, "key-on run", pass_seen, status);
  lbist_check_states(model, capture_fn, capture_program, "key-on run");
  lbist_write_dumps(model, label);

  // ==========================================================================
  // Measurements
  // ==========================================================================
  // Shift cycles from the first advance of one load to the next, and the
  // scan-in toggle rate under low-power fill
  shift_period = (u_clk.core_high + u_clk.core_low) * (2 << shift_div);
  for (int k = 0; k + 1 < u_mon.first_shift_edge[0].size() && k + 1 < patterns; k++) begin
    longint      delta = u_mon.first_shift_edge[0][k+1] - u_mon.first_shift_edge[0][k];
    int unsigned cycles = int'((delta + shift_period / 2) / shift_period);
    if (cycles > worst) worst = cycles;
  end
  check(worst != 0, "no shift-cycle figure measured");
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    toggles += lbist_toggle_bits[p];
    samples += lbist_toggle_steps[p] * NUM_CHAINS;
  end
  check(samples != 0, "no scan-in toggles sampled");
  measured = $sformatf(
      ", shift core/%0d, L=%0d: %0d shift cycles per pattern at worst with pulses %0d%0d%0d%0d in domains %0d%0d%0d%0d; fill weight %0d: scan-in toggle rate %0.1f%%",
      2 << shift_div, model.session_len(), worst, capture_program[0].pulses, capture_program[1].pulses,
      capture_program[2].pulses, capture_program[3].pulses, capture_program[0].domain,
      capture_program[1].domain, capture_program[2].domain, capture_program[3].domain, weight,
      100.0 * real'(toggles) / real'(samples > 0 ? samples : 1));
  finish_test(measured);
endtask
