// ============================================================================
// wjr_test_cam_check_abort.svh : Abort causes in the tester pin-map check
// ============================================================================

typedef enum int {
  CHECK_ABORT_APB,
  CHECK_ABORT_TAP,
  CHECK_ABORT_TRST,
  CHECK_ABORT_TMS,
  CHECK_ABORT_TESTER_CLOCK
} check_abort_kind_e;

typedef struct {
  logic [11:0] address;
  logic [31:0] data;
  longint      first;
  longint      last;
  longint      last_time;
} check_abort_transfer_t;

typedef struct {
  check_abort_kind_e kind;
  int unsigned       offset;
  bit                after_reset;
} check_abort_spec_t;

localparam int unsigned CHECK_ABORT_PARTS = 2;
localparam int unsigned CHECK_ABORT_IDLE_LIMIT = 4000;
localparam int unsigned CHECK_ABORT_SEARCH_LIMIT = 600;
localparam int unsigned CHECK_ABORT_LAST_OFFSET = 10;
localparam int unsigned CHECK_ABORT_TAP_POINTS = 2;
localparam int unsigned CHECK_ABORT_CAUSE_SW = 1;
localparam int unsigned CHECK_ABORT_ERROR_SW = 4;

// ============================================================================
// Trackers
// ============================================================================
// Every APB transfer with its first and last access-phase edge, counted in
// core edges, so a wait state shows as last - first = 1. PSEL and PENABLE
// change on the falling edge and are read on the rising one.
longint                check_abort_edge = 0;
bit                    check_abort_recording = 1'b0;
bit                    check_abort_in_access = 1'b0;
check_abort_transfer_t check_abort_transfers        [$];
longint                check_abort_scan_rise = -1;

always @(posedge core_clk) begin
  check_abort_edge++;
  if (apb_psel && apb_penable) begin
    if (!check_abort_in_access && check_abort_recording) begin
      check_abort_transfer_t transfer;
      transfer.address   = apb_paddr;
      transfer.data      = apb_pwdata;
      transfer.first     = check_abort_edge;
      transfer.last      = check_abort_edge;
      transfer.last_time = $time;
      check_abort_transfers.push_back(transfer);
    end else if (check_abort_recording && check_abort_transfers.size() != 0) begin
      check_abort_transfers[check_abort_transfers.size()-1].last      = check_abort_edge;
      check_abort_transfers[check_abort_transfers.size()-1].last_time = $time;
    end
    check_abort_in_access = 1'b1;
  end else begin
    check_abort_in_access = 1'b0;
  end
end

always @(scan_en) begin
  if (check_abort_recording && scan_en != 0 && check_abort_scan_rise < 0)
    check_abort_scan_rise = $time;
end

// First recorded CMD write with the given bit, or an empty record
function automatic check_abort_transfer_t check_abort_command(logic [31:0] command);
  check_abort_transfer_t none = '{12'h0, 32'h0, -1, -1, -1};
  foreach (check_abort_transfers[i]) begin
    if (check_abort_transfers[i].address == REG_CMD && (check_abort_transfers[i].data & command) != 0)
      return check_abort_transfers[i];
  end
  return none;
endfunction

function automatic longint check_abort_waits(logic [11:0] address);
  foreach (check_abort_transfers[i]) begin
    if (check_abort_transfers[i].address == address)
      return check_abort_transfers[i].last - check_abort_transfers[i].first;
  end
  return -1;
endfunction

// ============================================================================
// Common steps
// ============================================================================
logic [NUM_PARTITIONS-1:0] check_abort_active;
logic [              31:0] check_abort_pin_map;

