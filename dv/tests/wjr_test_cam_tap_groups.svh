// ============================================================================
// wjr_test_cam_tap_groups.svh : TAP reset from every state group mid-session
// ============================================================================

// Controller states in which the reset is applied
typedef enum int {
  RESET_FROM_IDLE,
  RESET_FROM_SHIFT_DR,
  RESET_FROM_UPDATE_DR,
  RESET_FROM_PAUSE_DR,
  RESET_FROM_SHIFT_IR,
  RESET_FROM_PAUSE_IR
} reset_group_e;

localparam int unsigned NUM_RESET_GROUPS = 6;
localparam logic [11:0] GROUP_REG_FAIL_SELECT = 12'h068;
localparam int unsigned GROUP_FAIL_SELECT_BITS = 6;

function automatic string group_state_name(reset_group_e group);
  case (group)
    RESET_FROM_IDLE:      return "RUN_TEST_IDLE";
    RESET_FROM_SHIFT_DR:  return "SHIFT_DR";
    RESET_FROM_UPDATE_DR: return "UPDATE_DR";
    RESET_FROM_PAUSE_DR:  return "PAUSE_DR";
    RESET_FROM_SHIFT_IR:  return "SHIFT_IR";
    default:              return "PAUSE_IR";
  endcase
endfunction

