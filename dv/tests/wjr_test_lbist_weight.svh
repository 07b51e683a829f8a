// ============================================================================
// wjr_test_lbist_weight.svh : Key-on LBIST with weighted fill phases
// ============================================================================

localparam logic [11:0] LB_REG_WEIGHT_ENABLE = 12'h074;
localparam logic [11:0] LB_REG_WEIGHT = 12'h600;

// Allowed distance of a one count from its expectation, in standard
// deviations of the binomial count
localparam real WEIGHT_BOUND_SIGMA = 6.0;

// ============================================================================
// Scan-in records of the partition models
// ============================================================================
bit              weight_fill_enable = 1'b0;
event            weight_fill_take;
wjr_tb_fill_load weight_fill_loads   [NUM_PARTITIONS] [$];

for (genvar fill_part = 0; fill_part < NUM_PARTITIONS; fill_part++) begin : g_weight_fill
  always @(weight_fill_enable) begin
    if (weight_fill_enable) g_part[fill_part].u_part.fill_clear();
    g_part[fill_part].u_part.fill_enable = weight_fill_enable;
  end

  always @(weight_fill_take) weight_fill_loads[fill_part] = g_part[fill_part].u_part.fill_loads;
end

task automatic weight_fill_start();
  weight_fill_enable = 1'b1;
  #1;
endtask

task automatic weight_fill_stop();
  weight_fill_enable = 1'b0;
  ->weight_fill_take;
  #1;
endtask

// ============================================================================
// Configuration
// ============================================================================
// All five codes in groups 0 to 4, the rest drawn
function automatic void weight_draw_codes(wjr_tb_random generator, wjr_ref_lbist model);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned first = generator.range(0, 4);
    for (int g = 0; g < wjr_lbist_pkg::MAX_GROUPS; g++) begin
      int unsigned code = (g < 5) ? (first + g) % 5 : generator.range(0, 4);
      model.weight_codes[p][g] = wjr_lbist_pkg::WEIGHT_CODE_WIDTH'(code);
    end
  end
endfunction

// WEIGHT_ENABLE and the four WEIGHT words of every partition, read back
task automatic weight_program(wjr_ref_lbist model, string run);
  logic [31:0] data;
  write_reg(LB_REG_WEIGHT_ENABLE, 32'(model.weight_enable));
  read_reg(LB_REG_WEIGHT_ENABLE, data);
  check(data == 32'(model.weight_enable), $sformatf(
        "%s: WEIGHT_ENABLE reads 0x%08h, written 0x%04h", run, data, model.weight_enable));
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    for (int w = 0; w < 4; w++) begin
      logic [31:0] word = '0;
      logic [11:0] address = LB_REG_WEIGHT + 12'(16 * p + 4 * w);
      for (int i = 0; i < 10; i++) begin
        int g = 10 * w + i;
        if (g < wjr_lbist_pkg::MAX_GROUPS) word[3*i+:3] = model.weight_codes[p][g];
      end
      write_reg(address, word);
      read_reg(address, data);
      check(data == word, $sformatf("%s: WEIGHT[%0d] word %0d reads 0x%08h, written 0x%08h", run,
                                    p, w, data, word));
    end
  end
endtask

// ============================================================================
// One-density and neighbour checks
// ============================================================================
// Probability of a one in chain c on a plain or weighted load
function automatic real weight_chain_probability(wjr_ref_lbist model, int unsigned p, int c,
                                                 bit weighted);
  if (!weighted) return 0.5;
  return wjr_ref_pkg::weight_probability(model.weight_codes[p][c/16]);
endfunction

