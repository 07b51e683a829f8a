// ============================================================================
// wjr_test_lbist_weight_idle.svh : Weight enable written between sessions
// ============================================================================

localparam int unsigned WEIGHT_IDLE_WRITES = 4;
localparam int unsigned WEIGHT_IDLE_GAP = 300;

// Last advance of partition 0, and the access edge of every WEIGHT_ENABLE
// write
longint weight_idle_shift_edge = -1;
longint weight_idle_write_edges[$];

always @(posedge part_clk[0][0]) begin
  if (test_mode[0] && scan_en[0]) weight_idle_shift_edge = $time;
end

always @(posedge core_clk) begin
  if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == LB_REG_WEIGHT_ENABLE)
    weight_idle_write_edges.push_back($time);
end

// Parity of a core edge counted from the last advance of the session, which
// at SHIFT_DIV 0 tells whether the divided shift clock rose with it if the
// divider kept its phase after the session
function automatic int unsigned weight_idle_parity(longint edge_time);
  longint core_period = u_clk.core_high + u_clk.core_low;
  return int'(((edge_time - weight_idle_shift_edge + core_period / 2) / core_period) % 2);
endfunction

// Writes WEIGHT_ENABLE with its access edge at the given parity. The access
// edge of a write is the second core edge after the task is called.
task automatic weight_idle_enable_write(logic [31:0] value, int unsigned parity);
  longint core_period = u_clk.core_high + u_clk.core_low;
  do @(posedge core_clk); while (weight_idle_parity($time + 2 * core_period) != parity);
  write_reg(LB_REG_WEIGHT_ENABLE, value);
endtask

// ============================================================================
// Test
// ============================================================================
// An unweighted LBIST run of every partition to its end. Then, idle with
// CTRL.MODE still LBIST, nonzero codes are written to every WEIGHT word and
// WEIGHT_ENABLE is set to 0xFFFF and cleared again, its access edge on
// either phase of a divided clock of ratio 2, some hundreds of core cycles
// apart. A weighted run then follows. Nothing of this is seen at the ports
// of a correct design, so the design's own assertions carry most of the
// test, and the weighted run must match the model.
task automatic test_lbist_weight_idle();
  wjr_tb_random            generator = new(seed_of(32'h5E1D_0001));
  program_t                capture_program;
  wjr_lbist_capture        capture_fn;
  wjr_ref_lbist            model;
  wjr_ref_lbist            weighted;
  logic             [63:0] signature        [];
  logic             [31:0] status;
  logic             [31:0] data;
  bit                      pass_seen;
  int unsigned             no_forced        [$];
  string                   parities = "";

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 200000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  u_sm.grant_delay   = generator.range(2, 40);
  u_sm.release_delay = generator.range(1, 8);

  capture_program    = lbist_draw_program(generator, 4);
  capture_fn         = new(capture_program);
  model = lbist_draw_model(generator, '1, 24, 40, 8, 2, 0, 0, capture_fn);
  lbist_draw_masks(generator, model, 4, no_forced);
  model.run(capture_fn);
  signature = new[NUM_PARTITIONS];
  foreach (signature[p]) signature[p] = model.signature[p];
  lbist_set_golden(model, signature);
  capture_fn.clear();
  model.run(capture_fn);

  // ==========================================================================
  // Unweighted run
  // ==========================================================================
  clear_records();
  apply_reset(20);
  lbist_program(model, capture_program, 0, 32'h0000_0011);
  lbist_go(1'b0, "unweighted run", pass_seen, status);
  lbist_check_run(model, "unweighted run", pass_seen, status);
  lbist_check_states(model, capture_fn, capture_program, "unweighted run");
  lbist_write_dumps(model, "idle_plain");
  check(weight_idle_shift_edge >= 0, "no advance of partition 0 seen");

  // ==========================================================================
  // Weight registers written while idle
  // ==========================================================================
  read_reg(REG_CTRL, data);
  check(data[1:0] == 2'd1, $sformatf("CTRL 0x%08h after the run, expected MODE LBIST", data));
  weighted = model.clone();
  weighted.weight_enable = '0;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    for (int g = 0; g < wjr_lbist_pkg::MAX_GROUPS; g++) begin
      weighted.weight_codes[p][g] = wjr_lbist_pkg::WEIGHT_CODE_WIDTH'(generator.range(1, 4));
    end
  end
  weight_program(weighted, "idle");

  weight_idle_write_edges.delete();
  for (int n = 0; n < WEIGHT_IDLE_WRITES; n++) begin
    weight_idle_enable_write(32'h0000_FFFF, n % 2);
    repeat (WEIGHT_IDLE_GAP) @(posedge core_clk);
    weight_idle_enable_write(32'h0, (n / 2) % 2);
    repeat (WEIGHT_IDLE_GAP) @(posedge core_clk);
  end
  weight_idle_enable_write(32'h0000_FFFF, generator.range(0, 1));
  repeat (WEIGHT_IDLE_GAP) @(posedge core_clk);
  foreach (weight_idle_write_edges[n]) begin
    parities = {parities, $sformatf("%0d", weight_idle_parity(weight_idle_write_edges[n]))};
  end
  check(weight_idle_write_edges.size() == 2 * WEIGHT_IDLE_WRITES + 1, $sformatf(
        "%0d WEIGHT_ENABLE writes seen, %0d made", weight_idle_write_edges.size(),
        2 * WEIGHT_IDLE_WRITES + 1));
  read_reg(REG_STATUS, status);
  check(!status[0], $sformatf("STATUS 0x%08h after the idle writes", status));

  // ==========================================================================
  // Weighted run
  // ==========================================================================
  weighted.weight_enable = 16'hFFFF;
  capture_fn.clear();
  weighted.run(capture_fn);
  foreach (signature[p]) signature[p] = weighted.signature[p];
  lbist_set_golden(weighted, signature);
  capture_fn.clear();
  weighted.run(capture_fn);

  clear_records();
  lbist_program(weighted, capture_program, 0, 32'h0000_0011);
  read_reg(LB_REG_WEIGHT_ENABLE, data);
  check(data == 32'h0000_FFFF, $sformatf("WEIGHT_ENABLE reads 0x%08h, expected 0x0000ffff", data));
  lbist_go(1'b0, "weighted run", pass_seen, status);
  lbist_check_run(weighted, "weighted run", pass_seen, status);
  lbist_check_states(weighted, capture_fn, capture_program, "weighted run");
  lbist_write_dumps(weighted, "idle_weighted");

  finish_test($sformatf(
              ", WEIGHT_ENABLE written at core-edge parities %s counted from the last advance",
              parities));
endtask
