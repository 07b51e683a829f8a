// ============================================================================
// wjr_ctrl_tb.sv : Register file and session control unit testbench
// ============================================================================

`timescale 1ns / 1ps

module wjr_ctrl_tb;

  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;

`ifdef WJR_CAMERA
  localparam bit CAMERA = 1'b1;
`else
  localparam bit CAMERA = 1'b0;
`endif

  localparam realtime CORE_HALF = 1.042ns;
  localparam longint MAX_CYCLES = 600000;
  localparam int unsigned NP = NUM_PARTITIONS;
  localparam int unsigned RANDOM_RUNS = 40;
  localparam int unsigned ERROR_PRINT_LIMIT = 100;
  localparam int unsigned SEED = 32'h5EED_C7A1;
  localparam int unsigned NG = NUM_CHAINS / 16;
  localparam logic [31:0] GROUP_BITS = 32'((64'd1 << NG) - 1);

  // The session tests place failures on partitions above 1, so the reduced
  // build runs the register tests only
  localparam bit FULL_SIZE = (NP == 8) && (NUM_CHAINS == 512);

  localparam logic [2:0] R_PASS = 3'd1;
  localparam logic [2:0] R_FAIL = 3'd2;
  localparam logic [2:0] R_INCOMPLETE = 3'd3;
  localparam logic [2:0] R_GNT_TO = 3'd4;
  localparam logic [2:0] R_COMPLETE = 3'd5;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic core_clk = 1'b0;
  logic shift_clk = 1'b0;
  logic core_rst_n = 1'b0;
  logic shift_rst_n = 1'b0;
  logic shift_rst_meta = 1'b0;
  logic shift_stop;

  always #(CORE_HALF) core_clk = ~core_clk;

  // The divider keeps toggling through reset and stops briefly on an abort
  always @(posedge core_clk) begin
    if (shift_stop !== 1'b1) begin
      shift_clk <= ~shift_clk;
    end
  end

  always @(posedge shift_clk) begin
    shift_rst_meta <= core_rst_n;
    shift_rst_n    <= shift_rst_meta;
  end

  // ==========================================================================
  // Design under test and stand-ins
  // ==========================================================================
  logic                                     psel = 1'b0;
  logic                                     penable = 1'b0;
  logic                                     pwrite = 1'b0;
  logic        [                11:0]       paddr = '0;
  logic        [                31:0]       pwdata = '0;
  logic        [                 3:0]       pstrb = '0;
  logic        [                 2:0]       pprot = '0;
  logic        [                31:0]       prdata;
  logic                                     pready;
  logic                                     pslverr;

  cfg_t                                     cfg;
  logic                                     cmd_start;
  logic                                     cmd_abort;
  logic                                     cmd_restart;
  logic                                     busy;
  status_t                                  status;
  logic        [              NP-1:0]       result_pass;
  logic        [              NP-1:0]       result_fail;
  logic        [              NP-1:0][63:0] misr_core;
  logic        [      NUM_ERRORS-1:0]       ctrl_error_set;
  logic        [      NUM_ERRORS-1:0]       error_set;
  logic                                     event_done;
  logic                                     irq;

  logic                                     sm_req;
  logic                                     sm_gnt;
  logic                                     sm_done;
  logic                                     sm_pass;
  logic                                     clk_take;
  logic                                     clk_taken;
  logic                                     clk_abort;
  logic                                     clk_released;
  logic                                     func_reset = 1'b0;
  logic                                     func_reset_aligned = 1'b0;
  bit                                       func_reset_with_abort = 1'b0;
  logic                                     run;
  logic                                     run_done;
  logic                                     restart;
  logic                                     clear;
  logic                                     seq_clear_ack;
  logic                                     session_open;
  logic                                     end_of_set;
  logic                                     proto_error;
  logic        [                 3:0]       proto_code;
  logic        [                 2:0]       proto_part;
  logic        [                15:0]       proto_headers;
  logic                                     stray;
  logic                                     egress_idle;
  logic                                     ingress_idle;
  logic                                     stream_abort;
  logic                                     egress_clear;
  logic                                     capture_miss = 1'b0;
  logic                                     tap_reset = 1'b0;
  logic                                     tester_clk_lost = 1'b0;
  logic                                     stray_tb = 1'b0;
  logic                                     take_late;
  logic                                     return_late;
  logic                                     tester_sel;
  logic        [SNAP_COUNT_WIDTH-1:0]       snap_count = '0;
  logic                                     restart_ready = 1'b1;

  // TAP register master
  logic                                     tap_req = 1'b0;
  logic                                     tap_write = 1'b0;
  logic        [                11:0]       tap_addr = '0;
  logic        [                31:0]       tap_wdata = '0;
  logic                                     tap_ack;
  logic        [                31:0]       tap_rdata;
  logic                                     tap_err;

  logic                                     fail_settled;
  logic        [              NP-1:0]       golden_pass;
  logic        [              NP-1:0]       golden_fail;
  logic                                     fail_log_idle;
  logic                                     fail_clear_ack;
  logic                                     log_clear;
  logic        [              NP-1:0]       compare_valid;
  logic        [              NP-1:0]       compare_match;
  logic        [              NP-1:0][63:0] misr_shift;
  logic        [              NP-1:0]       ckpt_valid = '0;
  logic        [              NP-1:0]       ckpt_match = '0;
  logic        [              NP-1:0][31:0] ckpt_pattern = '0;
  logic        [              NP-1:0][ 7:0] ckpt_step = '0;
  logic        [              NP-1:0][63:0] ckpt_signature = '0;
  logic        [              NP-1:0]       cmp_valid = '0;
  logic        [              NP-1:0][ 7:0] cmp_diff = '0;
  logic        [                31:0]       cmp_index = '0;
  logic        [ SHIFT_CNT_WIDTH-1:0]       cmp_step = '0;
  logic                                     rec_valid;
  logic                                     rec_ready;
  logic                                     log_stall = 1'b0;
  fail_rec_t                                rec_data;
  logic                                     fail_rd_en;
  logic        [ FAIL_ADDR_WIDTH-1:0]       fail_rd_addr;
  logic        [                63:0]       fail_rd_data;
  logic        [FAIL_COUNT_WIDTH-1:0]       fail_count;
  logic        [                31:0]       fail_lost;
  logic                                     fail_event;
  logic                                     fail_overflow;
  logic                                     snap_rd_en;
  logic        [ SNAP_WORD_WIDTH-1:0]       snap_rd_addr;
  logic        [                31:0]       snap_rd_data = '0;

  // Compare results: stand-in collector to session control to registers
  cmp_status_t [              NP-1:0]       cmp_stand;
  cmp_status_t [              NP-1:0]       cmp_core;
  logic                                     cmp_settled = 1'b1;

  // Pass-through status values
  logic        [                31:0]       pattern_index_tb = 32'h0000_1234;
  logic        [                31:0]       ingress_dropped_tb = 32'h0BAD_BEA7;
  logic        [                31:0]       egress_discarded_tb = 32'h0000_0D15;
  logic        [                31:0]       snap_status_tb = 32'h8000_0003;
  logic        [                31:0]       capture_stats_tb = 32'h0000_0010;

  assign error_set = ctrl_error_set | (NUM_ERRORS'(fail_overflow) << ERR_FAIL_OVERFLOW);

  wjr_regfile #(
    .CAMERA(CAMERA)
  ) u_regfile (
    .i_clk             (core_clk),
    .i_rst_n           (core_rst_n),
    .i_apb_psel        (psel),
    .i_apb_penable     (penable),
    .i_apb_pwrite      (pwrite),
    .i_apb_paddr       (paddr),
    .i_apb_pwdata      (pwdata),
    .i_apb_pstrb       (pstrb),
    .i_apb_pprot       (pprot),
    .o_apb_prdata      (prdata),
    .o_apb_pready      (pready),
    .o_apb_pslverr     (pslverr),
    .i_tap_req         (tap_req),
    .i_tap_write       (tap_write),
    .i_tap_addr        (tap_addr),
    .i_tap_wdata       (tap_wdata),
    .o_tap_ack         (tap_ack),
    .o_tap_rdata       (tap_rdata),
    .o_tap_err         (tap_err),
    .o_cfg             (cfg),
    .o_cmd_start       (cmd_start),
    .o_cmd_abort       (cmd_abort),
    .o_cmd_restart     (cmd_restart),
    .i_busy            (busy),
    .i_status          (status),
    .i_pattern_index   (pattern_index_tb),
    .i_result_pass     (result_pass),
    .i_result_fail     (result_fail),
    .i_misr            (misr_core),
    .i_cmp_status      (cmp_core),
    .i_proto_error     (proto_error),
    .i_proto_code      (proto_code),
    .i_proto_part      (proto_part),
    .i_proto_headers   (proto_headers),
    .i_ingress_dropped (ingress_dropped_tb),
    .i_egress_discarded(egress_discarded_tb),
    .i_fail_count      (fail_count),
    .i_fail_lost       (fail_lost),
    .o_fail_rd_en      (fail_rd_en),
    .o_fail_rd_addr    (fail_rd_addr),
    .i_fail_rd_data    (fail_rd_data),
    .i_snap_status     (snap_status_tb),
    .o_snap_rd_en      (snap_rd_en),
    .o_snap_rd_addr    (snap_rd_addr),
    .i_snap_rd_data    (snap_rd_data),
    .i_capture_stats   (capture_stats_tb),
    .i_error_set       (error_set),
    .i_event_set       ({fail_event, event_done}),
    .o_irq             (irq)
  );

  wjr_lbist_ctrl #(
    .CAMERA(CAMERA)
  ) u_ctrl (
    .i_clk            (core_clk),
    .i_rst_n          (core_rst_n),
    .i_cfg            (cfg),
    .i_cmd_start      (cmd_start),
    .i_cmd_abort      (cmd_abort),
    .i_cmd_restart    (cmd_restart),
    .o_busy           (busy),
    .o_status         (status),
    .o_result_pass    (result_pass),
    .o_result_fail    (result_fail),
    .o_misr           (misr_core),
    .o_error_set      (ctrl_error_set),
    .o_event_done     (event_done),
    .o_sm_req         (sm_req),
    .i_sm_gnt         (sm_gnt),
    .o_sm_done        (sm_done),
    .o_sm_pass        (sm_pass),
    .o_clk_take       (clk_take),
    .i_clk_taken      (clk_taken),
    .o_abort          (clk_abort),
    .i_clk_released   (clk_released),
    .i_func_reset     (func_reset | func_reset_aligned),
    .i_take_late      (take_late),
    .i_return_late    (return_late),
    .i_capture_late   (1'b0),
    .o_tester_sel     (tester_sel),
    .o_run            (run),
    .i_run_done       (run_done),
    .o_restart        (restart),
    .o_clear          (clear),
    .i_clear_ack      (seq_clear_ack),
    .i_snap_count     (snap_count),
    .i_restart_ready  (restart_ready),
    .o_session_open   (session_open),
    .i_end_of_set     (end_of_set),
    .i_proto_error    (proto_error),
    .i_stray          (stray | stray_tb),
    .i_egress_idle    (egress_idle),
    .i_ingress_idle   (ingress_idle),
    .o_stream_abort   (stream_abort),
    .o_egress_clear   (egress_clear),
    .i_capture_miss   (capture_miss),
    .i_tap_reset      (tap_reset),
    .i_tester_clk_lost(tester_clk_lost),
    .i_fail_settled   (fail_settled & cmp_settled),
    .i_golden_pass    (golden_pass),
    .i_golden_fail    (golden_fail),
    .i_fail_log_idle  (fail_log_idle),
    .i_fail_clear_ack (fail_clear_ack),
    .o_log_clear      (log_clear),
    .i_cmp_status     (cmp_stand),
    .o_cmp_status     (cmp_core),
    .i_misr           (misr_shift)
  );

  wjr_fail_collect u_collect (
    .i_clk           (shift_clk),
    .i_rst_n         (shift_rst_n),
    .i_core_clk      (core_clk),
    .i_core_rst_n    (core_rst_n),
    .i_mode          (cfg.mode),
    .i_part_en       (cfg.part_en),
    .i_chain_len     (cfg.chain_len),
    .i_pattern_count (cfg.pattern_count),
    .i_compare_valid (compare_valid),
    .i_compare_match (compare_match),
    .i_misr          (misr_shift),
    .i_ckpt_valid    (ckpt_valid),
    .i_ckpt_match    (ckpt_match),
    .i_ckpt_pattern  (ckpt_pattern),
    .i_ckpt_step     (ckpt_step),
    .i_ckpt_signature(ckpt_signature),
    .i_compare       (cfg.compare),
    .i_unload_index  (cmp_index),
    .i_obs_step      (cmp_step),
    .i_cmp_valid     (cmp_valid),
    .i_cmp_diff      (cmp_diff),
    .o_golden_pass   (golden_pass),
    .o_golden_fail   (golden_fail),
    .o_cmp_status    (),
    .o_cmp_fail      (),
    .o_settled       (fail_settled),
    .i_clear         (clear),
    .o_clear_ack     (fail_clear_ack),
    .o_rec_valid     (rec_valid),
    .i_rec_ready     (rec_ready & ~log_stall),
    .o_rec_data      (rec_data)
  );

  wjr_fail_log u_log (
    .i_clk       (core_clk),
    .i_rst_n     (core_rst_n),
    .i_rec_valid (rec_valid & ~log_stall),
    .o_rec_ready (rec_ready),
    .i_rec_data  (rec_data),
    .i_log_clear (log_clear),
    .i_flush     (clear),
    .o_idle      (fail_log_idle),
    .i_rd_en     (fail_rd_en),
    .i_rd_addr   (fail_rd_addr),
    .o_rd_data   (fail_rd_data),
    .o_count     (fail_count),
    .o_lost      (fail_lost),
    .o_event_fail(fail_event),
    .o_overflow  (fail_overflow)
  );

  // Snapshot store stand-in with a registered read, as the store's RAM. Each
  // word holds its own index, so the window reads also check the address.
  function automatic logic [31:0] snap_word(input int unsigned word);
    return {16'h5A5A, 8'(word), 8'(~word)};
  endfunction

  always @(posedge core_clk) begin
    if (snap_rd_en) snap_rd_data <= snap_word(32'(snap_rd_addr));
  end

  // Compare side of the collector, core domain. The compare state moves
  // while the run lasts and for cmp_settle_delay cycles after its end, with
  // settled low, and then holds the plan with settled high. The clear step
  // empties it.
  cmp_status_t [NP-1:0] cmp_plan = '0;
  int unsigned          cmp_settle_delay = 0;
  int unsigned          cmp_wait = 0;

  function automatic cmp_status_t random_cmp_status();
    cmp_status_t value;
    value.found   = 1'($urandom);
    value.pattern = $urandom;
    value.step    = 8'($urandom);
    value.count   = $urandom;
    return value;
  endfunction

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      cmp_stand   <= '0;
      cmp_settled <= 1'b1;
      cmp_wait    <= 0;
    end else if (clear) begin
      cmp_stand   <= '0;
      cmp_settled <= 1'b1;
    end else if (run && (!run_done || cmp_wait > 0)) begin
      for (int p = 0; p < NP; p++) cmp_stand[p] <= random_cmp_status();
      cmp_settled <= 1'b0;
      if (!run_done) cmp_wait <= cmp_settle_delay;
      else cmp_wait <= cmp_wait - 1;
    end else if (run) begin
      cmp_stand   <= cmp_plan;
      cmp_settled <= 1'b1;
    end else begin
      cmp_settled <= 1'b1;
    end
  end

  wjr_ctrl_tb_clk #(
    .ERROR_PRINT_LIMIT(ERROR_PRINT_LIMIT)
  ) u_clk (
    .i_clk         (core_clk),
    .i_rst_n       (core_rst_n),
    .i_clk_take    (clk_take),
    .i_abort       (clk_abort),
    .o_clk_taken   (clk_taken),
    .o_clk_released(clk_released),
    .o_take_late   (take_late),
    .o_return_late (return_late),
    .o_shift_stop  (shift_stop)
  );

  wjr_ctrl_tb_seq u_seq (
    .i_core_clk     (core_clk),
    .i_core_rst_n   (core_rst_n),
    .i_shift_clk    (shift_clk),
    .i_shift_rst_n  (shift_rst_n),
    .i_run          (run),
    .i_clear        (clear),
    .o_run_done     (run_done),
    .o_clear_ack    (seq_clear_ack),
    .i_mode         (cfg.mode),
    .i_part_en      (cfg.part_en),
    .o_compare_valid(compare_valid),
    .o_compare_match(compare_match),
    .o_misr         (misr_shift)
  );

  wjr_ctrl_tb_stream #(
    .ERROR_PRINT_LIMIT(ERROR_PRINT_LIMIT)
  ) u_stream (
    .i_clk          (core_clk),
    .i_rst_n        (core_rst_n),
    .i_session_open (session_open),
    .i_stream_abort (stream_abort),
    .i_egress_clear (egress_clear),
    .o_end_of_set   (end_of_set),
    .o_proto_error  (proto_error),
    .o_proto_code   (proto_code),
    .o_proto_part   (proto_part),
    .o_proto_headers(proto_headers),
    .o_stray        (stray),
    .o_egress_idle  (egress_idle),
    .o_ingress_idle (ingress_idle)
  );

  wjr_ctrl_tb_sm u_sm (
    .i_clk  (core_clk),
    .i_rst_n(core_rst_n),
    .i_req  (sm_req),
    .o_gnt  (sm_gnt),
    .i_done (sm_done),
    .i_pass (sm_pass)
  );

  // ==========================================================================
  // Checks and cycle watchdog
  // ==========================================================================
  int unsigned checks = 0;
  int unsigned fails = 0;
  int unsigned sessions = 0;
  string       test_name = "reset";
  longint      cyc = 0;

  string       last_test = "";

  always @(posedge core_clk) begin
    if (test_name != last_test) begin
      $display("[cycle %0d] %s", cyc, test_name);
      last_test = test_name;
    end
  end

  function automatic void report(input string where, input string msg);
    fails++;
    if (fails <= ERROR_PRINT_LIMIT) begin
      $display("[%0t] FAIL (%s): %s", $time, where, msg);
    end else if (fails == ERROR_PRINT_LIMIT + 1) begin
      $display(
          "[%0t] FAIL (%s): more than %0d failed checks, later ones are counted but not printed",
          $time, where, ERROR_PRINT_LIMIT);
    end
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) report(test_name, msg);
  endfunction

  function automatic void check_eq(input logic [63:0] got, input logic [63:0] exp,
                                   input string msg);
    checks++;
    if (got !== exp) begin
      report(test_name, $sformatf("%s: got 0x%0h, expected 0x%0h", msg, got, exp));
    end
  endfunction

  function automatic void check_word(input logic [31:0] got, input logic [31:0] exp,
                                     input string msg);
    check_eq(64'(got), 64'(exp), msg);
  endfunction

  function automatic void check_bit(input logic got, input logic exp, input string msg);
    checks++;
    if (got !== exp) report(test_name, $sformatf("%s: got %b, expected %b", msg, got, exp));
  endfunction

  function automatic void check_count(input int unsigned got, input int unsigned exp,
                                      input string msg);
    checks++;
    if (got != exp) report(test_name, $sformatf("%s: got %0d, expected %0d", msg, got, exp));
  endfunction

  function automatic void monitor_fail(input string msg);
    report({test_name, ", monitor"}, msg);
  endfunction

  // A functional reset placed in the cycle in which the abort command arrives
  always @(negedge core_clk) begin
    func_reset_aligned = func_reset_with_abort && cmd_abort;
    if (func_reset_aligned) func_reset_with_abort = 1'b0;
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================
  // Sampled on the rising edge, so every value belongs to cycle cyc.
  longint      t_req_rise = -1;
  longint      t_req_fall = -1;
  longint      t_gnt_rise = -1;
  longint      t_gnt_fall = -1;
  longint      t_take_rise = -1;
  longint      t_abort = -1;
  longint      t_released = -1;
  longint      t_clear_rise = -1;
  longint      t_clear_fall = -1;
  longint      t_done_rise = -1;
  longint      t_done_fall = -1;
  longint      t_busy_rise = -1;
  longint      t_busy_fall = -1;
  longint      t_status_done = -1;
  longint      t_egress_idle = -1;
  longint      t_take_late = -1;
  longint      t_cmd_start = -1;
  longint      t_cause = -1;
  int unsigned abort_count = 0;
  int unsigned take_count = 0;
  int unsigned req_count = 0;
  bit          granted_seen = 1'b0;
  logic        req_q = 1'b0;
  logic        gnt_q = 1'b0;
  logic        take_q = 1'b0;
  logic        clear_q = 1'b0;
  logic        done_q = 1'b0;
  logic        busy_q = 1'b0;
  logic        released_q = 1'b1;
  logic        status_done_q = 1'b0;
  logic        egress_idle_q = 1'b1;
  logic        seq_ack_q = 1'b0;
  logic        fail_ack_q = 1'b0;
  logic        run_q = 1'b0;
  logic        tester_sel_q = 1'b0;

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (sm_req && !req_q) begin
        t_req_rise = cyc;
        req_count++;
        if (gnt_q) monitor_fail("request rose while the grant read high");
      end
      if (!sm_req && req_q) t_req_fall = cyc;
      if (sm_gnt && !gnt_q) t_gnt_rise = cyc;
      if (!sm_gnt && gnt_q) t_gnt_fall = cyc;
      if (sm_req && sm_gnt) granted_seen = 1'b1;
      if (!sm_req && !sm_gnt) granted_seen = 1'b0;

      if (clk_take && !take_q) begin
        t_take_rise = cyc;
        take_count++;
        if (u_ctrl.mode_r == MODE_LBIST && !granted_seen)
          monitor_fail("clocks taken without grant");
      end
      if (clk_abort) begin
        t_abort = cyc;
        abort_count++;
        if (!take_q && released_q) monitor_fail("abort sent with the clocks already back");
      end
      if (clk_released && !released_q) t_released = cyc;
      if (take_late) t_take_late = cyc;
      if (cmd_start) t_cmd_start = cyc;
      if (cmd_abort || tap_reset || tester_clk_lost) t_cause = cyc;

      if (clear && !clear_q) begin
        t_clear_rise = cyc;
        if (!clk_released || clk_taken) monitor_fail("clear with the clocks not released");
      end
      if (!clear && clear_q) begin
        t_clear_fall = cyc;
        if (!(seq_ack_q && fail_ack_q)) monitor_fail("clear fell before both acknowledges");
        if (!CAMERA && !(egress_idle_q && ingress_idle))
          monitor_fail("clear fell with the stream port busy");
      end
      if (clear && (!clk_released || clk_taken || clk_take))
        monitor_fail("clear while clocks are taken");

      // Tester select spans the take, run and release of a tester session
      if (tester_sel && !tester_sel_q && !(clk_take && !take_q))
        monitor_fail("tester select rose without the clock take");
      if (tester_sel != (status.clocks && u_ctrl.mode_r == MODE_TESTER))
        monitor_fail("tester select differs from the clocks of a tester session");

      if ((clk_take || run || clear || sm_req || sm_done || session_open) && !busy) begin
        monitor_fail("session step while not busy");
      end
      if (run && !run_q && !clk_taken) monitor_fail("run before the clocks are taken");

      if (status.done && !status_done_q) begin
        t_status_done = cyc;
        if (seq_clear_ack || fail_clear_ack || clear)
          monitor_fail("status done before the clear ended");
      end
      if (sm_done && !done_q) t_done_rise = cyc;
      if (!sm_done && done_q) t_done_fall = cyc;
      if (busy && !busy_q) t_busy_rise = cyc;
      if (!busy && busy_q) t_busy_fall = cyc;
      if (egress_idle && !egress_idle_q && !clear) t_egress_idle = cyc;
      if (sm_pass && !sm_done) monitor_fail("pass without done");
    end

    req_q         = sm_req;
    gnt_q         = sm_gnt;
    take_q        = clk_take;
    clear_q       = clear;
    done_q        = sm_done;
    busy_q        = busy;
    released_q    = clk_released;
    status_done_q = status.done;
    egress_idle_q = egress_idle;
    seq_ack_q     = seq_clear_ack;
    fail_ack_q    = fail_clear_ack;
    run_q         = run;
    tester_sel_q  = tester_sel;
    cyc++;

    if (cyc > MAX_CYCLES) begin
      $display("FAIL: cycle watchdog expired after %0d core cycles in test %s", cyc, test_name);
      $fatal(1);
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================
  // Drives on the falling edge. A transfer that starts at the time the last
  // one ended follows it with no idle cycle.
  logic           apb_complete = 1'b0;
  logic    [31:0] apb_rdata_s;
  logic           apb_err_s;
  realtime        apb_end_time = -1.0;

  always @(posedge core_clk) begin
    apb_complete <= psel && penable && pready;
    if (psel && penable && pready) begin
      apb_rdata_s <= prdata;
      apb_err_s   <= pslverr;
    end
  end

  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                          output int unsigned waits);
    if ($realtime != apb_end_time) @(negedge core_clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'h0;
    pstrb   = write ? strb : 4'h0;
    @(negedge core_clk);
    penable = 1'b1;
    waits   = 0;
    @(negedge core_clk);
    while (!apb_complete) begin
      waits++;
      if (waits > 100) begin
        check(1'b0, $sformatf("APB transfer to 0x%03h never completed", addr));
        break;
      end
      @(negedge core_clk);
    end
    rdata        = apb_rdata_s;
    err          = apb_err_s;
    psel         = 1'b0;
    penable      = 1'b0;
    apb_end_time = $realtime;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic        [31:0] rdata;
    bit                 err;
    int unsigned        waits;
    apb_xfer(1'b1, addr, data, 4'hF, rdata, err, waits);
    check(!err, $sformatf("write to 0x%03h completed with PSLVERR", addr));
  endtask

  task automatic wr_expect(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input bit exp_err);
    logic        [31:0] rdata;
    bit                 err;
    int unsigned        waits;
    apb_xfer(1'b1, addr, data, strb, rdata, err, waits);
    check(err == exp_err, $sformatf("write to 0x%03h: PSLVERR %0d, expected %0d", addr, err, exp_err
          ));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit          err;
    int unsigned waits;
    apb_xfer(1'b0, addr, 32'h0, 4'h0, data, err, waits);
    check(!err, $sformatf("read of 0x%03h completed with PSLVERR", addr));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] data;
    rd(addr, data);
    check_word(data, exp, $sformatf("%s (0x%03h)", what, addr));
  endtask

  // WEIGHT write checked against the model, then read back
  task automatic weight_wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input bit locked);
    bit exp_err;
    exp_err = weight_model_write(addr, data, strb, locked);
    wr_expect(addr, data, strb, exp_err);
    rd_check(addr, weight_expected(addr), $sformatf(
             "WEIGHT after data 0x%08h strobe %04b", data, strb));
  endtask

  // ==========================================================================
  // Weight table model
  // ==========================================================================
  // Codes of every partition and group of the map, kept only where the build
  // stores them
  logic [2:0] weight_model[8][32] = '{default: 3'd0};

  function automatic bit weight_addr(input logic [11:0] addr);
    return addr >= 12'h600 && addr < 12'h680 && addr[1:0] == 2'b00;
  endfunction

  function automatic bit weight_field_stored(input int unsigned part, input int unsigned group);
    return part < NP && group < NG && group < 32;
  endfunction

  function automatic logic [31:0] weight_bits(input logic [11:0] addr);
    int unsigned        part = (int'(addr) - 'h600) / 16;
    int unsigned        word = (int'(addr) % 16) / 4;
    logic        [31:0] bits = '0;
    for (int unsigned i = 0; i < 10; i++) begin
      if (weight_field_stored(part, 10 * word + i)) bits[3*i+:3] = 3'b111;
    end
    return bits;
  endfunction

  function automatic logic [31:0] weight_expected(input logic [11:0] addr);
    int unsigned        part = (int'(addr) - 'h600) / 16;
    int unsigned        word = (int'(addr) % 16) / 4;
    logic        [31:0] value = '0;
    for (int unsigned i = 0; i < 10; i++) begin
      if (weight_field_stored(part, 10 * word + i)) value[3*i+:3] = weight_model[part][10*word+i];
    end
    return value;
  endfunction

  // Applies a write to the model and returns whether it is refused. Bytes
  // with a low strobe keep the old contents, and the check is made on the
  // stored fields of the merged word.
  function automatic bit weight_model_write(input logic [11:0] addr, input logic [31:0] data,
                                            input logic [3:0] strb, input bit locked);
    int unsigned        part = (int'(addr) - 'h600) / 16;
    int unsigned        word = (int'(addr) % 16) / 4;
    logic        [31:0] old = weight_expected(addr);
    logic        [31:0] merged;
    bit                 refused = locked;
    for (int unsigned b = 0; b < 32; b++) merged[b] = strb[b/8] ? data[b] : old[b];
    for (int unsigned i = 0; i < 10; i++) begin
      if (weight_field_stored(part, 10 * word + i) && merged[3*i+:3] > 3'd4) refused = 1'b1;
    end
    if (!refused) begin
      for (int unsigned i = 0; i < 10; i++) begin
        if (weight_field_stored(part, 10 * word + i)) begin
          weight_model[part][10*word+i] = merged[3*i+:3];
        end
      end
    end
    return refused;
  endfunction

  function automatic logic [31:0] random_weight_word();
    logic [31:0] word = $urandom;
    for (int unsigned i = 0; i < 10; i++) word[3*i+:3] = 3'($urandom_range(0, 4));
    return word;
  endfunction

  // ==========================================================================
  // Register map model
  // ==========================================================================
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C,
    ACC_NONE
  } acc_e;

  typedef struct {
    logic [11:0] addr;
    acc_e        acc;
    bit          locked;
    logic [31:0] mask;
    logic [31:0] value;
    bit          window;
  } reg_t;

  reg_t map[$];

  function automatic void map_add(input logic [11:0] addr, input acc_e acc, input bit locked,
                                  input logic [31:0] mask, input logic [31:0] value,
                                  input bit window);
    reg_t r;
    r.addr   = addr;
    r.acc    = acc;
    r.locked = locked;
    r.mask   = mask;
    r.value  = value;
    r.window = window;
    map.push_back(r);
  endfunction

  function automatic logic [31:0] map_value(input logic [11:0] addr);
    foreach (map[i]) begin
      if (map[i].addr == addr) return map[i].value;
    end
    return 'x;
  endfunction

  function automatic logic [31:0] build_value();
    return 32'(NP) | (32'(NUM_CHAINS) << 8) | (32'(MAX_CHAIN_LEN) << 20) | (32'(CAMERA) << 31);
  endfunction

  function automatic void map_build();
    map.delete();
    map_add(12'h000, ACC_RO, 0, '0, 32'h574A_4C42, 0);
    map_add(12'h004, ACC_RO, 0, '0, build_value(), 0);
    map_add(12'h008, ACC_RW, 1, CAMERA ? 32'h0000_0003 : 32'h0000_0007, '0, 0);
    map_add(12'h00C, ACC_WO, 0, '0, '0, 0);
    map_add(12'h010, ACC_RO, 0, '0, '0, 0);
    map_add(12'h014, ACC_W1C, 0, 32'h0000_FFFF, '0, 0);
    map_add(12'h018, ACC_W1C, 0, 32'h0000_0003, '0, 0);
    map_add(12'h01C, ACC_RW, 0, 32'h0003_FFFF, '0, 0);
    map_add(12'h020, ACC_RW, 1, 32'((1 << NP) - 1), '0, 0);
    map_add(12'h024, ACC_RW, 1, 32'h003F_0733, '0, 0);
    map_add(12'h028, ACC_RW, 1, 32'h0000_3F77, '0, 0);
    map_add(12'h02C, ACC_RW, 1, 32'h1F1F_1F1F, '0, 0);
    for (int a = 'h030; a <= 'h040; a += 4) map_add(12'(a), ACC_RW, 1, '1, '0, 0);
    map_add(12'h044, ACC_RO, 0, '0, pattern_index_tb, 0);
    map_add(12'h048, ACC_RO, 0, '0, '0, 0);
    map_add(12'h04C, ACC_RO, 0, '0, '0, 0);
    map_add(12'h050, ACC_RO, 0, '0, ingress_dropped_tb, 0);
    map_add(12'h054, ACC_RO, 0, '0, egress_discarded_tb, 0);
    map_add(12'h058, ACC_RO, 0, '0, '0, 0);
    map_add(12'h05C, ACC_RO, 0, '0, '0, 0);
    map_add(12'h060, ACC_RW, 1, 32'h0000_001F, '0, 0);
    map_add(12'h064, ACC_RO, 0, '0, snap_status_tb, 0);
    map_add(12'h068, ACC_RW, 0, 32'h0000_003F, '0, 0);
    map_add(12'h06C, ACC_RO, 0, '0, capture_stats_tb, 0);
    map_add(12'h070, CAMERA ? ACC_RW : ACC_NONE, 1, '1, '0, 0);
    map_add(12'h074, ACC_RW, 1, 32'h0000_FFFF, '0, 0);
    for (int a = 'h078; a < 'h080; a += 4) map_add(12'(a), ACC_NONE, 0, '0, '0, 0);
    for (int p = 0; p < 8; p++) begin
      map_add(12'(12'h080 + 4 * p), ACC_RW, 1, p < NP ? 32'h0000_01FF : '0, '0, 0);
      map_add(12'(12'h0A0 + 4 * p), ACC_RW, 1, p < NP ? GROUP_BITS : '0, '0, 0);
    end
    map_add(12'h0C0, CAMERA ? ACC_RW : ACC_NONE, 1, 32'h7777_7777, '0, 0);
    map_add(12'h0C4, CAMERA ? ACC_RW : ACC_NONE, 1, 32'h7777_7777, '0, 0);
    for (int a = 'h0C8; a < 'h100; a += 4) map_add(12'(a), ACC_NONE, 0, '0, '0, 0);
    for (int a = 'h100; a < 'h180; a += 4) map_add(12'(a), ACC_RW, 1, '1, '0, 0);
    for (int a = 'h180; a < 'h1C0; a += 4) begin
      map_add(12'(a), ACC_RW, 1, ((a - 'h180) / 8 < NP) ? '1 : '0, '0, 0);
    end
    for (int a = 'h1C0; a < 'h200; a += 4) map_add(12'(a), ACC_RO, 0, '0, '0, 0);
    for (int e = 0; e < 16; e++) begin
      map_add(12'(12'h200 + 16 * e), ACC_RW, 1, '1, '0, 0);
      map_add(12'(12'h204 + 16 * e), ACC_RW, 1, 32'h8000_0007, '0, 0);
      map_add(12'(12'h208 + 16 * e), ACC_RW, 1, GROUP_BITS, '0, 0);
      map_add(12'(12'h20C + 16 * e), ACC_RW, 1, '0, '0, 0);
      map_add(12'(12'h300 + 16 * e), ACC_RW, 1, '1, '0, 0);
      map_add(12'(12'h304 + 16 * e), ACC_RW, 1, 32'h8000_07FF, '0, 0);
      map_add(12'(12'h308 + 16 * e), ACC_RW, 1, '1, '0, 0);
      map_add(12'(12'h30C + 16 * e), ACC_RW, 1, '1, '0, 0);
    end
    for (int a = 'h400; a < 'h500; a += 4) begin
      map_add(12'(a), ACC_RO, 0, '0, snap_word((a - 'h400) / 4), 1);
    end
    for (int a = 'h500; a < 'h510; a += 4) map_add(12'(a), ACC_RO, 0, '0, '0, 1);
    for (int a = 'h510; a < 'h540; a += 4) map_add(12'(a), ACC_NONE, 0, '0, '0, 0);
    for (int a = 'h5F0; a < 'h600; a += 4) map_add(12'(a), ACC_NONE, 0, '0, '0, 0);
    for (int a = 'h600; a < 'h680; a += 4) begin
      map_add(12'(a), ACC_RW, 1, weight_bits(12'(a)), '0, 0);
    end
    for (int a = 'h680; a < 'h700; a += 4)
    map_add(12'(a), CAMERA ? ACC_NONE : ACC_RO, 0, '0, '0, 0);
    for (int a = 'h700; a < 'h710; a += 4) map_add(12'(a), ACC_NONE, 0, '0, '0, 0);
    map_add(12'h7FC, ACC_NONE, 0, '0, '0, 0);
    map_add(12'h800, ACC_NONE, 0, '0, '0, 0);
    map_add(12'hFFC, ACC_NONE, 0, '0, '0, 0);
  endfunction

  // ==========================================================================
  // Session helpers
  // ==========================================================================
  logic [NP-1:0]      part_en_tb;
  logic [NP-1:0][8:0] chain_len_tb;

  task automatic clear_sticky();
    wr(ADDR_ERROR, 32'hFFFF);
    wr(ADDR_EVENT, 32'h3);
  endtask

  task automatic program_session(input logic [NP-1:0] part_en, input logic [31:0] patterns,
                                 input logic [31:0] grant_timeout, input logic [31:0] watchdog);
    part_en_tb = part_en;
    wr(ADDR_PART_ENABLE, 32'(part_en));
    for (int p = 0; p < NP; p++) begin
      chain_len_tb[p] = 9'(1 + ($urandom % MAX_CHAIN_LEN));
      wr(12'(ADDR_CHAIN_LEN + 4 * p), 32'(chain_len_tb[p]));
    end
    wr(ADDR_SHIFT_CFG, 32'h0008_0020);
    wr(ADDR_WINDOW_CFG, 32'h0000_0011);
    wr(ADDR_CAPTURE_CFG, 32'h0013_1012);
    wr(ADDR_PATTERN_COUNT, patterns);
    wr(ADDR_GRANT_TIMEOUT, grant_timeout);
    wr(ADDR_RUN_WATCHDOG, watchdog);
  endtask

  task automatic start_session(input mode_e mode);
    wr(ADDR_CTRL, 32'(mode));
    wr(ADDR_CMD, 32'h1);
    sessions++;
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned n = 0;
    @(negedge core_clk);
    while (busy || cmd_start) begin
      @(negedge core_clk);
      n++;
      if (n > limit) begin
        check(1'b0, "session did not end in time");
        break;
      end
    end
    // Let the monitor record the last edges
    wait_cycles(2);
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(negedge core_clk);
  endtask

  task automatic wait_state(input int unsigned state, input int unsigned limit);
    int unsigned n = 0;
    while (int'(u_ctrl.state_r) != state) begin
      @(negedge core_clk);
      n++;
      if (n > limit) begin
        check(1'b0, $sformatf("state %0d never reached", state));
        break;
      end
    end
  endtask

  task automatic check_status(input logic [2:0] result, input logic [3:0] cause);
    logic [31:0] data;
    rd(ADDR_STATUS, data);
    check_bit(data[0], 1'b0, "STATUS.BUSY after the session");
    check_bit(data[1], 1'b0, "STATUS.CLOCKS after the session");
    check_bit(data[2], 1'b1, "STATUS.DONE after the session");
    check_word(32'(data[6:4]), 32'(result), "STATUS.RESULT");
    check_word(32'(data[11:8]), 32'(cause), "STATUS.CAUSE");
  endtask

  task automatic check_errors(input logic [15:0] expected);
    logic [31:0] data;
    rd(ADDR_ERROR, data);
    check_word(data, 32'(expected), "ERROR bits");
    wr(ADDR_ERROR, 32'hFFFF);
  endtask

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  task automatic seq_plan(input int unsigned run_cycles, input logic [NP-1:0] match);
    u_seq.run_cycles = run_cycles;
    u_seq.match_plan = match;
    u_seq.hang       = 1'b0;
    for (int p = 0; p < NP; p++) u_seq.misr_plan[p] = random64();
  endtask

  task automatic check_misr_registers();
    for (int p = 0; p < NP; p++) begin
      rd_check(ADDR_MISR + 12'(8 * p), u_seq.misr_plan[p][31:0], $sformatf("MISR[%0d] low", p));
      rd_check(ADDR_MISR + 12'(8 * p + 4), u_seq.misr_plan[p][63:32], $sformatf("MISR[%0d] high", p
               ));
    end
  endtask

  // Read one fail record through the window, checking the window's wait cycle
  task automatic read_record(input int unsigned index, output logic [127:0] record);
    logic        [31:0] data;
    bit                 err;
    int unsigned        waits;
    wr(ADDR_FAIL_SELECT, 32'(index));
    for (int w = 0; w < 4; w++) begin
      apb_xfer(1'b0, 12'(ADDR_FAIL_DATA + 4 * w), '0, '0, data, err, waits);
      check(!err && waits == 1, $sformatf(
            "FAIL_DATA+%0d: error %0d, %0d wait cycles", 4 * w, err, waits));
      record[32*w+:32] = data;
    end
  endtask

  // Low half of a fail record, the signature half is checked on its own
  function automatic logic [63:0] expected_fields(input int unsigned part, input int unsigned kind,
                                                  input int unsigned step,
                                                  input logic [31:0] pattern);
    logic [63:0] r = '0;
    r[2:0]   = 3'(part);
    r[5:4]   = 2'(kind);
    r[23:16] = 8'(step);
    r[63:32] = pattern;
    return r;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_values();
    logic        [31:0] data;
    bit                 err;
    int unsigned        waits;
    test_name = "reset values";
    map_build();
    foreach (map[i]) begin
      apb_xfer(1'b0, map[i].addr, '0, '0, data, err, waits);
      if (map[i].acc == ACC_NONE) begin
        check(err, $sformatf("read of unmapped 0x%03h without PSLVERR", map[i].addr));
      end else begin
        check(!err, $sformatf("read of 0x%03h with PSLVERR", map[i].addr));
        check_word(data, map[i].value, $sformatf("reset value of 0x%03h", map[i].addr));
        check_count(waits, map[i].window ? 1 : 0, $sformatf("wait cycles of 0x%03h", map[i].addr));
      end
    end
    // Unaligned addresses are not in the map
    apb_xfer(1'b0, 12'h001, '0, '0, data, err, waits);
    check(err, "unaligned read without PSLVERR");
    apb_xfer(1'b1, 12'h102, 32'h1, 4'hF, data, err, waits);
    check(err, "unaligned write without PSLVERR");
    rd_check(12'h100, 32'h0, "seed word after unaligned write");
    check_bit(irq, 1'b0, "interrupt after reset");
  endtask

  task automatic test_access_rules();
    logic [31:0] value;
    test_name = "access rules";
    foreach (map[i]) begin
      value = $urandom;
      unique case (map[i].acc)
        ACC_RW: begin
          if (weight_addr(map[i].addr)) begin
            weight_wr(map[i].addr, random_weight_word(), 4'hF, 1'b0);
            weight_wr(map[i].addr, $urandom, 4'($urandom), 1'b0);
            map[i].value = weight_expected(map[i].addr);
            continue;
          end
          wr_expect(map[i].addr, value, 4'hF, 1'b0);
          map[i].value = value & map[i].mask;
          rd_check(map[i].addr, map[i].value, "RW readback");
          // A partial write changes nothing
          wr_expect(map[i].addr, ~value, 4'b0111, 1'b1);
          rd_check(map[i].addr, map[i].value, "after a partial write");
        end
        ACC_RO: begin
          wr_expect(map[i].addr, value, 4'hF, 1'b1);
          if (!map[i].window) rd_check(map[i].addr, map[i].value, "RO after a write");
        end
        ACC_NONE: begin
          wr_expect(map[i].addr, value, 4'hF, 1'b1);
        end
        default: begin
        end
      endcase
    end

    // Every register still holds its own value
    foreach (map[i]) begin
      if (map[i].acc == ACC_RW) rd_check(map[i].addr, map[i].value, "no aliasing");
    end

    // The configuration port carries the fields
    check_word(32'(cfg.part_en), 32'(map[8].value[NP-1:0]), "cfg.part_en");
    check_word(32'(cfg.warmup), 32'(map[9].value[21:16]), "cfg.warmup");
    check_word(32'(cfg.capture[1].domain), 32'(map[11].value[9:8]), "cfg.capture[1].domain");
    check_eq(cfg.seed[3], {map_value(12'h11C), map_value(12'h118)}, "cfg.seed[3]");
    check_word(cfg.golden[NP-1][63:32], map_value(12'(12'h184 + 8 * (NP - 1))), "cfg.golden");
    check_word(32'(cfg.checkpoint[5].step), map_value(12'h354) & 32'hFF, "cfg.checkpoint[5].step");
    check_bit(cfg.mask_table[15].valid, 1'(map_value(12'h2F4) >> 31), "cfg.mask_table[15].valid");

    // The command register reads zero, and its write-only bits act once
    rd_check(ADDR_CMD, 32'h0, "CMD reads zero");

    // A write with PSTRB not all ones to CMD does nothing
    wr(ADDR_CTRL, 32'(MODE_FUNCTIONAL));
    clear_sticky();
    wr_expect(ADDR_CMD, 32'h1, 4'h1, 1'b1);
    rd_check(ADDR_ERROR, 32'h0, "partial CMD write has no effect");

    // Restore zero configuration
    foreach (map[i]) begin
      if (map[i].acc == ACC_RW) begin
        wr(map[i].addr, 32'h0);
        map[i].value = '0;
        if (weight_addr(map[i].addr)) void'(weight_model_write(map[i].addr, '0, 4'hF, 1'b0));
      end
    end
  endtask

  task automatic test_weight_table();
    logic [31:0] data;
    logic [31:0] old;
    logic [31:0] merged;
    logic [11:0] addr;
    test_name = "weight table";
    clear_sticky();

    // WEIGHT_ENABLE keeps the all-ones strobe rule
    wr(ADDR_WEIGHT_ENABLE, 32'hFFFF_A5C3);
    rd_check(ADDR_WEIGHT_ENABLE, 32'h0000_A5C3, "WEIGHT_ENABLE bits 15:0");
    check_word(32'(cfg.weight_enable), 32'h0000_A5C3, "cfg.weight_enable");
    wr_expect(ADDR_WEIGHT_ENABLE, 32'h0000_0001, 4'h1, 1'b1);
    rd_check(ADDR_WEIGHT_ENABLE, 32'h0000_A5C3, "WEIGHT_ENABLE after a partial write");

    // Legal codes in every word, then a reserved code in each stored field
    for (int a = 'h600; a < 'h680; a += 4) weight_wr(12'(a), random_weight_word(), 4'hF, 1'b0);
    for (int a = 'h600; a < 'h680; a += 4) begin
      for (int unsigned i = 0; i < 10; i++) begin
        data         = random_weight_word();
        data[3*i+:3] = 3'($urandom_range(5, 7));
        weight_wr(12'(a), data, 4'hF, 1'b0);
      end
    end

    // A partial write that joins two byte lanes into a reserved code
    test_name = "weight partial strobes";
    wr(12'h600, 32'h0000_0100);
    rd_check(12'h600, 32'h0000_0100, "code 100 in bits 8:6");
    void'(weight_model_write(12'h600, 32'h0000_0100, 4'hF, 1'b0));
    clear_sticky();
    wr_expect(12'h600, 32'h0000_0040, 4'b0001, 1'b1);
    rd_check(12'h600, 32'h0000_0100, "merged code 101 refused");
    check_word(32'(cfg.weight[0][2]), 32'd4, "cfg.weight[0][2] after the refused write");
    check_errors(16'h0);

    // Merged partial writes that store legal codes
    old    = 32'h0000_0100;
    data   = 32'h0000_0900;
    merged = (data & 32'h0000_FF00) | (old & 32'hFFFF_00FF);
    wr_expect(12'h600, data, 4'b0010, 1'b0);
    rd_check(12'h600, merged, "byte 1 merged");
    void'(weight_model_write(12'h600, data, 4'b0010, 1'b0));
    data = 32'h0000_0907;
    weight_wr(12'h600, data, 4'b0010, 1'b0);
    rd_check(12'h600, merged, "reserved code in a byte with its strobe low is not written");
    weight_wr(12'h600, 32'h0000_0000, 4'b0000, 1'b0);
    for (int k = 0; k < 400; k++) begin
      addr = 12'(12'h600 + 4 * $urandom_range(0, 31));
      data = ($urandom_range(0, 1) == 0) ? random_weight_word() : $urandom;
      weight_wr(addr, data, 4'($urandom), 1'b0);
    end

    // Reserved bits and fields the build lacks read zero and never refuse
    test_name = "weight fields the build lacks";
    for (int a = 'h600; a < 'h680; a += 4) begin
      data = random_weight_word() | ~weight_bits(12'(a));
      weight_wr(12'(a), data, 4'hF, 1'b0);
    end
    for (int a = 'h600; a < 'h680; a += 4) begin
      data = 32'hFFFF_FFFF & ~weight_bits(12'(a));
      weight_wr(12'(a), data, 4'hF, 1'b0);
    end

    // The configuration port carries the model codes
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned g = 0; g < NG; g++) begin
        check_word(32'(cfg.weight[p][g]), 32'(weight_model[p][g]), $sformatf(
                   "cfg.weight[%0d][%0d]", p, g));
      end
    end
    check_errors(16'h0);

    // Locked while a session waits for its grant
    test_name = "weight table locked";
    program_session(NP'('1), 100, 0, 0);
    u_sm.refuse = 1'b1;
    start_session(MODE_LBIST);
    wait_cycles(5);
    check(busy, "session running");
    weight_wr(12'h614, random_weight_word(), 4'hF, 1'b1);
    weight_wr(12'h600, 32'h0000_0900, 4'b0010, 1'b1);
    wr_expect(ADDR_WEIGHT_ENABLE, 32'h0000_0001, 4'hF, 1'b1);
    rd_check(ADDR_WEIGHT_ENABLE, 32'h0000_A5C3, "locked WEIGHT_ENABLE unchanged");
    wr(ADDR_CMD, 32'h2);
    wait_idle(500);
    u_sm.refuse = 1'b0;
    check_errors(16'((1 << ERR_LOCKED_WRITE) | (1 << ERR_SW_ABORT)));
    wr(ADDR_EVENT, 32'h3);

    // Clear the table for the later tests
    wr(ADDR_WEIGHT_ENABLE, 32'h0);
    for (int a = 'h600; a < 'h680; a += 4) weight_wr(12'(a), 32'h0, 4'hF, 1'b0);
  endtask

  task automatic test_sticky_irq();
    test_name = "W1C and interrupt";
    clear_sticky();

    // Start in functional mode is refused
    wr(ADDR_CTRL, 32'(MODE_FUNCTIONAL));
    wr(ADDR_CMD, 32'h1);
    rd_check(ADDR_ERROR, 32'(1 << ERR_START_REFUSED), "START_REFUSED");
    check(!busy, "no session in functional mode");

    // Restart in functional mode is refused the same way
    wr(ADDR_CMD, 32'h4);
    rd_check(ADDR_ERROR, 32'(1 << ERR_START_REFUSED), "restart in functional mode");

    // The interrupt follows the enabled bits
    check_bit(irq, 1'b0, "interrupt disabled");
    wr(ADDR_IRQ_ENABLE, 32'(1 << ERR_START_REFUSED));
    wait_cycles(2);
    check_bit(irq, 1'b1, "interrupt enabled");

    // Writing zero clears nothing, writing the bit clears it
    wr(ADDR_ERROR, 32'h0);
    rd_check(ADDR_ERROR, 32'(1 << ERR_START_REFUSED), "W1C of zero");
    stray_tb = 1'b1;
    @(negedge core_clk);
    stray_tb = 1'b0;
    wr(ADDR_ERROR, 32'(1 << ERR_START_REFUSED));
    rd_check(ADDR_ERROR, 32'(1 << ERR_STRAY_DATA), "W1C clears only its bit");
    wait_cycles(2);
    check_bit(irq, 1'b0, "interrupt after clearing");

    // A set in the cycle of its clear wins
    apb_end_time = -1.0;
    @(negedge core_clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = ADDR_ERROR;
    pwdata  = 32'(1 << ERR_STRAY_DATA);
    pstrb   = 4'hF;
    @(negedge core_clk);
    penable  = 1'b1;
    stray_tb = 1'b1;
    @(negedge core_clk);
    stray_tb = 1'b0;
    check(apb_complete && !apb_err_s, "W1C write completed");
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(ADDR_ERROR, 32'(1 << ERR_STRAY_DATA), "set wins over a clear in the same cycle");

    // Event enables
    wr(ADDR_ERROR, 32'hFFFF);
    wr(ADDR_IRQ_ENABLE, 32'h0003_0000);
    rd_check(ADDR_IRQ_ENABLE, 32'h0003_0000, "IRQ_ENABLE events");
    check_bit(irq, 1'b0, "no event pending");
    wr(ADDR_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_start_checks();
    test_name = "start checks";
    clear_sticky();
    program_session('1, 10, 0, 0);
    wr(ADDR_CTRL, 32'(MODE_LBIST));

    // Each invalid field is refused with ERROR.CONFIG
    wr(ADDR_PART_ENABLE, 32'h0);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(!busy, "no active partition refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_PART_ENABLE, 32'(part_en_tb));

    wr(ADDR_CHAIN_LEN + 12'(4 * (NP - 1)), 32'd0);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(!busy, "chain length 0 refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_CHAIN_LEN + 12'(4 * (NP - 1)), 32'(MAX_CHAIN_LEN + 1));
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(!busy, "chain length above MAX refused");
    check_errors(16'(1 << ERR_CONFIG));

    // An inactive partition's length is not checked
    wr(ADDR_PART_ENABLE, 32'(part_en_tb & ~(1 << (NP - 1))));
    wr(ADDR_GRANT_TIMEOUT, 32'd4);
    u_sm.refuse = 1'b1;
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(busy, "inactive partition's length ignored");
    wait_idle(200);
    check_status(R_GNT_TO, 4'd0);
    check_errors(16'(1 << ERR_GRANT_TIMEOUT));
    u_sm.refuse = 1'b0;
    wr(ADDR_PART_ENABLE, 32'(part_en_tb));
    wr(ADDR_CHAIN_LEN + 12'(4 * (NP - 1)), 32'(MAX_CHAIN_LEN));

    // Capture programs: slot 0 off, a gap, a gap after slot 0, a repeated domain
    begin
      logic [31:0] bad_programs[4] = '{32'h0000_0000, 32'h0000_1200, 32'h0013_0012, 32'h0000_1212};
      foreach (bad_programs[k]) begin
        wr(ADDR_CAPTURE_CFG, bad_programs[k]);
        wr(ADDR_CMD, 32'h1);
        wait_cycles(3);
        check(!busy, $sformatf("capture program 0x%08h refused", bad_programs[k]));
        check_errors(16'(1 << ERR_CONFIG));
      end
    end
    wr(ADDR_CAPTURE_CFG, 32'h1310_1112);

    // Shift ratio and channel mode 3
    wr(ADDR_SHIFT_CFG, 32'h0000_0003);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(!busy, "SHIFT_DIV 3 refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_SHIFT_CFG, 32'h0000_0030);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(!busy, "CHAN_MODE 3 refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_SHIFT_CFG, 32'h0000_0020);

    // No patterns
    wr(ADDR_PATTERN_COUNT, 32'd0);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(!busy, "PATTERN_COUNT 0 refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_PATTERN_COUNT, 32'd10);

    // The mode the build lacks
    wr(ADDR_CTRL, CAMERA ? 32'(MODE_STREAM) : 32'(MODE_TESTER));
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(!busy, "missing mode refused");
    check_errors(16'(1 << ERR_CONFIG));

    // A restart outside LBIST mode
    wr(ADDR_CTRL, CAMERA ? 32'(MODE_TESTER) : 32'(MODE_STREAM));
    wr(ADDR_CMD, 32'h4);
    wait_cycles(3);
    check(!busy, "restart outside LBIST refused");
    check_errors(16'(1 << ERR_CONFIG));

    // A configuration write directly followed by a start is seen by the check
    wr(ADDR_CTRL, 32'(MODE_LBIST));
    wr(ADDR_CHAIN_LEN, 32'd0);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(!busy, "back-to-back invalid write and start refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_CHAIN_LEN, 32'(chain_len_tb[0]));

    // START and ABORT together while idle do nothing
    wr(ADDR_CMD, 32'h3);
    wait_cycles(3);
    check(!busy, "start with abort while idle");
    check_errors(16'h0);

    // Abort while idle has no effect
    wr(ADDR_CMD, 32'h2);
    wait_cycles(3);
    check_errors(16'h0);
  endtask

  task automatic test_lbist_pass();
    test_name = "LBIST pass";
    clear_sticky();
    program_session(NP'('1), 100, 0, 0);
    seq_plan(60, '1);
    u_sm.manual        = 1'b0;
    u_sm.refuse        = 1'b0;
    u_sm.grant_delay   = 7;
    u_sm.release_delay = 3;
    u_sm.revoke_after  = 0;
    begin
      int unsigned dones = u_sm.dones;
      int unsigned aborts = abort_count;
      start_session(MODE_LBIST);
      wait_idle(20000);
      check_count(u_sm.dones, dones + 1, "one done seen by the safety manager");
      check_bit(u_sm.last_pass, 1'b1, "pass seen by the safety manager");
      check_count(abort_count, aborts, "no abort");
    end
    check(t_take_rise > t_gnt_rise, "clocks taken after the grant");
    check(t_clear_rise > t_released, "clear after the clocks are back");
    check(t_done_rise > t_clear_fall, "done after the clear step");
    check_eq(t_req_fall, t_done_fall, "request and done fall together");
    check_eq(t_req_fall, t_gnt_fall + 1, "request falls in the cycle after the grant");
    check_eq(t_busy_fall, t_req_fall, "busy until the handshake ends");
    check_eq(t_status_done, t_busy_fall, "status done when busy falls");
    check_status(R_PASS, 4'd0);
    rd_check(ADDR_RESULT, 32'(part_en_tb), "RESULT pass bits");
    rd_check(ADDR_EVENT, 32'h1, "EVENT.DONE");
    rd_check(ADDR_FAIL_COUNT, 32'h0, "no fail record");
    check_misr_registers();
    check_errors(16'h0);
    wr(ADDR_EVENT, 32'h1);
    rd_check(ADDR_EVENT, 32'h0, "EVENT.DONE cleared");
  endtask

  task automatic test_lbist_fail();
    logic        [ 127:0] record;
    logic        [NP-1:0] part_en;
    logic        [NP-1:0] match;
    logic        [NP-1:0] fail_parts;
    int unsigned          index;
    test_name = "LBIST fail";
    clear_sticky();
    part_en     = NP'('1);
    part_en[1]  = 1'b0;
    match       = NP'('1);
    match[1]    = 1'b0;
    match[NP-1] = 1'b0;
    match[2%NP] = 1'b0;
    fail_parts  = ~match & part_en;
    program_session(part_en, 33, 0, 0);
    seq_plan(50, match);
    u_sm.grant_delay = 3;
    start_session(MODE_LBIST);
    wait_idle(20000);
    check_bit(u_sm.last_pass, 1'b0, "fail seen by the safety manager");
    check_status(R_FAIL, 4'd0);
    rd_check(ADDR_RESULT, 32'(part_en & match) | (32'(fail_parts) << 8), "RESULT bits");
    rd_check(ADDR_FAIL_COUNT, 32'($countones(fail_parts)), "FAIL_COUNT");
    rd_check(ADDR_EVENT, 32'h3, "EVENT.DONE and FAIL");
    index = 0;
    for (int p = 0; p < NP; p++) begin
      if (fail_parts[p]) begin
        read_record(index, record);
        check_eq(record[63:0], expected_fields(p, 2, int'(chain_len_tb[p]) - 1, 32'd32), $sformatf(
                 "record %0d fields", index));
        check_eq(record[127:64], u_seq.misr_plan[p], $sformatf("record %0d signature", index));
        index++;
      end
    end
    // A record above FAIL_COUNT reads zero
    read_record(index, record);
    check_eq(record[63:0], 64'h0, "unused record low");
    check_eq(record[127:64], 64'h0, "unused record high");
    check_errors(16'h0);
    wr(ADDR_EVENT, 32'h3);
  endtask

  task automatic test_revoke();
    test_name = "grant revoked";
    clear_sticky();
    program_session(NP'('1), 100, 0, 0);
    seq_plan(3000, '1);
    u_sm.grant_delay  = 4;
    u_sm.revoke_after = 40;
    begin
      int unsigned aborts = abort_count;
      int unsigned dones = u_sm.dones;
      start_session(MODE_LBIST);
      wait_idle(20000);
      check_count(abort_count, aborts + 1, "one abort");
      check_count(u_sm.dones, dones, "no done after a revocation");
    end
    check_eq(t_abort, t_gnt_fall + 1, "abort in the cycle after the grant fell");
    check(t_req_fall > t_released, "request falls once the clocks are back");
    check_eq(t_req_fall, t_released + 1, "request falls in the cycle after the release");
    check_status(R_INCOMPLETE, 4'(CAUSE_GRANT_REVOKED));
    rd_check(ADDR_RESULT, 32'h0, "RESULT empty after an abort");
    check_errors(16'(1 << ERR_GRANT_REVOKED));
    u_sm.revoke_after = 0;
    wr(ADDR_EVENT, 32'h3);
  endtask

  task automatic test_grant_timeout();
    test_name = "grant timeout";
    clear_sticky();
    program_session(NP'('1), 100, 20, 0);
    u_sm.refuse = 1'b1;
    begin
      int unsigned takes = take_count;
      start_session(MODE_LBIST);
      wait_idle(2000);
      check_count(take_count, takes, "no clocks taken");
    end
    check_eq(t_req_fall - t_req_rise, 20, "request high for GRANT_TIMEOUT cycles");
    check_status(R_GNT_TO, 4'd0);
    check_errors(16'(1 << ERR_GRANT_TIMEOUT));
    u_sm.refuse = 1'b0;
    wr(ADDR_EVENT, 32'h3);
  endtask

  // The grant is raised so that it is first sampled high offset cycles after
  // the request rose
  task automatic manual_grant_after_request(input int unsigned offset);
    int unsigned n = 0;
    @(negedge core_clk);
    while (!sm_req) begin
      @(negedge core_clk);
      n++;
      if (n > 1000) begin
        check(1'b0, "request never rose");
        break;
      end
    end
    repeat (offset) @(negedge core_clk);
    u_sm.manual_gnt = 1'b1;
  endtask

  task automatic test_grant_edges();
    localparam int unsigned T = 16;
    int unsigned takes;
    test_name = "grant at the timeout";
    clear_sticky();
    program_session(NP'('1), 100, T, 0);
    seq_plan(40, '1);
    u_sm.manual     = 1'b1;
    u_sm.manual_gnt = 1'b0;

    // Grant in the last cycle of the timeout is taken
    start_session(MODE_LBIST);
    manual_grant_after_request(T - 1);
    wait_state(9, 20000);
    check(sm_done && sm_pass && sm_req, "done and pass after a grant in the last cycle");
    wait_cycles(2);
    u_sm.manual_gnt = 1'b0;
    wait_idle(100);
    check_status(R_PASS, 4'd0);
    check_errors(16'h0);

    // Grant one cycle later is answered with done and pass low
    test_name = "late grant and retry";
    takes     = take_count;
    start_session(MODE_LBIST);
    manual_grant_after_request(T);
    wait_cycles(3);
    check(!sm_req && sm_done && !sm_pass, "late grant answered with done, pass low");
    check(busy, "busy until the grant falls");

    // An immediate software retry is refused while busy
    wr(ADDR_CMD, 32'h1);
    wait_cycles(20);
    check(busy && !sm_req && sm_done, "retry refused while the grant is high");
    check_count(take_count, takes, "clocks never taken for the late grant");
    u_sm.manual_gnt = 1'b0;
    wait_idle(200);
    check_eq(t_done_fall, t_gnt_fall + 1, "done falls in the cycle after the grant");
    check_status(R_GNT_TO, 4'd0);
    check_errors(16'((1 << ERR_GRANT_TIMEOUT) | (1 << ERR_START_REFUSED)));

    // The retry then runs normally
    start_session(MODE_LBIST);
    manual_grant_after_request(2);
    wait_state(9, 20000);
    check(sm_pass, "retry passes");
    u_sm.manual_gnt = 1'b0;
    wait_idle(100);
    check_status(R_PASS, 4'd0);

    // A grant still high at the start holds the request back
    test_name       = "grant high at start";
    u_sm.manual_gnt = 1'b1;
    start_session(MODE_LBIST);
    wait_cycles(30);
    check(busy && !sm_req, "request waits for the grant to fall");
    u_sm.manual_gnt = 1'b0;
    wait_cycles(4);
    check(sm_req, "request rises after the grant fell");
    u_sm.manual_gnt = 1'b1;
    wait_state(9, 20000);
    u_sm.manual_gnt = 1'b0;
    wait_idle(100);
    check_status(R_PASS, 4'd0);
    check_errors(16'h0);
    u_sm.manual = 1'b0;
    wr(ADDR_EVENT, 32'h3);
  endtask

  task automatic test_watchdog();
    test_name = "run watchdog";
    clear_sticky();
    program_session(NP'('1), 100, 0, 2);
    seq_plan(40, '1);
    u_seq.hang = 1'b1;
    start_session(MODE_LBIST);
    wait_idle(20000);
    check_eq(t_abort - t_take_rise, 2 * 1024, "abort RUN_WATCHDOG x 1024 cycles after the take");
    check_status(R_INCOMPLETE, 4'(CAUSE_RUN_TIMEOUT));
    check_errors(16'(1 << ERR_RUN_TIMEOUT));
    u_seq.hang = 1'b0;
    wr(ADDR_EVENT, 32'h3);
  endtask

  task automatic test_sw_abort();
    int unsigned aborts;
    test_name = "software abort";
    clear_sticky();
    program_session(NP'('1), 100, 0, 0);

    // While waiting for the grant: no clock abort, request falls
    u_sm.refuse = 1'b1;
    aborts      = abort_count;
    start_session(MODE_LBIST);
    wait_cycles(20);
    check(sm_req, "request waiting");
    wr(ADDR_CMD, 32'h2);
    wait_idle(500);
    check_count(abort_count, aborts, "no clock abort before the clocks are taken");
    check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
    check_errors(16'(1 << ERR_SW_ABORT));
    u_sm.refuse = 1'b0;

    // During the run, START and ABORT together abort
    seq_plan(3000, '1);
    start_session(MODE_LBIST);
    wait_state(4, 5000);
    wait_cycles(50);
    aborts = abort_count;
    wr(ADDR_CMD, 32'h3);
    wait_idle(2000);
    check_count(abort_count, aborts + 1, "one clock abort");
    check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
    check_errors(16'(1 << ERR_SW_ABORT));

    // During the clear step the outcome still changes to incomplete, and the
    // grant that is still high is answered with done and pass low
    seq_plan(20, '1);
    u_seq.clear_delay  = 60;
    u_sm.release_delay = 30;
    begin
      int unsigned dones = u_sm.dones;
      start_session(MODE_LBIST);
      wait_state(7, 5000);
      wr(ADDR_CMD, 32'h2);
      wait_idle(2000);
      check_count(u_sm.dones, dones + 1, "done for an aborted run with the grant high");
      check_bit(u_sm.last_pass, 1'b0, "pass low for an aborted run");
    end
    u_sm.release_delay = 3;
    check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
    check_errors(16'(1 << ERR_SW_ABORT));
    u_seq.clear_delay = 6;
    wr(ADDR_EVENT, 32'h3);
  endtask

  task automatic test_locking();
    logic [31:0] data;
    test_name = "locking";
    clear_sticky();
    program_session(NP'('1), 100, 0, 0);
    u_sm.refuse = 1'b1;
    start_session(MODE_LBIST);
    wait_cycles(5);
    check(busy, "session running");
    rd(ADDR_STATUS, data);
    check_word(32'(data[2:0]), 32'b001, "STATUS busy, clocks not taken, done cleared");

    wr_expect(ADDR_CHAIN_LEN, 32'h55, 4'hF, 1'b1);
    rd_check(ADDR_CHAIN_LEN, 32'(chain_len_tb[0]), "locked CHAIN_LEN unchanged");
    wr_expect(ADDR_SEED + 8, 32'h1234, 4'hF, 1'b1);
    wr_expect(ADDR_CTRL, 32'h2, 4'hF, 1'b1);
    wr_expect(ADDR_SNAP_SELECT, 32'h2, 4'hF, 1'b1);
    wr_expect(ADDR_MASK_TABLE + 4, 32'h8000_0001, 4'hF, 1'b1);
    rd_check(ADDR_CTRL, 32'(MODE_LBIST), "locked CTRL unchanged");
    wr_expect(ADDR_IRQ_ENABLE, 32'h0001_0000, 4'hF, 1'b0);
    wr_expect(ADDR_FAIL_SELECT, 32'h5, 4'hF, 1'b0);
    rd_check(ADDR_FAIL_SELECT, 32'h5, "FAIL_SELECT is not locked");
    wr(ADDR_CMD, 32'h1);
    check_errors(16'((1 << ERR_LOCKED_WRITE) | (1 << ERR_START_REFUSED)));
    wr(ADDR_CMD, 32'h2);
    wait_idle(500);
    u_sm.refuse = 1'b0;
    clear_sticky();
    wr(ADDR_IRQ_ENABLE, 32'h0);

    // A locked write right behind the start, with no idle cycle, is refused
    test_name   = "lock after start";
    u_sm.refuse = 1'b1;
    wr(ADDR_CTRL, 32'(MODE_LBIST));
    wr(ADDR_CMD, 32'h1);
    wr_expect(ADDR_PART_ENABLE, 32'h1, 4'hF, 1'b1);
    rd_check(ADDR_PART_ENABLE, 32'(part_en_tb), "PART_ENABLE unchanged");
    sessions++;
    wr(ADDR_CMD, 32'h2);
    wait_idle(500);
    check_errors(16'((1 << ERR_LOCKED_WRITE) | (1 << ERR_SW_ABORT)));
    u_sm.refuse = 1'b0;
    wr(ADDR_EVENT, 32'h3);
  endtask

  task automatic test_stream();
    int unsigned aborts;
    test_name = "stream session";
    clear_sticky();
    program_session(NP'('1), 0, 0, 0);
    seq_plan(80, '1);

    // The session waits for the end-of-set packet and the egress
    start_session(MODE_STREAM);
    wait_cycles(3);
    check(session_open, "session open");
    wait_cycles(400);
    check(run_done && busy && clk_taken, "no end without the end-of-set packet");
    u_stream.set_egress_busy(150);
    u_stream.pulse_end_of_set();
    wait_idle(3000);
    check(t_clear_rise > t_egress_idle, $sformatf(
          "clear (%0d) after the egress drained (%0d)", t_clear_rise, t_egress_idle));
    check_status(R_COMPLETE, 4'd0);
    rd_check(ADDR_RESULT, 32'h0, "no RESULT bits in stream mode");
    check_errors(16'h0);
    check_misr_registers();

    // A protocol error aborts and records its information
    test_name = "protocol error";
    aborts    = abort_count;
    begin
      int unsigned stream_aborts = u_stream.aborts;
      seq_plan(3000, '1);
      start_session(MODE_STREAM);
      wait_state(4, 5000);
      wait_cycles(10);
      u_stream.pulse_proto_error(4'd3, 3'd5, 16'h0123);
      wait_idle(3000);
      check_count(u_stream.aborts, stream_aborts + 1, "stream abort sent");
    end
    check_count(abort_count, aborts + 1, "clock abort sent");
    check_status(R_INCOMPLETE, 4'(CAUSE_PROTOCOL));
    rd_check(ADDR_PROTO_INFO, 32'h0123_0503, "PROTO_INFO");
    check_errors(16'(1 << ERR_PROTOCOL));

    // A stuck egress ends by the watchdog, without a clock abort
    test_name = "stream watchdog";
    wr(ADDR_RUN_WATCHDOG, 32'd1);
    seq_plan(40, '1);
    u_stream.egress_stuck = 1'b1;
    aborts                = abort_count;
    start_session(MODE_STREAM);
    u_stream.pulse_end_of_set();
    wait_idle(5000);
    check_count(abort_count, aborts, "no clock abort after the release");
    check_status(R_INCOMPLETE, 4'(CAUSE_RUN_TIMEOUT));
    check_errors(16'(1 << ERR_RUN_TIMEOUT));
    u_stream.egress_stuck = 1'b0;
    wr(ADDR_RUN_WATCHDOG, 32'd0);
    wr(ADDR_EVENT, 32'h3);
  endtask

  task automatic test_func_reset();
    test_name = "functional reset";
    clear_sticky();
    program_session(NP'('1), 100, 0, 0);
    seq_plan(3000, '1);
    start_session(MODE_LBIST);
    wait_state(4, 5000);
    wait_cycles(20);
    @(negedge core_clk);
    func_reset = 1'b1;
    @(negedge core_clk);
    func_reset = 1'b0;
    wait_idle(3000);
    check_status(R_INCOMPLETE, 4'(CAUSE_FUNC_RESET));
    check_errors(16'(1 << ERR_FUNC_RESET));

    // A functional reset in the cycle of a software abort: the lower code wins
    test_name = "simultaneous causes";
    start_session(MODE_LBIST);
    wait_state(4, 5000);
    wait_cycles(20);
    func_reset_with_abort = 1'b1;
    wr(ADDR_CMD, 32'h2);
    wait_idle(3000);
    check(!func_reset_with_abort, "functional reset placed in the abort cycle");
    check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
    check_errors(16'((1 << ERR_SW_ABORT) | (1 << ERR_FUNC_RESET)));
    wr(ADDR_EVENT, 32'h3);
  endtask

  task automatic test_fail_log();
    localparam int unsigned BURSTS = 8;
    logic        [ 127:0]       record;
    logic        [NP-1:0]       match;
    logic        [NP-1:0][63:0] burst_sig    [BURSTS];
    int unsigned                golden_fails;
    test_name = "fail log";
    clear_sticky();
    program_session(NP'('1), 77, 0, 0);
    match        = NP'('1);
    match[0]     = 1'b0;
    match[3%NP]  = 1'b0;
    golden_fails = 2;
    seq_plan(BURSTS * 30 + 100, match);
    start_session(MODE_LBIST);
    wait_state(4, 5000);

    // Checkpoint mismatches of every partition in one shift cycle
    for (int b = 0; b < BURSTS; b++) begin
      repeat (30) @(negedge shift_clk);
      for (int p = 0; p < NP; p++) begin
        burst_sig[b][p]   = random64();
        ckpt_pattern[p]   = 32'(1000 + b);
        ckpt_step[p]      = 8'(16 * b + p);
        ckpt_signature[p] = burst_sig[b][p];
      end
      ckpt_valid = '1;
      ckpt_match = '0;
      // One partition matches in the first burst and leaves no record
      if (b == 0) ckpt_match[1] = 1'b1;
      @(negedge shift_clk);
      ckpt_valid = '0;
    end
    wait_idle(20000);
    check_status(R_FAIL, 4'd0);
    rd_check(ADDR_FAIL_COUNT, 32'd64, "FAIL_COUNT saturates at 64");
    rd_check(ADDR_FAIL_LOST, 32'(BURSTS * NP - 1 + golden_fails - 64), "FAIL_LOST");
    check_errors(16'(1 << ERR_FAIL_OVERFLOW));

    // Records of one cycle are stored lowest partition first
    begin
      int unsigned index = 0;
      for (int b = 0; b < BURSTS && index < 64; b++) begin
        for (int p = 0; p < NP && index < 64; p++) begin
          if (b == 0 && p == 1) continue;
          if (index % 7 == 0 || index == 63) begin
            read_record(index, record);
            check_eq(record[63:0], expected_fields(p, 1, 16 * b + p, 32'(1000 + b)), $sformatf(
                     "checkpoint record %0d fields", index));
            check_eq(record[127:64], burst_sig[b][p], $sformatf(
                     "checkpoint record %0d signature", index));
          end
          index++;
        end
      end
    end

    // The last stored record is the golden mismatch of partition 0
    read_record(63, record);
    check_eq(record[63:0], expected_fields(0, 2, int'(chain_len_tb[0]) - 1, 32'd76),
             "golden record after the checkpoints");
    check_eq(record[127:64], u_seq.misr_plan[0], "golden record signature");

    // The next start clears the log
    u_sm.refuse = 1'b1;
    start_session(MODE_LBIST);
    wait_cycles(4);
    rd_check(ADDR_FAIL_COUNT, 32'd0, "FAIL_COUNT cleared by a start");
    rd_check(ADDR_FAIL_LOST, 32'd0, "FAIL_LOST cleared by a start");
    wr(ADDR_CMD, 32'h2);
    wait_idle(500);
    u_sm.refuse = 1'b0;
    clear_sticky();
  endtask

  // Closely spaced checkpoint mismatches on all partitions. Records that the
  // collector cannot keep are counted, so stored plus lost equals the
  // mismatches driven, and the stored ones keep the order of their compares.
  typedef struct {
    int unsigned part;
    int unsigned step;
    logic [31:0] pattern;
    logic [63:0] signature;
  } burst_rec_t;

  task automatic drive_bursts(input int unsigned bursts, input int unsigned gap_min,
                              input int unsigned gap_max, input bit random_match,
                              ref burst_rec_t driven[$]);
    burst_rec_t r;
    @(negedge shift_clk);
    for (int b = 0; b < bursts; b++) begin
      repeat (gap_min + $urandom % (gap_max - gap_min + 1)) @(negedge shift_clk);
      for (int p = 0; p < NP; p++) begin
        ckpt_pattern[p]   = 32'(2000 + b);
        ckpt_step[p]      = 8'(b);
        ckpt_signature[p] = random64();
        ckpt_match[p]     = random_match ? ($urandom % 4 == 0) : 1'b0;
        if (!ckpt_match[p]) begin
          r.part      = p;
          r.step      = b;
          r.pattern   = ckpt_pattern[p];
          r.signature = ckpt_signature[p];
          driven.push_back(r);
        end
      end
      ckpt_valid = '1;
      @(negedge shift_clk);
      ckpt_valid = '0;
      ckpt_match = '0;
    end
  endtask

  // Stored records must be the driven ones in order, skipping only lost ones
  task automatic check_stored(input burst_rec_t driven[$], input int unsigned stored,
                              input int unsigned first_kept);
    logic        [127:0] record;
    int unsigned         next = 0;
    for (int unsigned index = 0; index < stored; index++) begin
      read_record(index, record);
      if (record[5:4] == 2'd2) continue;
      while (next < driven.size() && record[63:0] != expected_fields(
          driven[next].part, 1, driven[next].step, driven[next].pattern
      )) begin
        check(next >= first_kept, $sformatf(
              "record of burst 0 partition %0d missing", driven[next].part));
        next++;
      end
      check(next < driven.size(), $sformatf(
            "stored record %0d matches a driven mismatch in order", index));
      if (next < driven.size()) begin
        check_eq(record[127:64], driven[next].signature, $sformatf("record %0d signature", index));
        next++;
      end
    end
  endtask

  task automatic test_fail_burst();
    burst_rec_t           driven       [$];
    logic        [  31:0] count;
    logic        [  31:0] lost;
    logic        [  31:0] errors;
    logic        [NP-1:0] match;
    int unsigned          golden_fails;
    int unsigned          first_kept;
    test_name = "fail record bursts";
    clear_sticky();

    // Bursts 16 shift cycles apart lose nothing
    program_session(NP'('1), 60, 0, 0);
    match        = NP'('1);
    match[5%NP]  = 1'b0;
    golden_fails = 1;
    seq_plan(1200, match);
    start_session(MODE_LBIST);
    wait_state(4, 5000);
    drive_bursts(6, 15, 15, 1'b0, driven);
    wait_idle(20000);
    check_status(R_FAIL, 4'd0);
    rd_check(ADDR_FAIL_COUNT, 32'(driven.size() + golden_fails), "spaced bursts all stored");
    rd_check(ADDR_FAIL_LOST, 32'd0, "spaced bursts lose nothing");
    check_errors(16'd0);
    check_stored(driven, driven.size() + golden_fails, driven.size());

    // Bursts one to three shift cycles apart, then with random matches
    for (int round = 0; round < 4; round++) begin
      driven.delete();
      program_session(NP'('1), 60, 0, 0);
      match        = NP'($urandom);
      golden_fails = 0;
      for (int p = 0; p < NP; p++) golden_fails += int'(!match[p]);
      seq_plan(1200, match);
      start_session(MODE_LBIST);
      wait_state(4, 5000);
      drive_bursts(4 + $urandom % 5, 0, 2, round != 0, driven);
      wait_idle(20000);
      check_status(golden_fails != 0 ? R_FAIL : R_PASS, 4'd0);
      rd(ADDR_FAIL_COUNT, count);
      rd(ADDR_FAIL_LOST, lost);
      check_word(count + lost, 32'(driven.size() + golden_fails),
                 "FAIL_COUNT plus FAIL_LOST equals the mismatches");
      check(lost != 0, "closely spaced bursts drop records");
      rd(ADDR_ERROR, errors);
      check_bit(errors[ERR_FAIL_OVERFLOW], 1'b1, "ERROR.FAIL_OVERFLOW with records lost");
      wr(ADDR_ERROR, 32'hFFFF);

      // Every partition's first mismatch found its slot free
      first_kept = 0;
      while (first_kept < driven.size() && driven[first_kept].step == 0) first_kept++;
      check_stored(driven, count, first_kept);
    end
    clear_sticky();
  endtask

  // An abort with records queued on both sides: the clear waits for the
  // flush, counts what it drains as lost, and the next session sees none
  // of them
  task automatic test_clear_flush();
    logic [ 127:0] record;
    logic [NP-1:0] match;
    test_name = "clear with records in flight";
    clear_sticky();
    program_session(NP'('1), 40, 0, 0);
    seq_plan(3000, '1);
    u_seq.clear_delay = 1;
    log_stall         = 1'b1;
    start_session(MODE_LBIST);
    wait_state(4, 5000);
    for (int b = 0; b < 2; b++) begin
      repeat (20) @(negedge shift_clk);
      for (int p = 0; p < NP; p++) begin
        ckpt_pattern[p]   = 32'(500 + b);
        ckpt_step[p]      = 8'(p);
        ckpt_signature[p] = random64();
      end
      ckpt_valid = '1;
      ckpt_match = '0;
      @(negedge shift_clk);
      ckpt_valid = '0;
    end
    repeat (20) @(negedge shift_clk);
    check(rec_valid && !fail_settled, "records queued before the abort");
    wr(ADDR_CMD, 32'h2);
    wait_state(7, 2000);
    log_stall = 1'b0;
    wait_idle(2000);
    check(t_clear_fall > t_clear_rise + 8, "clear held for the flush");
    check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
    rd_check(ADDR_FAIL_COUNT, 32'd0, "no record of the flushed session stored");
    rd_check(ADDR_FAIL_LOST, 32'(2 * NP), "flushed records counted as lost");
    check_errors(16'((1 << ERR_SW_ABORT) | (1 << ERR_FAIL_OVERFLOW)));

    // The next session stores only its own records
    match             = NP'('1);
    match[NP-1]       = 1'b0;
    u_seq.clear_delay = 6;
    seq_plan(40, match);
    start_session(MODE_LBIST);
    wait_idle(20000);
    check_status(R_FAIL, 4'd0);
    rd_check(ADDR_FAIL_COUNT, 32'd1, "only the new record");
    read_record(0, record);
    check_eq(record[63:0], expected_fields(NP - 1, 2, int'(chain_len_tb[NP-1]) - 1, 32'd39),
             "new golden record");
    clear_sticky();
  endtask

  // Core reset in mid-session, then accesses in the first cycle after reset
  task automatic test_core_reset();
    test_name = "core reset";
    clear_sticky();
    program_session(NP'('1), 100, 0, 0);
    seq_plan(5000, '1);
    start_session(MODE_LBIST);
    wait_state(4, 5000);
    wait_cycles(30);

    // The internal core reset lasts until the shift domain has seen it
    @(negedge core_clk);
    core_rst_n = 1'b0;
    @(negedge core_clk);
    @(negedge core_clk);
    check(!pready && !sm_req && !sm_done && !clk_take && !busy && !session_open && !clear,
          "outputs low in reset");

    // Setup phase inside reset, access phase in the first cycle after it
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = ADDR_ID;
    repeat (8) @(negedge core_clk);
    check(!pready, "PREADY low in reset");
    core_rst_n = 1'b1;
    penable    = 1'b1;
    @(negedge core_clk);
    check(apb_complete, "read completes in the first cycle after reset");
    check_word(apb_rdata_s, ID_VALUE, "ID read in the first cycle after reset");
    check(!apb_err_s, "no error in the first cycle after reset");

    // Back-to-back write and window read
    paddr   = ADDR_IRQ_ENABLE;
    pwrite  = 1'b1;
    pwdata  = 32'h0002_0000;
    pstrb   = 4'hF;
    penable = 1'b0;
    @(negedge core_clk);
    penable = 1'b1;
    @(negedge core_clk);
    check(apb_complete && !apb_err_s, "write after reset");
    psel         = 1'b0;
    penable      = 1'b0;
    apb_end_time = $realtime;

    rd_check(ADDR_IRQ_ENABLE, 32'h0002_0000, "IRQ_ENABLE written after reset");
    wr(ADDR_IRQ_ENABLE, 32'h0);
    rd_check(ADDR_STATUS, 32'h0, "STATUS reset");
    rd_check(ADDR_CTRL, 32'h0, "CTRL reset");
    rd_check(ADDR_PART_ENABLE, 32'h0, "PART_ENABLE reset");
    rd_check(ADDR_ERROR, 32'h0, "ERROR reset");
    rd_check(ADDR_MISR, 32'h0, "MISR reset");
    check(!sm_req && !busy && !clk_take, "session gone");

    // Reset during a window access: the access completes after reset
    test_name = "core reset in a window access";
    wait_cycles(10);
    @(negedge core_clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = ADDR_FAIL_DATA;
    @(negedge core_clk);
    penable    = 1'b1;
    core_rst_n = 1'b0;
    repeat (10) @(negedge core_clk);
    core_rst_n = 1'b1;
    @(negedge core_clk);
    check(!apb_complete, "window access waits one cycle after reset");
    @(negedge core_clk);
    check(apb_complete && !apb_err_s && apb_rdata_s == 32'h0, "window access after reset");
    psel         = 1'b0;
    penable      = 1'b0;
    apb_end_time = $realtime;

    // The shift domain follows before the next session
    wait_cycles(10);
    program_session(NP'('1), 100, 0, 0);
    seq_plan(30, '1);
    start_session(MODE_LBIST);
    wait_idle(20000);
    check_status(R_PASS, 4'd0);
    check_errors(16'h0);
    wr(ADDR_EVENT, 32'h3);
  endtask

  // ==========================================================================
  // Expected-response compare
  // ==========================================================================
  // Compare result of each partition of the map as the registers must show
  // it, built from the plan and the active partitions
  cmp_status_t cmp_model               [8];
  bit          egress_at_clear = 1'b0;
  longint      t_cmp_settled = -1;
  logic        cmp_settled_q = 1'b1;
  logic        cmp_clear_q = 1'b0;

  bit          abort_while_busy = 1'b0;

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (cmp_settled && !cmp_settled_q) t_cmp_settled = cyc;
      if (cmd_abort) abort_while_busy = busy;
      if (clear && !cmp_clear_q) egress_at_clear = !egress_idle;
    end
    cmp_settled_q = cmp_settled;
    cmp_clear_q   = clear;
  end

  function automatic logic [31:0] ctrl_word(input mode_e mode, input bit compare);
    return 32'(mode) | (32'(compare) << 2);
  endfunction

  // A plan for the active partitions as the collector would hold it, and
  // random values for the others, which the registers must not show
  task automatic cmp_make_plan(input logic [NP-1:0] part_en, input logic [NP-1:0] found);
    for (int p = 0; p < NP; p++) begin
      cmp_plan[p] = random_cmp_status();
      if (part_en[p]) begin
        cmp_plan[p].found = found[p];
        if (!found[p]) cmp_plan[p] = '0;
        else if ($urandom_range(0, 3) == 0) cmp_plan[p].count = '1;
      end
    end
  endtask

  task automatic cmp_model_clear();
    for (int p = 0; p < 8; p++) cmp_model[p] = '0;
  endtask

  task automatic cmp_model_result(input logic [NP-1:0] part_en);
    cmp_model_clear();
    for (int p = 0; p < NP; p++) begin
      if (part_en[p]) cmp_model[p] = cmp_plan[p];
    end
  endtask

  task automatic check_cmp_status(input string what);
    logic [31:0] exp;
    for (int p = 0; p < 8; p++) begin
      for (int w = 0; w < 4; w++) begin
        unique case (w)
          0:       exp = cmp_model[p].pattern;
          1:       exp = 32'(cmp_model[p].step) | (32'(cmp_model[p].found) << 31);
          2:       exp = cmp_model[p].count;
          default: exp = '0;
        endcase
        rd_check(12'('h680 + 16 * p + 4 * w), exp, $sformatf(
                 "%s, CMP_STATUS[%0d]+%0d", what, p, 4 * w));
      end
    end
  endtask

  function automatic logic [NP-1:0] cmp_fails(input logic [NP-1:0] part_en);
    logic [NP-1:0] failing = '0;
    for (int p = 0; p < NP; p++) failing[p] = part_en[p] & cmp_plan[p].found;
    return failing;
  endfunction

  function automatic logic [31:0] cmp_result_word(input logic [NP-1:0] part_en);
    logic [NP-1:0] failing = cmp_fails(part_en);
    logic [NP-1:0] passing = part_en & ~failing;
    return 32'(passing) | (32'(failing) << 8);
  endfunction

  // Result of a compare session that ended normally
  task automatic check_cmp_result(input logic [NP-1:0] part_en, input string what);
    check_status(cmp_fails(part_en) != '0 ? R_FAIL : R_PASS, 4'd0);
    rd_check(ADDR_RESULT, cmp_result_word(part_en), {what, ", RESULT"});
    cmp_model_result(part_en);
    check_cmp_status(what);
  endtask

  task automatic run_compare(input logic [NP-1:0] part_en, input logic [NP-1:0] found,
                             input int unsigned settle, input int unsigned egress);
    cmp_make_plan(part_en, found);
    cmp_settle_delay = settle;
    wr(ADDR_PART_ENABLE, 32'(part_en));
    wr(ADDR_CTRL, ctrl_word(MODE_STREAM, 1'b1));
    wr(ADDR_CMD, 32'h1);
    sessions++;
    if (egress > 0) u_stream.set_egress_busy(egress);
    u_stream.pulse_end_of_set();
    wait_idle(30000);
    cmp_settle_delay = 0;
  endtask

  task automatic test_compare();
    logic [NP-1:0] part_en;
    logic [NP-1:0] found;
    test_name = "compare bit";
    clear_sticky();
    cmp_model_clear();
    check_cmp_status("after reset");
    program_session(NP'('1), 0, 0, 0);
    seq_plan(60, '1);

    // CTRL.COMPARE reads back and reaches the configuration
    wr(ADDR_CTRL, ctrl_word(MODE_STREAM, 1'b1));
    rd_check(ADDR_CTRL, ctrl_word(MODE_STREAM, 1'b1), "CTRL with COMPARE");
    check_bit(cfg.compare, 1'b1, "cfg.compare");
    wr(ADDR_CTRL, 32'hFFFF_FFFA);
    rd_check(ADDR_CTRL, 32'h0000_0002, "CTRL reserved bits");
    check_bit(cfg.compare, 1'b0, "cfg.compare cleared");

    // A pass: no mismatch in any active partition. The egress is never
    // waited for and the end waits for the collector.
    test_name = "compare pass";
    part_en   = NP'($urandom) | NP'(1);
    run_compare(part_en, '0, 300, 3000);
    check(egress_at_clear, "clear step started with the egress still busy");
    check(t_clear_rise > t_cmp_settled, $sformatf(
          "clear (%0d) after the collector settled (%0d)", t_clear_rise, t_cmp_settled));
    check(t_cmp_settled - t_released >= 250, "collector settled long after the release");
    check_cmp_result(part_en, "compare pass");
    check_errors(16'h0);

    // A fail in some partitions, also an inactive one with a plan
    test_name     = "compare fail";
    part_en       = NP'('1);
    part_en[NP-1] = 1'b0;
    found         = NP'($urandom) | NP'(1);
    run_compare(part_en, found, 40, 0);
    check_cmp_result(part_en, "compare fail");
    check_misr_registers();
    check_errors(16'h0);

    // Refused starts keep the results
    test_name = "compare refused";
    wr(ADDR_CTRL, ctrl_word(MODE_LBIST, 1'b1));
    wr(ADDR_PATTERN_COUNT, 32'd10);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(!busy, "compare in LBIST mode refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_CMD, 32'h4);
    wait_cycles(3);
    check(!busy, "restart with compare refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_CTRL, ctrl_word(MODE_FUNCTIONAL, 1'b1));
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(!busy, "compare in functional mode refused");
    check_errors(16'(1 << ERR_START_REFUSED));
    check_cmp_result(part_en, "after refused starts");

    // Locked in a session
    test_name = "compare locked";
    wr(ADDR_CTRL, ctrl_word(MODE_STREAM, 1'b1));
    seq_plan(3000, '1);
    wr(ADDR_CMD, 32'h1);
    sessions++;
    wait_cycles(3);
    check(busy, "compare session running");
    cmp_model_clear();
    check_cmp_status("cleared by the start");
    rd_check(ADDR_RESULT, cmp_result_word(part_en), "RESULT of the previous session kept");
    wr_expect(ADDR_CTRL, ctrl_word(MODE_STREAM, 1'b0), 4'hF, 1'b1);
    rd_check(ADDR_CTRL, ctrl_word(MODE_STREAM, 1'b1), "locked CTRL.COMPARE unchanged");
    check_errors(16'(1 << ERR_LOCKED_WRITE));

    // Abort mid-run
    test_name = "compare abort";
    wr(ADDR_CMD, 32'h2);
    wait_idle(3000);
    check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
    rd_check(ADDR_RESULT, 32'h0, "RESULT after an aborted compare session");
    check_cmp_status("after an abort");
    check_errors(16'(1 << ERR_SW_ABORT));

    // Abort in the clear step, once the results are written
    test_name = "compare abort in the clear step";
    seq_plan(60, '1);
    found = NP'('1);
    cmp_make_plan(part_en, found);
    u_seq.clear_delay = 80;
    wr(ADDR_CMD, 32'h1);
    sessions++;
    u_stream.pulse_end_of_set();
    wait_state(7, 5000);
    cmp_model_result(part_en);
    check_cmp_status("written before the clear step");
    wr(ADDR_CMD, 32'h2);
    wait_idle(3000);
    u_seq.clear_delay = 6;
    check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
    rd_check(ADDR_RESULT, 32'h0, "RESULT after an abort in the clear step");
    cmp_model_clear();
    check_cmp_status("after an abort in the clear step");
    check_errors(16'(1 << ERR_SW_ABORT));

    // A protocol error aborts the same way
    test_name = "compare protocol error";
    run_compare(part_en, found, 0, 0);
    check_cmp_result(part_en, "compare fail before the protocol error");
    seq_plan(3000, '1);
    wr(ADDR_CMD, 32'h1);
    sessions++;
    wait_state(4, 5000);
    wait_cycles(20);
    u_stream.pulse_proto_error(4'd10, 3'd1, 16'h0004);
    wait_idle(3000);
    check_status(R_INCOMPLETE, 4'(CAUSE_PROTOCOL));
    rd_check(ADDR_PROTO_INFO, 32'h0004_010A, "PROTO_INFO of code 10");
    rd_check(ADDR_RESULT, 32'h0, "RESULT after a protocol error");
    cmp_model_clear();
    check_cmp_status("after a protocol error");
    check_errors(16'(1 << ERR_PROTOCOL));

    // Sessions without compare clear the results and read as before
    test_name = "stream after compare";
    seq_plan(60, '1);
    run_compare(part_en, found, 0, 0);
    check_cmp_result(part_en, "compare fail before a stream session");
    wr(ADDR_CTRL, ctrl_word(MODE_STREAM, 1'b0));
    wr(ADDR_CMD, 32'h1);
    sessions++;
    u_stream.set_egress_busy(200);
    u_stream.pulse_end_of_set();
    wait_idle(5000);
    check(!egress_at_clear, "stream clear step after the egress drained");
    check_status(R_COMPLETE, 4'd0);
    rd_check(ADDR_RESULT, 32'h0, "RESULT after a stream session");
    cmp_model_clear();
    check_cmp_status("after a stream session");
    if (FULL_SIZE) begin
      test_name = "LBIST after compare";
      run_compare(part_en, found, 0, 0);
      check_cmp_result(part_en, "compare fail before an LBIST session");
      program_session(NP'('1), 10, 0, 0);
      seq_plan(40, '1);
      start_session(MODE_LBIST);
      wait_idle(20000);
      check_status(R_PASS, 4'd0);
      cmp_model_clear();
      check_cmp_status("after an LBIST session");
    end
    clear_sticky();
    wr(ADDR_CTRL, 32'h0);
  endtask

  // Random compare sessions, ended normally or by an abort
  task automatic test_compare_random();
    logic        [NP-1:0] part_en;
    logic        [NP-1:0] found;
    int unsigned          kind;
    program_session(NP'('1), 0, 0, 0);
    for (int n = 0; n < 16; n++) begin
      kind      = $urandom % 4;
      test_name = $sformatf("compare random %0d kind %0d", n, kind);
      clear_sticky();
      part_en = NP'($urandom);
      if (part_en == '0) part_en[0] = 1'b1;
      wr(ADDR_PART_ENABLE, 32'(part_en));
      found                = NP'($urandom) & NP'($urandom);
      u_clk.release_delay  = 2 + $urandom % 20;
      u_seq.clear_delay    = 2 + $urandom % 30;
      u_stream.flush_delay = 1 + $urandom % 40;
      seq_plan(10 + $urandom % 200, '1);
      if (kind < 2) begin
        run_compare(part_en, found, $urandom % 400, $urandom % 600);
        check_cmp_result(part_en, test_name);
      end else begin
        cmp_make_plan(part_en, found);
        cmp_settle_delay = $urandom % 400;
        if (kind == 3) u_seq.run_cycles = 400;
        wr(ADDR_CTRL, ctrl_word(MODE_STREAM, 1'b1));
        wr(ADDR_CMD, 32'h1);
        sessions++;
        if (kind == 2) begin
          // Abort in the run, while the session waits for the collector,
          // in the clear step or after the end
          u_stream.pulse_end_of_set();
          wait_cycles(100 + $urandom % 900);
        end else begin
          wait_cycles($urandom % 300);
        end
        wr(ADDR_CMD, 32'h2);
        wait_idle(30000);
        cmp_settle_delay = 0;
        if (!abort_while_busy) begin
          check_cmp_result(part_en, test_name);
        end else begin
          check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
          rd_check(ADDR_RESULT, 32'h0, "RESULT after an abort");
          cmp_model_clear();
          check_cmp_status(test_name);
        end
      end
    end
    u_seq.clear_delay = 6;
    clear_sticky();
    wr(ADDR_CTRL, 32'h0);
  endtask

  // Camera build: CTRL.COMPARE is reserved
  task automatic test_compare_camera();
    test_name = "compare bit reserved";
    clear_sticky();
    wr(ADDR_CTRL, ctrl_word(MODE_LBIST, 1'b1));
    rd_check(ADDR_CTRL, 32'(MODE_LBIST), "COMPARE reads zero");
    check_bit(cfg.compare, 1'b0, "cfg.compare stays zero");
    if (FULL_SIZE) begin
      program_session(NP'('1), 10, 0, 0);
      seq_plan(40, '1);
      wr(ADDR_CMD, 32'h1);
      sessions++;
      wait_cycles(3);
      check(busy, "start with the reserved bit written accepted");
      wait_idle(20000);
      check_status(R_PASS, 4'd0);
    end
    check_errors(16'h0);
    wr(ADDR_EVENT, 32'h3);
    wr(ADDR_CTRL, 32'h0);
  endtask

  // The results read zero in the first cycle after a core reset
  task automatic test_compare_reset();
    logic [NP-1:0] part_en;
    test_name = "compare core reset";
    clear_sticky();
    program_session(NP'('1), 0, 0, 0);
    seq_plan(40, '1);
    part_en = NP'('1);
    run_compare(part_en, NP'('1), 0, 0);
    check_cmp_result(part_en, "compare fail before the reset");

    @(negedge core_clk);
    core_rst_n = 1'b0;
    psel       = 1'b1;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = 12'h684;
    repeat (8) @(negedge core_clk);
    core_rst_n = 1'b1;
    penable    = 1'b1;
    @(negedge core_clk);
    check(apb_complete, "CMP_STATUS read completes in the first cycle after reset");
    check(!apb_err_s, "no error in the first cycle after reset");
    check_word(apb_rdata_s, 32'h0, "CMP_STATUS in the first cycle after reset");
    psel         = 1'b0;
    penable      = 1'b0;
    apb_end_time = $realtime;
    rd_check(ADDR_CTRL, 32'h0, "CTRL after reset");
    check_bit(cfg.compare, 1'b0, "cfg.compare after reset");
    cmp_model_clear();
    check_cmp_status("after reset");
    rd_check(ADDR_STATUS, 32'h0, "STATUS after reset");
    wait_cycles(10);
  endtask

  task automatic test_camera();
`ifdef WJR_CAMERA
    test_name = "tester pins";
    clear_sticky();
    program_session(NP'('1), 4, 0, 0);
    seq_plan(60, '1);
    wr(ADDR_WINDOW_CFG, 32'h0000_1011);
    wr(ADDR_CTRL, 32'(MODE_TESTER));

    // Eight channels: two partitions fit, a third exceeds the pins
    wr(ADDR_SHIFT_CFG, 32'h0000_0020);
    wr(ADDR_PART_ENABLE, 32'h3);
    wr(ADDR_PIN_MAP, 32'hFFFF_FF80);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(busy, "pins 0-7 and 8-15 accepted");
    sessions++;
    wait_idle(20000);
    check_status(R_COMPLETE, 4'd0);

    wr(ADDR_PIN_MAP, 32'h0000_0040);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(6);
    check(!busy, "overlapping pins refused");
    wr(ADDR_PIN_MAP, 32'h0000_00C0);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(6);
    check(!busy, "pins beyond 16 refused");
    check_errors(16'(1 << ERR_CONFIG));

    // Two channels: eight partitions side by side
    wr(ADDR_SHIFT_CFG, 32'h0000_0000);
    wr(ADDR_PART_ENABLE, 32'hFF);
    wr(ADDR_PIN_MAP, 32'hECA8_6420);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(3);
    check(busy, "eight partitions at two channels accepted");
    sessions++;
    wait_idle(20000);
    check_status(R_COMPLETE, 4'd0);
    wr(ADDR_PIN_MAP, 32'hECA8_6421);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(6);
    check(!busy, "overlap at two channels refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_PIN_MAP, 32'hECA8_6420);

    // Tester abort causes
    begin
      int unsigned codes[3] = '{4, 7, 8};
      int unsigned bits [3] = '{ERR_CAPTURE_MISS, ERR_TAP_RESET, ERR_TESTER_CLOCK};
      for (int k = 0; k < 3; k++) begin
        test_name = $sformatf("tester cause %0d", codes[k]);
        seq_plan(3000, '1);
        start_session(MODE_TESTER);
        wait_state(4, 5000);
        wait_cycles(10);
        @(negedge core_clk);
        capture_miss    = (k == 0);
        tap_reset       = (k == 1);
        tester_clk_lost = (k == 2);
        @(negedge core_clk);
        capture_miss    = 1'b0;
        tap_reset       = 1'b0;
        tester_clk_lost = 1'b0;
        wait_idle(3000);
        check_status(R_INCOMPLETE, 4'(codes[k]));
        check_errors(16'(1 << bits[k]));
      end
    end
    wr(ADDR_EVENT, 32'h3);
`endif
  endtask

  // ==========================================================================
  // TAP register master
  // ==========================================================================
  // Drives on the falling edge and drops the request in the cycle of the
  // acknowledge, as the access unit of the camera does
  task automatic tap_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          output logic [31:0] rdata, output bit err, output int unsigned cycles);
    @(negedge core_clk);
    tap_req   = 1'b1;
    tap_write = write;
    tap_addr  = addr;
    tap_wdata = data;
    cycles    = 0;
    do begin
      @(negedge core_clk);
      cycles++;
    end while (!tap_ack && cycles < 100);
    check(tap_ack, $sformatf("TAP access to 0x%03h acknowledged", addr));
    rdata   = tap_rdata;
    err     = tap_err;
    tap_req = 1'b0;
    @(negedge core_clk);
    check(!tap_ack, "TAP acknowledge is one cycle");
  endtask

  task automatic tap_wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err);
    logic        [31:0] rdata;
    bit                 err;
    int unsigned        cycles;
    tap_xfer(1'b1, addr, data, rdata, err, cycles);
    check_bit(err, exp_err, $sformatf("TAP write to 0x%03h error", addr));
  endtask

  task automatic tap_rd_check(input logic [11:0] addr, input logic [31:0] exp, input string what);
    logic        [31:0] rdata;
    bit                 err;
    int unsigned        cycles;
    tap_xfer(1'b0, addr, '0, rdata, err, cycles);
    check(!err, $sformatf("TAP read of 0x%03h without error", addr));
    check_word(rdata, exp, $sformatf("%s over the TAP (0x%03h)", what, addr));
  endtask

  // One APB transfer with a TAP access whose request rises offset cycles after
  // the APB setup cycle (negative: before it)
  task automatic apb_tap_race(input bit apb_write, input bit tap_write_in, input logic [11:0] addr,
                              input logic [31:0] apb_data, input logic [31:0] tap_data,
                              input int offset, output logic [31:0] apb_rdata,
                              output logic [31:0] tap_rdata_out, output int unsigned apb_waits);
    bit          err;
    bit          tap_err_out;
    int unsigned cycles;
    fork
      begin
        if (offset < 0) repeat (-offset) @(negedge core_clk);
        apb_end_time = -1.0;
        apb_xfer(apb_write, addr, apb_data, 4'hF, apb_rdata, err, apb_waits);
        check(!err, "APB transfer of the race completed without error");
      end
      begin
        if (offset > 0) begin
          @(negedge core_clk);
          repeat (offset) @(negedge core_clk);
        end
        // tap_xfer raises the request at its first falling edge
        tap_xfer(tap_write_in, addr, tap_data, tap_rdata_out, tap_err_out, cycles);
        check(!tap_err_out, "TAP access of the race completed without error");
        check(cycles >= 2 && cycles <= 6, $sformatf("TAP acknowledge after %0d cycles", cycles));
      end
    join
  endtask

  task automatic test_tap_access();
    logic        [31:0] data;
    logic        [31:0] tap_data;
    logic        [31:0] apb_data;
    logic        [31:0] value;
    bit                 err;
    int unsigned        cycles;
    int unsigned        waits;
    test_name = "TAP access";
    clear_sticky();

    // Both masters reach the same map
    tap_rd_check(ADDR_ID, 32'h574A_4C42, "ID");
    tap_rd_check(ADDR_BUILD, build_value(), "BUILD");
    tap_wr(ADDR_PATTERN_COUNT, 32'h1234_5678, 1'b0);
    rd_check(ADDR_PATTERN_COUNT, 32'h1234_5678, "TAP write seen by APB");
    wr(ADDR_RELOAD_INTERVAL, 32'h0BAD_F00D);
    tap_rd_check(ADDR_RELOAD_INTERVAL, 32'h0BAD_F00D, "APB write seen by the TAP");
    tap_wr(ADDR_SEED + 12'(8 * 5 + 4), 32'hCAFE_0005, 1'b0);
    rd_check(ADDR_SEED + 12'(8 * 5 + 4), 32'hCAFE_0005, "seed word written over the TAP");
    tap_rd_check(ADDR_SNAP_STATUS, snap_status_tb, "SNAP_STATUS");

    // The weight table over the TAP, whole words only
    tap_wr(ADDR_WEIGHT_ENABLE, 32'h0000_8421, 1'b0);
    rd_check(ADDR_WEIGHT_ENABLE, 32'h0000_8421, "WEIGHT_ENABLE written over the TAP");
    value = random_weight_word();
    tap_wr(12'h610, value, weight_model_write(12'h610, value, 4'hF, 1'b0));
    rd_check(12'h610, weight_expected(12'h610), "WEIGHT written over the TAP");
    tap_rd_check(12'h610, weight_expected(12'h610), "WEIGHT");
    value[8:6] = 3'd7;
    tap_wr(12'h610, value, weight_model_write(12'h610, value, 4'hF, 1'b0));
    tap_rd_check(12'h610, weight_expected(12'h610), "WEIGHT after a reserved code");
    value = random_weight_word() | ~weight_bits(12'h67C);
    tap_wr(12'h67C, value, weight_model_write(12'h67C, value, 4'hF, 1'b0));
    tap_rd_check(12'h67C, weight_expected(12'h67C), "last WEIGHT word");
    wr(ADDR_WEIGHT_ENABLE, 32'h0);

    // Errors follow the PSLVERR rules and change nothing
    tap_wr(ADDR_STATUS, 32'hFFFF_FFFF, 1'b1);
    tap_wr(12'h078, 32'h1, 1'b1);
    tap_wr(12'h00A, 32'h1, 1'b1);
    tap_xfer(1'b0, 12'h7FC, '0, data, err, cycles);
    check(err, "TAP read of an unmapped address with error");
    tap_xfer(1'b0, 12'h0C0, '0, data, err, cycles);
    check_bit(err, !CAMERA, "TAP read of DESKEW");
    check_errors(16'h0);

    // Acknowledge without APB traffic: decode, access, then the pulse
    tap_xfer(1'b0, ADDR_PATTERN_COUNT, '0, data, err, cycles);
    check_count(cycles, 2, "TAP register read acknowledged two cycles after the request");
    tap_xfer(1'b0, ADDR_FAIL_DATA, '0, data, err, cycles);
    check_count(cycles, 3, "TAP window read acknowledged three cycles after the request");
    check_word(data, 32'h0, "fail window with no record");

    // APB first when both arrive together, TAP first when it arrived before
    test_name = "TAP and APB order";
    value     = 32'h0000_0101;
    for (int offset = -2; offset <= 2; offset++) begin
      wr(ADDR_PATTERN_COUNT, 32'h0);
      value = value + 32'h0001_0000;
      apb_tap_race(1'b1, 1'b0, ADDR_PATTERN_COUNT, value, '0, offset, apb_data, tap_data, waits);
      // A request raised in the cycle before the setup is served in the setup
      // cycle, before the write, and costs the APB transfer one wait state
      if (offset == -1) begin
        check_word(tap_data, 32'h0, "TAP read before the APB write");
        check_count(waits, 1, "APB write waits for the TAP access");
      end else begin
        check_word(tap_data, (offset < -1) ? 32'h0 : value, $sformatf(
                   "TAP read with request at offset %0d", offset));
        check_count(waits, 0, $sformatf("APB write without wait at offset %0d", offset));
      end
    end
    for (int offset = -2; offset <= 2; offset++) begin
      wr(ADDR_RELOAD_INTERVAL, 32'h0);
      value = value + 32'h0001_0000;
      apb_tap_race(1'b0, 1'b1, ADDR_RELOAD_INTERVAL, '0, value, offset, apb_data, tap_data, waits);
      check_word(apb_data, (offset <= -1) ? value : 32'h0, $sformatf(
                 "APB read with TAP write at offset %0d", offset));
    end

    // A window read whose setup cycle the TAP used still returns its data
    wr(ADDR_FAIL_SELECT, 32'd0);
    for (int offset = -1; offset <= 1; offset++) begin
      apb_tap_race(1'b0, 1'b0, ADDR_FAIL_DATA, '0, 32'd0, offset, apb_data, tap_data, waits);
      check_word(apb_data, 32'h0, "fail window during a TAP window read");
      check_word(tap_data, 32'h0, "TAP window read during an APB window read");
      check(waits == 1 || waits == 2, $sformatf("window read with %0d waits", waits));
    end

    // Back-to-back APB reads never starve the TAP, and never wait twice
    test_name = "TAP under APB load";
    fork
      begin
        for (int k = 0; k < 40; k++) begin
          apb_xfer(1'b0, ADDR_RELOAD_INTERVAL, '0, 4'h0, data, err, waits);
          check(!err && waits <= 1, $sformatf("APB read %0d with %0d waits", k, waits));
        end
      end
      begin
        for (int k = 0; k < 8; k++) begin
          tap_xfer(1'b1, ADDR_SNAPSHOT_INTERVAL, 32'(k + 100), data, err, cycles);
          check(!err && cycles <= 6, $sformatf("TAP write %0d in %0d cycles", k, cycles));
        end
      end
    join
    rd_check(ADDR_SNAPSHOT_INTERVAL, 32'd107, "last TAP write under load");

    // Commands and locking from the TAP
    test_name = "TAP commands";
    program_session(NP'('1), 100, 0, 0);
    seq_plan(400, '1);
    wr(ADDR_CTRL, 32'(MODE_LBIST));
    tap_wr(ADDR_CMD, 32'h1, 1'b0);
    sessions++;
    check(busy, "start over the TAP");
    tap_wr(ADDR_PATTERN_COUNT, 32'h5, 1'b1);
    rd_check(ADDR_PATTERN_COUNT, 32'd100, "locked write over the TAP refused");
    wait_state(4, 5000);
    tap_wr(ADDR_CMD, 32'h2, 1'b0);
    wait_idle(5000);
    check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
    check_errors(16'((1 << ERR_SW_ABORT) | (1 << ERR_LOCKED_WRITE)));
    wr(ADDR_EVENT, 32'h3);
  endtask

  // ==========================================================================
  // Tester pin-map check
  // ==========================================================================
  task automatic tester_refused(input string what);
    int unsigned n = 0;
    wr(ADDR_CMD, 32'h1);
    check(busy, {what, ": busy during the check"});
    while (busy && n < 10) begin
      @(negedge core_clk);
      n++;
    end
    check(n <= 3, $sformatf("%s: refused within three cycles, took %0d", what, n));
    check(!clk_take && take_q == 1'b0, {what, ": no clock taken"});
    check_errors(16'(1 << ERR_CONFIG));
  endtask

  task automatic test_pin_check();
`ifdef WJR_CAMERA
    logic        [31:0] status_before;
    int unsigned        takes;
    test_name = "pin-map check";
    clear_sticky();
    program_session(NP'('1), 4, 0, 0);
    seq_plan(60, '1);
    wr(ADDR_CTRL, 32'(MODE_TESTER));
    wr(ADDR_SHIFT_CFG, 32'h0002_0020);
    wr(ADDR_WINDOW_CFG, 32'h0000_0311);
    wr(ADDR_PART_ENABLE, 32'h3);
    wr(ADDR_PIN_MAP, 32'h0000_0080);
    start_session(MODE_TESTER);
    wait_idle(20000);
    check_status(R_COMPLETE, 4'd0);
    rd(ADDR_STATUS, status_before);
    takes = take_count;

    // Refusals leave the status of the last session
    wr(ADDR_PIN_MAP, 32'h0000_0070);
    tester_refused("overlap by one pin");
    wr(ADDR_PIN_MAP, 32'h0000_0090);
    tester_refused("pins past 15");
    wr(ADDR_PART_ENABLE, 32'h5);
    wr(ADDR_PIN_MAP, 32'h0000_0400);
    tester_refused("overlap of partitions 0 and 2");
    wr(ADDR_PART_ENABLE, 32'h3);
    wr(ADDR_SHIFT_CFG, 32'h0002_0000);
    wr(ADDR_PIN_MAP, 32'h0000_0F00);
    wr(ADDR_PART_ENABLE, 32'h6);
    tester_refused("base 15 at two channels for partition 2");
    wr(ADDR_PART_ENABLE, NP > 3 ? 32'h9 : 32'h3);
    wr(ADDR_PIN_MAP, NP > 3 ? 32'h0000_E00E : 32'h0000_00EE);
    tester_refused("base 14 twice at two channels");
    rd_check(ADDR_STATUS, status_before, "STATUS unchanged by the refusals");
    check_count(take_count, takes, "no clocks taken by a refused start");

    // Tester-only refusals
    wr(ADDR_SHIFT_CFG, 32'h0002_0020);
    wr(ADDR_PART_ENABLE, 32'h3);
    wr(ADDR_PIN_MAP, 32'h0000_0080);
    wr(ADDR_WINDOW_CFG, 32'h0000_0211);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(2);
    check(!busy, "WINDOW_MIN equal to W refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_WINDOW_CFG, 32'h0000_0311);
    wr(ADDR_PATTERN_COUNT, 32'd0);
    wr(ADDR_CMD, 32'h1);
    wait_cycles(2);
    check(!busy, "PATTERN_COUNT 0 in tester mode refused");
    check_errors(16'(1 << ERR_CONFIG));
    wr(ADDR_PATTERN_COUNT, 32'd4);

    // A configuration write right before the start is checked
    wr(ADDR_PIN_MAP, 32'h0000_0040);
    tester_refused("overlap written just before the start");
    wr(ADDR_PIN_MAP, 32'h0000_0080);

    // Eight partitions at two channels fill the pins exactly
    if (NP == 8) begin
      wr(ADDR_SHIFT_CFG, 32'h0002_0000);
      wr(ADDR_PART_ENABLE, 32'hFF);
      wr(ADDR_PIN_MAP, 32'hCEA8_6420);
      start_session(MODE_TESTER);
      wait_cycles(5);
      check(clk_take, "eight partitions at two channels accepted");
      wait_idle(20000);
      check_status(R_COMPLETE, 4'd0);
      wr(ADDR_SHIFT_CFG, 32'h0002_0020);
      wr(ADDR_PART_ENABLE, 32'h3);
      wr(ADDR_PIN_MAP, 32'h0000_0080);
    end

    // An abort during the check ends the session before the clocks
    test_name = "abort during the pin check";
    takes     = take_count;
    fork
      start_session(MODE_TESTER);
      begin
        while (!(cmd_start)) @(negedge core_clk);
        @(negedge core_clk);
        tap_reset = 1'b1;
        @(negedge core_clk);
        tap_reset = 1'b0;
      end
    join
    wait_idle(2000);
    check_count(take_count, takes, "no clocks taken after an abort in the check");
    check_status(R_INCOMPLETE, 4'(CAUSE_TAP_RESET));
    check_errors(16'(1 << ERR_TAP_RESET));
    wr(ADDR_EVENT, 32'h3);
`endif
  endtask

  // ==========================================================================
  // Abort in the pin check after an incomplete session
  // ==========================================================================
  // Drives one abort cause so that the controller sees it at the core edge
  // offset cycles after the access edge of the CMD.START write. A software
  // abort goes through the TAP port, which fires two edges after its request
  // rises and waits out an APB access phase. Offset 1 thus needs the request
  // in the setup cycle of the start.
  task automatic start_with_cause(input int unsigned kind, input int unsigned offset);
    fork
      begin
        apb_end_time = -1.0;
        wr(ADDR_CMD, 32'h1);
        sessions++;
      end
      begin
        @(negedge core_clk);
        if (kind == 0) begin
          if (offset > 1) repeat (offset) @(negedge core_clk);
          tap_req   = 1'b1;
          tap_write = 1'b1;
          tap_addr  = ADDR_CMD;
          tap_wdata = 32'h2;
          do @(negedge core_clk); while (!tap_ack);
          check(!tap_err, "CMD.ABORT over the TAP without error");
          tap_req = 1'b0;
        end else begin
          repeat (offset + 1) @(negedge core_clk);
          tap_reset       = (kind == 1);
          tester_clk_lost = (kind == 2);
          @(negedge core_clk);
          tap_reset       = 1'b0;
          tester_clk_lost = 1'b0;
        end
      end
    join
  endtask

  task automatic test_check_after_incomplete();
`ifdef WJR_CAMERA
    string       names  [3] = '{"CMD.ABORT", "TAP reset", "tester clock lost"};
    int unsigned codes  [3] = '{1, 7, 8};
    int unsigned bits   [3] = '{4, 6, 14};
    int unsigned takes;
    int unsigned aborts;
    test_name = "pin check after an incomplete session";
    clear_sticky();
    program_session(NP'('1), 4, 0, 0);
    wr(ADDR_CTRL, 32'(MODE_TESTER));
    wr(ADDR_SHIFT_CFG, 32'h0002_0020);
    wr(ADDR_WINDOW_CFG, 32'h0000_0311);
    wr(ADDR_PART_ENABLE, 32'h3);
    wr(ADDR_PIN_MAP, 32'h0000_0080);

    // Incomplete session ahead of the first start
    seq_plan(3000, '1);
    start_session(MODE_TESTER);
    wait_state(4, 5000);
    wait_cycles(20);
    wr(ADDR_CMD, 32'h2);
    wait_idle(3000);
    check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
    check_errors(16'(1 << ERR_SW_ABORT));

    // Every start follows a session that ended incomplete. Offsets 1 to 3
    // are the check cycles, offset 4 the first edge with the take high.
    for (int kind = 0; kind < 3; kind++) begin
      for (int unsigned offset = 1; offset <= 4; offset++) begin
        test_name = $sformatf("%s at start + %0d after an incomplete session", names[kind], offset);
        seq_plan(3000, '1);
        takes  = take_count;
        aborts = abort_count;
        start_with_cause(kind, offset);
        check_eq(64'(t_cause - t_cmd_start), 64'(offset), "cause edge after the start edge");
        wait_idle(5000);

        // A session left running is aborted, so the next case starts alike
        if (busy) begin
          wr(ADDR_CMD, 32'h2);
          wait_idle(5000);
        end
        if (offset <= 3) begin
          check_count(take_count, takes, "no clocks taken");
          check_count(abort_count, aborts, "no clock abort");
        end else begin
          check_count(take_count, takes + 1, "clocks taken once after the check");
          check_count(abort_count, aborts + 1, "one clock abort");
        end
        check_status(R_INCOMPLETE, 4'(codes[kind]));
        check_errors(16'(1 << bits[kind]));
      end
    end

    // A refused pin map keeps the status of the incomplete session
    test_name = "pin map refused after an incomplete session";
    takes     = take_count;
    wr(ADDR_PIN_MAP, 32'h0000_0070);
    tester_refused("overlap after an incomplete session");
    check_count(take_count, takes, "no clocks taken by the refused start");
    check_status(R_INCOMPLETE, 4'(codes[2]));

    // An abort in the check wins over a refused pin map
    for (int unsigned offset = 1; offset <= 3; offset++) begin
      test_name = $sformatf("CMD.ABORT at start + %0d with a refused pin map", offset);
      takes     = take_count;
      start_with_cause(0, offset);
      check_eq(64'(t_cause - t_cmd_start), 64'(offset), "cause edge after the start edge");
      wait_idle(5000);
      check_count(take_count, takes, "no clocks taken");
      check_status(R_INCOMPLETE, 4'(codes[0]));
      check_errors(16'(1 << bits[0]));
    end

    wr(ADDR_PIN_MAP, 32'h0000_0080);
    wr(ADDR_EVENT, 32'h3);
`endif
  endtask

  // ==========================================================================
  // Stopped functional clock
  // ==========================================================================
  task automatic test_func_clock();
    test_name = "functional clock at the hand-over";
    clear_sticky();
    wr(ADDR_IRQ_ENABLE, 32'(1 << ERR_FUNC_CLOCK));
    program_session(NP'('1), 100, 0, 0);
    seq_plan(400, '1);

    // Hand-over late: abort with FUNC_CLOCK, the clocks come back
    u_clk.take_delay = 600;
    begin
      int unsigned aborts = abort_count;
      int unsigned dones = u_sm.dones;
      start_session(MODE_LBIST);
      wait_idle(5000);
      check_count(abort_count, aborts + 1, "one abort after the late hand-over");
      check_count(u_sm.dones, dones + 1, "done after a late hand-over with the grant high");
      check_bit(u_sm.last_pass, 1'b0, "pass low after a late hand-over");
    end
    check_eq(t_abort, t_take_late + 1, "abort in the cycle after the late report");
    check_status(R_INCOMPLETE, 4'(CAUSE_FUNC_CLOCK));
    check_bit(irq, 1'b1, "interrupt of ERROR.FUNC_CLOCK");
    check_errors(16'(1 << ERR_FUNC_CLOCK));
    u_clk.take_delay    = 6;

    // Return late after a normal run: incomplete, clear step after the release
    test_name           = "functional clock at the return";
    u_clk.release_delay = 600;
    begin
      int unsigned dones = u_sm.dones;
      start_session(MODE_LBIST);
      wait_idle(5000);
      check_count(u_sm.dones, dones + 1, "done after a late return with the grant high");
      check_bit(u_sm.last_pass, 1'b0, "pass low after a late return");
    end
    check_status(R_INCOMPLETE, 4'(CAUSE_FUNC_CLOCK));
    check_errors(16'(1 << ERR_FUNC_CLOCK));

    // The same in a stream session
    if (!CAMERA) begin
      start_session(MODE_STREAM);
      u_stream.pulse_end_of_set();
      wait_idle(5000);
      check_status(R_INCOMPLETE, 4'(CAUSE_FUNC_CLOCK));
      check_errors(16'(1 << ERR_FUNC_CLOCK));
    end
    u_clk.release_delay = 8;

    // Return late after a software abort keeps the first cause
    test_name           = "late return after an abort";
    u_clk.abort_release = 600;
    start_session(MODE_LBIST);
    wait_state(4, 5000);
    wr(ADDR_CMD, 32'h2);
    wait_idle(5000);
    check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
    check_errors(16'((1 << ERR_FUNC_CLOCK) | (1 << ERR_SW_ABORT)));
    u_clk.abort_release = 24;
    wr(ADDR_IRQ_ENABLE, 32'h0);
    wr(ADDR_EVENT, 32'h3);
  endtask

  // ==========================================================================
  // Restart
  // ==========================================================================
  task automatic test_restart();
    test_name = "restart checks";
    clear_sticky();
    program_session(NP'('1), 100, 0, 0);
    seq_plan(60, '1);
    wr(ADDR_CTRL, 32'(MODE_LBIST));

    // No snapshot stored, or one beyond the count, is refused
    snap_count = '0;
    wr(ADDR_SNAP_SELECT, 32'd0);
    wr(ADDR_CMD, 32'h4);
    wait_cycles(2);
    check(!busy, "restart with no snapshot refused");
    check_errors(16'(1 << ERR_CONFIG));
    snap_count = SNAP_COUNT_WIDTH'(5);
    wr(ADDR_SNAP_SELECT, 32'd5);
    wr(ADDR_CMD, 32'h4);
    wait_cycles(2);
    check(!busy, "restart from snapshot 5 of 5 refused");
    check_errors(16'(1 << ERR_CONFIG));

    // A failing run leaves one record, which a restart keeps
    test_name = "restart run";
    seq_plan(60, NP'('1) & ~NP'(1));
    start_session(MODE_LBIST);
    wait_idle(20000);
    check_status(R_FAIL, 4'd0);
    rd_check(ADDR_FAIL_COUNT, 32'd1, "FAIL_COUNT before the restart");
    check_errors(16'h0);

    // The run waits for the snapshot store
    wr(ADDR_SNAP_SELECT, 32'd4);
    restart_ready = 1'b0;
    wr(ADDR_CMD, 32'h5);
    sessions++;
    check(busy && restart, "restart accepted, START with RESTART");
    wait_state(3, 2000);
    wait_cycles(40);
    check(clk_taken && !run, "run held until the snapshot is loaded");
    restart_ready = 1'b1;
    wait_cycles(3);
    check(run && restart, "run after the snapshot is loaded");
    wait_idle(20000);
    check(!restart, "restart flag ends with the session");
    check_status(R_FAIL, 4'd0);
    rd_check(ADDR_FAIL_COUNT, 32'd2, "FAIL_COUNT kept by a restart");
    check_errors(16'h0);
    seq_plan(60, '1);

    // A normal start is not held by the store
    restart_ready = 1'b0;
    start_session(MODE_LBIST);
    check(!restart, "no restart flag for a start");
    wait_idle(20000);
    check_status(R_PASS, 4'd0);
    rd_check(ADDR_FAIL_COUNT, 32'd0, "FAIL_COUNT cleared by a start");
    restart_ready = 1'b1;
    snap_count    = '0;
    wr(ADDR_EVENT, 32'h3);
  endtask

  // ==========================================================================
  // Aborts at every step of an LBIST run
  // ==========================================================================
  task automatic revoke_in_state(input int unsigned state, input string what);
    int unsigned dones = u_sm.dones;
    test_name       = {"grant revoked ", what};
    u_sm.manual     = 1'b1;
    u_sm.manual_gnt = 1'b0;
    start_session(MODE_LBIST);
    manual_grant_after_request(1);
    wait_state(state, 20000);
    wait_cycles(state == 4 ? 20 : 1);
    u_sm.manual_gnt = 1'b0;
    wait_idle(5000);
    check_count(u_sm.dones, dones, {what, ": no done"});
    check(!sm_pass, {what, ": pass low"});
    check_status(R_INCOMPLETE, 4'(CAUSE_GRANT_REVOKED));
    rd_check(ADDR_RESULT, 32'h0, {what, ": RESULT empty"});
    check_errors(16'(1 << ERR_GRANT_REVOKED));
    u_sm.manual = 1'b0;
  endtask


  // A grant that falls in a cycle before the first cycle of o_sm_done is a
  // revocation, in that cycle or later the normal exit. The grant is dropped
  // at every delay from the release of the clocks to after done.
  task automatic test_revoke_at_done();
    longint      t_done;
    int unsigned revoked = 0;
    test_name = "grant falls around done";
    clear_sticky();
    program_session(NP'('1), 100, 0, 0);
    seq_plan(40, '1);
    for (int delay = 0; delay <= 40; delay++) begin
      u_sm.manual     = 1'b1;
      u_sm.manual_gnt = 1'b0;
      start_session(MODE_LBIST);
      manual_grant_after_request(1);
      wait_state(5, 20000);
      repeat (delay) @(negedge core_clk);
      u_sm.manual_gnt = 1'b0;
      wait_idle(2000);
      t_done = (t_done_rise > t_busy_rise) ? t_done_rise : -1;
      if (t_done < 0 || t_gnt_fall < t_done) begin
        revoked++;
        check(t_done < 0, $sformatf("delay %0d: no done after a revocation", delay));
        check_status(R_INCOMPLETE, 4'(CAUSE_GRANT_REVOKED));
        check_errors(16'(1 << ERR_GRANT_REVOKED));
      end else begin
        check_eq(t_done_fall, t_gnt_fall + 1, $sformatf(
                 "delay %0d: done falls after the grant", delay));
        check_status(R_PASS, 4'd0);
        check_errors(16'h0);
      end
    end
    check(revoked > 0 && revoked < 41, $sformatf("both outcomes seen, %0d revocations", revoked));
    u_sm.manual = 1'b0;
    wr(ADDR_EVENT, 32'h3);
  endtask

  // An LBIST run aborted after the grant by any cause but a revocation ends
  // with done and pass low once the clocks are back, then the four-phase exit
  task automatic abort_exit_check(input string what, input logic [3:0] cause);
    check(t_done_rise > t_busy_rise && t_done_rise > t_released, {
          what, ": done once the clocks are back"});
    check(u_sm.last_pass == 1'b0, {what, ": pass low with done"});
    check_eq(t_done_fall, t_gnt_fall + 1, {what, ": done falls in the cycle after the grant"});
    check_eq(t_req_fall, t_done_fall, {what, ": request and done fall together"});
    check_status(R_INCOMPLETE, cause);
  endtask

  task automatic test_abort_exit();
    int unsigned dones;
    test_name = "exit after an abort";
    clear_sticky();
    program_session(NP'('1), 100, 0, 0);
    seq_plan(3000, '1);

    // Software abort mid-run
    dones = u_sm.dones;
    start_session(MODE_LBIST);
    wait_state(4, 5000);
    wait_cycles(30);
    wr(ADDR_CMD, 32'h2);
    wait_idle(5000);
    check_count(u_sm.dones, dones + 1, "software abort: one done");
    abort_exit_check("software abort", 4'(CAUSE_SW_ABORT));
    check_errors(16'(1 << ERR_SW_ABORT));

    // Run watchdog
    test_name = "exit after the run watchdog";
    wr(ADDR_RUN_WATCHDOG, 32'd1);
    dones = u_sm.dones;
    start_session(MODE_LBIST);
    wait_idle(5000);
    check_count(u_sm.dones, dones + 1, "run watchdog: one done");
    abort_exit_check("run watchdog", 4'(CAUSE_RUN_TIMEOUT));
    check_errors(16'(1 << ERR_RUN_TIMEOUT));
    wr(ADDR_RUN_WATCHDOG, 32'd0);

    // Functional reset
    test_name = "exit after a functional reset";
    dones     = u_sm.dones;
    start_session(MODE_LBIST);
    wait_state(4, 5000);
    wait_cycles(30);
    @(negedge core_clk);
    func_reset = 1'b1;
    @(negedge core_clk);
    func_reset = 1'b0;
    wait_idle(5000);
    check_count(u_sm.dones, dones + 1, "functional reset: one done");
    abort_exit_check("functional reset", 4'(CAUSE_FUNC_RESET));
    check_errors(16'(1 << ERR_FUNC_RESET));

    // A grant rising one to three cycles after the timeout is answered
    test_name = "grant after the timeout";
    wr(ADDR_GRANT_TIMEOUT, 32'd12);
    u_sm.manual     = 1'b1;
    u_sm.manual_gnt = 1'b0;
    for (int offset = 1; offset <= 3; offset++) begin
      start_session(MODE_LBIST);
      manual_grant_after_request(12 + offset);
      wait_cycles(3);
      check(sm_done && !sm_pass && !sm_req, $sformatf(
            "grant %0d cycles after the timeout answered with done, pass low", offset));
      wait_cycles(10);
      check(busy && sm_done, "busy and done held while the grant is high");
      u_sm.manual_gnt = 1'b0;
      wait_idle(200);
      check_eq(t_done_fall, t_gnt_fall + 1, "done falls in the cycle after the grant");
      check_status(R_GNT_TO, 4'd0);
      check_errors(16'(1 << ERR_GRANT_TIMEOUT));
    end
    u_sm.manual = 1'b0;
    wr(ADDR_GRANT_TIMEOUT, 32'd0);
    wr(ADDR_EVENT, 32'h3);
  endtask

  task automatic test_abort_steps();
    clear_sticky();
    program_session(NP'('1), 100, 0, 0);
    seq_plan(400, '1);

    // Seeding: the grant falls while the clocks are being taken
    u_clk.take_delay = 40;
    revoke_in_state(3, "during the hand-over");
    check_eq(t_abort, t_gnt_fall + 1, "abort in the cycle after the grant fell");
    u_clk.take_delay = 6;

    // Mid-shift and mid-capture look the same to session control
    revoke_in_state(4, "mid-run");
    check_eq(t_abort, t_gnt_fall + 1, "abort in the cycle after the grant fell");
    check_eq(t_req_fall, t_released + 1, "request falls after the release");

    // Clear step: the clocks are already back, no clock abort
    u_seq.clear_delay = 60;
    begin
      int unsigned aborts = abort_count;
      revoke_in_state(7, "in the clear step");
      check_count(abort_count, aborts, "no clock abort in the clear step");
    end
    u_seq.clear_delay = 6;

    // Stream session ends with egress idle only: the clear waits for it
    if (!CAMERA) begin
      test_name = "stream end waits for egress";
      start_session(MODE_STREAM);
      u_stream.set_egress_busy(300);
      u_stream.pulse_end_of_set();
      wait_idle(30000);
      check(t_clear_rise > t_egress_idle, "clear step starts after the egress is idle");
      check_status(R_COMPLETE, 4'd0);
    end
    wr(ADDR_EVENT, 32'h3);
  endtask

  // Random sessions: a scenario with random timing, checked against its outcome
  task automatic test_random();
    int unsigned          kind;
    logic        [   2:0] exp_result;
    logic        [NP-1:0] part_en;
    logic        [NP-1:0] match;
    for (int n = 0; n < RANDOM_RUNS; n++) begin
      kind      = $urandom % 7;
      test_name = $sformatf("random %0d kind %0d", n, kind);
      part_en   = NP'($urandom);
      if (part_en == '0) part_en[0] = 1'b1;
      match                = NP'($urandom) | NP'($urandom);
      u_clk.take_delay     = 2 + $urandom % 12;
      u_clk.release_delay  = 2 + $urandom % 20;
      u_clk.abort_release  = 10 + $urandom % 30;
      u_seq.clear_delay    = 2 + $urandom % 30;
      u_stream.flush_delay = 1 + $urandom % 40;
      u_sm.grant_delay     = 1 + $urandom % 20;
      u_sm.release_delay   = 1 + $urandom % 10;
      program_session(part_en, 1 + $urandom % 1000, 0, 0);
      seq_plan(10 + $urandom % 200, match);
      clear_sticky();
      if (CAMERA && (kind == 4 || kind == 5)) kind = 0;
      unique case (kind)
        0, 1: begin
          if (kind == 1) u_seq.match_plan = NP'('1);
          start_session(MODE_LBIST);
          wait_idle(30000);
          exp_result = ((match | ~part_en) == NP'('1) || kind == 1) ? R_PASS : R_FAIL;
          check_status(exp_result, 4'd0);
          rd_check(ADDR_FAIL_COUNT, 32'($countones(~u_seq.match_plan & part_en)), "FAIL_COUNT");
        end
        2: begin
          u_sm.revoke_after = 1 + $urandom % 100;
          u_seq.run_cycles  = 200;
          start_session(MODE_LBIST);
          wait_idle(30000);
          u_sm.revoke_after = 0;
          check_status(R_INCOMPLETE, 4'(CAUSE_GRANT_REVOKED));
        end
        3: begin
          u_seq.run_cycles = 400;
          start_session(MODE_LBIST);
          wait_cycles($urandom % 300);
          wr(ADDR_CMD, 32'h2);
          wait_idle(30000);
          check_status(R_INCOMPLETE, 4'(CAUSE_SW_ABORT));
        end
        4: begin
          start_session(MODE_STREAM);
          u_stream.set_egress_busy($urandom % 200);
          u_stream.pulse_end_of_set();
          wait_idle(30000);
          check_status(R_COMPLETE, 4'd0);
        end
        5: begin
          u_seq.run_cycles = 400;
          start_session(MODE_STREAM);
          wait_cycles($urandom % 300);
          u_stream.pulse_proto_error(4'($urandom), 3'($urandom), 16'($urandom));
          wait_idle(30000);
          check_status(R_INCOMPLETE, 4'(CAUSE_PROTOCOL));
        end
        default: begin
          wr(ADDR_GRANT_TIMEOUT, 32'(1 + $urandom % 30));
          u_sm.refuse = 1'b1;
          start_session(MODE_LBIST);
          wait_idle(30000);
          u_sm.refuse = 1'b0;
          check_status(R_GNT_TO, 4'd0);
        end
      endcase
      check(!sm_req && !sm_done && !sm_pass && !clk_take && !clear && !session_open,
            "handshake and controls idle between sessions");
    end
    clear_sticky();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  string build_name;

  initial begin
    void'($urandom(SEED));
    for (int p = 0; p < NP; p++) chain_len_tb[p] = 9'd1;
    repeat (8) @(negedge core_clk);
    core_rst_n = 1'b1;
    repeat (8) @(negedge core_clk);

    test_reset_values();
    test_access_rules();
    test_weight_table();
    if (CAMERA) begin
      test_compare_camera();
    end else begin
      test_compare();
      test_compare_random();
      test_compare_reset();
    end
    if (FULL_SIZE) begin
      test_sticky_irq();
      test_start_checks();
      test_lbist_pass();
      test_lbist_fail();
      test_revoke();
      test_grant_timeout();
      test_grant_edges();
      test_watchdog();
      test_sw_abort();
      test_locking();
      if (!CAMERA) test_stream();
      test_func_reset();
      test_fail_log();
      test_fail_burst();
      test_clear_flush();
      test_core_reset();
      test_camera();
    end
    test_tap_access();
    if (FULL_SIZE) begin
      test_pin_check();
      test_check_after_incomplete();
      test_func_clock();
      test_restart();
      test_abort_steps();
      test_revoke_at_done();
      test_abort_exit();
      test_random();
    end

    fails += u_clk.errors + u_stream.errors;
    build_name = CAMERA ? "camera" : "central-compute";
    if (!FULL_SIZE) build_name = {"reduced ", build_name};
    if (fails == 0) begin
      $display("PASS: wjr_ctrl_tb, %s build, %0d checks, %0d sessions, %0d core cycles",
               build_name, checks, sessions, cyc);
    end else begin
      $display("FAIL: wjr_ctrl_tb, %s build, %0d of %0d checks failed", build_name, fails, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
