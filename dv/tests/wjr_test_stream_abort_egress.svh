// ============================================================================
// wjr_test_stream_abort_egress.svh : Abort while a response packet is offered
// ============================================================================

localparam int unsigned EGRESS_ABORT_RUNS = 15;
localparam int unsigned EGRESS_ABORT_PATTERNS = 6;
localparam int unsigned EGRESS_ABORT_LEN = 20;
localparam int unsigned EGRESS_ABORT_CHANNELS = 8;
localparam int unsigned EGRESS_ABORT_BEATS = 2 + (EGRESS_ABORT_LEN * EGRESS_ABORT_CHANNELS + 63) / 64;
localparam int unsigned EGRESS_ABORT_STOP_LIMIT = 6000;

// The specification does not bound the time from the last observation step
// of a response to its last word entering the egress FIFO. The lower bound
// of EGRESS_DISCARDED counts only responses whose window opened at least
// this many core cycles before the abort edge, which the packer must meet.
localparam int unsigned EGRESS_COMPLETE_MARGIN = 32;

// ============================================================================
// Egress monitor
// ============================================================================
// Per core edge, with the values of the cycle that the edge ends. A packet
// is offered from the first edge that samples its first beat with tvalid
// high. The abort edge is the access edge of the CMD.ABORT write, and the
// abort acts at the next edge, so a packet first offered there still counts
// as offered before the abort. Such packets are counted apart.
bit          egress_watch = 1'b0;
bit          egress_stop_sink = 1'b0;
int unsigned egress_taken = 0;
bit          egress_offered = 1'b0;
longint      egress_abort_edge = -1;
int unsigned egress_edges_after = 0;
int unsigned egress_offered_next = 0;
int          egress_abort_taken = -1;
bit          egress_abort_open = 1'b0;
bit          egress_open_done = 1'b0;
longint      egress_open_done_cycle = -1;
int unsigned egress_headers_before = 0;
int unsigned egress_late_packets = 0;
int unsigned egress_late_cycles = 0;
longint      egress_first_late = -1;

always @(posedge core_clk) begin
  if (egress_watch) begin
    bit abort_now;
    bit next;
    bit after;
    abort_now = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
        apb_paddr == REG_CMD && apb_pwdata[1];
    next = egress_abort_edge >= 0 && egress_edges_after == 0;
    after = egress_abort_edge >= 0 && egress_edges_after > 0;
    if (egress_abort_edge >= 0) egress_edges_after++;

    // Offered beats
    if (m_tvalid) begin
      if (!egress_offered) begin
        if (after) egress_late_packets++;
        else egress_headers_before++;
        if (next) egress_offered_next++;
      end
      egress_offered = 1'b1;
      if (after && egress_open_done) begin
        egress_late_cycles++;
        if (egress_first_late < 0) egress_first_late = core_cycle;
      end
    end

    // Taken beats
    if (m_tvalid && m_tready) begin
      egress_taken++;
      if (m_tlast) begin
        egress_offered = 1'b0;
        egress_taken   = 0;
        if ((next || after) && !egress_open_done) begin
          egress_open_done       = 1'b1;
          egress_open_done_cycle = core_cycle;
          if (egress_stop_sink) u_sink.hold_off = 1'b1;
        end
      end
    end

    // Nothing offered when the abort acts
    if (next && !egress_offered && !egress_open_done) begin
      egress_open_done       = 1'b1;
      egress_open_done_cycle = core_cycle;
      if (egress_stop_sink) u_sink.hold_off = 1'b1;
    end

    if (abort_now && egress_abort_edge < 0) begin
      egress_abort_edge  = $time;
      egress_abort_open  = egress_offered;
      egress_abort_taken = egress_offered ? int'(egress_taken) : -1;
    end
  end
end

// Last advances of every load of every partition, and advances that come
// later than the edge after the abort edge
longint      egress_last_advance[NUM_PARTITIONS] [$];
int unsigned egress_advances    [NUM_PARTITIONS];
int unsigned egress_late_advances = 0;

for (genvar egress_part = 0; egress_part < NUM_PARTITIONS; egress_part++) begin : g_egress_loads
  always @(posedge part_clk[egress_part][0]) begin
    if (egress_watch && test_mode[egress_part] && scan_en[egress_part]) begin
      if (egress_abort_edge >= 0 && $time > egress_abort_edge + u_clk.core_high + u_clk.core_low)
        egress_late_advances++;
      egress_advances[egress_part]++;
      if (egress_advances[egress_part] == EGRESS_ABORT_LEN)
        egress_last_advance[egress_part].push_back($time);
    end
  end

  always @(negedge scan_en[egress_part]) egress_advances[egress_part] = 0;
end

