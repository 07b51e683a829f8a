// ============================================================================
// wjr_cov_weight_phase.sv : Weighted and plain phases at the loads
// ============================================================================

module wjr_cov_weight_phase
  import wjr_lbist_pkg::NUM_DOMAINS;
#(
  parameter int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS
) (
  input logic                                       i_core_clk,
  input logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] i_part_clk,
  input logic [NUM_PARTITIONS-1:0]                  i_scan_en,
  input logic [NUM_PARTITIONS-1:0]                  i_test_mode,
  input logic                                       i_apb_psel,
  input logic                                       i_apb_penable,
  input logic                                       i_apb_pwrite,
  input logic                                       i_apb_pready,
  input logic                                       i_apb_pslverr,
  input logic [              11:0]                  i_apb_paddr,
  input logic [              31:0]                  i_apb_pwdata
);

  localparam logic [11:0] CMD_ADDR = 12'h00C;

  // ==========================================================================
  // Bins
  // ==========================================================================
  covergroup cg_weight_phase with function sample (
      bit to_weighted, bit to_plain, bit snapshot_weighted, bit restart_weighted
  );
    cp_switch_to_weighted: coverpoint to_weighted {bins seen = {1};}
    cp_switch_to_plain: coverpoint to_plain {bins seen = {1};}
    cp_snapshot_weighted: coverpoint snapshot_weighted {bins seen = {1};}
    cp_restart_weighted: coverpoint restart_weighted {bins seen = {1};}
  endgroup

  cg_weight_phase phase_cov = new();

  // ==========================================================================
  // Runs and loads
  // ==========================================================================
  // A start or restart accepted over APB begins a run. Load n of a run is
  // its n-th full load, so the final pass of a run of N patterns is load N.
  // The select is read on every advance, because it changes only in a
  // window.
  bit             restart_run = 1'b0;
  int unsigned    run_loads = 0;
  int unsigned    advances = 0;
  bit             load_weighted = 1'b0;
  bit             last_weighted = 1'b0;

  always @(posedge i_core_clk) begin
    if (i_apb_psel && i_apb_penable && i_apb_pready && i_apb_pwrite && !i_apb_pslverr
        && i_apb_paddr == CMD_ADDR && (i_apb_pwdata[0] || i_apb_pwdata[2])
        && !i_apb_pwdata[1]) begin
      restart_run = i_apb_pwdata[2];
      run_loads   = 0;
      advances    = 0;
    end
  end

  function automatic int reference();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (i_test_mode[p]) return p;
    end
    return -1;
  endfunction

  function automatic void load_ends();
    int unsigned interval = wjr_cov_pkg::weight_snapshot_interval;
    int unsigned patterns = wjr_cov_pkg::weight_patterns;
    bit          to_weighted = 1'b0;
    bit          to_plain = 1'b0;
    bit          snapshot = 1'b0;
    bit          restart = 1'b0;
    bit          in_run = restart_run || run_loads < patterns;
    if (advances < wjr_cov_pkg::session_len) return;
    if (run_loads > 0 && in_run && load_weighted != last_weighted) begin
      to_weighted = load_weighted;
      to_plain    = !load_weighted;
    end
    if (interval != 0 && load_weighted) begin
      if (restart_run) snapshot = run_loads == 0;
      else snapshot = run_loads > 0 && run_loads < patterns && run_loads % interval == 0;
    end
    restart = restart_run && run_loads == 0 && load_weighted;
    phase_cov.sample(to_weighted, to_plain, snapshot, restart);
    last_weighted = load_weighted;
    run_loads++;
  endfunction

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    always @(posedge i_part_clk[p][0]) begin
      if (i_test_mode[p] && i_scan_en[p] && reference() == p) begin
        advances++;
        load_weighted = wjr_cov_pkg::weight_on;
      end
    end

    always @(negedge i_scan_en[p]) begin
      if (i_test_mode[p] && reference() == p) begin
        load_ends();
        advances = 0;
      end
    end

    always @(posedge i_test_mode[p]) advances = 0;
  end

endmodule
