// ============================================================================
// wjr_cov_weight_cfg.sv : Weight codes in use at an LBIST start
// ============================================================================

module wjr_cov_weight_cfg
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input cfg_t i_cfg,
  input logic i_cmd_start
);

  // One sample per code that an active partition holds in a run whose seed
  // entries include a weighted one
  covergroup cg_weight_code with function sample (weight_code_e code);
    cp_code: coverpoint code {
      bins half = {WEIGHT_HALF};
      bins quarter = {WEIGHT_QUARTER};
      bins three_quarter = {WEIGHT_THREE_QUARTER};
      bins eighth = {WEIGHT_EIGHTH};
      bins seven_eighth = {WEIGHT_SEVEN_EIGHTH};
    }
  endgroup

  cg_weight_code code_cov = new();

  // Entry e(k) = floor(k / R) mod 16 serves pattern k
  function automatic logic [NUM_SEEDS-1:0] entries_used();
    logic [NUM_SEEDS-1:0] used = '0;
    if (i_cfg.reload_interval == 0) return NUM_SEEDS'(1);
    for (int j = 0; j < NUM_SEEDS; j++) begin
      if (longint'(j) * longint'(i_cfg.reload_interval) < longint'(i_cfg.pattern_count))
        used[j] = 1'b1;
    end
    return used;
  endfunction

  function automatic void sample_codes();
    logic [7:0] present = '0;
    if ((entries_used() & i_cfg.weight_enable) == '0) return;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (!i_cfg.part_en[p]) continue;
      for (int g = 0; g < MAX_GROUPS; g++) present[i_cfg.weight[p][g]] = 1'b1;
    end
    for (int code = 0; code < 8; code++) begin
      if (present[code]) code_cov.sample(weight_code_e'(code));
    end
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && i_cmd_start) begin
      wjr_cov_pkg::weight_snapshot_interval = i_cfg.snapshot_interval;
      wjr_cov_pkg::weight_patterns          = i_cfg.pattern_count;
      if (i_cfg.mode == MODE_LBIST) sample_codes();
    end
  end

endmodule

bind wjr_regfile wjr_cov_weight_cfg u_cov_weight_cfg (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_cfg      (o_cfg),
  .i_cmd_start(o_cmd_start)
);