function automatic void egress_watch_start(bit stop_sink);
  egress_watch           = 1'b1;
  egress_stop_sink       = stop_sink;
  egress_taken           = 0;
  egress_offered         = 1'b0;
  egress_abort_edge      = -1;
  egress_edges_after     = 0;
  egress_offered_next    = 0;
  egress_abort_taken     = -1;
  egress_abort_open      = 1'b0;
  egress_open_done       = 1'b0;
  egress_open_done_cycle = -1;
  egress_headers_before  = 0;
  egress_late_packets    = 0;
  egress_late_cycles     = 0;
  egress_first_late      = -1;
  egress_late_advances   = 0;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    egress_last_advance[p].delete();
    egress_advances[p] = 0;
  end
endfunction

// Responses of partition p whose last observation step can have happened
// by the abort (upper) and whose window opened EGRESS_COMPLETE_MARGIN core
// cycles before it (lower). The last advance of load k+1 unloads response
// k, and that of load 0 unloads nothing. A last shift pulse can still rise
// at the edge after the abort edge. A window opens one shift cycle after
// the last advance of its load.
function automatic void egress_complete_bounds(int unsigned p, output int unsigned lower,
                                               output int unsigned upper);
  longint      core_period = u_clk.core_high + u_clk.core_low;
  longint      early = egress_abort_edge - EGRESS_COMPLETE_MARGIN * core_period;
  int unsigned ended = 0;
  int unsigned settled = 0;
  foreach (egress_last_advance[p][n]) begin
    if (egress_last_advance[p][n] <= egress_abort_edge + core_period) ended++;
    if (egress_last_advance[p][n] + 2 * core_period <= early) settled++;
  end
  upper = (ended == 0) ? 0 : ended - 1;
  lower = (settled == 0) ? 0 : settled - 1;
endfunction

