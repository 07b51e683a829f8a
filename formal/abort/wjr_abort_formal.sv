// ============================================================================
// wjr_abort_formal.sv : Abort bound harness around the clock controller
// ============================================================================

module wjr_abort_formal
  import wjr_lbist_pkg::*;
(
  input  logic                                                i_sample_clk,
  // Clocks and resets
  input  logic                                                i_core_clk,
  input  logic                                                i_core_rst_n,
  input  logic          [   NUM_DOMAINS-1:0]                  i_func_clk,
  input  logic          [   NUM_DOMAINS-1:0]                  i_func_rst_n,
  // Configuration
  input  shift_div_e                                          i_shift_div,
  input  logic          [NUM_PARTITIONS-1:0]                  i_part_en,
  input  capture_prog_t                                       i_capture_prog,
  // Session control, core domain
  input  logic                                                i_clk_take,
  input  logic                                                i_abort,
  // Sequencer requests, shift domain
  input  logic                                                i_advance,
  input  logic                                                i_scan_en,
  input  logic                                                i_capture_start,
  // Observation
  output logic                                                o_clk_taken,
  output logic                                                o_clk_released,
  output logic                                                o_func_reset,
  output logic                                                o_check_en,
  output logic                                                o_window,
  output logic                                                o_abort_edge,
  output logic          [   NUM_DOMAINS-1:0]                  o_back_all,
  output logic          [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] o_part_clk
);

  // ==========================================================================
  // Clock controller
  // ==========================================================================
  logic                      clk_take;
  logic                      clk_shift;
  logic                      shift_rst_n;
  logic                      advance_r;
  logic                      scan_en_r;
  logic                      start_r;
  logic                      capture_done;
  logic [NUM_PARTITIONS-1:0] scan_en;
  logic [NUM_PARTITIONS-1:0] test_mode;

  /* verilator lint_off PINCONNECTEMPTY */
  wjr_clk_ctrl #(
    .TESTER_CLOCK(1'b0)
  ) u_dut (
    .i_core_clk         (i_core_clk),
    .i_core_rst_n       (i_core_rst_n),
    .i_func_clk         (i_func_clk),
    .i_func_rst_n       (i_func_rst_n),
    .i_tester_clk       (1'b0),
    .i_tester_sel       (1'b0),
    .o_core_rst_n       (),
    .o_clk_shift        (clk_shift),
    .o_shift_rst_n      (shift_rst_n),
    .i_shift_div        (i_shift_div),
    .i_part_en          (i_part_en),
    .i_clk_take         (clk_take),
    .o_clk_taken        (o_clk_taken),
    .i_abort            (i_abort),
    .o_clk_released     (o_clk_released),
    .o_func_reset       (o_func_reset),
    .o_func_reset_domain(),
    .o_take_late        (),
    .o_return_late      (),
    .o_func_late_domains(),
    .o_tester_clk_lost  (),
    .o_capture_late     (),
    .i_advance          (advance_r),
    .i_scan_en          (scan_en_r),
    .o_delivered        (),
    .i_capture_start    (start_r),
    .i_capture_prog     (i_capture_prog),
    .o_capture_done     (capture_done),
    .o_part_clk         (o_part_clk),
    .o_scan_en          (scan_en),
    .o_test_mode        (test_mode)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Sequencer model
  // ==========================================================================
  // Advances stop from the capture start until the edge after the done is
  // seen, as the capture window of the sequencer does. A start is issued
  // only inside a session and may share its edge with the last advance.
  logic capture_open_r;
  logic start_now;

  assign start_now = i_capture_start & ~capture_open_r & o_clk_taken;

  always_ff @(posedge clk_shift) begin
    if (!shift_rst_n) begin
      advance_r      <= 1'b0;
      scan_en_r      <= 1'b0;
      start_r        <= 1'b0;
      capture_open_r <= 1'b0;
    end else begin
      scan_en_r <= i_scan_en;
      advance_r <= i_advance & ~capture_open_r & ~start_now;
      if (start_now) begin
        start_r        <= ~start_r;
        capture_open_r <= 1'b1;
      end else if (capture_done || !o_clk_taken) begin
        capture_open_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Session control model
  // ==========================================================================
  // Once sampled, the take is withdrawn only in a session, after the release
  // or with an abort. It rises again only after the abort window has closed.
  logic take_held_r;
  logic take_may_fall;
  logic window;

  assign take_may_fall = o_clk_taken | o_clk_released | window | i_abort;
  assign clk_take      = take_held_r ? (i_clk_take | ~take_may_fall) : (i_clk_take & ~window);

  always_ff @(posedge i_core_clk) begin
    take_held_r <= clk_take;
  end

  // ==========================================================================
  // Checker
  // ==========================================================================
  logic [NUM_DOMAINS-1:0] func_branch;
  logic [NUM_DOMAINS-1:0] func_latched;
  logic [NUM_DOMAINS-1:0] shift_latched;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_probe
    assign func_branch[d]   = u_dut.g_occ[d].u_occ.func_branch_r;
    assign func_latched[d]  = u_dut.g_occ[d].u_occ.u_func_gate.enable_latched;
    assign shift_latched[d] = u_dut.g_occ[d].u_occ.u_shift_gate.enable_latched;
  end

  wjr_abort_check u_check (
    .i_sample_clk   (i_sample_clk),
    .i_core_clk     (i_core_clk),
    .i_core_rst_n   (i_core_rst_n),
    .i_func_clk     (i_func_clk),
    .i_clk_shift    (clk_shift),
    .i_abort        (i_abort),
    .i_clk_taken    (o_clk_taken),
    .i_clk_released (o_clk_released),
    .i_part_clk     (o_part_clk),
    .i_scan_en      (scan_en),
    .i_test_mode    (test_mode),
    .i_in_session   (u_dut.in_session),
    .i_func_branch  (func_branch),
    .i_func_latched (func_latched),
    .i_shift_latched(shift_latched),
    .o_check_en     (o_check_en),
    .o_window       (window),
    .o_abort_edge   (o_abort_edge),
    .o_back_all     (o_back_all)
  );

  assign o_window = window;

  // ==========================================================================
  // Environment of the proof
  // ==========================================================================
`ifdef FORMAL
  wjr_abort_env u_env (
    .i_core_clk    (i_core_clk),
    .i_func_clk    (i_func_clk),
    .i_core_rst_n  (i_core_rst_n),
    .i_shift_div   (i_shift_div),
    .i_part_en     (i_part_en),
    .i_capture_prog(i_capture_prog),
    .i_config_open (o_clk_released & ~take_held_r)
  );
`endif

endmodule