// Distance of count from n*q in standard deviations
function automatic real weight_sigmas(longint count, longint n, real q);
  real mean = real'(n) * q;
  real deviation = (q <= 0.0 || q >= 1.0) ? 1.0 : $sqrt(real'(n) * q * (1.0 - q));
  real distance = real'(count) - mean;
  return ((distance < 0.0) ? -distance : distance) / deviation;
endfunction

// Loads 0 to N-1 of partition p, split into plain and weighted loads by the
// seed entry of each pattern. Returns the worst distance and the cells of
// one chain on weighted loads.
function automatic void weight_check_fill(wjr_ref_lbist model, int unsigned p, string run,
                                          output real worst, output longint weighted_cycles);
  longint      cycles   [2];
  longint      lag      [2];
  longint      ones     [2][NUM_CHAINS];
  longint      same     [2][NUM_CHAINS];
  longint      up       [2][NUM_CHAINS];
  longint      down     [2][NUM_CHAINS];
  int unsigned outliers = 0;
  string       first = "";

  worst = 0.0;
  check(weight_fill_loads[p].size() >= model.patterns, $sformatf(
        "%s: partition %0d: %0d scan-in records for %0d patterns", run, p,
        weight_fill_loads[p].size(), model.patterns));

  // Sums over the loads of each class
  for (int w = 0; w < 2; w++) begin
    cycles[w] = 0;
    lag[w]    = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      ones[w][c] = 0;
      same[w][c] = 0;
      up[w][c]   = 0;
      down[w][c] = 0;
    end
  end
  for (int k = 0; k < model.patterns && k < weight_fill_loads[p].size(); k++) begin
    wjr_tb_fill_load record = weight_fill_loads[p][k];
    int              w = model.pattern_weighted(k);
    check(record.cycles == model.chain_len[p], $sformatf(
          "%s: partition %0d load %0d: %0d real load cycles recorded, L_p is %0d", run, p, k,
          record.cycles, model.chain_len[p]));
    cycles[w] += record.cycles;
    lag[w] += record.cycles - 1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      ones[w][c] += record.ones[c];
      same[w][c] += record.same[c];
      up[w][c] += record.up[c];
      down[w][c] += record.down[c];
    end
  end
  weighted_cycles = cycles[1];

  // Groups, then neighbouring pairs
  for (int w = 0; w < 2; w++) begin
    if (cycles[w] == 0) continue;
    for (int g = 0; g < NUM_CHAINS / 16; g++) begin
      longint group_ones = 0;
      real    q = weight_chain_probability(model, p, 16 * g, w != 0);
      real    distance;
      for (int c = 16 * g; c < 16 * g + 16; c++) group_ones += ones[w][c];
      distance = weight_sigmas(group_ones, 16 * cycles[w], q);
      if (distance > worst) worst = distance;
      if (distance > WEIGHT_BOUND_SIGMA) begin
        outliers++;
        if (first == "")
          first = $sformatf("%s loads, group %0d: %0d ones in %0d cells, p=%0.3f (%0.1f sigma)",
                            (w != 0) ? "weighted" : "plain", g, group_ones, 16 * cycles[w], q, distance);
      end
    end
    for (int c = 0; c + 1 < NUM_CHAINS; c++) begin
      real    q = weight_chain_probability(model, p, c, w != 0) *
          weight_chain_probability(model, p, c + 1, w != 0);
      longint count [3] = '{same[w][c], up[w][c], down[w][c]};
      longint n     [3] = '{cycles[w], lag[w], lag[w]};
      string  kind  [3] = '{"same cycle", "chain c ahead", "chain c+1 ahead"};
      for (int m = 0; m < 3; m++) begin
        real distance = weight_sigmas(count[m], n[m], q);
        if (distance > worst) worst = distance;
        if (distance > WEIGHT_BOUND_SIGMA) begin
          outliers++;
          if (first == "")
            first = $sformatf(
                "%s loads, chains %0d and %0d, %s: %0d joint ones in %0d, p=%0.4f (%0.1f sigma)",
                (w != 0) ? "weighted" : "plain", c, c + 1, kind[m], count[m], n[m], q, distance);
        end
      end
    end
  end
  check(cycles[0] != 0 && cycles[1] != 0, $sformatf(
        "%s: partition %0d: %0d plain and %0d weighted cycles, both classes needed", run, p,
        cycles[0], cycles[1]));
  check(outliers == 0, $sformatf("%s: partition %0d: %0d counts outside %0.0f sigma, first %s",
                                 run, p, outliers, WEIGHT_BOUND_SIGMA, first));
endfunction

// ============================================================================
// Test
// ============================================================================
task automatic test_lbist_weighted();
  wjr_tb_random            generator = new(seed_of(32'h5E16_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  wjr_ref_lbist            low_power;
  logic             [63:0] signature        [];
  logic             [31:0] status;
  bit                      pass_seen;
  int unsigned             patterns;
  int unsigned             reload;
  int unsigned             no_forced        [$];
  real                     worst = 0.0;
  longint                  weighted_cycles = -1;

  // ==========================================================================
  // Configuration of this seed
  // ==========================================================================
  watchdog_limit = 400000;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    int unsigned period = generator.range(2083, 4000);
    u_clk.set_func(d, period, generator.range(1, 2000));
    u_mon.func_high[d] = (period + 1) / 2;
    u_mon.func_low[d]  = period / 2;
  end
  set_shift_ratio(2);
  u_sm.grant_delay   = generator.range(2, 40);
  u_sm.release_delay = generator.range(1, 8);

  // Phases of 8 patterns give 64 weighted loads of 64 to 72 cycles
  capture_program    = lbist_draw_program(generator, 4);
  capture_fn         = new(capture_program);
  patterns           = 128;
  reload             = 8;
  model = lbist_draw_model(generator, '1, 64, 72, patterns, reload, 0, 0, capture_fn);
  model.weight_enable = (test_seed % 2 == 0) ? 16'h5555 : 16'hAAAA;
  weight_draw_codes(generator, model);
  lbist_draw_masks(generator, model, 8, no_forced);

  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.clear();
  model.run(capture_fn);

  // ==========================================================================
  // Weighted run
  // ==========================================================================
  clear_records();
  apply_reset(20);
  lbist_program(model, capture_program, 0, 32'h0000_0011);
  weight_program(model, "weighted run");
  weight_fill_start();
  lbist_go(1'b0, "weighted run", pass_seen, status);
  weight_fill_stop();

  lbist_check_run(model, "weighted run", pass_seen, status);
  lbist_check_states(model, capture_fn, capture_program, "weighted run");
  lbist_write_dumps(model, "weighted");
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    real    distance;
    longint cells;
    weight_check_fill(model, p, "weighted run", distance, cells);
    if (distance > worst) worst = distance;
    if (weighted_cycles < 0 || cells < weighted_cycles) weighted_cycles = cells;
  end

  // ==========================================================================
  // Low-power fill
  // ==========================================================================
  // Held advances repeat their bits, so the scan-in statistics are not
  // taken in this run.
  low_power           = model.clone();
  low_power.lp_weight = generator.range(2, 6);
  capture_fn.clear();
  low_power.run(capture_fn);
  foreach (signature[p]) signature[p] = low_power.signature[p];
  lbist_set_golden(low_power, signature);
  capture_fn.clear();
  low_power.run(capture_fn);

  clear_records();
  lbist_program(low_power, capture_program, 0, 32'h0000_0011);
  lbist_go(1'b0, "low-power run", pass_seen, status);
  lbist_check_run(low_power, "low-power run", pass_seen, status);
  lbist_check_states(low_power, capture_fn, capture_program, "low-power run");
  lbist_write_dumps(low_power, "weighted_lp");

  finish_test($sformatf(
              ", R=%0d, enable 0x%04h, fill weight %0d: worst count %0.2f sigma (bound %0.0f), %0d weighted cycles per chain at least",
              reload, model.weight_enable, low_power.lp_weight, worst, WEIGHT_BOUND_SIGMA,
              weighted_cycles));
endtask