// ============================================================================
// One run
// ============================================================================
// Three to five partitions of EGRESS_ABORT_LEN cells. CMD.ABORT is written
// once `before` response packets have left and beat `beat` of the next one
// is offered. With stop_sink set the sink takes no beat after the tlast of
// the packet that was offered at the abort.
task automatic egress_abort_run(wjr_tb_random generator, int unsigned beat, bit stop_sink,
                                string what, inout int unsigned open_runs,
                                inout int unsigned later_complete_runs,
                                inout int unsigned exact_runs);
  wjr_tb_stream_set set;
  logic      [ 7:0] active = '0;
  logic      [31:0] status;
  logic      [31:0] prior;
  logic      [31:0] later;
  int unsigned      left_first;
  int unsigned      count = generator.range(3, 5);
  int unsigned      order     [4] = '{0, 1, 2, 3};
  int unsigned      delivered;
  int unsigned      lower = 0;
  int unsigned      upper = 0;
  int unsigned      discarded;
  longint           start;
  string            ended = "";
  string            offered;

  // Set
  if (count > NUM_PARTITIONS) count = NUM_PARTITIONS;
  while ($countones(active) < count) active[generator.range(0, NUM_PARTITIONS - 1)] = 1'b1;
  set = new(NUM_PARTITIONS, EGRESS_ABORT_PATTERNS, EGRESS_ABORT_CHANNELS, 8, active);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!active[p]) continue;
    set.chain_len[p] = EGRESS_ABORT_LEN;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      set.config_state[p].set_length(c, ((c * 13 + p) % 5 == 0) ?
                                     generator.range(EGRESS_ABORT_LEN / 2, EGRESS_ABORT_LEN - 1) :
                                     EGRESS_ABORT_LEN);
    end
  end
  for (int i = 3; i > 0; i--) begin
    int unsigned j = generator.range(0, i);
    int unsigned swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  for (int s = 0; s < 4; s++) set.capture_program[s] = '{1'b1, order[s], 2};
  set.draw(generator, 8, 32'h0);
  set.predict();
  check(set.unknown_bits == 0, $sformatf("%s: model sees %0d unknown bits", what,
                                         set.unknown_bits));
  stream_prepare(set, generator);
  stream_program(set, 0);
  read_reg(REG_EGRESS_DISCARDED, prior);
  left_first = generator.range(1, 2 * $countones(active));

  // Abort on the chosen beat
  egress_watch_start(stop_sink);
  stream_start();
  stream_send_all(set);
  start = core_cycle;
  while (!(u_sink.packets.size() >= left_first && m_tvalid && egress_offered && egress_taken == beat)
         && core_cycle - start < 40000) begin
    @(posedge core_clk);
  end
  check(u_sink.packets.size() >= left_first, $sformatf(
        "%s: only %0d response packets left before the abort point", what, u_sink.packets.size()));
  stream_abort();

  // With the sink stopped after the offered packet, the clear must still end
  if (stop_sink) begin
    start = core_cycle;
    forever begin
      read_reg(REG_STATUS, status);
      if (!status[0] || core_cycle - start > EGRESS_ABORT_STOP_LIMIT) break;
      repeat (16) @(posedge core_clk);
    end
    check(!status[0], $sformatf(
          "%s: STATUS 0x%08h %0d core cycles after the abort with the sink stopped after the offered packet (tlast taken at cycle %0d, %0d late cycles with tvalid)",
          what, status, core_cycle - start, egress_open_done_cycle, egress_late_cycles));
    u_sink.hold_off = 1'b0;
  end
  stream_check_aborted(set, 1, delivered);
  read_reg(REG_EGRESS_DISCARDED, later);
  discarded = later - prior;
  repeat (200) @(posedge core_clk);
  egress_watch = 1'b0;

  // Offered packet through tlast, nothing after it
  check(egress_abort_edge >= 0, $sformatf("%s: the abort write was not seen", what));
  check(egress_open_done, $sformatf(
        "%s: the packet offered at the abort (%0d beats taken) never ended", what,
        egress_abort_taken));
  check(egress_late_packets == 0 && egress_late_cycles == 0, $sformatf(
        "%s: %0d egress packets started after the abort, tvalid high in %0d cycles after the tlast of the offered packet (first at cycle %0d, tlast at cycle %0d)",
        what, egress_late_packets, egress_late_cycles, egress_first_late, egress_open_done_cycle));
  if (egress_offered_next != 0) begin
    $display("INFO %s: %s: a packet was first offered at the edge after the abort edge", test_name,
             what);
  end
  check(delivered == egress_headers_before + egress_late_packets, $sformatf(
        "%s: %0d packets received, %0d offered before the abort and %0d after", what, delivered,
        egress_headers_before, egress_late_packets));

  // Complete packets whose header never left
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned low;
    int unsigned high;
    if (!active[p]) continue;
    egress_complete_bounds(p, low, high);
    lower += low;
    upper += high;
    ended = {ended, $sformatf(" %0d:%0d", p, high)};
  end
  check(egress_late_advances == 0, $sformatf(
        "%s: %0d advances later than the core edge after the abort edge", what,
        egress_late_advances));
  check(egress_headers_before <= upper, $sformatf(
        "%s: %0d packets offered before the abort, but only %0d responses were unloaded", what,
        egress_headers_before, upper));
  check(discarded + egress_headers_before >= lower && discarded + egress_headers_before <= upper,
        $sformatf(
        "%s: EGRESS_DISCARDED grew by %0d with %0d packets offered before the abort, expected %0d to %0d complete packets in all",
        what, discarded, egress_headers_before, lower, upper));
  if (egress_abort_open) open_runs++;
  if (lower > egress_headers_before) later_complete_runs++;
  if (lower == upper) exact_runs++;
  offered = egress_abort_open ? "offered" : "none offered";
  $display(
      "INFO %s: %s: partitions 0x%02h, abort after %0d packets at beat %0d of %0d (%s), %0d offered before it, %0d to %0d complete (responses unloaded per partition%s), EGRESS_DISCARDED +%0d",
      test_name, what, active, left_first, egress_abort_taken, EGRESS_ABORT_BEATS, offered,
      egress_headers_before, lower, upper, ended, discarded);

  read_reg(REG_ERROR, status);
  write_reg(REG_ERROR, status);
endtask

// ============================================================================
// Test
// ============================================================================
// Sessions with the sink ready in about 10% of cycles, so that responses
// queue in the egress FIFOs, aborted on beats 0 to 4 of an offered packet.
// Every third run stops the sink after the offered packet's tlast.
task automatic test_stream_abort_egress();
  wjr_tb_random generator = new(seed_of(32'hE6A8_0001));
  logic  [31:0] data;
  int unsigned  open_runs = 0;
  int unsigned  later_complete_runs = 0;
  int unsigned  exact_runs = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 400000;
  stream_clocks(2);
  u_src.seed(seed_of(32'hE6A8_0101));
  u_sink.seed(seed_of(32'hE6A8_0102));
  u_src.valid_percent  = 80;
  u_sink.ready_percent = 10;
  apply_reset(20);
  read_reg(REG_ID, data);

  for (int run = 0; run < EGRESS_ABORT_RUNS; run++) begin
    egress_abort_run(generator, run % EGRESS_ABORT_BEATS, run % 3 == 2, $sformatf("run %0d", run), open_runs,
                     later_complete_runs, exact_runs);
  end
  check(open_runs != 0, "no abort came while a packet was offered");
  check(later_complete_runs != 0, $sformatf(
        "no abort came with a later packet complete in its egress FIFO (%0d runs)",
        EGRESS_ABORT_RUNS));

  u_sink.ready_percent = 80;
  stream_follow_up(generator, 8'h1F, "after the aborts");
  finish_test($sformatf(
              ", %0d runs: %0d aborts with a packet offered, %0d with a later packet complete, %0d with an exact discard count",
              EGRESS_ABORT_RUNS, open_runs, later_complete_runs, exact_runs));
endtask
