// ============================================================================
// wjr_cov_pkg.sv : Session state shared by the cover modules
// ============================================================================

package wjr_cov_pkg;

  import wjr_lbist_pkg::NUM_CAPTURE_SLOTS;
  import wjr_lbist_regs_pkg::cause_e;

  localparam int unsigned NUM_CAUSE_CODES = 16;

  // Phase of a session as the partition ports show it
  typedef enum int {
    PHASE_HANDOVER,
    PHASE_SHIFT,
    PHASE_SETTLE,
    PHASE_PULSE_1,
    PHASE_PULSE_2,
    PHASE_PULSE_3,
    PHASE_PULSE_4,
    PHASE_CLEAR
  } phase_e;

  // ==========================================================================
  // Session configuration
  // ==========================================================================
  // Written by the register-file cover module at every start, and the
  // pattern count of a stream session again by the stream-port cover module
  // when the last-pattern packet is accepted
  bit session_active = 1'b0;
  int unsigned session_starts = 0;
  int unsigned session_len = 0;
  int unsigned session_patterns = 0;
  int unsigned session_window_min = 0;
  int unsigned program_slots = 0;
  int unsigned program_domain[NUM_CAPTURE_SLOTS];
  int unsigned program_pulses[NUM_CAPTURE_SLOTS];

  // ==========================================================================
  // Session phase
  // ==========================================================================
  // Kept by the testbench cover module. Once the shift and capture activity
  // stops out of order, the phase is frozen until the next start.
  phase_e session_phase = PHASE_HANDOVER;
  bit session_frozen = 1'b0;
  bit capture_pending = 1'b0;
  int unsigned load_advances = 0;
  int unsigned loads_done = 0;

  // ==========================================================================
  // Weighted fill
  // ==========================================================================
  // The weight select of the slices, and the snapshot interval and pattern
  // count of the session, kept for the weighted-phase cover module
  bit weight_on = 1'b0;
  int unsigned weight_snapshot_interval = 0;
  int unsigned weight_patterns = 0;

  // Phase at the first abort event of each cause that the ports show
  bit event_seen[NUM_CAUSE_CODES];
  phase_e event_phase[NUM_CAUSE_CODES];

  function automatic void session_begin();
    session_active = 1'b1;
    session_starts++;
    session_phase = PHASE_HANDOVER;
    for (int c = 0; c < NUM_CAUSE_CODES; c++) event_seen[c] = 1'b0;
  endfunction

  function automatic void note_event(cause_e cause);
    if (!session_active || event_seen[cause]) return;
    event_seen[cause]  = 1'b1;
    event_phase[cause] = session_phase;
  endfunction

  // The phase an abort of this cause landed in. A functional clock that
  // misses its limit does so in the hand-over or in the return at the end.
  function automatic phase_e abort_phase(cause_e cause);
    if (event_seen[cause]) return event_phase[cause];
    if (cause == wjr_lbist_regs_pkg::CAUSE_FUNC_CLOCK && session_phase != PHASE_HANDOVER)
      return PHASE_CLEAR;
    return session_phase;
  endfunction

endpackage
