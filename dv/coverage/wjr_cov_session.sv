// ============================================================================
// wjr_cov_session.sv : Session phase and abort events at the ports
// ============================================================================

module wjr_cov_session
  import wjr_lbist_pkg::NUM_DOMAINS;
  import wjr_lbist_regs_pkg::*;
  import wjr_cov_pkg::*;
#(
  parameter int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS
) (
  input logic                                       i_core_clk,
  input logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] i_part_clk,
  input logic [NUM_PARTITIONS-1:0]                  i_scan_en,
  input logic [NUM_PARTITIONS-1:0]                  i_test_mode,
  input logic [   NUM_DOMAINS-1:0]                  i_func_clk,
  input logic [   NUM_DOMAINS-1:0]                  i_func_rst_n,
  input logic                                       i_sm_req,
  input logic                                       i_sm_gnt,
  input logic                                       i_sm_done,
  input logic                                       i_apb_psel,
  input logic                                       i_apb_penable,
  input logic                                       i_apb_pwrite,
  input logic                                       i_apb_pready,
  input logic                                       i_apb_pslverr,
  input logic [              11:0]                  i_apb_paddr,
  input logic [              31:0]                  i_apb_pwdata
);

  localparam int unsigned CAPTURE_CLOCK_LIMIT = 512;

  // ==========================================================================
  // Phase tracker
  // ==========================================================================
  // A load that ends short of the session length, a pulse outside the
  // capture program or a pulse that does not follow the one before on the
  // next functional edge means the activity has stopped, and the phase is
  // frozen. The functional clocks that return after an abort can look like
  // the first pulse of a train, so a train of one pulse that is followed by
  // a pulse out of order counts as not started.
  int unsigned starts_seen = 0;
  int unsigned slot = 0;
  int unsigned slot_pulses = 0;
  phase_e      before_train = PHASE_SETTLE;
  longint      func_edges                  [NUM_DOMAINS];
  longint      last_pulse_edge = 0;
  longint      window_cycles = -1;

  initial begin
    for (int d = 0; d < NUM_DOMAINS; d++) func_edges[d] = 0;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_func
    always @(posedge i_func_clk[d]) func_edges[d]++;
  end

  function automatic int reference();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (i_test_mode[p]) return p;
    end
    return -1;
  endfunction

  function automatic void follow_start();
    if (starts_seen == session_starts) return;
    starts_seen     = session_starts;
    load_advances   = 0;
    loads_done      = 0;
    slot            = 0;
    slot_pulses     = 0;
    session_frozen  = 1'b0;
    capture_pending = 1'b0;
    window_cycles   = -1;
  endfunction

  function automatic void load_begins();
    follow_start();
    if (session_frozen || session_phase == PHASE_CLEAR) return;
    load_advances   = 0;
    window_cycles   = -1;
    capture_pending = 1'b0;
    session_phase   = PHASE_SHIFT;
  endfunction

  function automatic void load_ends();
    follow_start();
    if (session_frozen || session_phase != PHASE_SHIFT) return;
    if (load_advances < session_len) begin
      session_frozen = 1'b1;
      return;
    end
    loads_done++;
    slot            = 0;
    slot_pulses     = 0;
    before_train    = PHASE_SETTLE;
    window_cycles   = 0;
    capture_pending = program_slots != 0;
    if (session_patterns != 0 && loads_done > session_patterns) session_phase = PHASE_CLEAR;
    else session_phase = PHASE_SETTLE;
  endfunction

  function automatic void shift_edge();
    follow_start();
    if (session_frozen || session_phase != PHASE_SHIFT) return;
    load_advances++;
  endfunction

  function automatic void capture_edge(int unsigned d);
    follow_start();
    if (session_frozen || session_phase inside {PHASE_HANDOVER, PHASE_SHIFT, PHASE_CLEAR}) return;
    if (slot < program_slots && d == program_domain[slot]
        && (slot_pulses == 0 || func_edges[d] == last_pulse_edge + 1)) begin
      if (slot_pulses == 0) before_train = session_phase;
      slot_pulses++;
      last_pulse_edge = func_edges[d];
      case (slot_pulses)
        1:       session_phase = PHASE_PULSE_1;
        2:       session_phase = PHASE_PULSE_2;
        3:       session_phase = PHASE_PULSE_3;
        default: session_phase = PHASE_PULSE_4;
      endcase
      if (slot_pulses == program_pulses[slot]) begin
        slot++;
        slot_pulses = 0;
        if (slot == program_slots) begin
          session_phase   = PHASE_SETTLE;
          capture_pending = 1'b0;
        end
      end
    end else begin
      if (slot_pulses == 1) session_phase = before_train;
      session_frozen = 1'b1;
    end
  endfunction

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    always @(posedge i_scan_en[p]) begin
      if (i_test_mode[p] && reference() == p) load_begins();
    end

    always @(negedge i_scan_en[p]) begin
      if (i_test_mode[p] && reference() == p) load_ends();
    end

    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
      always @(posedge i_part_clk[p][d]) begin
        if (i_test_mode[p] && reference() == p) begin
          if (i_scan_en[p]) begin
            if (d == 0) shift_edge();
          end else begin
            capture_edge(d);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Abort events at the ports
  // ==========================================================================
  // CMD.ABORT written over APB, the grant falling before done, a functional
  // reset, and a capture program still running CAPTURE_CLOCK_LIMIT core
  // cycles after the window opened
  logic [NUM_DOMAINS-1:0] func_rst_n_r = '1;
  logic                   sm_gnt_r = 1'b0;

  always @(posedge i_core_clk) begin
    if (i_apb_psel && i_apb_penable && i_apb_pready && i_apb_pwrite && !i_apb_pslverr
        && i_apb_paddr == 12'h00C && i_apb_pwdata[1]) begin
      note_event(CAUSE_SW_ABORT);
    end
    if (sm_gnt_r && !i_sm_gnt && i_sm_req && !i_sm_done) note_event(CAUSE_GRANT_REVOKED);
    if ((func_rst_n_r & ~i_func_rst_n) != '0) note_event(CAUSE_FUNC_RESET);
    sm_gnt_r     = i_sm_gnt;
    func_rst_n_r = i_func_rst_n;

    follow_start();
    if (window_cycles >= 0 && !session_frozen) begin
      window_cycles++;
      if (window_cycles == 64'(CAPTURE_CLOCK_LIMIT)) note_event(CAUSE_CAPTURE_CLOCK);
    end
  end

endmodule
