// ============================================================================
// wjr_sig_tb.sv : Snapshot store, checkpoint compare and fail collector
// ============================================================================

module wjr_sig_tb;

  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
  import wjr_sig_pkg::*;

  localparam int P = NUM_PARTITIONS;
  localparam int SLOTS = SNAP_SLOTS;
  localparam int WINDOW_WORDS = 64;
  localparam int MAX_LEN = 40;
  localparam int CYCLE_LIMIT = 4_000_000;
  localparam int READY_WAIT = 200;
  localparam int ERROR_PRINT_LIMIT = 100;
  // Cycles with i_restart high and the snapshot not yet loaded
  localparam int RESTART_WAIT_MAX = 8;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic clk_s;
  logic clk_c;
  logic rst_s_n;
  logic rst_c_n;

  initial clk_s = 1'b0;
  always #5 clk_s = ~clk_s;
  initial clk_c = 1'b0;
  always #2.1 clk_c = ~clk_c;

  int unsigned core_cycles;
  always @(posedge clk_c) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > CYCLE_LIMIT) begin
      $display("FAIL wjr_sig_tb: cycle watchdog after %0d core cycles", core_cycles);
      $finish;
    end
  end

  // ==========================================================================
  // Configuration and stimulus
  // ==========================================================================
  logic        [                P-1:0]                      part_en;
  logic        [                P-1:0][CHAIN_LEN_WIDTH-1:0] chain_len;
  logic        [       SLOT_WIDTH-1:0]                      snap_select;
  ckpt_entry_t [  NUM_CHECKPOINTS-1:0]                      table_cfg;

  logic                                                     run;
  logic                                                     restart;
  logic                                                     clear;
  logic                                                     rd_en;
  logic        [WINDOW_ADDR_WIDTH-1:0]                      rd_addr;
  logic                                                     rec_ready;

  logic                                                     misr_clear;
  logic                                                     state_load;
  logic                                                     snap_start;
  logic                                                     snap_misr;
  logic        [    PATTERN_WIDTH-1:0]                      pattern_index;
  logic        [   SEED_PTR_WIDTH-1:0]                      seed_ptr;
  logic        [    PATTERN_WIDTH-1:0]                      reload_left;
  logic        [   MASK_POS_WIDTH-1:0]                      mask_ptr;
  logic        [    PATTERN_WIDTH-1:0]                      unload_index;
  logic        [  SHIFT_CNT_WIDTH-1:0]                      obs_step;
  logic        [                P-1:0]                      absorb;
  logic        [                P-1:0][     RING_WIDTH-1:0] ring;
  logic        [                P-1:0][   TOGGLE_WIDTH-1:0] toggle;
  logic        [                P-1:0][     MISR_WIDTH-1:0] misr;
  logic        [                P-1:0]                      golden_valid;
  logic        [                P-1:0]                      golden_match;
  logic        [                P-1:0][     MISR_WIDTH-1:0] golden_sig;

  // ==========================================================================
  // Units under test
  // ==========================================================================
  logic                                                     restart_ready;
  logic        [ SLOT_COUNT_WIDTH-1:0]                      snap_count;
  logic        [    PATTERN_WIDTH-1:0]                      restart_pattern;
  logic        [   SEED_PTR_WIDTH-1:0]                      restart_seed_ptr;
  logic        [    PATTERN_WIDTH-1:0]                      restart_reload_left;
  logic        [   MASK_POS_WIDTH-1:0]                      restart_mask_ptr;
  logic        [                P-1:0][     RING_WIDTH-1:0] restart_ring;
  logic        [                P-1:0][   TOGGLE_WIDTH-1:0] restart_toggle;
  logic        [                P-1:0][     MISR_WIDTH-1:0] restart_misr;
  logic        [                P-1:0]                      ckpt_valid;
  logic        [                P-1:0]                      ckpt_match;
  logic        [                P-1:0][  PATTERN_WIDTH-1:0] ckpt_pattern;
  logic        [                P-1:0][     STEP_WIDTH-1:0] ckpt_step;
  logic        [                P-1:0][     MISR_WIDTH-1:0] ckpt_signature;
  logic        [   APB_DATA_WIDTH-1:0]                      rd_data;
  logic        [   APB_DATA_WIDTH-1:0]                      snap_status;
  logic                                                     snap_overflow;

  logic        [                P-1:0]                      golden_pass;
  logic        [                P-1:0]                      golden_fail;
  logic                                                     settled;
  logic                                                     clear_ack;
  logic                                                     rec_valid;
  fail_rec_t                                                rec_data;

  wjr_sig u_sig (
    .i_clk                (clk_s),
    .i_rst_n              (rst_s_n),
    .i_core_clk           (clk_c),
    .i_core_rst_n         (rst_c_n),
    .i_part_en            (part_en),
    .i_chain_len          (chain_len),
    .i_snap_select        (snap_select),
    .i_checkpoint         (table_cfg),
    .i_run                (run),
    .i_restart            (restart),
    .i_clear              (clear),
    .o_restart_ready      (restart_ready),
    .o_snap_count         (snap_count),
    .i_misr_clear         (misr_clear),
    .i_state_load         (state_load),
    .i_snap_start         (snap_start),
    .i_snap_misr          (snap_misr),
    .i_pattern_index      (pattern_index),
    .i_seed_ptr           (seed_ptr),
    .i_reload_left        (reload_left),
    .i_mask_ptr           (mask_ptr),
    .i_unload_index       (unload_index),
    .i_obs_step           (obs_step),
    .i_misr_absorb        (absorb),
    .i_ring_state         (ring),
    .i_toggle_state       (toggle),
    .i_misr               (misr),
    .o_restart_pattern    (restart_pattern),
    .o_restart_seed_ptr   (restart_seed_ptr),
    .o_restart_reload_left(restart_reload_left),
    .o_restart_mask_ptr   (restart_mask_ptr),
    .o_restart_ring       (restart_ring),
    .o_restart_toggle     (restart_toggle),
    .o_restart_misr       (restart_misr),
    .o_ckpt_valid         (ckpt_valid),
    .o_ckpt_match         (ckpt_match),
    .o_ckpt_pattern       (ckpt_pattern),
    .o_ckpt_step          (ckpt_step),
    .o_ckpt_signature     (ckpt_signature),
    .i_snap_rd_en         (rd_en),
    .i_snap_rd_addr       (rd_addr),
    .o_snap_rd_data       (rd_data),
    .o_snap_status        (snap_status),
    .o_snap_overflow      (snap_overflow)
  );

  logic [PATTERN_WIDTH-1:0] pattern_count;

  wjr_fail_collect u_fail_collect (
    .i_clk           (clk_s),
    .i_rst_n         (rst_s_n),
    .i_core_clk      (clk_c),
    .i_core_rst_n    (rst_c_n),
    .i_mode          (MODE_LBIST),
    .i_part_en       (part_en),
    .i_chain_len     (chain_len),
    .i_pattern_count (pattern_count),
    .i_compare_valid (golden_valid),
    .i_compare_match (golden_match),
    .i_misr          (golden_sig),
    .i_ckpt_valid    (ckpt_valid),
    .i_ckpt_match    (ckpt_match),
    .i_ckpt_pattern  (ckpt_pattern),
    .i_ckpt_step     (ckpt_step),
    .i_ckpt_signature(ckpt_signature),
    .i_compare       (1'b0),
    .i_unload_index  (unload_index),
    .i_obs_step      (obs_step),
    .i_cmp_valid     ('0),
    .i_cmp_diff      ('0),
    .o_golden_pass   (golden_pass),
    .o_golden_fail   (golden_fail),
    .o_cmp_status    (),
    .o_cmp_fail      (),
    .o_settled       (settled),
    .i_clear         (clear),
    .o_clear_ack     (clear_ack),
    .o_rec_valid     (rec_valid),
    .i_rec_ready     (rec_ready),
    .o_rec_data      (rec_data)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // The MISR stand-in depends only on the step it absorbed, so a restart
  // from a snapshot reproduces the signatures of the original run.
  logic [63:0] salt;

  function automatic logic [63:0] mix(input logic [63:0] value);
    logic [63:0] x;
    x = value + 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  function automatic logic [63:0] misr_after(input int p, input int u, input int i);
    return mix(salt ^ {32'(u), 16'(i), 8'(p), 8'h5A});
  endfunction

  typedef struct {
    logic [RING_WIDTH-1:0]   ring;
    logic [TOGGLE_WIDTH-1:0] toggle;
    logic [MISR_WIDTH-1:0]   misr;
  } part_snap_t;

  typedef struct {
    part_snap_t                part[P];
    logic [P-1:0]              active;
    logic [31:0]               pattern;
    logic [31:0]               reload_left;
    logic [SEED_PTR_WIDTH-1:0] seed_ptr;
    logic [MASK_POS_WIDTH-1:0] mask_ptr;
    logic [P-1:0]              used;
    logic [CKPT_PTR_WIDTH-1:0] ptr[P];
  } snap_t;

  typedef struct {
    int          part;
    int          kind;
    logic [31:0] pattern;
    int          step;
    logic [63:0] signature;
  } record_t;

  typedef struct {
    logic [31:0] pattern;
    int          step;
    logic [63:0] signature;
    logic        match;
  } compare_t;

  snap_t    store                 [SLOTS];
  int       model_count;
  bit       model_overflow;
  int       dropped_expected;
  int       dropped_seen;
  snap_t    open_snap;
  bit       open_valid;

  // Eligible entries of each partition in table order, and the walk position
  int       own_list              [    P] [$];
  int       walk_pos              [    P];
  record_t  expected_records      [    $];
  record_t  seen_records          [    $];
  compare_t expected_compares     [    P] [$];
  int       errors;
  int       compares_seen;
  int       mismatch_cycles_multi;
  int       queued_groups;
  int       max_queue;
  int       queue_level;
  int       behind_skips;
  int       skip_samples;
  int       restart_waits         [    $];
  int       replayed_reads;
  int       checked_burst_reads;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR wjr_sig_tb: %s (time %0t)", message, $time);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("ERROR wjr_sig_tb: more than %0d errors, later ones are counted but not printed",
               ERROR_PRINT_LIMIT);
    end
  endfunction

  // The first invalid entry ends the table
  function automatic void build_lists();
    int table_end;
    table_end = NUM_CHECKPOINTS;
    for (int e = NUM_CHECKPOINTS - 1; e >= 0; e--) begin
      if (!table_cfg[e].valid) table_end = e;
    end
    for (int p = 0; p < P; p++) begin
      own_list[p].delete();
      for (int e = 0; e < table_end; e++) begin
        if ((int'(table_cfg[e].part) == p) && (int'(table_cfg[e].step) < int'(chain_len[p]))) begin
          own_list[p].push_back(e);
        end
      end
    end
  endfunction

  function automatic void model_ptr(input int p, output logic used,
                                    output logic [CKPT_PTR_WIDTH-1:0] ptr);
    used = walk_pos[p] >= own_list[p].size();
    ptr  = used ? '0 : CKPT_PTR_WIDTH'(own_list[p][walk_pos[p]]);
  endfunction

  // Restores the walk position from a stored pointer
  function automatic void walk_from(input int p, input logic used,
                                    input logic [CKPT_PTR_WIDTH-1:0] ptr);
    walk_pos[p] = own_list[p].size();
    if (!used) begin
      foreach (own_list[p][n]) begin
        if (own_list[p][n] == int'(ptr)) begin
          walk_pos[p] = n;
        end
      end
    end
  endfunction

  // One shift cycle of the walk of partition p: an entry whose pattern is
  // behind the unload is skipped, one per cycle, else an absorbed step that
  // matches the entry is compared
  function automatic void model_step(input int p, input int u, input bit absorbed, input int i);
    int              e;
    logic     [63:0] observed;
    compare_t        compare;
    record_t         record;
    if (walk_pos[p] >= own_list[p].size()) return;
    e = own_list[p][walk_pos[p]];
    if (int'(table_cfg[e].pattern) < u) begin
      walk_pos[p]++;
      behind_skips++;
      return;
    end
    if (absorbed && (int'(table_cfg[e].pattern) == u) && (int'(table_cfg[e].step) == i)) begin
      observed          = misr_after(p, u, i);
      compare.pattern   = 32'(u);
      compare.step      = i;
      compare.signature = observed;
      compare.match     = (observed == table_cfg[e].expected);
      expected_compares[p].push_back(compare);
      if (!compare.match) begin
        record.part      = p;
        record.kind      = int'(FAIL_KIND_CHECKPOINT);
        record.pattern   = 32'(u);
        record.step      = i;
        record.signature = observed;
        expected_records.push_back(record);
      end
      walk_pos[p]++;
    end
  endfunction

  // ==========================================================================
  // Checkpoint monitor
  // ==========================================================================
  always @(posedge clk_s) begin
    if (rst_s_n) begin
      if ($countones(ckpt_valid & ~ckpt_match & part_en) > 1) begin
        mismatch_cycles_multi++;
      end
      // A group that waits behind another in the fail collector
      if (u_fail_collect.u_group_queue.group_push) begin
        queued_groups++;
      end
      queue_level = int'(32'(u_fail_collect.u_group_queue.group_wr_r)
                        - 32'(u_fail_collect.u_group_queue.group_rd_r));
      if (queue_level > max_queue) begin
        max_queue = queue_level;
      end
      for (int p = 0; p < P; p++) begin
        if (ckpt_valid[p]) begin
          compares_seen++;
          if (expected_compares[p].size() == 0) begin
            fail($sformatf("partition %0d compared a checkpoint the model does not expect", p));
          end else begin
            compare_t want;
            want = expected_compares[p].pop_front();
            if ((ckpt_pattern[p] != want.pattern) || (int'(ckpt_step[p]) != want.step)
                || (ckpt_signature[p] != want.signature) || (ckpt_match[p] != want.match)) begin
              fail($sformatf(
                   "partition %0d compare got %0d/%0d %h %b, want %0d/%0d %h %b",
                   p,
                   ckpt_pattern[p],
                   ckpt_step[p],
                   ckpt_signature[p],
                   ckpt_match[p],
                   want.pattern,
                   want.step,
                   want.signature,
                   want.match
                   ));
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Fail record sink
  // ==========================================================================
  always @(posedge clk_c) begin
    rec_ready <= slow_sink ? ($urandom_range(0, 3) == 0) : ($urandom_range(0, 3) != 0);
    if (rst_c_n && rec_valid && rec_ready) begin
      record_t record;
      record.part      = int'(rec_data.part);
      record.kind      = int'(rec_data.kind);
      record.pattern   = rec_data.pattern;
      record.step      = int'(rec_data.step);
      record.signature = rec_data.signature;
      seen_records.push_back(record);
    end
    if (rst_c_n && snap_overflow) begin
      dropped_seen++;
    end
  end

  function automatic string record_key(input record_t r);
    return $sformatf("%0d:%0d:%08h:%03d:%016h", r.part, r.kind, r.pattern, r.step, r.signature);
  endfunction

  task automatic check_records(input string label);
    string want[$];
    string got [$];
    foreach (expected_records[n]) want.push_back(record_key(expected_records[n]));
    foreach (seen_records[n]) got.push_back(record_key(seen_records[n]));
    // Records leave in compare order, one cycle's records by partition
    if (want.size() != got.size()) begin
      fail($sformatf("%s: %0d fail records, want %0d", label, got.size(), want.size()));
    end else begin
      foreach (want[n]) begin
        if (want[n] != got[n]) begin
          fail($sformatf("%s: record %s, want %s", label, got[n], want[n]));
        end
      end
    end
    // Each partition's records in compare order, golden records last
    begin
      int last_checkpoint;
      int first_golden;
      last_checkpoint = -1;
      first_golden    = seen_records.size();
      foreach (seen_records[n]) begin
        if (seen_records[n].kind == int'(FAIL_KIND_CHECKPOINT)) last_checkpoint = n;
        else if (first_golden == seen_records.size()) first_golden = n;
        for (int m = 0; m < n; m++) begin
          if ((seen_records[m].part == seen_records[n].part)
              && (seen_records[m].kind == seen_records[n].kind)
              && ((seen_records[m].pattern > seen_records[n].pattern)
              || ((seen_records[m].pattern == seen_records[n].pattern)
              && (seen_records[m].step >= seen_records[n].step)))) begin
            fail($sformatf(
                 "%s: record %0d of partition %0d out of order", label, n, seen_records[n].part));
          end
        end
      end
      if (last_checkpoint > first_golden)
        fail({label, ": golden record before a checkpoint record"});
    end
    expected_records.delete();
    seen_records.delete();
    for (int p = 0; p < P; p++) begin
      if (expected_compares[p].size() != 0) begin
        fail($sformatf(
             "%s: partition %0d missed %0d compares", label, p, expected_compares[p].size()));
        expected_compares[p].delete();
      end
    end
  endtask

  // ==========================================================================
  // Shift-side sequencer stand-in
  // ==========================================================================
  // A session is planned as a list of shift cycles and then driven by one
  // loop, so that the simulator does not copy the driver into every caller.
  typedef struct {
    bit observe;
    int step;
    int unload;
    bit observed;
    bit take;
    bit misr_event;
    bit start_fresh;
    bit start_restart;
    bit new_load;
    int pattern;
    bit golden;
    bit loaded;
  } cycle_t;

  cycle_t                         plan      [$];
  logic   [P-1:0][MISR_WIDTH-1:0] misr_next;

  function automatic cycle_t quiet(input int unload);
    cycle_t c;
    c        = '{default: 0};
    c.unload = unload;
    return c;
  endfunction

  // Loads first to last and the final pass. A stop point ends the session in
  // the middle of that load, as an abort does.
  function automatic void plan_patterns(input int first, input int count, input int interval,
                                        input bit restarted, input bit stalls, input int stop_at);
    int     len;
    int     unload;
    cycle_t c;
    len = 0;
    for (int p = 0; p < P; p++) begin
      if (part_en[p] && (int'(chain_len[p]) > len)) len = int'(chain_len[p]);
    end
    plan.delete();
    c               = quiet(first);
    c.start_fresh   = !restarted;
    c.start_restart = restarted;
    c.new_load      = 1'b1;
    c.pattern       = first;
    plan.push_back(c);
    repeat (2) plan.push_back(quiet(first));
    unload = first;
    for (int k = first; k <= count; k++) begin
      bit final_pass;
      bit observed;
      bit take;
      final_pass = (k == count);
      observed   = (k != first);
      take       = !final_pass && (interval != 0) && (k != 0) && (k % interval == 0);
      for (int a = 0; a < len; a++) begin
        if ((k == stop_at) && (a == len / 2 + 1)) return;
        c          = quiet(unload);
        c.observe  = (a != 0);
        c.step     = a - 1;
        c.observed = observed;
        c.take     = take && (a == 0);
        c.new_load = (a == 0) && !final_pass;
        c.loaded   = (a == 0) && restarted && (k == first);
        c.pattern  = k;
        plan.push_back(c);
        if (stalls) begin
          repeat ($urandom_range(0, 1) * $urandom_range(0, 2)) plan.push_back(quiet(unload));
        end
      end
      c          = quiet(unload);
      c.observe  = 1'b1;
      c.step     = len - 1;
      c.observed = observed;
      plan.push_back(c);
      c            = quiet(unload);
      c.misr_event = take;
      plan.push_back(c);
      repeat ($urandom_range(2, 6)) plan.push_back(quiet(unload));
      unload = k;
    end
    repeat (4) plan.push_back(quiet(unload));
  endfunction

  // Drives one shift cycle: the values set here are seen at the next edge
  task automatic shift_cycle(input cycle_t c);
    logic [P-1:0]                   absorb_now;
    logic [P-1:0][  RING_WIDTH-1:0] ring_now;
    logic [P-1:0][TOGGLE_WIDTH-1:0] toggle_now;
    for (int p = 0; p < P; p++) begin
      ring_now[p]   = {$urandom, $urandom};
      toggle_now[p] = 16'($urandom);
      absorb_now[p] = c.observe && c.observed && part_en[p] && (c.step < int'(chain_len[p]));
    end
    if (c.loaded) begin
      // The first load of a restart starts from the loaded state
      ring_now   = restart_ring;
      toggle_now = restart_toggle;
      pattern_index <= restart_pattern;
      seed_ptr      <= restart_seed_ptr;
      reload_left   <= restart_reload_left;
      mask_ptr      <= restart_mask_ptr;
    end else if (c.new_load) begin
      pattern_index <= 32'(c.pattern);
      seed_ptr      <= SEED_PTR_WIDTH'($urandom);
      reload_left   <= $urandom;
      mask_ptr      <= MASK_POS_WIDTH'($urandom_range(0, 16));
    end
    ring         <= ring_now;
    toggle       <= toggle_now;
    misr         <= misr_next;
    absorb       <= absorb_now;
    obs_step     <= SHIFT_CNT_WIDTH'(c.step);
    unload_index <= 32'(c.unload);
    snap_start   <= c.take;
    snap_misr    <= c.misr_event;
    misr_clear   <= c.start_fresh;
    state_load   <= c.start_restart;
    golden_valid <= c.golden ? part_en : '0;
    @(posedge clk_s);

    // The MISR moves one cycle after the absorb, as in the slice
    for (int p = 0; p < P; p++) begin
      if (c.start_fresh) begin
        misr_next[p] = '0;
      end else if (c.start_restart) begin
        misr_next[p] = restart_misr[p];
      end else if (absorb_now[p]) begin
        misr_next[p] = misr_after(p, c.unload, c.step);
      end
    end

    // Snapshot bookkeeping on the values of the cycle just driven
    if (c.take) begin
      if (model_count < SLOTS) begin
        open_valid            = 1'b1;
        open_snap.active      = part_en;
        open_snap.pattern     = pattern_index;
        open_snap.reload_left = reload_left;
        open_snap.seed_ptr    = seed_ptr;
        open_snap.mask_ptr    = mask_ptr;
        for (int p = 0; p < P; p++) begin
          open_snap.part[p].ring   = ring[p];
          open_snap.part[p].toggle = toggle[p];
        end
      end else begin
        model_overflow = 1'b1;
        dropped_expected++;
      end
    end
    if (c.misr_event && open_valid) begin
      for (int p = 0; p < P; p++) begin
        open_snap.part[p].misr = misr[p];
        if (part_en[p]) begin
          model_ptr(p, open_snap.used[p], open_snap.ptr[p]);
        end else begin
          open_snap.used[p] = 1'b0;
          open_snap.ptr[p]  = '0;
        end
      end
      store[model_count] = open_snap;
      model_count++;
      open_valid = 1'b0;
      // A pointer sampled in the middle of a run of skips
      for (int p = 0; p < P; p++) begin
        if (part_en[p] && (walk_pos[p] < own_list[p].size())
            && (int'(table_cfg[own_list[p][walk_pos[p]]].pattern) < c.unload)) begin
          skip_samples++;
        end
      end
    end

    // The walks move after the snapshot has sampled their pointers, and not
    // in the start cycle
    if (!c.start_fresh && !c.start_restart) begin
      for (int p = 0; p < P; p++) begin
        model_step(p, c.unload, absorb_now[p], c.step);
      end
    end
  endtask

  // After the last planned cycle the MISR takes its last absorbed step and
  // the absorbs stop, as when a session is cut in the middle of a load
  task automatic drive_plan();
    while (plan.size() != 0) begin
      shift_cycle(plan.pop_front());
    end
    absorb <= '0;
    misr   <= misr_next;
    @(posedge clk_s);
  endtask

  // ==========================================================================
  // Core-side stand-ins
  // ==========================================================================
  // Window read with the register file timing: enable in the setup cycle and
  // through the access, data taken in the first access cycle. The enable
  // stays high for a read that follows at once, as with back-to-back APB
  // transfers, and window_idle drops it.
  task automatic window_read(input int word, output logic [31:0] data);
    rd_en   <= 1'b1;
    rd_addr <= WINDOW_ADDR_WIDTH'(word);
    @(posedge clk_c);
    @(posedge clk_c);
    data = rd_data;
    @(posedge clk_c);
  endtask

  task automatic window_idle();
    rd_en <= 1'b0;
    @(posedge clk_c);
  endtask

  function automatic logic [31:0] expected_word(input int slot, input int word);
    snap_t        s;
    logic  [31:0] value;
    if (slot >= model_count) return '0;
    s     = store[slot];
    value = '0;
    if (word == 0) return s.pattern;
    if (word == 1) begin
      value[3:0]   = s.seed_ptr;
      value[12:8]  = s.mask_ptr;
      value[16+:P] = s.used;
      return value;
    end
    if (word == 2) return s.reload_left;
    if (word == 3) begin
      for (int p = 0; p < P; p++) value[4*p+:4] = s.ptr[p];
      return value;
    end
    for (int p = 0; p < P; p++) begin
      if ((word >= 4 + 6 * p) && (word < 10 + 6 * p)) begin
        if (!s.active[p]) return '0;
        case (word - 4 - 6 * p)
          0:       return s.part[p].ring[31:0];
          1:       return s.part[p].ring[63:32];
          2:       return 32'(s.part[p].toggle);
          3:       return s.part[p].misr[31:0];
          4:       return s.part[p].misr[63:32];
          default: return '0;
        endcase
      end
    end
    return '0;
  endfunction

  task automatic check_status(input string label);
    if ((int'(snap_status[5:0]) != model_count) || (snap_status[8] != model_overflow)
        || (snap_status[31:9] != '0) || (snap_status[7:6] != '0)) begin
      fail($sformatf(
           "%s: SNAP_STATUS %h, want count %0d overflow %0d",
           label,
           snap_status,
           model_count,
           model_overflow
           ));
    end
    if (int'(snap_count) != model_count) begin
      fail($sformatf("%s: count port %0d, want %0d", label, snap_count, model_count));
    end
  endtask

  // Reads every word of every slot through the window
  task automatic check_store(input string label);
    logic [31:0] data;
    logic [31:0] want;
    for (int slot = 0; slot < SLOTS; slot++) begin
      snap_select = SLOT_WIDTH'(slot);
      @(posedge clk_c);
      for (int word = 0; word < WINDOW_WORDS; word++) begin
        window_read(word, data);
        want = expected_word(slot, word);
        if (data !== want) begin
          fail($sformatf("%s: slot %0d word %0d reads %h, want %h", label, slot, word, data, want));
        end
      end
    end
    window_idle();
  endtask

  // Checks every read of a burst, one cycle after it, and counts the cycles
  // of a restart that wait for the snapshot
  bit                           burst_check;
  bit                           last_rd_en;
  logic [WINDOW_ADDR_WIDTH-1:0] last_rd_addr;
  int                           load_wait;

  always @(posedge clk_c) begin
    if (rst_c_n && burst_check && last_rd_en) begin
      checked_burst_reads++;
      if (rd_data !== expected_word(int'(snap_select), int'(last_rd_addr))) begin
        fail($sformatf(
             "slot %0d word %0d read during the restart load: %h, want %h",
             snap_select,
             last_rd_addr,
             rd_data,
             expected_word(
                 int'(snap_select), int'(last_rd_addr)
             )
             ));
      end
    end
    if (rst_c_n && u_sig.u_read.issue && rd_en) begin
      replayed_reads++;
    end
    if (rst_c_n && restart && !restart_ready) begin
      load_wait++;
    end
    last_rd_en   = rd_en;
    last_rd_addr = rd_addr;
  end

  // Back-to-back window transfers of three cycles each, with one TAP read
  // that takes the setup cycle of a transfer, as the register file issues
  // them. The restart rises with the last cycle of a transfer, or at a
  // random point of it.
  task automatic restart_under_reads(input bit worst_phase, input bit with_tap);
    int rise_transfer;
    int rise_cycle;
    int tap_transfer;
    int after_ready;
    load_wait     = 0;
    rise_transfer = $urandom_range(1, 3);
    rise_cycle    = worst_phase ? 2 : $urandom_range(0, 2);
    tap_transfer  = with_tap ? rise_transfer + (worst_phase ? 1 : $urandom_range(0, 2)) : -1;
    after_ready   = 0;
    burst_check   = 1'b1;
    for (int transfer = 0; after_ready < 2; transfer++) begin
      int word;
      int cycles;
      word   = $urandom_range(0, WINDOW_WORDS - 1);
      cycles = 3;
      if (transfer == tap_transfer) begin
        // The TAP read takes the setup cycle, and the access takes one more
        rd_en   <= 1'b1;
        rd_addr <= WINDOW_ADDR_WIDTH'($urandom_range(0, WINDOW_WORDS - 1));
        @(posedge clk_c);
      end
      for (int n = 0; n < cycles; n++) begin
        rd_en   <= 1'b1;
        rd_addr <= WINDOW_ADDR_WIDTH'(word);
        if ((transfer == rise_transfer) && (n == rise_cycle)) restart <= 1'b1;
        @(posedge clk_c);
      end
      if (restart && restart_ready) after_ready++;
      if (transfer > 40) begin
        fail("restart ready never rose under window reads");
        break;
      end
    end
    rd_en <= 1'b0;
    @(posedge clk_c);
    @(posedge clk_c);
    burst_check = 1'b0;
    restart_waits.push_back(load_wait);
    if (load_wait > RESTART_WAIT_MAX) begin
      fail($sformatf(
           "restart load waited %0d cycles under window reads, bound %0d",
           load_wait,
           RESTART_WAIT_MAX
           ));
    end
  endtask

  task automatic check_restart_values(input int slot);
    snap_t s;
    s = store[slot];
    if ((restart_pattern != s.pattern) || (restart_seed_ptr != s.seed_ptr)
        || (restart_reload_left != s.reload_left) || (restart_mask_ptr != s.mask_ptr)) begin
      fail($sformatf(
           "restart global %0d %0d %0d %0d, want %0d %0d %0d %0d",
           restart_pattern,
           restart_seed_ptr,
           restart_reload_left,
           restart_mask_ptr,
           s.pattern,
           s.seed_ptr,
           s.reload_left,
           s.mask_ptr
           ));
    end
    for (int p = 0; p < P; p++) begin
      if (s.active[p] && ((restart_ring[p] != s.part[p].ring)
          || (restart_toggle[p] != s.part[p].toggle) || (restart_misr[p] != s.part[p].misr))) begin
        fail($sformatf("restart state of partition %0d differs from slot %0d", p, slot));
      end
      if (!s.active[p] && ((restart_ring[p] != '0) || (restart_toggle[p] != '0)
          || (restart_misr[p] != '0))) begin
        fail($sformatf("restart state of partition %0d, inactive in slot %0d, is not zero", p, slot
             ));
      end
    end
  endtask

  // ==========================================================================
  // Sessions
  // ==========================================================================
  int pattern_total;
  int restart_rounds;

  task automatic new_config(input int patterns, input bit dense_table);
    int last_pos  [P];
    int table_end;
    int busy      [2];
    table_end = ($urandom_range(0, 2) == 0) ? $urandom_range(4, NUM_CHECKPOINTS - 1) :
        NUM_CHECKPOINTS;
    part_en = '0;
    while (part_en == '0) part_en = P'($urandom) | P'($urandom);
    busy[0]          = $urandom_range(0, P - 1);
    busy[1]          = $urandom_range(0, P - 1);
    part_en[busy[0]] = 1'b1;
    part_en[busy[1]] = 1'b1;
    for (int p = 0; p < P; p++) begin
      chain_len[p] = CHAIN_LEN_WIDTH'($urandom_range(1, MAX_LEN));
      last_pos[p]  = -16;
    end
    // Entries in table order, each partition ascending and 16 steps apart,
    // some shared by two partitions on one step, some past the chain end
    for (int e = 0; e < NUM_CHECKPOINTS; e++) begin
      int p;
      int u;
      int i;
      int pos;
      // Mostly two busy partitions, so that each has several entries
      p = ($urandom_range(0, 3) != 0) ? busy[$urandom_range(0, 1)] : $urandom_range(0, P - 1);
      if ((e < 3) && ($countones(part_en) >= e + 1)) begin
        // Two active partitions that both mismatch on one step, and a third
        // one on the next step, so that a group waits behind another
        int short_len;
        int lowest;
        lowest = (e == 0) ? 0 : int'(table_cfg[e-1].part) + 1;
        p      = -1;
        for (int n = P - 1; n >= lowest; n--) begin
          if (part_en[n]) p = n;
        end
        if (e == 0) begin
          short_len = MAX_LEN;
          for (int n = 0; n < P; n++) begin
            if (part_en[n] && (int'(chain_len[n]) < short_len)) short_len = int'(chain_len[n]);
          end
          u = $urandom_range(patterns / 2, patterns - 1);
          i = $urandom_range(0, (short_len > 1) ? short_len - 2 : 0);
        end else begin
          u = int'(table_cfg[0].pattern);
          i = int'(table_cfg[0].step) + ((e == 2) ? 1 : 0);
        end
        table_cfg[e].valid    = 1'b1;
        table_cfg[e].part     = 3'(p);
        table_cfg[e].pattern  = 32'(u);
        table_cfg[e].step     = 8'(i);
        table_cfg[e].expected = ~misr_after(p, u, i);
        last_pos[p]           = u * int'(chain_len[p]) + i;
        continue;
      end
      if ((e > 0) && dense_table && ($urandom_range(
              0, 2
          ) == 0) && (int'(table_cfg[e-1].part) != P - 1)) begin
        // Same step as the entry before, or one or two steps later, on
        // another partition, so that compare groups follow each other
        p = int'(table_cfg[e-1].part) + 1 + $urandom_range(0, P - 2 - int'(table_cfg[e-1].part));
        u = int'(table_cfg[e-1].pattern);
        i = int'(table_cfg[e-1].step) + $urandom_range(0, 2);
      end else begin
        // Mostly a few patterns after the partition's last checkpoint
        u = (last_pos[p] < 0) ? $urandom_range(0, patterns / 3) :
            last_pos[p] / int'(chain_len[p]) + $urandom_range(0, 5);
        if (u > patterns - 1) u = $urandom_range(0, patterns - 1);
        i = $urandom_range(0, int'(chain_len[p]) + 3);
      end
      pos = u * int'(chain_len[p]) + i;
      if ((last_pos[p] >= 2 * int'(chain_len[p])) && ($urandom_range(0, 2) == 0)) begin
        // Out of order: a pattern already passed, which the walk skips
        u   = last_pos[p] / int'(chain_len[p]) - 1;
        i   = $urandom_range(0, int'(chain_len[p]) - 1);
        pos = -1;
      end else if (pos < last_pos[p] + 16) begin
        // Too close to the last checkpoint: moved past the chain end, where
        // it is never observed
        i   = int'(chain_len[p]) + $urandom_range(0, 3);
        pos = -1;
      end
      table_cfg[e].valid = (e != table_end);
      table_cfg[e].part = 3'(p);
      table_cfg[e].pattern = 32'(u);
      table_cfg[e].step = 8'(i);
      table_cfg[e].expected = ($urandom_range(0, 1) == 0) ? misr_after(p, u, i) :
          misr_after(p, u, i) ^ 64'(1 << $urandom_range(0, 63));
      if (pos >= 0) last_pos[p] = pos;
    end
    for (int p = 0; p < P; p++) begin
      golden_sig[p] = {$urandom, $urandom};
    end
    build_lists();
  endtask

  // Every partition mismatches in two waves. In each wave the first half
  // compares on one step and the others one step apart after it, so the
  // fail collector queues more than two groups behind the first.
  task automatic new_config_burst(input int patterns);
    int u;
    int group;
    int base  [2];
    group   = P / 2;
    part_en = '1;
    for (int p = 0; p < P; p++) begin
      chain_len[p] = CHAIN_LEN_WIDTH'($urandom_range(20, MAX_LEN));
    end
    u       = $urandom_range(2, patterns - 3);
    base[0] = $urandom_range(0, 8);
    base[1] = $urandom_range(0, 8);
    for (int e = 0; e < NUM_CHECKPOINTS; e++) begin
      int p;
      int wave;
      int i;
      p                     = e % P;
      wave                  = e / P;
      i                     = base[wave%2] + ((p >= group) ? p - group + 1 : 0);
      table_cfg[e].valid    = (e < 2 * P);
      table_cfg[e].part     = 3'(p);
      table_cfg[e].pattern  = 32'(u + 2 * wave);
      table_cfg[e].step     = 8'(i);
      table_cfg[e].expected = misr_after(p, u + 2 * wave, i) ^ 64'(1 << $urandom_range(0, 63));
    end
    for (int p = 0; p < P; p++) golden_sig[p] = {$urandom, $urandom};
    build_lists();
  endtask

  // One partition compares near the end of its unload and then finds runs
  // of entries whose patterns are already behind, each run followed by an
  // entry 16 to 19 steps after the compare before it. On the longest chain
  // the snapshot samples its pointer inside a run. On a chain 10 cells
  // shorter than the longest the run goes on in cycles without an absorb.
  int behind_calls;

  task automatic new_config_behind(input int patterns);
    int q;
    int u;
    int s;
    int e;
    int len;
    int position;
    part_en    = P'($urandom);
    q          = $urandom_range(0, P - 1);
    part_en[q] = 1'b1;
    for (int p = 0; p < P; p++) chain_len[p] = CHAIN_LEN_WIDTH'($urandom_range(1, MAX_LEN));
    len          = (behind_calls % 2 == 0) ? MAX_LEN : MAX_LEN - 10;
    chain_len[q] = CHAIN_LEN_WIDTH'(len);
    if (len < MAX_LEN) begin
      int longest;
      longest            = (q + 1) % P;
      part_en[longest]   = 1'b1;
      chain_len[longest] = CHAIN_LEN_WIDTH'(MAX_LEN);
    end
    behind_calls++;
    u = $urandom_range(3, patterns - 8);
    s = len - 1 - $urandom_range(0, 4);
    e = 0;
    while (e < NUM_CHECKPOINTS) begin
      int runs;
      table_cfg[e].valid    = 1'b1;
      table_cfg[e].part     = 3'(q);
      table_cfg[e].pattern  = 32'(u);
      table_cfg[e].step     = 8'(s);
      table_cfg[e].expected = misr_after(q, u, s) ^ 64'($urandom_range(0, 1));
      e++;
      runs = $urandom_range(4, 8);
      for (int n = 0; (n < runs) && (e < NUM_CHECKPOINTS - 1); n++) begin
        table_cfg[e].valid    = 1'b1;
        table_cfg[e].part     = 3'(q);
        table_cfg[e].pattern  = 32'($urandom_range(0, u - 1));
        table_cfg[e].step     = 8'($urandom_range(0, len - 1));
        table_cfg[e].expected = {$urandom, $urandom};
        e++;
      end
      position = u * len + s + 16 + $urandom_range(0, 3);
      u        = position / len;
      s        = position % len;
    end
    for (int p = 0; p < P; p++) golden_sig[p] = {$urandom, $urandom};
    build_lists();
  endtask

  // Core side of a session: restart load, run, end and clear
  task automatic session(input int first, input int patterns, input int interval,
                         input bit restarted, input int stop_at, input bit stalls,
                         input bit reset_at_stop, input string label);
    int wait_cycles;
    bit complete;
    pattern_count = 32'(patterns);
    pattern_total += patterns - first;
    complete = stop_at > patterns;
    if (restarted) begin
      // The restart load meets SNAP_DATA reads in every cycle
      restart_under_reads(restart_rounds == 0, restart_rounds % 2 == 0);
      restart_rounds++;
      wait_cycles = 0;
      while (!restart_ready && (wait_cycles < READY_WAIT)) begin
        @(posedge clk_c);
        wait_cycles++;
      end
      if (!restart_ready) fail("restart ready never rose");
      check_restart_values(int'(snap_select));
    end else begin
      restart <= 1'b0;
      @(posedge clk_c);
      if (!restart_ready) fail("restart ready low without a restart");
    end
    run <= 1'b1;
    repeat (3) @(posedge clk_c);
    model_count    = 0;
    model_overflow = 1'b0;
    check_status({label, " at start"});
    if (restarted) begin
      for (int p = 0; p < P; p++) begin
        walk_from(p, store[snap_select].used[p], store[snap_select].ptr[p]);
      end
    end else begin
      for (int p = 0; p < P; p++) walk_pos[p] = 0;
    end
    open_valid = 1'b0;

    // Patterns, then the golden compare of every partition in one cycle
    for (int p = 0; p < P; p++) golden_match[p] = ($urandom_range(0, 1) == 0);
    plan_patterns(first, patterns, interval, restarted, stalls, stop_at);
    if (complete) begin
      cycle_t c;
      c        = quiet(patterns - 1);
      c.golden = 1'b1;
      plan.push_back(c);
      repeat (8) plan.push_back(quiet(patterns - 1));
    end
    @(posedge clk_s);
    plan_done = 1'b0;
    fork
      begin
        drive_plan();
        plan_done = 1'b1;
      end
      read_during_session();
    join

    // Golden records follow every checkpoint record of the run
    if (complete) begin
      for (int p = 0; p < P; p++) begin
        if (part_en[p] && !golden_match[p]) begin
          record_t record;
          record.part      = p;
          record.kind      = int'(FAIL_KIND_GOLDEN);
          record.pattern   = 32'(patterns - 1);
          record.step      = int'(chain_len[p]) - 1;
          record.signature = golden_sig[p];
          expected_records.push_back(record);
        end
      end
    end

    if (reset_at_stop) begin
      // Core and shift reset in the middle of the session
      reset_all();
      for (int p = 0; p < P; p++) expected_compares[p].delete();
      expected_records.delete();
      seen_records.delete();
    end else begin
      if (complete) begin
        wait_cycles = 0;
        while (!settled && (wait_cycles < 2000)) begin
          @(posedge clk_c);
          wait_cycles++;
        end
        if (!settled) fail({label, ": fail path never settled"});
        if ((golden_pass != (part_en & golden_match))
            || (golden_fail != (part_en & ~golden_match))) begin
          fail({label, ": golden pass and fail vectors"});
        end
      end

      // End and clear step
      @(posedge clk_c);
      run   <= 1'b0;
      clear <= 1'b1;
      wait_cycles = 0;
      while (!clear_ack && (wait_cycles < 2000)) begin
        @(posedge clk_c);
        wait_cycles++;
      end
      if (!clear_ack) fail({label, ": clear never acknowledged"});
      clear   <= 1'b0;
      restart <= 1'b0;
      repeat (4) @(posedge clk_c);
      if (complete) begin
        check_records(label);
      end else begin
        expected_records.delete();
        seen_records.delete();
        for (int p = 0; p < P; p++) expected_compares[p].delete();
      end
    end
    check_status({label, " at end"});
    if (dropped_seen != dropped_expected) begin
      fail($sformatf("%s: %0d overflow pulses, want %0d", label, dropped_seen, dropped_expected));
    end
  endtask

  // Reads the selected slot while the session writes later ones. A slot
  // counts as stored only once both the model and the count say so.
  bit plan_done;
  int session_reads;
  bit slow_sink;

  task automatic read_during_session();
    logic [31:0] data;
    logic [31:0] want;
    int          word;
    bit          stored_before;
    while (!plan_done) begin
      repeat ($urandom_range(20, 60)) @(posedge clk_c);
      if (plan_done) break;
      word          = $urandom_range(0, WINDOW_WORDS - 1);
      stored_before = (int'(snap_count) > int'(snap_select));
      window_read(word, data);
      window_idle();
      if (stored_before && (model_count > int'(snap_select))) begin
        want = expected_word(int'(snap_select), word);
        session_reads++;
        if (data !== want) begin
          fail($sformatf(
               "slot %0d word %0d read during the session: %h, want %h",
               snap_select,
               word,
               data,
               want
               ));
        end
      end
    end
  endtask

  // The restart stores the snapshot it started from again, then the later
  // ones. Their MISR words and checkpoint pointers repeat the original run.
  function automatic void compare_with_original(input snap_t original[SLOTS],
                                                input int original_count, input int origin);
    if (model_count != original_count - origin) begin
      fail($sformatf(
           "restart stored %0d snapshots, original %0d from slot %0d",
           model_count,
           original_count,
           origin
           ));
    end
    for (int slot = 0; (slot < model_count) && (origin + slot < SLOTS); slot++) begin
      snap_t want;
      want = original[origin+slot];
      for (int p = 0; p < P; p++) begin
        if (store[slot].active[p] && ((want.part[p].misr != store[slot].part[p].misr)
            || ((slot == 0) && ((want.part[p].ring != store[slot].part[p].ring)
            || (want.part[p].toggle != store[slot].part[p].toggle))))) begin
          fail($sformatf(
               "restart slot %0d partition %0d differs from original slot %0d",
               slot,
               p,
               origin + slot
               ));
        end
      end
      for (int p = 0; p < P; p++) begin
        // A pointer sampled on a skipped entry has moved on when a restart
        // takes its snapshot again
        if (!want.used[p] && (int'(table_cfg[want.ptr[p]].pattern) + 1 < int'(want.pattern))) begin
          continue;
        end
        if (((want.ptr[p] != store[slot].ptr[p]) || (want.used[p] != store[slot].used[p]))) begin
          fail($sformatf(
               "restart slot %0d pointer of partition %0d differs from original slot %0d",
               slot,
               p,
               origin + slot
               ));
        end
      end
      if (want.pattern != store[slot].pattern) begin
        fail($sformatf(
             "restart slot %0d pointers differ from original slot %0d", slot, origin + slot));
      end
      if ((slot == 0) && ((want.seed_ptr != store[0].seed_ptr)
          || (want.reload_left != store[0].reload_left) || (want.mask_ptr != store[0].mask_ptr)))
      begin
        fail("restart slot 0 global part differs from the slot it started from");
      end
    end
  endfunction

  task automatic reset_all();
    rst_c_n      <= 1'b0;
    rst_s_n      <= 1'b0;
    run          <= 1'b0;
    restart      <= 1'b0;
    clear        <= 1'b0;
    rd_en        <= 1'b0;
    absorb       <= '0;
    snap_start   <= 1'b0;
    snap_misr    <= 1'b0;
    misr_clear   <= 1'b0;
    state_load   <= 1'b0;
    golden_valid <= '0;
    repeat (4) @(posedge clk_s);
    rst_s_n <= 1'b1;
    @(posedge clk_c);
    rst_c_n <= 1'b1;
    model_count      = 0;
    model_overflow   = 1'b0;
    dropped_expected = 0;
    dropped_seen     = 0;
    open_valid       = 1'b0;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  typedef enum int {
    STEP_OVERFLOW,
    STEP_ORIGINAL,
    STEP_RESTART,
    STEP_CUT,
    STEP_BURST,
    STEP_BEHIND,
    STEP_RESET,
    STEP_AFTER_RESET
  } step_e;

  initial begin
    int           seed;
    int           patterns;
    int           interval;
    int           first;
    int           stop_at;
    bit           restarted;
    bit           stalls;
    bit           reset_at_stop;
    string        label;
    snap_t        original       [SLOTS];
    int           original_count;
    int           restart_origin;
    logic  [31:0] data;
    step_e        steps          [    $];
    string        waits_text;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    salt                  = {$urandom, $urandom};
    errors                = 0;
    core_cycles           = 0;
    pattern_total         = 0;
    mismatch_cycles_multi = 0;
    compares_seen         = 0;
    session_reads         = 0;
    queued_groups         = 0;
    max_queue             = 0;
    behind_skips          = 0;
    skip_samples          = 0;
    replayed_reads        = 0;
    checked_burst_reads   = 0;
    restart_rounds        = 0;
    behind_calls          = 0;
    burst_check           = 1'b0;
    slow_sink             = 1'b0;
    rec_ready             = 1'b1;
    snap_select           = '0;
    pattern_count         = '0;
    golden_match          = '0;
    misr_next             = '0;
    rd_addr               = '0;
    original_count        = 0;
    restart_origin        = 0;
    patterns              = 0;
    interval              = 1;
    reset_all();

    for (int round = 0; round < 3; round++) begin
      steps.push_back(STEP_OVERFLOW);
      steps.push_back(STEP_ORIGINAL);
      steps.push_back(STEP_RESTART);
      steps.push_back(STEP_CUT);
      steps.push_back(STEP_BURST);
      steps.push_back(STEP_BEHIND);
    end
    steps.push_back(STEP_RESET);
    steps.push_back(STEP_AFTER_RESET);

    foreach (steps[n]) begin
      // The first access after each reset reads an empty store
      if ((n == 0) || (steps[n] == STEP_AFTER_RESET)) begin
        window_read(4 + 6 * $urandom_range(0, P - 1), data);
        window_idle();
        if (data != '0) fail("window in the first access after reset");
        check_status("after reset");
      end

      slow_sink     = (n % 4) == 2;
      first         = 0;
      restarted     = 1'b0;
      stop_at       = 1 << 30;
      stalls        = (n % 3) == 1;
      reset_at_stop = 1'b0;
      snap_select   = '0;
      unique case (steps[n])
        STEP_OVERFLOW: begin
          // More snapshots than slots: the earliest are kept
          patterns = 48;
          interval = 1;
          new_config(patterns, 1'b1);
          label = "overflow run";
        end
        STEP_ORIGINAL: begin
          patterns = $urandom_range(20, 36);
          interval = $urandom_range(2, 4);
          label    = "original run";
        end
        STEP_RESTART: begin
          snap_select    = SLOT_WIDTH'($urandom_range(0, original_count - 2));
          restart_origin = int'(snap_select);
          first          = int'(original[snap_select].pattern);
          restarted      = 1'b1;
          stalls         = 1'b0;
          label          = "restart";
        end
        STEP_CUT: begin
          // Ends inside a load that opened a snapshot
          stop_at = 2 * interval;
          label   = "cut short";
        end
        STEP_BURST: begin
          patterns = $urandom_range(20, 30);
          interval = 3;
          new_config_burst(patterns);
          label = "checkpoint burst";
        end
        STEP_BEHIND: begin
          // Every pattern, so that snapshots sample pointers in runs of skips
          patterns = 30;
          interval = 1;
          new_config_behind(patterns);
          label = "entries behind";
        end
        STEP_RESET: begin
          patterns = 30;
          interval = 1;
          new_config(patterns, 1'b1);
          stop_at       = 12;
          reset_at_stop = 1'b1;
          label         = "reset in mid-session";
        end
        default: begin
          interval = 2;
          label    = "after reset";
        end
      endcase

      session(first, patterns, interval, restarted, stop_at, stalls, reset_at_stop, label);
      if (!reset_at_stop) check_store(label);

      if (steps[n] == STEP_ORIGINAL) begin
        original       = store;
        original_count = model_count;
      end else if (steps[n] == STEP_RESTART) begin
        compare_with_original(original, original_count, restart_origin);
      end
    end

    if (mismatch_cycles_multi == 0) fail("no cycle with more than one checkpoint mismatch");
    if (compares_seen == 0) fail("no checkpoint compared");
    if (session_reads == 0) fail("no window read of a stored slot during a session");
    if (queued_groups == 0) fail("no fail record group waited behind another");
    if (max_queue <= 2) fail("the fail collector never queued more than two groups");
    if (behind_skips == 0) fail("no entry skipped as behind");
    if (skip_samples == 0) fail("no snapshot sampled a pointer in a run of skips");
    if (replayed_reads == 0) fail("no window read met the restart load");
    if (checked_burst_reads == 0) fail("no window read checked during a restart load");
    if (restart_waits.max() [0] < RESTART_WAIT_MAX) begin
      fail("no restart load met the worst alignment of window reads");
    end
    foreach (restart_waits[n]) waits_text = {waits_text, $sformatf(" %0d", restart_waits[n])};
    if (errors == 0) begin
      $display(
          "PASS wjr_sig_tb: %0d patterns, %0d compares, %0d multi-mismatch cycles, %0d queued groups (at most %0d at once), %0d behind skips, %0d pointers sampled in a skip run, %0d reads in sessions, restart waits%s cycles under %0d window reads (%0d met the load), seed %0d",
          pattern_total, compares_seen, mismatch_cycles_multi, queued_groups, max_queue,
          behind_skips, skip_samples, session_reads, waits_text, checked_burst_reads,
          replayed_reads, seed);
    end else begin
      $display("FAIL wjr_sig_tb: %0d errors, seed %0d", errors, seed);
    end
    $finish;
  end

endmodule