// Two partitions of eight cells at two channels on their own pin pairs, a
// single capture slot and one pattern. The run watchdog is off, so a
// session that waits for its marker waits until it is aborted.
task automatic check_abort_configure();
  write_reg(REG_CTRL, 32'd3);
  write_reg(REG_PART_ENABLE, 32'(check_abort_active));
  write_reg(REG_SHIFT_CFG, 32'd4 << 16);
  write_reg(REG_WINDOW_CFG, 32'd20 << 8);
  write_reg(REG_CAPTURE_CFG, 32'h0000_0010);
  write_reg(REG_PATTERN_COUNT, 32'd1);
  write_reg(REG_RUN_WATCHDOG, 32'd0);
  write_reg(REG_PIN_MAP, check_abort_pin_map);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (check_abort_active[p]) write_reg(REG_CHAIN_LEN + 12'(4 * p), 32'd8);
  end
endtask

// Polls STATUS until BUSY falls or the limit passes, and returns the last
// value read
task automatic check_abort_wait_idle(int unsigned limit, output logic [31:0] status,
                                     output bit idle);
  longint begin_edge = check_abort_edge;
  idle = 1'b0;
  forever begin
    read_reg(REG_STATUS, status);
    if (!status[0]) begin
      idle = 1'b1;
      break;
    end
    if (check_abort_edge - begin_edge > limit) break;
    repeat (16) @(posedge core_clk);
  end
endtask

// A session that ends incomplete: a start, the wait for the marker seen in
// the status segment, and CMD.ABORT
task automatic check_abort_incomplete(string label);
  logic [STATUS_BITS-1:0] segment;
  logic [           31:0] status;
  logic [           31:0] data;
  bit                     idle;
  write_reg(REG_CMD, CMD_START);
  tap_wait_status(ST_START_READY, 1'b1, 40, segment);
  write_reg(REG_CMD, CMD_ABORT);
  check_abort_wait_idle(CHECK_ABORT_IDLE_LIMIT, status, idle);
  check(idle && status == ((32'(CHECK_ABORT_CAUSE_SW) << 8) | (32'(RESULT_INCOMPL) << 4) | 32'h4),
        $sformatf("%s: STATUS 0x%08h after the abort of the session before it", label, status));
  read_reg(REG_ERROR, data);
  check(data == 32'(1) << CHECK_ABORT_ERROR_SW, $sformatf(
        "%s: ERROR 0x%08h after the abort of the session before it", label, data));
  write_reg(REG_ERROR, 32'hFFFF_FFFF);
endtask

// Core reset alone, and the configuration written again
task automatic check_abort_core_reset();
  @(negedge core_clk);
  core_rst_n = 1'b0;
  repeat (20) @(negedge core_clk);
  core_rst_n = 1'b1;
  repeat (20) @(posedge core_clk);
  check_abort_configure();
endtask

// ============================================================================
// One trial
// ============================================================================
// CMD.START is written over APB with its access edge at core edge A, and an
// abort cause follows:
//   APB           CMD.ABORT over APB with its access edge at A + offset
//                 (2 or more, because one APB master needs a setup cycle)
//   TAP           CMD.ABORT through the TAP, the APB setup of the start
//                 placed offset core edges after the first core edge that
//                 follows the Update-DR edge, and a write of IRQ_ENABLE
//                 right behind the start. By the rules of Access, that
//                 write takes one wait state exactly when the TAP access
//                 is performed in its setup cycle, A + 1, and the start
//                 takes one when the TAP access is performed before it.
//   TRST          i_trst_n falls 100 ps after core edge A - 1 + offset
//   TMS           Test-Logic-Reset entered in the core cycle after A
//   TESTER_CLOCK  the tester clock stopped 10 core cycles before A
// After a TAP reset the host returns to Run-Test/Idle at once, because a
// start while the TAP is in reset is itself aborted. A trial whose cause
// lands in the check returns in_check, and it must end before the clocks
// are taken: no functional edge missing on a partition clock of an active
// partition, test mode and scan enable never high. Search trials of the TAP
// kind that land elsewhere are only ended.
task automatic check_abort_trial(string label, check_abort_kind_e kind, int unsigned offset,
                                 int unsigned cause, int unsigned error_bit, output bit in_check);
  longint                   start_edge;
  longint                   abort_edge = -1;
  longint                   tms_entry;
  logic   [           31:0] status;
  logic   [           31:0] data;
  logic   [STATUS_BITS-1:0] segment;
  bit                       idle;
  string                    placed;

  // Trackers armed
  clear_records();
  check_abort_transfers.delete();
  check_abort_scan_rise = -1;
  cam_clock_enable      = check_abort_active;
  cam_clock_arm();
  check_abort_recording = 1'b1;
  in_check              = 1'b1;

  case (kind)
    CHECK_ABORT_APB: begin
      logic [11:0] addresses[$] = '{REG_CMD, REG_CMD};
      logic [31:0] values   [$] = '{CMD_START, CMD_ABORT};
      u_apb.write_burst(addresses, values, offset - 2);
    end
    CHECK_ABORT_TAP: begin
      access_t        request = '0;
      access_t        result;
      longint         updates = u_tap.updates_dr;
      logic    [11:0] addresses                  [$] = '{REG_CMD, REG_IRQ_ENABLE};
      logic    [31:0] values                     [$] = '{CMD_START, 32'h0};
      request[0]     = 1'b1;
      request[1]     = 1'b1;
      request[35:4]  = CMD_ABORT;
      request[47:36] = REG_CMD;
      fork
        network_scan(1'b1, 1'b1, request, segment, result);
        begin
          wait (u_tap.updates_dr != updates);
          @(posedge core_clk);
          repeat (offset - 1) @(posedge core_clk);
          u_apb.write_burst(addresses, values);
        end
      join
    end
    CHECK_ABORT_TRST: begin
      logic [11:0] addresses[$] = '{REG_CMD};
      logic [31:0] values   [$] = '{CMD_START};
      fork
        u_apb.write_burst(addresses, values);
        begin
          do @(posedge core_clk); while (!(apb_psel && !apb_penable));
          repeat (offset) @(posedge core_clk);
          #100;
          u_tap.pulse_trst(20000);
        end
      join
      tap_forget();
      tap_go_idle();
    end
    CHECK_ABORT_TMS: begin
      // The third rising TCK edge after the post enters Test-Logic-Reset.
      // The start is placed so that its access edge is the last core edge
      // before that one.
      logic   [11:0] addresses                                 [$] = '{REG_CMD};
      logic   [31:0] values                                    [$] = '{CMD_START};
      longint        period = u_clk.core_high + u_clk.core_low;
      longint        entry;
      @(posedge tck);
      #1;
      entry = $time - 1 + 3 * 2 * u_tap.tck_half;
      fork
        tap_reset_by_tms();
        begin
          do
          @(posedge core_clk);
          while (!($time + 2 * period < entry && $time + 3 * period >= entry));
          u_apb.write_burst(addresses, values);
        end
      join
      tms_entry = u_tap.reset_entry_time;
      tap_forget();
      tap_go_idle();
    end
    default: begin
      logic [11:0] addresses[$] = '{REG_CMD};
      logic [31:0] values   [$] = '{CMD_START};
      @(posedge tester_clk);
      #1;
      u_clk.tester_run = 1'b0;
      repeat (8) @(posedge core_clk);
      u_apb.write_burst(addresses, values);
      in_check = 1'b0;
    end
  endcase

  // Where the start and the abort landed
  start_edge = check_abort_command(CMD_START).last;
  case (kind)
    CHECK_ABORT_APB: begin
      abort_edge = check_abort_command(CMD_ABORT).last;
      placed     = $sformatf("CMD.ABORT at A + %0d", abort_edge - start_edge);
      if (abort_edge - start_edge != offset) begin
        check(1'b0, $sformatf(
              "%s: CMD.ABORT landed at A + %0d, A + %0d intended",
              label,
              abort_edge - start_edge,
              offset
              ));
        in_check = 1'b0;
      end
    end
    CHECK_ABORT_TAP: begin
      longint start_waits = check_abort_waits(REG_CMD);
      longint probe_waits = check_abort_waits(REG_IRQ_ENABLE);
      in_check = start_waits == 0 && probe_waits == 1;
      placed = $sformatf(
          "APB setup %0d core edges after the Update-DR edge, wait states %0d and %0d",
          offset,
          start_waits,
          probe_waits
      );
    end
    CHECK_ABORT_TRST: placed = $sformatf("i_trst_n low 100 ps after A - 1 + %0d", offset);
    CHECK_ABORT_TMS: begin
      longint period = u_clk.core_high + u_clk.core_low;
      longint start_time = check_abort_command(CMD_START).last_time;
      placed = $sformatf("Test-Logic-Reset entered %0d ps after A", tms_entry - start_time);
      if (tms_entry <= start_time || tms_entry > start_time + period) begin
        check(1'b0, $sformatf("%s: %s, not in the core cycle after A", label, placed));
        in_check = 1'b0;
      end
    end
    default:          placed = "tester clock stopped before the start";
  endcase
  note($sformatf("%s: start at core edge %0d, %s", label, start_edge, placed));

  // End of the session
  check_abort_wait_idle(
      (in_check || kind != CHECK_ABORT_TAP) ? CHECK_ABORT_IDLE_LIMIT : CHECK_ABORT_SEARCH_LIMIT,
      status, idle);
  check_abort_recording = 1'b0;
  cam_clock_armed       = 1'b0;
  if (kind == CHECK_ABORT_TAP && !in_check) begin
    if (!idle) write_reg(REG_CMD, CMD_ABORT);
    check_abort_wait_idle(CHECK_ABORT_IDLE_LIMIT, status, idle);
    check(idle, $sformatf("%s: %s: session not ended by CMD.ABORT", label, placed));
    write_reg(REG_ERROR, 32'hFFFF_FFFF);
    return;
  end
  if (!idle) begin
    tap_status(segment);
    check(1'b0, $sformatf(
          "%s: %s: STATUS 0x%08h and status segment 0x%02h %0d core cycles after the start, first functional edge missing at %0d ps",
          label,
          placed,
          status,
          segment,
          check_abort_edge - start_edge,
          cam_clock_take_seen
          ));
    write_reg(REG_CMD, CMD_ABORT);
    check_abort_wait_idle(CHECK_ABORT_IDLE_LIMIT, status, idle);
    check(idle, $sformatf("%s: session not ended by a later CMD.ABORT", label));
    write_reg(REG_ERROR, 32'hFFFF_FFFF);
    return;
  end

  // Outcome
  check(status == ((32'(cause) << 8) | (32'(RESULT_INCOMPL) << 4) | 32'h4), $sformatf(
        "%s: %s: STATUS 0x%08h, expected done, INCOMPL, cause %0d", label, placed, status, cause));
  read_reg(REG_ERROR, data);
  check(data == 32'(1) << error_bit, $sformatf(
        "%s: %s: ERROR 0x%08h, expected bit %0d alone", label, placed, data, error_bit));
  if (in_check) begin
    check(cam_clock_take_seen < 0 && cam_clock_mode_rise < 0 && check_abort_scan_rise < 0,
          $sformatf(
          "%s: %s: clocks taken (functional edge missing at %0d, test mode at %0d, scan enable at %0d ps)",
          label,
          placed,
          cam_clock_take_seen,
          cam_clock_mode_rise,
          check_abort_scan_rise
          ));
  end
  check(test_mode == 0 && scan_en == 0, $sformatf(
        "%s: o_test_mode 0x%02h, o_scan_en 0x%02h after the session", label, test_mode, scan_en));
  write_reg(REG_ERROR, 32'hFFFF_FFFF);
  note($sformatf(
       "%s: %s: STATUS 0x%08h, ERROR 0x%08h, first functional edge missing at %0d ps",
       label,
       placed,
       status,
       data,
       cam_clock_take_seen
       ));
endtask

// ============================================================================
// Test
// ============================================================================
// Each trial follows a session that ended incomplete, except the controls
// after a core reset. CMD.ABORT lands at A + 1 (through the TAP, after a
// search for the APB offset), A + 2 and A + 3 over APB, and A + 4 as a
// control after the check. TRST falls in the cycle before and after A,
// Test-Logic-Reset is entered in the cycle after A, and a stopped tester
// clock, which the block watches only from the hand-over on, ends the
// session after the check. The first start after a core reset is tried
// with the abort at A + 1, A + 2 and A + 3.
task automatic test_cam_check_abort();
  logic              [STATUS_BITS-1:0] segment;
  int unsigned                         slots             [$];
  check_abort_spec_t                   plan              [$];
  int unsigned                         search_offset = 1;
  int unsigned                         tap_offset = 0;
  int unsigned                         tap_points = 0;
  int unsigned                         trials = 0;
  bit                                  searching = 1'b1;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  set_func_clocks(2083);
  set_shift_ratio(0);
  clear_records();
  apply_reset(20);
  tap_forget();
  tap_go_idle();
  u_tester.clear();
  tap_wait_status(ST_CORE_READY, 1'b1, 20, segment);

  // Partitions and pin pairs drawn from the seed
  check_abort_active  = '0;
  check_abort_pin_map = '0;
  for (int s = 0; s < NUM_PINS / 2; s++) slots.insert(generator.range(0, slots.size()), s);
  for (int a = 0; a < CHECK_ABORT_PARTS; a++) begin
    int unsigned p;
    do p = generator.range(0, NUM_PARTITIONS - 1); while (check_abort_active[p]);
    check_abort_active[p]       = 1'b1;
    check_abort_pin_map[4*p+:4] = 4'(2 * slots[a]);
  end
  check_abort_configure();

  forever begin
    check_abort_spec_t spec;
    string             label;
    int unsigned       cause = CHECK_ABORT_CAUSE_SW;
    int unsigned       error_bit = CHECK_ABORT_ERROR_SW;
    bit                in_check;

    // Next trial: the search for the TAP offset first, then the plan
    if (searching) begin
      spec = '{CHECK_ABORT_TAP, search_offset, 1'b0};
    end else begin
      if (plan.size() == 0) break;
      spec = plan.pop_front();
    end
    case (spec.kind)
      CHECK_ABORT_APB: label = $sformatf("CMD.ABORT over APB at A + %0d", spec.offset);
      CHECK_ABORT_TAP:
      label = $sformatf("CMD.ABORT through the TAP, start offset %0d", spec.offset);
      CHECK_ABORT_TRST: label = $sformatf("TRST after core edge A - 1 + %0d", spec.offset);
      CHECK_ABORT_TMS: label = "Test-Logic-Reset after A";
      default: label = "tester clock stopped before the start";
    endcase
    if (spec.kind == CHECK_ABORT_TRST || spec.kind == CHECK_ABORT_TMS) begin
      cause     = CAUSE_TAP_RESET;
      error_bit = ERROR_TAP_RESET;
    end else if (spec.kind == CHECK_ABORT_TESTER_CLOCK) begin
      cause     = CAUSE_TESTER_CLOCK;
      error_bit = ERROR_TESTER_CLOCK;
    end
    if (spec.after_reset) label = {"first start after a core reset, ", label};
    else label = {label, ", after an incomplete session"};
    label = $sformatf("trial %0d, %s", trials, label);

    // Trial
    if (spec.after_reset) check_abort_core_reset();
    else check_abort_incomplete(label);
    check_abort_trial(label, spec.kind, spec.offset, cause, error_bit, in_check);
    trials++;
    if (spec.kind == CHECK_ABORT_TESTER_CLOCK) begin
      u_clk.tester_run = 1'b1;
      repeat (200) @(posedge core_clk);
    end
    if (spec.kind == CHECK_ABORT_TAP && spec.after_reset)
      check(in_check, {label, ": the TAP access did not land at A + 1"});

    // Search step, and the plan once it ends
    if (!searching) continue;
    if (in_check) begin
      tap_offset = search_offset;
      tap_points++;
    end else begin
      search_offset++;
    end
    if (tap_points < CHECK_ABORT_TAP_POINTS && search_offset <= CHECK_ABORT_LAST_OFFSET) continue;
    searching = 1'b0;
    check(tap_points == CHECK_ABORT_TAP_POINTS, $sformatf(
          "CMD.ABORT through the TAP landed at A + 1 in %0d trials, %0d wanted",
          tap_points,
          CHECK_ABORT_TAP_POINTS
          ));
    for (int offset = 2; offset <= 4; offset++) begin
      plan.push_back('{CHECK_ABORT_APB, offset, 1'b0});
      plan.push_back('{CHECK_ABORT_APB, offset, 1'b0});
    end
    plan.push_back('{CHECK_ABORT_TRST, 0, 1'b0});
    plan.push_back('{CHECK_ABORT_TRST, 1, 1'b0});
    plan.push_back('{CHECK_ABORT_TMS, 0, 1'b0});
    plan.push_back('{CHECK_ABORT_TESTER_CLOCK, 0, 1'b0});
    if (tap_points != 0) plan.push_back('{CHECK_ABORT_TAP, tap_offset, 1'b1});
    plan.push_back('{CHECK_ABORT_APB, 2, 1'b1});
    plan.push_back('{CHECK_ABORT_APB, 3, 1'b1});
  end

  finish_test($sformatf(
              ", %0d trials, TAP abort at A + 1 with the start %0d core edges after the Update-DR edge",
              trials,
              tap_offset
              ));
endtask