// ============================================================================
// Reset sequence
// ============================================================================
// A write of value to FAIL_SELECT is requested through the access segment,
// and the controller is then driven from Update-DR into the state of the
// group, so the request is in flight when the reset comes (or, from
// Update-DR with TRST, never made). The partial scans shift zeros, and with
// five TMS ones from Shift-DR the update that follows takes the reserved
// zero of the captured segment as START, so that path requests nothing.
task automatic group_reset_sequence(reset_group_e group, bit by_trst, logic [31:0] value);
  scan_t   shifted = '0;
  access_t request = '0;
  logic    tdo_bit;
  int      sib1 = 1 + STATUS_BITS;

  request[0]                     = 1'b1;
  request[1]                     = 1'b1;
  request[35:4]                  = value;
  request[47:36]                 = GROUP_REG_FAIL_SELECT;
  shifted[0]                     = 1'b1;
  shifted[sib1]                  = 1'b1;
  shifted[sib1+1+:ACCESS_BITS]   = request;

  // Request scan, stopping in Update-DR
  u_tap.go_idle();
  u_tap.steps(1, 1'b1);
  u_tap.steps(2, 1'b0);
  for (int i = 0; i < 2 + STATUS_BITS + ACCESS_BITS; i++) begin
    u_tap.step(i == 1 + STATUS_BITS + ACCESS_BITS, shifted[i], tdo_bit);
  end
  u_tap.steps(1, 1'b1);

  // Into the state of the group
  case (group)
    RESET_FROM_IDLE: u_tap.steps(2, 1'b0);
    RESET_FROM_SHIFT_DR: begin
      u_tap.steps(1, 1'b1);
      u_tap.steps(4, 1'b0);
    end
    RESET_FROM_UPDATE_DR: ;
    RESET_FROM_PAUSE_DR: begin
      u_tap.steps(1, 1'b1);
      u_tap.steps(1, 1'b0);
      u_tap.steps(1, 1'b1);
      u_tap.steps(2, 1'b0);
    end
    RESET_FROM_SHIFT_IR: begin
      u_tap.steps(2, 1'b1);
      u_tap.steps(3, 1'b0);
    end
    default: begin
      u_tap.steps(2, 1'b1);
      u_tap.steps(1, 1'b0);
      u_tap.steps(1, 1'b1);
      u_tap.steps(2, 1'b0);
    end
  endcase
  check(u_tap.state.name() == group_state_name(group), $sformatf(
        "TAP host in %s before the reset, expected %s", u_tap.state.name(),
        group_state_name(group)));

  // The reset, TRST at a random point of the TCK cycle. The return of the
  // functional clocks is timed from the moment the TAP enters reset, so no
  // capture pulse before it counts.
  if (by_trst) begin
    #(generator.range(0, 19000));
    arm_return();
    u_tap.pulse_trst(generator.range(2000, 40000));
  end else begin
    longint entry_before = u_tap.reset_entry_time;
    fork
      u_tap.reset_by_tms();
      begin
        wait (u_tap.reset_entry_time != entry_before);
        arm_return();
      end
    join
  end
endtask

// ============================================================================
// Test
// ============================================================================
// Twelve tester sessions of two partitions at 8 channels, each reset from
// one state group by TRST or by five TMS ones, after the marker. Every
// session aborts with TAP_RESET and the functional clocks return within the
// abort bound. The access in flight is performed once or not at all, the
// first scans after the reset find the access segment cleared, and an
// access made from the first TCK cycle after the reset reads ID. A full
// session then passes.
task automatic test_cam_tap_groups();
  logic [NUM_PARTITIONS-1:0] first;
  logic [NUM_PARTITIONS-1:0] second;
  logic [   STATUS_BITS-1:0] status;
  logic [              31:0] data;
  real                       worst = 0.0;
  int unsigned               performed = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 400000;
  setup_tester(8);
  two_sessions(first, second);

  for (int round = 0; round < 2 * NUM_RESET_GROUPS; round++) begin
    reset_group_e                      group = reset_group_e'(round / 2);
    bit                                by_trst = (round % 2) == (seed % 2);
    logic         [NUM_PARTITIONS-1:0] active = (round % 2 == 0) ? first : second;
    logic         [              31:0] value;
    longint                            reset_cycle;
    real                               back;
    string                             label;

    label = $sformatf("reset by %s from %s", by_trst ? "TRST" : "TMS", group_state_name(group));
    value = 32'(generator.range(1, (1 << GROUP_FAIL_SELECT_BITS) - 1));
    write_reg(GROUP_REG_FAIL_SELECT, 32'h0);

    // Session running, then the request and the reset
    prepare_session(active);
    begin_tester_session();
    u_tester.wait_cycle(session_marker + 12);
    group_reset_sequence(group, by_trst, value);
    reset_cycle = u_tester.cycle;
    check(reset_cycle < last_response_cycle(), $sformatf(
          "%s: reset in tester cycle %0d, after the session's last response cycle %0d", label,
          reset_cycle, last_response_cycle()));
    note($sformatf("%s in tester cycle %0d", label, reset_cycle));

    // From the first TCK cycle after the reset: the access segment is
    // cleared and an access is served
    tap_forget();
    check_last_access(12'h000, 32'h0, label);
    tap_read(REG_ID, data);
    check(data == ID_VALUE, $sformatf("%s: first access after the reset read ID 0x%08h", label,
                                      data));

    // Abort, clock return and the access in flight
    back = check_return(active, u_tap.reset_entry_time, ABORT_BOUND + TAP_RESET_SYNC, 2083,
                        label);
    if (back > worst) worst = back;
    check_aborted(CAUSE_TAP_RESET, ERROR_TAP_RESET, label);
    read_reg(GROUP_REG_FAIL_SELECT, data);
    check(data == 0 || data == value, $sformatf(
          "%s: FAIL_SELECT 0x%08h, expected 0 (not performed) or 0x%08h (performed once)", label,
          data, value));
    if (data == value) performed++;
    begin
      logic [31:0] tap_data;
      tap_read(GROUP_REG_FAIL_SELECT, tap_data);
      check(tap_data == data, $sformatf("%s: FAIL_SELECT reads 0x%08h through the TAP, 0x%08h over APB",
                                        label, tap_data, data));
    end
    tap_status(status);
    check(!status[ST_STARTED] && !status[ST_START_READY] && !status[ST_BUSY], $sformatf(
          "%s: status segment 0x%02h after the aborted session", label, status));
  end

  // A full session passes after the resets
  prepare_session(first);
  run_tester_session();
  check_tester_session("session after the TAP resets");
  finish_test($sformatf(
              ", %0d resets, access in flight performed in %0d, functional clocks back after %.1f core cycles at worst",
              2 * NUM_RESET_GROUPS, performed, worst));
endtask
