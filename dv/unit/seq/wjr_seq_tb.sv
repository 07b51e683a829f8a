// ============================================================================
// wjr_seq_tb.sv : Pattern sequencer unit testbench
// ============================================================================

module wjr_seq_tb;

  timeunit 1ps; timeprecision 1ps;

  import wjr_lbist_regs_pkg::mask_entry_t;
  import wjr_lbist_pkg::*;
  import wjr_seq_pkg::*;

  localparam int NP = NUM_PARTITIONS;
  localparam int CORE_HALF_PS = 1042;
  localparam int SHIFT_HALF_PS = 2083;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int GLOBAL_CYCLES = 2000000;
  localparam int MASK_ENTRIES = 4;
  localparam int BUDGET_WINDOW = 16;
  localparam int BUDGET_CAPTURE = 11;
  localparam int COMPARE_WAIT = 4;
  localparam int MAX_ERRORS = 20;
  localparam int NUM_ENTRIES = NUM_MASK_ENTRIES;
  localparam int MAX_PACKETS = 32;
  localparam int MAX_LAYOUT = 2 * MAX_CHAIN_LEN;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic core_clk = 1'b0;
  logic shift_clk = 1'b0;
  bit   shift_enable = 1'b1;
  logic core_rst_n = 1'b0;
  logic shift_rst_n = 1'b0;

  always #(CORE_HALF_PS) core_clk = ~core_clk;

  // A stopped shift clock always rests low
  always #(SHIFT_HALF_PS) begin
    if (shift_enable || shift_clk) begin
      shift_clk = ~shift_clk;
    end
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  mode_e                                                     mode;
  logic        [                NP-1:0]                      part_en;
  logic        [                NP-1:0][CHAIN_LEN_WIDTH-1:0] chain_len;
  logic        [      WARMUP_WIDTH-1:0]                      warmup;
  logic        [      SETTLE_WIDTH-1:0]                      settle_fall;
  logic        [      SETTLE_WIDTH-1:0]                      settle_rise;
  logic        [      WINDOW_WIDTH-1:0]                      window_min;
  logic        [     PATTERN_WIDTH-1:0]                      pattern_count;
  logic        [     PATTERN_WIDTH-1:0]                      reload_interval;
  logic        [     PATTERN_WIDTH-1:0]                      snapshot_interval;
  mask_entry_t [       NUM_ENTRIES-1:0]                      mask_table;
  logic                                                      restart;
  logic        [     PATTERN_WIDTH-1:0]                      restart_pattern;
  logic        [    SEED_PTR_WIDTH-1:0]                      restart_seed_ptr;
  logic        [     PATTERN_WIDTH-1:0]                      restart_reload_left;
  logic        [  MASK_INDEX_WIDTH-1:0]                      restart_mask_ptr;

  logic                                                      run;
  logic                                                      run_done;
  logic                                                      clear;
  logic                                                      clear_ack;
  logic                                                      capture_miss;
  logic        [     PATTERN_WIDTH-1:0]                      pattern_index_core;
  logic        [2*WINDOW_LEN_WIDTH-1:0]                      capture_stats;

  logic        [                NP-1:0]                      stim_pop;
  logic        [                NP-1:0]                      resp_push;
  logic        [                NP-1:0]                      mask_pop;
  logic                                                      stream_clear;
  logic        [                NP-1:0]                      stim_ok;
  logic                                                      compare;
  logic        [                NP-1:0]                      exp_pop;
  logic        [                NP-1:0]                      pair_ok;
  logic        [                NP-1:0][   MAX_CHANNELS-1:0] exp_data;
  logic        [                NP-1:0]                      cmp_en;
  logic        [                NP-1:0][  COMPACT_WIDTH-1:0] cmp_expected;
  logic        [                NP-1:0]                      next_ok;
  logic        [                NP-1:0]                      last;
  logic        [                NP-1:0]                      resp_ok;
  logic        [                NP-1:0][     MAX_GROUPS-1:0] queue_mask;
  logic                                                      stream_clear_done;
  logic                                                      start_wait;
  logic                                                      tester_go;

  logic                                                      ring_clear;
  logic                                                      seed_load;
  logic                                                      state_load;
  logic        [    SEED_PTR_WIDTH-1:0]                      seed_ptr;
  logic        [                NP-1:0]                      ring_advance;
  logic                                                      inject;
  logic                                                      obs_capture;
  logic        [                NP-1:0]                      misr_absorb;
  logic                                                      misr_clear;
  logic                                                      mask_all;
  logic        [                NP-1:0][     MAX_GROUPS-1:0] pattern_mask;
  logic                                                      compare_strobe;
  logic                                                      snap_start;
  logic                                                      snap_misr;
  logic                                                      advance;
  logic                                                      delivered;
  logic                                                      scan_en;
  logic                                                      capture_start;
  logic                                                      capture_done;

  logic        [     PATTERN_WIDTH-1:0]                      pattern_index;
  logic        [     PATTERN_WIDTH-1:0]                      unload_index;
  logic        [    OBS_STEP_WIDTH-1:0]                      obs_step;
  logic                                                      load_start;
  logic        [     PATTERN_WIDTH-1:0]                      reload_left;
  logic        [  MASK_INDEX_WIDTH-1:0]                      mask_ptr;
  logic        [  WINDOW_LEN_WIDTH-1:0]                      window_len;
  logic        [        STAT_WIDTH-1:0]                      advance_count;
  logic        [        STAT_WIDTH-1:0]                      session_cycles;

  wjr_seq #(
    .COMPARE_WAIT(COMPARE_WAIT)
  ) u_dut (
    .i_clk                (shift_clk),
    .i_rst_n              (shift_rst_n),
    .i_core_clk           (core_clk),
    .i_core_rst_n         (core_rst_n),
    .i_run                (run),
    .o_run_done           (run_done),
    .i_clear              (clear),
    .o_clear_ack          (clear_ack),
    .o_capture_miss       (capture_miss),
    .o_pattern_index_core (pattern_index_core),
    .o_capture_stats      (capture_stats),
    .i_mode               (mode),
    .i_compare            (compare),
    .i_part_en            (part_en),
    .i_chain_len          (chain_len),
    .i_warmup             (warmup),
    .i_settle_fall        (settle_fall),
    .i_settle_rise        (settle_rise),
    .i_window_min         (window_min),
    .i_pattern_count      (pattern_count),
    .i_reload_interval    (reload_interval),
    .i_snapshot_interval  (snapshot_interval),
    .i_mask_table         (mask_table),
    .i_restart            (restart),
    .i_restart_pattern    (restart_pattern),
    .i_restart_seed_ptr   (restart_seed_ptr),
    .i_restart_reload_left(restart_reload_left),
    .i_restart_mask_ptr   (restart_mask_ptr),
    .o_stim_pop           (stim_pop),
    .o_resp_push          (resp_push),
    .o_mask_pop           (mask_pop),
    .o_stream_clear       (stream_clear),
    .o_start_wait         (start_wait),
    .i_tester_go          (tester_go),
    .i_stim_ok            (stim_ok),
    .o_exp_pop            (exp_pop),
    .i_pair_ok            (pair_ok),
    .i_exp_data           (exp_data),
    .i_next_ok            (next_ok),
    .i_last               (last),
    .i_resp_ok            (resp_ok),
    .i_mask               (queue_mask),
    .i_stream_clear_done  (stream_clear_done),
    .o_ring_clear         (ring_clear),
    .o_seed_load          (seed_load),
    .o_state_load         (state_load),
    .o_seed_ptr           (seed_ptr),
    .o_ring_advance       (ring_advance),
    .o_inject             (inject),
    .o_obs_capture        (obs_capture),
    .o_misr_absorb        (misr_absorb),
    .o_misr_clear         (misr_clear),
    .o_mask_all           (mask_all),
    .o_pattern_mask       (pattern_mask),
    .o_compare_strobe     (compare_strobe),
    .o_cmp_en             (cmp_en),
    .o_cmp_expected       (cmp_expected),
    .o_snap_start         (snap_start),
    .o_snap_misr          (snap_misr),
    .o_advance            (advance),
    .i_delivered          (delivered),
    .o_scan_en            (scan_en),
    .o_capture_start      (capture_start),
    .i_capture_done       (capture_done),
    .o_pattern_index      (pattern_index),
    .o_unload_index       (unload_index),
    .o_obs_step           (obs_step),
    .o_load_start         (load_start),
    .o_reload_left        (reload_left),
    .o_mask_ptr           (mask_ptr),
    .o_window_len         (window_len),
    .o_advance_count      (advance_count),
    .o_session_cycles     (session_cycles)
  );

  // ==========================================================================
  // Random numbers (fixed seed, xorshift)
  // ==========================================================================
  int unsigned rng_state = 32'h5EC0_0001;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  // ==========================================================================
  // Scoreboard counters
  // ==========================================================================
  string scenario_name = "reset";
  int    errors = 0;
  int    checks = 0;
  int    scenarios = 0;
  int    sessions = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR %0t [%s]: %s", $time, scenario_name, what);
      if (errors >= MAX_ERRORS) begin
        $fatal(1, "FAIL wjr_seq_tb: %0d errors in %s", errors, scenario_name);
      end
    end
  endfunction

  // ==========================================================================
  // Scenario knobs
  // ==========================================================================
  int num_patterns;
  int load_len;
  int capture_min;
  int capture_max;
  int source_percent;
  int sink_percent;
  int stim_block_percent;
  int resp_block_percent;
  int next_block_percent;
  int pair_block_percent;
  int fifo_cycles;
  int egress_room;
  bit expect_miss;
  int start_pattern;

  function automatic bit is_compress();
    return (mode == MODE_STREAM) || (mode == MODE_TESTER);
  endfunction

  function automatic bit uses_table();
    return mode != MODE_STREAM;
  endfunction

  function automatic int packet_len(int p);
    return int'(warmup) + int'(chain_len[p]);
  endfunction

  // OR of the mask-table entries of pattern k and partition p
  function automatic logic [MAX_GROUPS-1:0] table_mask(int k, int p);
    logic [MAX_GROUPS-1:0] groups = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (!mask_table[e].valid) break;
      if ((int'(mask_table[e].pattern) == k) && (int'(mask_table[e].part) == p)) begin
        groups |= mask_table[e].mask;
      end
    end
    return groups;
  endfunction

  // Global part of a snapshot as seen at its start event
  typedef struct {
    int pattern;
    int seed_ptr;
    int reload_left;
    int mask_ptr;
  } snap_rec_t;

  snap_rec_t snaps         [$];
  snap_rec_t original_snaps[$];

  // Snapshot patterns are nonzero multiples of S that are loaded, and a
  // restart takes again the snapshot it started from
  function automatic bit snapshot_due(int k);
    if (snapshot_interval == 0 || k == 0 || k >= num_patterns) return 1'b0;
    return (k % int'(snapshot_interval)) == 0;
  endfunction

  // Patterns left to the next reload at the start of load k
  function automatic int reload_left_at(int k);
    int interval = int'(reload_interval);
    if (interval == 0) return 0;
    return ((k % interval) == 0) ? interval : interval - (k % interval);
  endfunction

  // First mask-table entry that load k has not passed, or the table size
  // once the table is used up
  function automatic int mask_ptr_at(int k);
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (!mask_table[e].valid) return NUM_ENTRIES;
      if (int'(mask_table[e].pattern) >= k) return e;
    end
    return NUM_ENTRIES;
  endfunction

  // Stream packet mask of pattern k, partition p
  function automatic logic [MAX_GROUPS-1:0] packet_mask(int k, int p);
    return {8'(k * 37 + p * 11 + 5), 8'(p), 8'(k), 8'hA5 ^ 8'(k + p)};
  endfunction

  // Group mask applied while response k of partition p unloads
  function automatic logic [MAX_GROUPS-1:0] response_mask(int k, int p);
    return uses_table() ? table_mask(k, p) : packet_mask(k, p);
  endfunction

  // ==========================================================================
  // Stream side model
  // ==========================================================================
  int unsigned produced          [NP];
  int unsigned consumed          [NP];
  int unsigned headers           [NP];
  int unsigned mask_pops         [NP];
  int unsigned egress_fill       [NP];
  bit          stim_block        [NP];
  bit          resp_block        [NP];
  bit          next_block        [NP];
  bit          pair_block        [NP];
  int          clear_delay;
  bit          model_active;
  bit          model_hold = 1'b1;

  // Bit stream of a partition in channel cycles: packet k ends at
  // packet_end[p][k], and a compare session adds the unload packet (k = N).
  // In a pattern packet with expected bits, cycle o after the warm-up is an
  // expected cycle (layout_expected) of step layout_index, or stimulus.
  int unsigned packet_end        [NP] [MAX_PACKETS+1];
  bit          layout_expected   [NP] [   MAX_LAYOUT];
  int          layout_index      [NP] [   MAX_LAYOUT];
  int          num_packets;

  function automatic int packet_of(int p, int unsigned position);
    for (int k = 0; k < num_packets; k++) begin
      if (position < packet_end[p][k]) return k;
    end
    return num_packets;
  endfunction

  function automatic int unsigned packet_start(int p, int k);
    return (k == 0) ? 0 : packet_end[p][k-1];
  endfunction

  function automatic bit is_expected_cycle(int p, int unsigned position);
    int k = packet_of(p, position);
    int offset;
    if (!compare || k >= num_packets) return 1'b0;
    if (k == num_patterns) return 1'b1;
    offset = int'(position - packet_start(p, k)) - int'(warmup);
    return (k >= 1) && (offset >= 0) && layout_expected[p][offset];
  endfunction

  // Response pattern and observation step of an expected cycle
  function automatic int expected_step(int p, int unsigned position);
    int k = packet_of(p, position);
    int offset = int'(position - packet_start(p, k));
    return (k == num_patterns) ? offset : layout_index[p][offset-int'(warmup)];
  endfunction

  function automatic logic [MAX_CHANNELS-1:0] expected_value(int p, int response, int step);
    return MAX_CHANNELS'(response * 29 + step * 7 + p * 53) ^ MAX_CHANNELS'(8'h5C);
  endfunction

  function automatic logic [MAX_CHANNELS-1:0] stream_value(int p, int unsigned position);
    int k = packet_of(p, position);
    if (is_expected_cycle(p, position)) begin
      return expected_value(p, k - 1, expected_step(p, position));
    end
    return MAX_CHANNELS'(position * 13 + unsigned'(p)) | MAX_CHANNELS'(1);
  endfunction

  // Last advance of a load: its stimulus, and its expected bits when the
  // partition unloads on it
  function automatic int last_advance_cycles(int p, int k);
    return (compare && k >= 1 && int'(chain_len[p]) == load_len) ? 2 : 1;
  endfunction

  // Stream layout of the session, from the specification's bit order
  function automatic void build_layout();
    num_packets = num_patterns + (compare ? 1 : 0);
    for (int p = 0; p < NP; p++) begin
      int unsigned position = 0;
      int          offset = 0;
      int          len = int'(chain_len[p]);
      for (int i = 0; i < load_len; i++) begin
        if (i < len) begin
          layout_expected[p][offset] = 1'b1;
          layout_index[p][offset]    = i;
          offset++;
        end
        if (i >= load_len - len) begin
          layout_expected[p][offset] = 1'b0;
          layout_index[p][offset]    = i - (load_len - len);
          offset++;
        end
      end
      for (int k = 0; k < num_packets; k++) begin
        if (k == num_patterns) position += unsigned'(len);
        else position += unsigned'(packet_len(p) + ((compare && k >= 1) ? len : 0));
        packet_end[p][k] = position;
      end
    end
  endfunction

  // Expected cycles popped and not yet compared
  typedef struct {
    int response;
    int step;
  } expected_rec_t;

  expected_rec_t expected_q[NP][$];

  // Combinational stream-port answers, from registered state and the pops
  // and pushes of this cycle
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      int unsigned next_index;
      int unsigned packet;
      int unsigned packet_end_now;
      next_index = consumed[p] + 32'(stim_pop[p]) + 32'(exp_pop[p]);
      packet = (mode == MODE_STREAM) ? unsigned'(packet_of(p, next_index)) : 0;
      packet_end_now = (mode == MODE_STREAM && int'(packet) < num_packets) ? packet_end[p][packet] :
          0;
      stim_ok[p] = model_active && (produced[p] > next_index) && !stim_block[p];
      pair_ok[p] = stim_ok[p] && (produced[p] > next_index + 1) && !pair_block[p];
      exp_data[p] = stream_value(p, consumed[p]);
      next_ok[p] = model_active && (mode == MODE_STREAM) && !next_block[p]
                && (int'(packet) < num_patterns - 1)
                && (next_index + unsigned'(last_advance_cycles(p, int'(packet))) == packet_end_now)
          && (headers[p] > packet + 1) && (produced[p] >= packet_end_now + 32'(warmup));
      last[p] = model_active && (mode == MODE_STREAM) && (int'(packet) >= num_patterns - 1);
      resp_ok[p] = model_active && !resp_block[p]
                && (int'(egress_fill[p]) + int'(resp_push[p]) < egress_room);
      queue_mask[p] = (mask_pops[p] < headers[p] && int'(mask_pops[p]) < num_patterns) ?
          packet_mask(int'(mask_pops[p]), p) : 32'hDEAD_BEEF;
    end
  end

  task automatic model_reset();
    for (int p = 0; p < NP; p++) begin
      produced[p]    <= 0;
      consumed[p]    <= 0;
      headers[p]     <= 0;
      mask_pops[p]   <= 0;
      egress_fill[p] <= 0;
      stim_block[p]  <= 1'b0;
      resp_block[p]  <= 1'b0;
      next_block[p]  <= 1'b0;
      pair_block[p]  <= 1'b0;
    end
  endtask

  // Source, sink and blocking decisions for the next cycle. A header is
  // taken once the previous packet is in, and an unload packet needs no
  // mask entry.
  task automatic model_step();
    for (int p = 0; p < NP; p++) begin
      int unsigned total;
      int unsigned fill;
      int unsigned new_consumed;
      int unsigned new_produced;
      int unsigned new_headers;
      int unsigned new_pops;
      int unsigned new_egress;
      int unsigned headed_end;
      new_consumed = consumed[p] + 32'(stim_pop[p]) + 32'(exp_pop[p]);
      new_pops     = mask_pops[p] + 32'(mask_pop[p]);
      new_produced = produced[p];
      new_headers  = headers[p];
      new_egress   = egress_fill[p] + 32'(resp_push[p]);
      if (mode == MODE_TESTER) begin
        new_produced = 32'h7FFF_FFFF;
      end else if (mode == MODE_STREAM && part_en[p] && chance(source_percent)) begin
        total      = packet_end[p][num_packets-1];
        fill       = new_produced - new_consumed;
        headed_end = (new_headers == 0) ? 0 : packet_end[p][new_headers-1];
        if ((new_produced == headed_end) && (int'(new_headers) < num_packets) &&
            ((int'(new_headers) >= num_patterns) || (new_headers - new_pops < MASK_ENTRIES))) begin
          new_headers = new_headers + 1;
        end else if ((new_produced < headed_end) && (int'(fill) < fifo_cycles)) begin
          new_produced = new_produced + unsigned'(rnd_range(1, 16));
          if (new_produced > headed_end) begin
            new_produced = headed_end;
          end
          if (int'(new_produced - new_consumed) > fifo_cycles) begin
            new_produced = new_consumed + unsigned'(fifo_cycles);
          end
        end
        if (new_produced > total) begin
          new_produced = total;
        end
      end
      if (new_egress > 0 && chance(sink_percent)) begin
        new_egress = new_egress - 1;
      end
      consumed[p]    <= new_consumed;
      produced[p]    <= new_produced;
      headers[p]     <= new_headers;
      mask_pops[p]   <= new_pops;
      egress_fill[p] <= new_egress;
      stim_block[p]  <= chance(stim_block_percent);
      resp_block[p]  <= chance(resp_block_percent);
      next_block[p]  <= chance(next_block_percent);
      if (compare) begin
        pair_block[p] <= chance(pair_block_percent);
      end
    end
  endtask

  // Clear handshake of the stream side
  always @(posedge shift_clk) begin
    if (!shift_rst_n || !stream_clear) begin
      clear_delay       <= 0;
      stream_clear_done <= 1'b0;
    end else begin
      clear_delay       <= clear_delay + 1;
      stream_clear_done <= (clear_delay >= 2);
    end
  end

  // Pin router start: go a random time after the wait shows, held to the clear
  int go_delay;
  int go_cycle = -1;

  always @(posedge shift_clk) begin
    if (!shift_rst_n || stream_clear) begin
      tester_go <= 1'b0;
      go_delay  <= 0;
    end else if (start_wait && !tester_go) begin
      if (go_delay == 0) go_delay <= rnd_range(1, 6);
      else if (go_delay == 1) tester_go <= 1'b1;
      else go_delay <= go_delay - 1;
    end
  end

  // ==========================================================================
  // Shift gate model
  // ==========================================================================
  // The clock controller reports at each rising edge whether the edge before
  // carried an advance through open shift gates. The gates close when the
  // testbench ends the session ahead of the run, as an abort does.
  bit gates_open = 1'b1;

  always @(posedge shift_clk) begin
    if (!shift_rst_n) begin
      delivered <= 1'b0;
    end else begin
      delivered <= advance && gates_open;
    end
  end

  // Observation steps owed for the received advances. Advance n of a session
  // is advance n mod L of load n / L, and load 0 is never observed.
  bit count_obs = 1'b0;
  int obs_advances;
  int obs_received;
  int obs_owed         [NP];
  int obs_absorbed     [NP];
  int obs_pushed       [NP];
  int obs_compared     [NP];

  task automatic obs_count_start();
    obs_advances = 0;
    obs_received = 0;
    for (int p = 0; p < NP; p++) begin
      obs_owed[p]     = 0;
      obs_absorbed[p] = 0;
      obs_pushed[p]   = 0;
      obs_compared[p] = 0;
    end
    count_obs = 1'b1;
  endtask

  always @(posedge shift_clk) begin
    if (count_obs && shift_rst_n) begin
      if (advance) begin
        if (gates_open) begin
          obs_received++;
          for (int p = 0; p < NP; p++) begin
            if (part_en[p] && obs_advances >= load_len &&
                (obs_advances % load_len) < int'(chain_len[p])) begin
              obs_owed[p]++;
            end
          end
        end
        obs_advances++;
      end
      for (int p = 0; p < NP; p++) begin
        obs_absorbed[p] += int'(misr_absorb[p]);
        obs_pushed[p] += int'(resp_push[p]);
        obs_compared[p] += int'(cmp_en[p]);
      end
    end
  end

  // Every observation step belongs to a received advance, and every received
  // advance gets its observation step before the clear
  task automatic obs_count_check(string where);
    count_obs = 1'b0;
    for (int p = 0; p < NP; p++) begin
      if (!part_en[p]) continue;
      check(obs_absorbed[p] == obs_owed[p], $sformatf(
            "%s: p%0d absorbed %0d observation steps, %0d owed for %0d received of %0d advances",
            where,
            p,
            obs_absorbed[p],
            obs_owed[p],
            obs_received,
            obs_advances
            ));
      if (mode == MODE_STREAM && !compare) begin
        check(obs_pushed[p] == obs_owed[p], $sformatf(
              "%s: p%0d pushed %0d response steps, %0d owed", where, p, obs_pushed[p], obs_owed[p]
              ));
      end
      if (compare) begin
        check(obs_compared[p] == obs_owed[p], $sformatf(
              "%s: p%0d compared %0d steps, %0d owed", where, p, obs_compared[p], obs_owed[p]));
      end
    end
  endtask

  // ==========================================================================
  // Capture model
  // ==========================================================================
  int capture_due = -1;
  int capture_done_cycle = -1;
  bit fixed_capture;

  // ==========================================================================
  // Timeline checker
  // ==========================================================================
  typedef enum int {
    T_IDLE,
    T_PREP,
    T_LOAD,
    T_TAIL,
    T_WINDOW,
    T_END,
    T_DONE,
    T_HALTED,
    T_OFF
  } tb_phase_e;

  tb_phase_e          tb_phase = T_OFF;
  int                 cycle = 0;
  int                 session_start = 0;
  int                 window_start = 0;
  int                 end_start = 0;
  int                 advance_index = 0;
  int                 load_pattern = 0;
  bit                 final_pass = 0;
  bit                 observed = 0;
  bit                 window_last = 0;
  int                 warm_count = 0;
  int                 table_ptr = 0;
  int                 table_steps = 0;
  int                 expected_seed_ptr = 0;
  int                 expected_window = -1;
  int                 loads = 0;
  int                 windows = 0;
  bit                 start_toggled = 0;
  bit                 measuring = 0;
  logic               capture_prev = 1'b0;
  logic      [NP-1:0] stim_ok_prev;
  logic      [NP-1:0] resp_ok_prev;
  logic      [NP-1:0] next_ok_prev;
  logic      [NP-1:0] pair_ok_prev;
  int                 pops_total               [NP];
  int                 exp_pops_total           [NP];
  int                 compares_total           [NP];
  int                 held_expected;
  int                 compares_all = 0;
  int                 held_expected_last;
  int                 absorb_total             [NP];
  int                 maskpop_total            [NP];
  int                 advances_total;
  int                 window_sum;
  int                 window_worst;
  int                 window_count;
  int                 held_last_shifts;
  int                 held_tail_steps;
  int                 stall_cycles;
  int                 budget_window = -1;
  bit                 expect_snap_start;
  bit                 expect_snap_misr;
  bit                 quiet_after_abort = 1'b0;
  int                 load_starts              [ $];

  function automatic bit pattern_is_last(int k);
    return k == num_patterns - 1;
  endfunction

  // Can advance i of the current load go, judged on the previous cycle's inputs
  function automatic bit advance_ready(int i, bit is_final, bit is_observed, int k);
    bit ready = 1'b1;
    bit next_all = 1'b1;
    for (int p = 0; p < NP; p++) begin
      bit stim_need;
      bit exp_need;
      if (!part_en[p]) continue;
      stim_need = is_compress() && !is_final && i < load_len && (i >= load_len - int'(chain_len[p]));
      exp_need = compare && is_observed && i < int'(chain_len[p]);
      if (stim_need && exp_need) begin
        ready &= pair_ok_prev[p];
      end else if (stim_need || exp_need) begin
        ready &= stim_ok_prev[p];
      end
      if (is_compress() && !compare && is_observed && i >= 1 && (i - 1) < int'(chain_len[p])) begin
        ready &= resp_ok_prev[p];
      end
      next_all &= next_ok_prev[p];
    end
    if (mode == MODE_STREAM && !is_final && i == load_len - 1 && !pattern_is_last(k)) begin
      ready &= next_all;
    end
    return ready;
  endfunction

  function automatic bit all_stim_prev();
    bit ready = 1'b1;
    for (int p = 0; p < NP; p++) begin
      if (part_en[p]) ready &= stim_ok_prev[p];
    end
    return ready;
  endfunction

  // A stall of advance i that waits on the expected bits of an unload cycle
  function automatic bit expected_stall(int i);
    for (int p = 0; p < NP; p++) begin
      if (part_en[p] && observed && i < int'(chain_len[p])) begin
        if ((i >= load_len - int'(chain_len[p])) && !final_pass) begin
          if (!pair_ok_prev[p]) return 1'b1;
        end else if (!stim_ok_prev[p]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Mask-table entries a window walks, including skipped ones
  function automatic int table_walk(int k, ref int pointer);
    int count = 0;
    while (pointer < NUM_ENTRIES && mask_table[pointer].valid
           && int'(mask_table[pointer].pattern) <= k) begin
      count++;
      pointer++;
    end
    return count;
  endfunction

  function automatic string step_name(string what, int p, int i);
    return $sformatf("%s p%0d load %0d step %0d", what, p, load_pattern, i);
  endfunction

  // Checks of one advance of a load or of the final pass
  task automatic check_advance(int t);
    int i = advance_index;
    if (i == 0 && measuring) begin
      int length = t - window_start;
      measuring       = 1'b0;
      expected_window = length;
      window_sum += length;
      window_count++;
      if (length > window_worst) window_worst = length;
      check(int'(window_len) == length, $sformatf(
            "window length %0d, expected %0d", window_len, length));
    end
    for (int p = 0; p < NP; p++) begin
      bit real_cycle;
      bit observe;
      if (!part_en[p]) begin
        check(!stim_pop[p] && !ring_advance[p] && !misr_absorb[p] && !exp_pop[p],
              "inactive partition active");
        continue;
      end
      real_cycle = !final_pass && (i >= load_len - int'(chain_len[p]));
      observe    = observed && i >= 1 && (i - 1) < int'(chain_len[p]);
      check(ring_advance[p] == real_cycle, step_name("ring advance", p, i));
      check(stim_pop[p] == (real_cycle && is_compress()), step_name("pop", p, i));
      check(misr_absorb[p] == observe, step_name("absorb", p, i));
      check(resp_push[p] == (observe && is_compress() && !compare), step_name("push", p, i));
      check(exp_pop[p] == (compare && observed && i < int'(chain_len[p])), step_name(
            "expected pop", p, i));
      if (observe) begin
        check(int'(obs_step) == i - 1, "observation step number");
        check(int'(unload_index) == load_pattern - (final_pass ? 0 : 1), "unload index");
        check(pattern_mask[p] == response_mask(int'(unload_index), p), $sformatf(
              "pattern mask p%0d response %0d", p, unload_index));
      end
    end
    check(scan_en, "scan enable high on an advance");
    check(obs_capture, "scan-out capture with the advance");
    check(int'(pattern_index) == load_pattern, "pattern index during a load");
    check(load_start == (i == 0 && !final_pass), "load start marker");
    if (i == 0 && mode == MODE_TESTER) begin
      automatic int loads_done = load_pattern - start_pattern + (final_pass ? 1 : 0);
      check(t == session_start + int'(window_min) + loads_done * (load_len + int'(window_min)),
            $sformatf("tester load %0d starts at session cycle %0d", load_pattern, t - session_start
            ));
    end
    if (i == 0 && !final_pass) begin
      load_starts.push_back(t);
      expect_snap_start = snapshot_due(load_pattern);
      if (snap_start) begin
        snaps.push_back('{int'(pattern_index), int'(seed_ptr), int'(reload_left), int'(mask_ptr)});
        check(
            int'(seed_ptr) == ((reload_interval == 0) ? 0 :
                                 (load_pattern / int'(reload_interval)) % NUM_SEEDS),
            $sformatf("snapshot %0d seed pointer %0d", load_pattern, seed_ptr));
        check(int'(reload_left) == reload_left_at(load_pattern), $sformatf(
              "snapshot %0d patterns to the next reload %0d", load_pattern, reload_left));
        check(int'(mask_ptr) == (uses_table() ? mask_ptr_at(load_pattern) : 0), $sformatf(
              "snapshot %0d mask-table pointer %0d", load_pattern, mask_ptr));
      end
    end
    check(!mask_all == observed, "first load masks its unload");
    if (mode == MODE_STREAM && !final_pass && i == load_len - 1 && !pattern_is_last(
            load_pattern
        )) begin
      check(&(next_ok_prev | ~part_en), "last advance without next packet ready");
    end
    advances_total++;
    advance_index++;
    if (advance_index == load_len) begin
      tb_phase = T_TAIL;
    end
  endtask

  // Nothing of a load may happen in this cycle
  task automatic check_quiet_chains(string where);
    check(!advance, {"advance in ", where});
    check(stim_pop == '0 && ring_advance == '0, {"pop or ring advance in ", where});
    check(misr_absorb == '0, {"absorb in ", where});
    check(resp_push == '0, {"push in ", where});
  endtask

  // First cycle of a session
  task automatic begin_session(int t);
    bit is_restart = (mode == MODE_LBIST) && restart;
    session_start = t;
    check(seed_load == ((mode == MODE_LBIST) && !restart), "seed load at session start");
    check(state_load == is_restart, "state load at a restart");
    check(misr_clear == !is_restart, "MISR clear at session start");
    check(ring_clear == is_compress(), "ring clear at session start");
    check(int'(seed_ptr) == (is_restart ? int'(restart_seed_ptr) : 0), "first seed entry");
    check(mask_all, "first load masked");
    check(!advance && stim_pop == '0, "no shift in the first session cycle");
    if (mode == MODE_TESTER) begin
      check(go_cycle >= 0 && t == go_cycle + 1, $sformatf(
            "tester session starts at %0d, start marker taken at %0d", t, go_cycle));
    end
    tb_phase          = T_PREP;
    measuring         = 1'b0;
    expected_window   = -1;
    warm_count        = 0;
    loads             = 0;
    windows           = 0;
    load_pattern      = start_pattern;
    observed          = 1'b0;
    final_pass        = 1'b0;
    expected_seed_ptr = int'(seed_ptr);
    go_cycle          = -1;
    table_ptr         = is_restart ? int'(restart_mask_ptr) : 0;
    snaps.delete();
    load_starts.delete();
  endtask

  // Window closes and the next load or final pass begins in cycle t
  task automatic window_closes(int t, string what);
    if (!final_pass) begin
      loads++;
    end
    tb_phase      = T_LOAD;
    advance_index = 0;
    check(advance == advance_ready(0, final_pass, observed, load_pattern), what);
    if (advance) check_advance(t);
    else stall_cycles++;
  endtask

  // Cycle of a session or window warm-up
  task automatic warm_up_step(bit warm_expect, string where);
    check(!advance, {"advance during ", where});
    check(stim_pop == (warm_expect ? part_en : '0), {"warm-up pop during ", where});
    if (warm_expect) warm_count++;
  endtask

  // Tester window over before the capture settled
  task automatic capture_missed(string where);
    check(expect_miss, {"unexpected capture miss in ", where});
    check(!scan_en, {"scan enable falls on a capture miss in ", where});
    tb_phase = T_HALTED;
  endtask

  always @(posedge shift_clk) begin
    int t;
    t = cycle;
    cycle <= cycle + 1;

    if (!shift_rst_n) begin
      capture_done <= 1'b0;
      capture_due = -1;
      model_reset();
    end else begin
      expect_snap_start = 1'b0;
      expect_snap_misr  = 1'b0;

      // ----------------------------------------------------------------------
      // Checks common to every cycle
      // ----------------------------------------------------------------------
      // Tester start wait, only before s0 of a tester session
      if (start_wait && tester_go && go_cycle < 0) go_cycle = t;
      if (start_wait) begin
        check(mode == MODE_TESTER && tb_phase == T_IDLE && !scan_en,
              "start wait outside a tester start");
      end
      if (quiet_after_abort) begin
        check(!advance && stim_pop == '0 && ring_advance == '0 && exp_pop == '0,
              "load activity after the run was withdrawn");
      end
      for (int p = 0; p < NP; p++) begin
        if (stim_pop[p]) begin
          check(stim_ok_prev[p], $sformatf("pop p%0d without stim_ok", p));
          check(consumed[p] + 32'(exp_pop[p]) < produced[p], $sformatf(
                "pop p%0d from an empty FIFO", p));
          if (mode == MODE_STREAM) begin
            check(!is_expected_cycle(p, consumed[p] + 32'(exp_pop[p])), $sformatf(
                  "stimulus pop p%0d takes expected cycle %0d", p, consumed[p] + 32'(exp_pop[p])));
          end
          pops_total[p]++;
        end

        // Expected bits: popped ahead of the stimulus, compared one advance later
        if (exp_pop[p]) begin
          check(advance, $sformatf("expected pop p%0d without an advance", p));
          check(stim_ok_prev[p], $sformatf("expected pop p%0d without stim_ok", p));
          check(!stim_pop[p] || pair_ok_prev[p], $sformatf(
                "expected and stimulus pop p%0d without pair_ok", p));
          check(consumed[p] < produced[p], $sformatf("expected pop p%0d from an empty FIFO", p));
          if (is_expected_cycle(p, consumed[p])) begin
            expected_q[p].push_back('{response: packet_of(p, consumed[p]) - 1,
                                    step: expected_step(p, consumed[p])});
          end else begin
            check(1'b0, $sformatf("expected pop p%0d takes stimulus cycle %0d", p, consumed[p]));
          end
          exp_pops_total[p]++;
        end
        check(cmp_en[p] == (misr_absorb[p] && compare), $sformatf("compare enable p%0d", p));
        if (cmp_en[p]) begin
          if (expected_q[p].size() == 0) begin
            check(1'b0, $sformatf("compare p%0d with no expected bits popped", p));
          end else begin
            automatic expected_rec_t head = expected_q[p].pop_front();
            check(head.response == int'(unload_index) && head.step == int'(obs_step), $sformatf(
                  "compare p%0d of response %0d step %0d holds the bits of %0d step %0d",
                  p,
                  unload_index,
                  obs_step,
                  head.response,
                  head.step
                  ));
          end
          check(cmp_expected[p] == COMPACT_WIDTH'(expected_value(
                p, int'(unload_index), int'(obs_step))), $sformatf(
                "expected bits p%0d response %0d step %0d", p, unload_index, obs_step));
          compares_total[p]++;
          compares_all++;
        end
        if (resp_push[p]) begin
          check(resp_ok_prev[p], $sformatf("push p%0d without resp_ok", p));
          check(int'(egress_fill[p]) < egress_room, $sformatf("push p%0d into a full FIFO", p));
        end
        if (misr_absorb[p]) absorb_total[p]++;
        if (mask_pop[p]) begin
          check(mask_pops[p] < headers[p], $sformatf("mask pop p%0d from an empty queue", p));
          maskpop_total[p]++;
        end
        if (is_compress()) begin
          check(ring_advance[p] == stim_pop[p], "ring advance without channel data");
        end
      end
      check(inject == (is_compress() && (stim_pop != '0)), "inject with channel data only");
      check(obs_capture == advance, "scan-out capture equals advance");
      if (capture_start != capture_prev) begin
        check(!scan_en, "capture started with scan enable high");
      end
      if (advance) check(scan_en, "advance with scan enable low");

      // ----------------------------------------------------------------------
      // Timeline
      // ----------------------------------------------------------------------
      unique case (tb_phase)
        T_IDLE: begin
          if (scan_en) begin
            begin_session(t);
          end else begin
            check_quiet_chains("idle");
          end
        end

        T_PREP: begin
          automatic int w = t - session_start;
          automatic int warm_target = is_compress() ? int'(warmup) : 0;
          automatic bit rise_done = (t - 1) >= session_start + int'(settle_rise);
          automatic bit tester = (mode == MODE_TESTER);
          automatic bit min_done = !tester || (w >= int'(window_min));
          automatic bit close = rise_done && min_done && (warm_count == warm_target);
          automatic bit tester_end = tester && min_done && (warm_count == warm_target);
          automatic
          bit
          warm_expect = !close && !tester_end && (warm_count < warm_target)
              && (!tester || (w + int'(warmup) >= int'(window_min))) && all_stim_prev();
          check(!seed_load && !ring_clear && !misr_clear && !state_load,
                "seeding outside the first cycle");
          check(misr_absorb == '0 && resp_push == '0, "observation during session warm-up");
          if (tester_end && !close) begin
            capture_missed("session warm-up");
          end else begin
            check(scan_en, "scan enable high during session warm-up");
            if (close) window_closes(t, "first advance of load 0");
            else warm_up_step(warm_expect, "session warm-up");
          end
        end

        T_LOAD: begin
          automatic bit expected = advance_ready(advance_index, final_pass, observed, load_pattern);
          check(advance == expected, $sformatf(
                "advance %0d of load %0d %s",
                advance_index,
                load_pattern,
                expected ? "missing" : "not allowed"
                ));
          if (!expected && mode == MODE_STREAM && advance_index == load_len - 1
              && !(&(next_ok_prev | ~part_en))) begin
            held_last_shifts++;
          end
          if (!expected && compare && expected_stall(advance_index)) begin
            held_expected++;
            if (advance_index == load_len - 1) held_expected_last++;
          end
          check(!ring_clear && !seed_load, "ring event during a load");
          if (advance) begin
            check_advance(t);
          end else begin
            stall_cycles++;
            check_quiet_chains("stall");
            check(scan_en, "scan enable high during a stall");
          end
        end

        T_TAIL: begin
          automatic bit expected = advance_ready(load_len, 1'b1, observed, load_pattern);
          check(!advance && stim_pop == '0 && ring_advance == '0, "shift after the last advance");
          check(scan_en == !expected, "scan enable falls with the last observation step");
          if (!expected) begin
            held_tail_steps++;
            check(misr_absorb == '0, "absorb while the last step waits");
          end else begin
            for (int p = 0; p < NP; p++) begin
              automatic bit observe = part_en[p] && observed && int'(chain_len[p]) == load_len;
              check(misr_absorb[p] == observe, $sformatf("last observation step p%0d", p));
              check(resp_push[p] == (observe && is_compress() && !compare),
                    "last observation push");
              if (observe) begin
                check(int'(obs_step) == load_len - 1, "last observation step number");
                check(pattern_mask[p] == response_mask(int'(unload_index), p),
                      "pattern mask on the last step");
              end
            end
            if (final_pass) begin
              tb_phase  = T_END;
              end_start = t;
              check(!ring_clear && !seed_load, "ring event after the final pass");
            end else begin
              automatic int next_pattern = load_pattern + 1;
              automatic
              bit
              reload_due = (mode == MODE_LBIST) && (reload_interval != 0) && !pattern_is_last(
                  load_pattern
              ) && ((next_pattern % int'(reload_interval)) == 0);
              tb_phase           = T_WINDOW;
              window_start       = t;
              measuring          = 1'b1;
              window_last        = pattern_is_last(load_pattern);
              warm_count         = 0;
              start_toggled      = 1'b0;
              capture_done_cycle = -1;
              windows++;
              check(ring_clear == is_compress(), "ring clear at w=0");
              check(seed_load == reload_due, $sformatf("seed reload in window %0d", load_pattern));
              if (reload_due) begin
                expected_seed_ptr = (expected_seed_ptr + 1) % NUM_SEEDS;
                check(int'(seed_ptr) == (next_pattern / int'(reload_interval)) % NUM_SEEDS,
                      "seed entry of a reload");
              end
              check(int'(seed_ptr) == expected_seed_ptr, "seed pointer");
              table_steps = uses_table() ? table_walk(load_pattern, table_ptr) : 0;
            end
          end
        end

        T_WINDOW: begin
          automatic int w = t - window_start;
          automatic int warm_target = (is_compress() && !window_last) ? int'(warmup) : 0;
          automatic
          bit
          rise_done = (capture_done_cycle >= 0)
              && ((t - 1) >= capture_done_cycle + 1 + int'(settle_rise));
          automatic bit min_done = (w >= int'(window_min));
          automatic bit warm_done = (warm_count == warm_target);
          automatic bit step_done = (t - 1) >= window_start + table_steps;
          automatic bit tester_end = (mode == MODE_TESTER) && warm_done && min_done;
          automatic bit close = rise_done && min_done && warm_done && step_done;
          automatic
          bit
          warm_allowed = !warm_done && !close && !tester_end
                            && ((mode != MODE_TESTER) || (w + int'(warmup) >= int'(window_min)));
          automatic bit warm_expect = warm_allowed && all_stim_prev();

          check(misr_absorb == '0 && resp_push == '0, "observation inside a window");
          if (w == 1) begin
            expect_snap_misr = snapshot_due(load_pattern);
          end
          check(!ring_clear && !seed_load, "ring event after w=0");
          check(mask_pop == ((w == 1 && observed && mode == MODE_STREAM) ? part_en : '0), $sformatf(
                "mask pop at w=%0d", w));

          // Capture start and scan enable
          if (capture_start != capture_prev) begin
            check(!start_toggled, "second capture start in a window");
            check(w == 1 + int'(settle_fall), $sformatf("capture start at w=%0d", w));
            start_toggled = 1'b1;
          end else if (w == 1 + int'(settle_fall)) begin
            check(1'b0, "capture start missing");
          end
          if (tester_end && !close) begin
            capture_missed($sformatf("window at w=%0d", w));
          end else begin
            check(scan_en == ((capture_done_cycle >= 0) && (t > capture_done_cycle)), $sformatf(
                  "scan enable at w=%0d", w));
            if (close) begin
              automatic int length = t - window_start;
              check(
                  mode != MODE_TESTER || length == ((int'(window_min) > int'(warmup) + 1)
                                                      ? int'(window_min) : int'(warmup) + 1),
                  "tester window length");
              final_pass = window_last;
              if (!window_last) load_pattern++;
              observed = 1'b1;
              window_closes(t, "first advance after a window");
            end else begin
              warm_up_step(warm_expect, $sformatf("window at w=%0d", w));
            end
          end
        end

        T_END: begin
          automatic int w = t - end_start;
          check_quiet_chains("end");
          check(!scan_en, "scan enable after the final pass");
          check(compare_strobe == (w == 1 && mode == MODE_LBIST), "golden compare strobe");
          check(mask_pop == ((w == 1 && mode == MODE_STREAM) ? part_en : '0), "final mask pop");
          check(w > 1 || !u_dut.run_done, "run done before the last compare is registered");
          if (w > COMPARE_WAIT + 1) tb_phase = T_DONE;
        end

        T_DONE, T_HALTED: begin
          check_quiet_chains("done");
          check(!scan_en, "scan enable after the session");
        end

        default: begin
        end
      endcase

      // Snapshot and checkpoint events
      if (tb_phase != T_OFF) begin
        check(snap_start == expect_snap_start, $sformatf(
              "snapshot start event %0d, expected %0d (load %0d)",
              snap_start,
              expect_snap_start,
              load_pattern
              ));
        check(snap_misr == expect_snap_misr, $sformatf(
              "snapshot MISR event %0d, expected %0d (window %0d)",
              snap_misr,
              expect_snap_misr,
              load_pattern
              ));
      end

      // Length latched at the first advance is still shown later
      if (tb_phase != T_OFF && tb_phase != T_IDLE && expected_window >= 0) begin
        check(int'(window_len) == expected_window, "window length holds");
      end
      check(compare_strobe == (tb_phase == T_END && (t - end_start) == 1 && mode == MODE_LBIST),
            "stray compare strobe");

      // ----------------------------------------------------------------------
      // Capture model: one done pulse a fixed or random time after the start
      // ----------------------------------------------------------------------
      if (capture_start != capture_prev) begin
        capture_due = t + (fixed_capture ? capture_min : rnd_range(capture_min, capture_max));
      end
      capture_done <= (capture_due >= 0) && (t + 1 == capture_due);
      if ((capture_due >= 0) && (t + 1 == capture_due)) begin
        capture_done_cycle = capture_due;
        capture_due        = -1;
      end

      capture_prev <= capture_start;
      stim_ok_prev <= stim_ok;
      resp_ok_prev <= resp_ok;
      next_ok_prev <= next_ok;
      pair_ok_prev <= pair_ok;
      if (model_hold) begin
        model_reset();
      end else begin
        model_step();
      end
    end
  end

  // ==========================================================================
  // Core-side sequences
  // ==========================================================================
  task automatic core_cycles(int count);
    repeat (count) @(posedge core_clk);
  endtask

  task automatic assert_reset();
    core_rst_n  <= 1'b0;
    shift_rst_n <= 1'b0;
    run         <= 1'b0;
    clear       <= 1'b0;
    core_cycles(12);
    @(posedge shift_clk);
    check(
        !advance && !scan_en && stim_pop == '0 && misr_absorb == '0 && !stream_clear
          && !run_done && !clear_ack && !capture_miss,
        "outputs quiet in reset");
  endtask

  // The shift side leaves reset first, as the core reset waits for it
  task automatic release_reset();
    @(posedge shift_clk);
    shift_rst_n <= 1'b1;
    @(posedge core_clk);
    core_rst_n <= 1'b1;
  endtask

  task automatic default_config();
    mode    = MODE_LBIST;
    part_en = '1;
    for (int p = 0; p < NP; p++) chain_len[p] = CHAIN_LEN_WIDTH'(8);
    warmup              = '0;
    settle_fall         = 3'd1;
    settle_rise         = 3'd1;
    window_min          = '0;
    pattern_count       = 32'd4;
    reload_interval     = '0;
    snapshot_interval   = '0;
    mask_table          = '0;
    restart             = 1'b0;
    restart_pattern     = '0;
    restart_seed_ptr    = '0;
    restart_reload_left = '0;
    restart_mask_ptr    = '0;
    capture_min         = 4;
    capture_max         = 12;
    fixed_capture       = 1'b0;
    source_percent      = 100;
    sink_percent        = 100;
    stim_block_percent  = 0;
    resp_block_percent  = 0;
    next_block_percent  = 0;
    pair_block_percent  = 0;
    compare             = 1'b0;
    fifo_cycles         = 4096;
    egress_room         = 4096;
    expect_miss         = 1'b0;
    start_pattern       = 0;
  endtask

  function automatic void set_load_len();
    load_len = 0;
    for (int p = 0; p < NP; p++) begin
      if (part_en[p] && int'(chain_len[p]) > load_len) load_len = int'(chain_len[p]);
    end
    build_layout();
  endfunction

  // Random chain lengths for the active partitions
  task automatic random_lengths(int low, int high);
    for (int p = 0; p < NP; p++) chain_len[p] = CHAIN_LEN_WIDTH'(rnd_range(low, high));
  endtask

  task automatic clear_totals();
    for (int p = 0; p < NP; p++) begin
      pops_total[p]     = 0;
      absorb_total[p]   = 0;
      maskpop_total[p]  = 0;
      exp_pops_total[p] = 0;
      compares_total[p] = 0;
      expected_q[p].delete();
    end
    advances_total  = 0;
    window_sum      = 0;
    window_worst    = 0;
    window_count    = 0;
    expected_window = -1;
  endtask

  // Stream model on, then the run request. A run delay of zero raises the
  // run at once and leaves the checker phase as it is.
  task automatic open_session(int run_delay, int idle_cycles);
    set_load_len();
    @(negedge shift_clk);
    model_active = 1'b1;
    model_hold   = 1'b0;
    sessions++;
    if (run_delay > 0) begin
      core_cycles(run_delay);
      @(negedge shift_clk);
      tb_phase = T_IDLE;
      core_cycles(idle_cycles);
    end
    run <= 1'b1;
  endtask

  task automatic close_session();
    model_active = 1'b0;
    model_hold   = 1'b1;
    repeat (2) @(posedge shift_clk);
  endtask

  // Clear request up to its acknowledge, given up after 200 shift cycles
  task automatic request_clear(output bit stream_clear_seen);
    int limit = cycle + 200;
    stream_clear_seen = 1'b0;
    clear <= 1'b1;
    while (!clear_ack) begin
      @(posedge core_clk);
      if (stream_clear) stream_clear_seen = 1'b1;
      if (cycle > limit) begin
        $display("ERROR: clear acknowledge missing in %s", scenario_name);
        errors++;
        break;
      end
    end
  endtask

  task automatic release_clear();
    clear <= 1'b0;
    while (clear_ack) @(posedge core_clk);
  endtask

  // Withdraw the run at an advance of load 2 with the source starved, then
  // halt and clear. A compare session must hold expected bits at the halt
  // and have none after the clear.
  task automatic withdraw_in_load(int at_advance);
    bit stream_clear_seen;
    warmup       = 6'd2;
    num_patterns = 6;
    open_session(8, 0);
    obs_count_start();
    wait (loads == 2 && advance_index == at_advance);
    @(negedge shift_clk);
    tb_phase     = T_OFF;
    model_active = 1'b0;
    gates_open   = 1'b0;
    run <= 1'b0;

    // The step decided before the source ran dry is still issued
    @(posedge shift_clk);
    @(negedge shift_clk);
    quiet_after_abort = 1'b1;
    core_cycles(20);
    check(u_dut.u_ctrl.state_r == SEQ_HALT, "sequencer halts on a withdrawn run");
    check(!scan_en, "scan enable low after the run was withdrawn");
    if (compare) check(cmp_expected != '0, "expected bits held in the stages at the halt");
    request_clear(stream_clear_seen);
    check(stream_clear_seen || stream_clear, "stream clear during the clear step");
    if (compare) check(cmp_expected == '0, "clear step empties the expected stages");
    release_clear();
    quiet_after_abort = 1'b0;
    obs_count_check("withdrawn run");
    gates_open = 1'b1;
    close_session();
  endtask

  // The shift gates close at an advance of load 2 while the run stays high
  // for some shift cycles, as after an abort, so the sequencer goes on with
  // advances that no partition receives. With the stimulus starved before
  // the close, the sequencer stalls after a received advance, and its
  // observation step is still pending when the run is withdrawn.
  task automatic close_gates_in_load(int at_advance, int run_cycles, bit starve);
    bit    stream_clear_seen;
    string where;
    warmup       = 6'd2;
    num_patterns = 6;
    clear_totals();
    open_session(8, 0);
    obs_count_start();
    wait (loads == 2 && advance_index == at_advance);
    @(negedge shift_clk);
    tb_phase = T_OFF;
    if (starve) begin
      stim_block_percent = 100;
      next_block_percent = 100;
      repeat (3) @(negedge shift_clk);
    end
    gates_open = 1'b0;
    repeat (run_cycles) @(negedge shift_clk);
    run <= 1'b0;
    request_clear(stream_clear_seen);
    check(stream_clear_seen || stream_clear, "stream clear during the clear step");
    release_clear();
    where = $sformatf("gates closed at advance %0d, run %0d cycles later", at_advance, run_cycles);
    if (starve) where = {where, ", stimulus starved"};
    obs_count_check(where);
    gates_open         = 1'b1;
    stim_block_percent = 0;
    next_block_percent = 0;
    close_session();
  endtask

  task automatic abort_delivered(string prefix, bit with_compare);
    for (int n = 0; n < 6; n++) begin
      scenario_begin($sformatf("%sgates_closed_%0d", prefix, n));
      mode    = MODE_STREAM;
      compare = with_compare;
      random_lengths(6, 14);
      set_load_len();
      close_gates_in_load(rnd_range(1, load_len - 1), rnd_range(0, 6), n % 2 == 1);
    end
  endtask

  // Run one session to its end and through the clear step
  task automatic run_session(int run_delay = 8);
    int limit;
    bit stream_clear_seen;
    if (mode != MODE_STREAM) num_patterns = int'(pattern_count);
    clear_totals();

    // Configuration settles before the run request crosses
    open_session(run_delay, 2);

    limit = cycle + WATCHDOG_CYCLES;
    while (!run_done && !(expect_miss && capture_miss)) begin
      @(posedge core_clk);
      if (cycle > limit) begin
        $display(
            "ERROR: cycle watchdog in %s at shift cycle %0d (checker phase %s, load %0d, step %0d)",
            scenario_name, cycle, tb_phase.name(), load_pattern, advance_index);
        for (int p = 0; p < NP; p++) begin
          $display(
              "  p%0d en %0d len %0d produced %0d consumed %0d headers %0d pops %0d egress %0d %b%b%b",
              p, part_en[p], chain_len[p], produced[p], consumed[p], headers[p], mask_pops[p],
              egress_fill[p], stim_ok[p], resp_ok[p], next_ok[p]);
        end
        $display("  dut state %0d cnt %0d phase %0d warm %0d", u_dut.u_ctrl.state_r,
                 u_dut.u_ctrl.cnt_r, u_dut.u_ctrl.u_window.phase_r,
                 u_dut.u_ctrl.u_window.warm_cnt_r);
        errors++;
        break;
      end
    end
    if (expect_miss) begin
      check(capture_miss && !run_done, "capture miss reported to the core");
      check(tb_phase == T_HALTED, "sequencer halted on a capture miss");
    end else begin
      check(tb_phase == T_DONE || tb_phase == T_END, "session reached its end");
      check(!capture_miss, "no capture miss");
    end

    // Totals
    if (!expect_miss && errors == 0) begin
      check(loads == num_patterns - start_pattern, $sformatf("loads %0d", loads));
      check(windows == num_patterns - start_pattern, $sformatf("windows %0d", windows));
      check(advances_total == (num_patterns - start_pattern + 1) * load_len, "advance total");
      for (int p = 0; p < NP; p++) begin
        int patterns_run = num_patterns - start_pattern;
        int expected_pops = (part_en[p] && is_compress()) ? patterns_run * packet_len(p) : 0;
        check(pops_total[p] == expected_pops, $sformatf(
              "pops p%0d: %0d, expected %0d", p, pops_total[p], expected_pops));
        check(absorb_total[p] == (part_en[p] ? patterns_run * int'(chain_len[p]) : 0), $sformatf(
              "absorbs p%0d", p));
        check(maskpop_total[p] == ((part_en[p] && mode == MODE_STREAM) ? patterns_run : 0),
              $sformatf("mask pops p%0d", p));
        check(
            exp_pops_total[p] == ((part_en[p] && compare) ? patterns_run * int'(chain_len[p]) : 0),
            $sformatf("expected pops p%0d: %0d", p, exp_pops_total[p]));
        check(compares_total[p] == exp_pops_total[p], $sformatf("compares p%0d", p));
        check(expected_q[p].size() == 0, $sformatf("expected bits p%0d never compared", p));
      end
      check(int'(advance_count) == advances_total, "advance count status");
    end

    // Status copies reach the core
    core_cycles(16);
    if (!expect_miss) begin
      check(pattern_index_core == pattern_index, "core copy of the pattern index");
      check(capture_stats[WINDOW_LEN_WIDTH-1:0] == window_len, "core copy of the window length");
      check(int'(capture_stats[2*WINDOW_LEN_WIDTH-1:WINDOW_LEN_WIDTH]) == window_worst,
            "core copy of the longest window");
    end

    // Clear step
    run <= 1'b0;
    core_cycles(6);
    request_clear(stream_clear_seen);
    check(stream_clear_seen || stream_clear, "stream clear during the clear step");
    check(!run_done, "run done falls in the clear step");
    check(cmp_expected == '0 && cmp_en == '0, "expected stages emptied by the clear step");
    @(negedge shift_clk);
    tb_phase = T_OFF;
    release_clear();
    core_cycles(8);
    check(!stream_clear, "stream clear released");
    if (errors > 0) begin
      $fatal(1, "FAIL wjr_seq_tb: %0d errors in %s", errors, scenario_name);
    end
    close_session();
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic scenario_begin(string name);
    scenario_name = name;
    scenarios++;
    default_config();
  endtask

  // Settle, window and capture timing of the efficiency budget
  task automatic budget_timing();
    warmup        = 6'd8;
    num_patterns  = 5;
    settle_fall   = 3'd1;
    settle_rise   = 3'd1;
    window_min    = 6'd0;
    capture_min   = BUDGET_CAPTURE;
    fixed_capture = 1'b1;
  endtask

  task automatic fill_table_basic();
    mask_table[0] = '{pattern: 32'd0, part: 3'd1, valid: 1'b1, mask: 32'h0000_00F0};
    mask_table[1] = '{pattern: 32'd2, part: 3'd0, valid: 1'b1, mask: 32'h8000_0001};
    mask_table[2] = '{pattern: 32'd2, part: 3'd3, valid: 1'b1, mask: 32'h0001_0000};
    mask_table[3] = '{pattern: 32'd2, part: 3'd7, valid: 1'b1, mask: 32'hFFFF_FFFF};
    mask_table[4] = '{pattern: 32'd5, part: 3'd2, valid: 1'b1, mask: 32'h0F0F_0F0F};
    mask_table[5] = '{pattern: 32'd7, part: 3'd6, valid: 1'b1, mask: 32'h1234_5678};
    mask_table[6] = '{pattern: 32'd8, part: 3'd1, valid: 1'b1, mask: 32'h0000_0100};
    mask_table[7] = '{pattern: 32'd11, part: 3'd4, valid: 1'b1, mask: 32'h00FF_0000};
    mask_table[8] = '{pattern: 32'd12, part: 3'd5, valid: 1'b0, mask: 32'h0000_0001};
    mask_table[9] = '{pattern: 32'd13, part: 3'd5, valid: 1'b1, mask: 32'hFFFF_0000};
  endtask

  // Restart from a snapshot recorded in the original run
  task automatic restart_from(snap_rec_t rec);
    restart             = 1'b1;
    start_pattern       = rec.pattern;
    restart_pattern     = 32'(rec.pattern);
    restart_seed_ptr    = SEED_PTR_WIDTH'(rec.seed_ptr);
    restart_reload_left = 32'(rec.reload_left);
    restart_mask_ptr    = MASK_INDEX_WIDTH'(rec.mask_ptr);
  endtask

  // Snapshots from a restart at k on match those of the original run
  task automatic compare_snapshots(int k);
    int later = 0;
    foreach (original_snaps[n]) begin
      if (original_snaps[n].pattern >= k) later++;
    end
    check(snaps.size() == later, $sformatf(
          "restart at %0d took %0d snapshots, original %0d", k, snaps.size(), later));
    foreach (snaps[n]) begin
      bit found = 1'b0;
      foreach (original_snaps[m]) begin
        if (original_snaps[m].pattern == snaps[n].pattern) begin
          found = 1'b1;
          check(original_snaps[m] == snaps[n], $sformatf(
                "snapshot %0d after a restart at %0d differs", snaps[n].pattern, k));
        end
      end
      check(found, $sformatf("snapshot %0d after a restart has no original", snaps[n].pattern));
    end
  endtask

  // Original LBIST run with snapshots, then a restart from each of them
  task automatic snapshot_restarts(string name);
    snap_rec_t                                            recorded   [$];
    mask_entry_t [  NUM_ENTRIES-1:0]                      table_copy;
    logic        [           NP-1:0][CHAIN_LEN_WIDTH-1:0] lengths;
    logic        [PATTERN_WIDTH-1:0]                      reloads;
    logic        [PATTERN_WIDTH-1:0]                      interval;
    logic        [PATTERN_WIDTH-1:0]                      count;
    logic        [           NP-1:0]                      enables;
    run_session();
    original_snaps = snaps;
    recorded       = snaps;
    table_copy     = mask_table;
    lengths        = chain_len;
    reloads        = reload_interval;
    interval       = snapshot_interval;
    count          = pattern_count;
    enables        = part_en;
    check(recorded.size() == (int'(count) - 1) / int'(interval), $sformatf(
          "%s took %0d snapshots", name, recorded.size()));
    foreach (recorded[n]) begin
      scenario_begin($sformatf("%s_restart_%0d", name, recorded[n].pattern));
      mask_table        = table_copy;
      chain_len         = lengths;
      reload_interval   = reloads;
      snapshot_interval = interval;
      pattern_count     = count;
      part_en           = enables;
      capture_min       = 2;
      capture_max       = 9;
      restart_from(recorded[n]);
      run_session();
      compare_snapshots(recorded[n].pattern);
    end
  endtask

  // Stream session withdrawn in mid-load, then a whole session after it
  task automatic abort_in_load(string prefix, bit with_compare, int at_advance);
    scenario_begin({prefix, "abort_in_load"});
    mode    = MODE_STREAM;
    compare = with_compare;
    random_lengths(6, 14);
    withdraw_in_load(at_advance);

    scenario_begin({prefix, "after_abort"});
    mode    = MODE_STREAM;
    compare = with_compare;
    random_lengths(4, 12);
    warmup             = 6'd3;
    num_patterns       = 4;
    source_percent     = 70;
    pair_block_percent = with_compare ? 10 : 0;
    run_session();
  endtask

  initial begin
    int        lbist_windows;
    int        stream_windows;
    int        budget_cycles;
    int        budget_advances;
    bit        clear_seen;
    static int intervals       [5] = '{1, 2, 5, 7, 0};

    default_config();
    model_active = 1'b0;
    run          = 1'b0;
    clear        = 1'b0;
    clear_totals();
    assert_reset();
    release_reset();

    // ------------------------------------------------------------------------
    // LBIST with mask table and reloads every third pattern
    // ------------------------------------------------------------------------
    scenario_begin("lbist_basic");
    random_lengths(1, 40);
    chain_len[2]    = CHAIN_LEN_WIDTH'(40);
    part_en         = 8'b1011_1111;
    pattern_count   = 32'd14;
    reload_interval = 32'd3;
    settle_fall     = 3'd2;
    window_min      = 6'd10;
    capture_min     = 3;
    capture_max     = 15;
    fill_table_basic();
    run_session();
    lbist_windows = window_worst;

    // ------------------------------------------------------------------------
    // Reload schedule for several intervals
    // ------------------------------------------------------------------------
    for (int i = 0; i < 5; i++) begin
      scenario_begin($sformatf("lbist_reload_%0d", intervals[i]));
      part_en = 8'b0010_0110;
      random_lengths(1, 9);
      pattern_count   = (intervals[i] == 1) ? 32'd21 : 32'd19;
      reload_interval = 32'(intervals[i]);
      settle_fall     = 3'(i);
      settle_rise     = 3'(4 - i);
      run_session();
    end

    // ------------------------------------------------------------------------
    // Mask table with many entries on one pattern, stepping bounds the window
    // ------------------------------------------------------------------------
    scenario_begin("lbist_table_walk");
    random_lengths(2, 6);
    pattern_count = 32'd6;
    settle_fall   = 3'd0;
    settle_rise   = 3'd0;
    capture_min   = 2;
    capture_max   = 3;
    for (int e = 0; e < 8; e++) begin
      mask_table[e] = '{pattern: 32'd1, part: 3'(e), valid: 1'b1, mask: 32'(1 << (e * 3))};
    end
    for (int e = 8; e < NUM_ENTRIES; e++) begin
      mask_table[e] = '{
          pattern: 32'(e / 2),
          part: 3'(e % 8),
          valid: 1'b1,
          mask: 32'(e * 32'h0101_0101)
      };
    end
    run_session();

    // ------------------------------------------------------------------------
    // Restart from a snapshot with straddling reloads and mask entries
    // ------------------------------------------------------------------------
    for (int variant = 0; variant < 2; variant++) begin
      scenario_begin(variant == 0 ? "lbist_restart" : "lbist_restart_skip");
      random_lengths(3, 20);
      fill_table_basic();
      pattern_count   = 32'd15;
      reload_interval = 32'd4;
      restart_from('{pattern: 6, seed_ptr: 6 / 4, reload_left: 4 - (6 % 4),
                   mask_ptr: (variant == 0) ? 5 : 0});
      run_session();
    end

    // ------------------------------------------------------------------------
    // Snapshots that coincide with seed reloads, restarted from each one
    // ------------------------------------------------------------------------
    scenario_begin("lbist_snap_reload");
    random_lengths(3, 24);
    part_en           = 8'b1110_1111;
    pattern_count     = 32'd20;
    reload_interval   = 32'd4;
    snapshot_interval = 32'd4;
    capture_min       = 2;
    capture_max       = 9;
    mask_table[0]     = '{pattern: 32'd3, part: 3'd1, valid: 1'b1, mask: 32'h0000_0F00};
    mask_table[1]     = '{pattern: 32'd4, part: 3'd2, valid: 1'b1, mask: 32'h0000_0003};
    mask_table[2]     = '{pattern: 32'd8, part: 3'd0, valid: 1'b1, mask: 32'h8000_0000};
    mask_table[3]     = '{pattern: 32'd8, part: 3'd5, valid: 1'b1, mask: 32'h00FF_00FF};
    mask_table[4]     = '{pattern: 32'd9, part: 3'd3, valid: 1'b1, mask: 32'h0101_0101};
    mask_table[5]     = '{pattern: 32'd13, part: 3'd6, valid: 1'b1, mask: 32'hF000_000F};
    mask_table[6]     = '{pattern: 32'd16, part: 3'd7, valid: 1'b1, mask: 32'h0000_FFFF};
    snapshot_restarts("lbist_snap_reload");

    // ------------------------------------------------------------------------
    // Snapshots each followed by a mask-table entry of their own pattern,
    // with reloads in between and a restart at the last pattern
    // ------------------------------------------------------------------------
    scenario_begin("lbist_snap_mask");
    random_lengths(2, 30);
    pattern_count     = 32'd16;
    reload_interval   = 32'd5;
    snapshot_interval = 32'd3;
    capture_min       = 2;
    capture_max       = 9;
    mask_table[0]     = '{pattern: 32'd2, part: 3'd4, valid: 1'b1, mask: 32'h0000_0010};
    mask_table[1]     = '{pattern: 32'd3, part: 3'd0, valid: 1'b1, mask: 32'h0000_00FF};
    mask_table[2]     = '{pattern: 32'd3, part: 3'd6, valid: 1'b1, mask: 32'hFF00_0000};
    mask_table[3]     = '{pattern: 32'd6, part: 3'd1, valid: 1'b1, mask: 32'h0F0F_0000};
    mask_table[4]     = '{pattern: 32'd7, part: 3'd2, valid: 1'b1, mask: 32'h0000_3C3C};
    mask_table[5]     = '{pattern: 32'd9, part: 3'd7, valid: 1'b1, mask: 32'h5555_5555};
    mask_table[6]     = '{pattern: 32'd12, part: 3'd3, valid: 1'b1, mask: 32'h0000_8001};
    mask_table[7]     = '{pattern: 32'd15, part: 3'd5, valid: 1'b1, mask: 32'hAAAA_0000};
    snapshot_restarts("lbist_snap_mask");

    // ------------------------------------------------------------------------
    // Stream with random supply, backpressure and unequal chains
    // ------------------------------------------------------------------------
    scenario_begin("stream_random");
    mode = MODE_STREAM;
    random_lengths(1, 48);
    chain_len[5]       = CHAIN_LEN_WIDTH'(48);
    warmup             = 6'd5;
    num_patterns       = 12;
    pattern_count      = 32'd3;
    source_percent     = 60;
    sink_percent       = 50;
    stim_block_percent = 10;
    resp_block_percent = 10;
    next_block_percent = 20;
    fifo_cycles        = 120;
    egress_room        = 40;
    window_min         = 6'd9;
    snapshot_interval  = 32'd3;
    run_session();
    check(snaps.size() == 3, $sformatf("stream session took %0d snapshots", snaps.size()));

    // ------------------------------------------------------------------------
    // Backpressure on the last shift before capture
    // ------------------------------------------------------------------------
    scenario_begin("stream_last_shift");
    mode    = MODE_STREAM;
    part_en = 8'b1100_0011;
    random_lengths(8, 16);
    chain_len[0]       = CHAIN_LEN_WIDTH'(16);
    chain_len[7]       = CHAIN_LEN_WIDTH'(16);
    warmup             = 6'd3;
    num_patterns       = 14;
    source_percent     = 70;
    sink_percent       = 30;
    resp_block_percent = 50;
    next_block_percent = 70;
    egress_room        = 6;
    held_last_shifts   = 0;
    held_tail_steps    = 0;
    run_session();
    check(held_last_shifts > 0, "last shift held by next_ok in the test");
    check(held_tail_steps > 0, "last observation step held by resp_ok in the test");

    // ------------------------------------------------------------------------
    // One-cell chains and no warm-up
    // ------------------------------------------------------------------------
    scenario_begin("stream_single_cell");
    mode = MODE_STREAM;
    for (int p = 0; p < NP; p++) chain_len[p] = CHAIN_LEN_WIDTH'(1);
    num_patterns       = 6;
    source_percent     = 50;
    sink_percent       = 50;
    next_block_percent = 30;
    run_session();

    scenario_begin("stream_mixed_one");
    mode = MODE_STREAM;
    random_lengths(1, 5);
    chain_len[3]   = CHAIN_LEN_WIDTH'(1);
    warmup         = 6'd2;
    num_patterns   = 5;
    source_percent = 80;
    run_session();

    // ------------------------------------------------------------------------
    // Efficiency budget: 256-cell chains, one settle cycle each way and a
    // capture that returns its done eleven cycles after the start
    // ------------------------------------------------------------------------
    scenario_begin("stream_budget");
    mode = MODE_STREAM;
    for (int p = 0; p < NP; p++) chain_len[p] = CHAIN_LEN_WIDTH'(MAX_CHAIN_LEN);
    budget_timing();
    run_session();
    budget_window   = window_worst;
    budget_cycles   = int'(session_cycles);
    budget_advances = int'(advance_count);
    check(window_worst <= BUDGET_WINDOW, $sformatf("budget window %0d cycles", window_worst));
    stream_windows = window_worst;

    // Eight partitions of unequal chains keep the same window
    scenario_begin("stream_budget_unequal");
    mode = MODE_STREAM;
    random_lengths(200, 256);
    chain_len[3] = CHAIN_LEN_WIDTH'(MAX_CHAIN_LEN);
    budget_timing();
    run_session();
    check(window_worst <= BUDGET_WINDOW, $sformatf(
          "eight unequal partitions: window %0d cycles", window_worst));
    check(int'(session_cycles) == budget_cycles, $sformatf(
          "eight unequal partitions: %0d shift cycles, equal chains %0d",
          session_cycles,
          budget_cycles
          ));

    // ------------------------------------------------------------------------
    // Compare sessions: expected bits in the stream ahead of the stimulus
    // ------------------------------------------------------------------------
    scenario_begin("compare_random");
    mode    = MODE_STREAM;
    compare = 1'b1;
    random_lengths(1, 48);
    chain_len[1]       = CHAIN_LEN_WIDTH'(48);
    warmup             = 6'd5;
    num_patterns       = 12;
    source_percent     = 60;
    stim_block_percent = 10;
    pair_block_percent = 15;
    resp_block_percent = 30;
    next_block_percent = 20;
    fifo_cycles        = 160;
    egress_room        = 2;
    window_min         = 6'd9;
    snapshot_interval  = 32'd4;
    run_session();

    // Held expected bits on every advance, on the last shift before capture
    scenario_begin("compare_last_shift");
    mode    = MODE_STREAM;
    compare = 1'b1;
    part_en = 8'b0110_1001;
    random_lengths(6, 16);
    chain_len[0]       = CHAIN_LEN_WIDTH'(16);
    chain_len[6]       = CHAIN_LEN_WIDTH'(16);
    warmup             = 6'd3;
    num_patterns       = 14;
    source_percent     = 70;
    pair_block_percent = 40;
    next_block_percent = 60;
    held_expected      = 0;
    held_expected_last = 0;
    held_last_shifts   = 0;
    run_session();
    check(held_expected > 0, "advance held on expected bits in the test");
    check(held_expected_last > 0, "last shift held on expected bits in the test");
    check(held_last_shifts > 0, "last shift held by next_ok in the test");

    // Short chains beside long ones leave advances with no pop at all
    scenario_begin("compare_pads");
    mode    = MODE_STREAM;
    compare = 1'b1;
    random_lengths(1, 4);
    chain_len[2]   = CHAIN_LEN_WIDTH'(20);
    chain_len[5]   = CHAIN_LEN_WIDTH'(1);
    num_patterns   = 6;
    source_percent = 50;
    fifo_cycles    = 12;
    run_session();

    // One pattern: load 0 carries no expected bits, the final pass takes
    // the unload packet
    scenario_begin("compare_one_pattern");
    mode    = MODE_STREAM;
    compare = 1'b1;
    random_lengths(1, 12);
    warmup             = 6'd2;
    num_patterns       = 1;
    source_percent     = 40;
    pair_block_percent = 20;
    run_session();

    scenario_begin("compare_single_cell");
    mode    = MODE_STREAM;
    compare = 1'b1;
    for (int p = 0; p < NP; p++) chain_len[p] = CHAIN_LEN_WIDTH'(1);
    num_patterns       = 5;
    source_percent     = 50;
    pair_block_percent = 30;
    next_block_percent = 30;
    run_session();

    // Same budget as a stream session when the source keeps up
    scenario_begin("compare_budget");
    mode    = MODE_STREAM;
    compare = 1'b1;
    for (int p = 0; p < NP; p++) chain_len[p] = CHAIN_LEN_WIDTH'(MAX_CHAIN_LEN);
    budget_timing();
    run_session();
    check(window_worst <= BUDGET_WINDOW, $sformatf("compare budget window %0d cycles", window_worst
          ));
    check(int'(session_cycles) == budget_cycles, $sformatf(
          "compare budget session %0d shift cycles, stream %0d", session_cycles, budget_cycles));

    // ------------------------------------------------------------------------
    // Tester windows of exact length, then a capture that misses its window
    // ------------------------------------------------------------------------
    scenario_begin("tester_exact");
    mode    = MODE_TESTER;
    part_en = 8'b0000_1111;
    random_lengths(10, 20);
    warmup        = 6'd4;
    window_min    = 6'd20;
    capture_min   = 3;
    capture_max   = 12;
    pattern_count = 32'd7;
    mask_table[0] = '{pattern: 32'd3, part: 3'd2, valid: 1'b1, mask: 32'h00C0_0000};
    run_session();

    // Timeline with the shortest window, snapshots and table masks
    scenario_begin("tester_timeline");
    mode    = MODE_TESTER;
    part_en = 8'b1111_0000;
    random_lengths(5, 30);
    warmup            = 6'd6;
    window_min        = 6'd16;
    settle_fall       = 3'd1;
    settle_rise       = 3'd2;
    capture_min       = 3;
    capture_max       = 10;
    pattern_count     = 32'd9;
    snapshot_interval = 32'd4;
    mask_table[0]     = '{pattern: 32'd1, part: 3'd4, valid: 1'b1, mask: 32'h0000_0007};
    mask_table[1]     = '{pattern: 32'd4, part: 3'd5, valid: 1'b1, mask: 32'h0003_0000};
    mask_table[2]     = '{pattern: 32'd4, part: 3'd7, valid: 1'b1, mask: 32'h8000_0001};
    mask_table[3]     = '{pattern: 32'd8, part: 3'd6, valid: 1'b1, mask: 32'hFFFF_FFFF};
    run_session();

    scenario_begin("tester_min_window");
    mode    = MODE_TESTER;
    part_en = 8'b0011_1100;
    random_lengths(3, 12);
    warmup        = 6'd5;
    window_min    = 6'd6;
    settle_fall   = 3'd0;
    settle_rise   = 3'd0;
    capture_min   = 1;
    capture_max   = 3;
    pattern_count = 32'd6;
    run_session();

    // Scan enable cannot settle within the session warm-up
    scenario_begin("tester_miss_prep");
    mode    = MODE_TESTER;
    part_en = 8'b0000_0110;
    random_lengths(2, 6);
    warmup        = 6'd0;
    window_min    = 6'd3;
    settle_rise   = 3'd5;
    pattern_count = 32'd2;
    expect_miss   = 1'b1;
    run_session();

    // A mask-table walk longer than the window
    scenario_begin("tester_miss_walk");
    mode    = MODE_TESTER;
    part_en = 8'b1111_1111;
    random_lengths(2, 6);
    warmup        = 6'd2;
    window_min    = 6'd7;
    settle_fall   = 3'd0;
    settle_rise   = 3'd0;
    capture_min   = 1;
    capture_max   = 2;
    pattern_count = 32'd4;
    for (int e = 0; e < 8; e++) begin
      mask_table[e] = '{pattern: 32'd1, part: 3'(e), valid: 1'b1, mask: 32'(3 << e)};
    end
    expect_miss = 1'b1;
    run_session();

    scenario_begin("tester_miss");
    mode    = MODE_TESTER;
    part_en = 8'b0000_0011;
    random_lengths(4, 8);
    warmup        = 6'd2;
    window_min    = 6'd12;
    capture_min   = 20;
    fixed_capture = 1'b1;
    pattern_count = 32'd3;
    expect_miss   = 1'b1;
    run_session();

    // ------------------------------------------------------------------------
    // Abort: the shift clock stops inside a capture, then the clear step
    // ------------------------------------------------------------------------
    scenario_begin("abort_in_capture");
    mode = MODE_STREAM;
    random_lengths(4, 12);
    warmup       = 6'd3;
    num_patterns = 8;
    capture_min  = 10;
    capture_max  = 14;
    open_session(8, 0);
    wait (windows == 3 && start_toggled);
    @(negedge shift_clk);
    shift_enable = 1'b0;
    tb_phase     = T_OFF;
    run <= 1'b0;
    core_cycles(30);
    shift_enable = 1'b1;
    core_cycles(6);
    request_clear(clear_seen);
    check(clear_seen || stream_clear, "stream clear during the clear step");
    check(!advance && !scan_en && stim_pop == '0, "sequencer quiet after abort and clear");
    release_clear();
    close_session();

    // Run withdrawn in mid-load while the source is starved: nothing of the
    // proposed advance may be issued on the way to the halt. A compare
    // session holds expected bits in the stages until the clear step.
    abort_in_load("", 1'b0, 3);
    abort_in_load("compare_", 1'b1, 4);

    // Shift gates closed ahead of the run: observation steps for the
    // received advances only, also the one pending at the withdrawal
    abort_delivered("", 1'b0);
    abort_delivered("compare_", 1'b1);

    // ------------------------------------------------------------------------
    // Reset in mid-traffic, and a run request in the first cycle after it
    // ------------------------------------------------------------------------
    scenario_begin("reset_mid_load");
    mode = MODE_STREAM;
    random_lengths(20, 30);
    warmup       = 6'd4;
    num_patterns = 6;
    open_session(8, 0);
    wait (loads == 2 && advance_index == 7);
    @(negedge shift_clk);
    tb_phase = T_OFF;
    assert_reset();
    model_active = 1'b0;
    model_hold   = 1'b1;
    @(negedge shift_clk);
    tb_phase = T_IDLE;

    scenario_begin("first_cycle_after_reset");
    mode = MODE_LBIST;
    random_lengths(2, 10);
    pattern_count = 32'd5;
    release_reset();
    run_session(0);

    // ------------------------------------------------------------------------
    // Result
    // ------------------------------------------------------------------------
    $display(
        "wjr_seq_tb: budget window %0d shift cycles (target %0d), efficiency %0d.%02d%% at L=%0d",
        budget_window, BUDGET_WINDOW, (MAX_CHAIN_LEN * 100) / (MAX_CHAIN_LEN + budget_window),
        ((MAX_CHAIN_LEN * 10000) / (MAX_CHAIN_LEN + budget_window)) % 100, MAX_CHAIN_LEN);
    $display("wjr_seq_tb: budget session %0d advances in %0d shift cycles", budget_advances,
             budget_cycles);
    $display("wjr_seq_tb: LBIST basic longest window %0d, stream budget longest window %0d",
             lbist_windows, stream_windows);
    $display("wjr_seq_tb: held last shifts %0d, held last observation steps %0d", held_last_shifts,
             held_tail_steps);
    $display("wjr_seq_tb: %0d compared steps, %0d advances held on expected bits (%0d last shifts)",
             compares_all, held_expected, held_expected_last);
    if (errors == 0) begin
      $display("PASS wjr_seq_tb: %0d scenarios, %0d sessions, %0d checks", scenarios, sessions,
               checks);
      $finish;
    end else begin
      $fatal(1, "FAIL wjr_seq_tb: %0d errors in %0d checks", errors, checks);
    end
  end

  // Cycle watchdog for the whole run
  initial begin
    #(64'(GLOBAL_CYCLES) * 64'(SHIFT_HALF_PS) * 64'd2);
    $fatal(1, "FAIL wjr_seq_tb: global watchdog");
  end

endmodule
