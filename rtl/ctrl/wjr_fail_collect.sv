// ============================================================================
// wjr_fail_collect.sv : Shift-side fail record queue and crossing
// ============================================================================

module wjr_fail_collect
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
#(
  parameter int unsigned RECORD_DEPTH = 8
) (
  // Shift domain
  input  logic                                                   i_clk,
  input  logic                                                   i_rst_n,
  // Core domain
  input  logic                                                   i_core_clk,
  input  logic                                                   i_core_rst_n,
  // Static configuration
  input  mode_e                                                  i_mode,
  input  logic        [ NUM_PARTITIONS-1:0]                      i_part_en,
  input  logic        [ NUM_PARTITIONS-1:0][CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input  logic        [  PATTERN_WIDTH-1:0]                      i_pattern_count,
  // Golden compare, with the MISR static from the compare to the clear
  input  logic        [ NUM_PARTITIONS-1:0]                      i_compare_valid,
  input  logic        [ NUM_PARTITIONS-1:0]                      i_compare_match,
  input  logic        [ NUM_PARTITIONS-1:0][     MISR_WIDTH-1:0] i_misr,
  // Checkpoint compare
  input  logic        [ NUM_PARTITIONS-1:0]                      i_ckpt_valid,
  input  logic        [ NUM_PARTITIONS-1:0]                      i_ckpt_match,
  input  logic        [ NUM_PARTITIONS-1:0][  PATTERN_WIDTH-1:0] i_ckpt_pattern,
  input  logic        [ NUM_PARTITIONS-1:0][     STEP_WIDTH-1:0] i_ckpt_step,
  input  logic        [ NUM_PARTITIONS-1:0][     MISR_WIDTH-1:0] i_ckpt_signature,
  // Expected-response compare, the step and index one cycle ahead of the difference
  input  logic                                                   i_compare,
  input  logic        [  PATTERN_WIDTH-1:0]                      i_unload_index,
  input  logic        [SHIFT_CNT_WIDTH-1:0]                      i_obs_step,
  input  logic        [ NUM_PARTITIONS-1:0]                      i_cmp_valid,
  input  logic        [ NUM_PARTITIONS-1:0][  COMPACT_WIDTH-1:0] i_cmp_diff,
  // Golden and compare results, static once o_settled is seen
  output logic        [ NUM_PARTITIONS-1:0]                      o_golden_pass,
  output logic        [ NUM_PARTITIONS-1:0]                      o_golden_fail,
  output cmp_status_t [ NUM_PARTITIONS-1:0]                      o_cmp_status,
  output logic        [ NUM_PARTITIONS-1:0]                      o_cmp_fail,
  // Core side
  output logic                                                   o_settled,
  input  logic                                                   i_clear,
  output logic                                                   o_clear_ack,
  output logic                                                   o_rec_valid,
  input  logic                                                   i_rec_ready,
  output fail_rec_t                                              o_rec_data
);

  localparam int unsigned NUM_SLOTS = 2 * NUM_PARTITIONS;
  localparam int unsigned SLOT_WIDTH = $clog2(NUM_SLOTS);
  localparam int unsigned LEVEL_WIDTH = $clog2(RECORD_DEPTH) + 1;
  localparam int unsigned CMP_QUEUE_DEPTH = 2 ** $clog2(NUM_PARTITIONS);
  localparam int unsigned DROP_WIDTH = $clog2(NUM_SLOTS + NUM_PARTITIONS + 1);
  localparam int unsigned LOST_WIDTH = 32;
  localparam logic [CMP_COUNT_WIDTH-1:0] CMP_COUNT_MAX = '1;
  localparam logic [LOST_WIDTH-1:0] LOST_MAX = '1;

  // ==========================================================================
  // Clear request
  // ==========================================================================
  logic clear;
  logic clear_ack_r;

  wjr_sync_bit #(
    .WIDTH      (1),
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_clear_sync (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (i_clear),
    .o_q    (clear)
  );

  // ==========================================================================
  // Record slots
  // ==========================================================================
  // Slot p holds the checkpoint record of partition p and slot
  // NUM_PARTITIONS+p its golden record, so that golden records, which come
  // last in a run, also leave after every checkpoint record. A mismatch whose
  // slot is still taken is dropped and counted, and the count leaves as a
  // record of kind NONE that the log adds to its lost count.
  logic [     NUM_SLOTS-1:0]                    pending_r;
  logic [     NUM_SLOTS-1:0]                    mismatch;
  logic [     NUM_SLOTS-1:0]                    freed;
  logic [     NUM_SLOTS-1:0]                    drop;
  logic [     NUM_SLOTS-1:0]                    arrive;
  logic [    DROP_WIDTH-1:0]                    drop_count;
  logic [NUM_PARTITIONS-1:0][PATTERN_WIDTH-1:0] ckpt_pattern_r;
  logic [NUM_PARTITIONS-1:0][   STEP_WIDTH-1:0] ckpt_step_r;
  logic [NUM_PARTITIONS-1:0][   MISR_WIDTH-1:0] ckpt_signature_r;
  logic [ PATTERN_WIDTH-1:0]                    golden_pattern_r;

  // Compares stop at the clear, which only drains what is queued
  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      mismatch[p] = ~clear & i_part_en[p] & i_ckpt_valid[p] & ~i_ckpt_match[p];
      mismatch[NUM_PARTITIONS+p] = ~clear & i_part_en[p] & i_compare_valid[p] & ~i_compare_match[p];
    end
  end

  // A slot that hands its record to the output stage takes a new one at once
  assign drop   = mismatch & pending_r & ~freed;
  assign arrive = mismatch & ~drop;

  // ==========================================================================
  // Compare slots
  // ==========================================================================
  // Compare records have a slot per partition and a group queue of their
  // own. The difference of a step comes one cycle after the sequencer shows
  // that step, so the step and the unload index are delayed by one register.
  logic [ PATTERN_WIDTH-1:0]                    cmp_index_r;
  logic [    STEP_WIDTH-1:0]                    cmp_step_in_r;
  logic [NUM_PARTITIONS-1:0]                    cmp_mismatch;
  logic [NUM_PARTITIONS-1:0]                    cmp_pending_r;
  logic [NUM_PARTITIONS-1:0]                    cmp_freed;
  logic [NUM_PARTITIONS-1:0]                    cmp_drop;
  logic [NUM_PARTITIONS-1:0]                    cmp_arrive;
  logic [NUM_PARTITIONS-1:0][PATTERN_WIDTH-1:0] cmp_pattern_r;
  logic [NUM_PARTITIONS-1:0][   STEP_WIDTH-1:0] cmp_step_r;
  logic [NUM_PARTITIONS-1:0][COMPACT_WIDTH-1:0] cmp_diff_r;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      cmp_mismatch[p] = ~clear & i_compare & i_part_en[p] & i_cmp_valid[p] & (i_cmp_diff[p] != '0);
    end
  end

  assign cmp_drop   = cmp_mismatch & cmp_pending_r & ~cmp_freed;
  assign cmp_arrive = cmp_mismatch & ~cmp_drop;

  always_ff @(posedge i_clk) begin
    cmp_index_r   <= i_unload_index;
    cmp_step_in_r <= STEP_WIDTH'(i_obs_step);
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      if (cmp_arrive[p]) begin
        cmp_pattern_r[p] <= cmp_index_r;
        cmp_step_r[p]    <= cmp_step_in_r;
        cmp_diff_r[p]    <= i_cmp_diff[p];
      end
    end
  end

  always_comb begin
    drop_count = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      drop_count = drop_count + DROP_WIDTH'(drop[s]);
    end
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      drop_count = drop_count + DROP_WIDTH'(cmp_drop[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    golden_pattern_r <= i_pattern_count - 1'b1;
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      if (arrive[p]) begin
        ckpt_pattern_r[p]   <= i_ckpt_pattern[p];
        ckpt_step_r[p]      <= i_ckpt_step[p];
        ckpt_signature_r[p] <= i_ckpt_signature[p];
      end
    end
  end

  // ==========================================================================
  // Record groups in arrival order
  // ==========================================================================
  // Records leave in the order of their compares, and checkpoint slots come
  // ahead of golden slots in a group. Every group holds at least one pending
  // slot, so the queue never holds more groups than there are slots.
  logic                  select_any;
  logic [SLOT_WIDTH-1:0] select;
  logic                  group_empty;
  logic                  load;

  wjr_fail_group_queue #(
    .NUM_SLOTS(NUM_SLOTS),
    .DEPTH    (NUM_SLOTS)
  ) u_group_queue (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_arrive(arrive),
    .i_taken (load),
    .o_valid (select_any),
    .o_select(select),
    .o_empty (group_empty)
  );

  fail_rec_t                  select_rec;
  logic                       select_golden;
  logic      [SLOT_WIDTH-1:0] select_part;

  assign select_golden = select >= SLOT_WIDTH'(NUM_PARTITIONS);
  assign select_part   = select_golden ? select - SLOT_WIDTH'(NUM_PARTITIONS) : select;

  always_comb begin
    select_rec      = '0;
    select_rec.part = 3'(select_part);
    if (select_golden) begin
      select_rec.kind      = FAIL_KIND_GOLDEN;
      select_rec.pattern   = golden_pattern_r;
      select_rec.step      = STEP_WIDTH'(i_chain_len[select_part] - 1'b1);
      select_rec.signature = i_misr[select_part];
    end else begin
      select_rec.kind      = FAIL_KIND_CHECKPOINT;
      select_rec.pattern   = ckpt_pattern_r[select_part];
      select_rec.step      = ckpt_step_r[select_part];
      select_rec.signature = ckpt_signature_r[select_part];
    end
  end

  // ==========================================================================
  // Compare groups in arrival order
  // ==========================================================================
  // The same scheme as above, for the compare slots alone. Checkpoint and
  // golden records go ahead of compare records, so a partition failing on
  // every step cannot hold back the checkpoint records.
  logic                       cmp_select_any;
  logic      [PART_WIDTH-1:0] cmp_select;
  logic                       cmp_group_empty;
  logic                       cmp_load;
  fail_rec_t                  cmp_select_rec;

  wjr_fail_group_queue #(
    .NUM_SLOTS(NUM_PARTITIONS),
    .DEPTH    (CMP_QUEUE_DEPTH)
  ) u_cmp_group_queue (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_arrive(cmp_arrive),
    .i_taken (cmp_load),
    .o_valid (cmp_select_any),
    .o_select(cmp_select),
    .o_empty (cmp_group_empty)
  );

  always_comb begin
    cmp_select_rec           = '0;
    cmp_select_rec.part      = 3'(cmp_select);
    cmp_select_rec.kind      = FAIL_KIND_COMPARE;
    cmp_select_rec.pattern   = cmp_pattern_r[cmp_select];
    cmp_select_rec.step      = cmp_step_r[cmp_select];
    cmp_select_rec.signature = MISR_WIDTH'(cmp_diff_r[cmp_select]);
  end

  // ==========================================================================
  // Lost records
  // ==========================================================================
  // Records go first, and the count leaves when no record waits. A partition
  // that mismatches on every compare step loses most of its compare records,
  // so the count is as wide as FAIL_LOST and saturates like it.
  logic      [LOST_WIDTH-1:0] lost_r;
  logic      [  LOST_WIDTH:0] lost_sum;
  logic                       lost_load;
  fail_rec_t                  lost_rec;

  always_comb begin
    lost_rec         = '0;
    lost_rec.kind    = FAIL_KIND_NONE;
    lost_rec.pattern = PATTERN_WIDTH'(lost_r);
  end

  // ==========================================================================
  // Output stage into the FIFO
  // ==========================================================================
  logic      out_valid_r;
  fail_rec_t out_rec_r;
  logic      out_free;
  logic      wr_ready;
  logic      wr_empty;

  assign out_free  = ~out_valid_r | wr_ready;
  assign load      = select_any & out_free;
  assign cmp_load  = ~select_any & cmp_select_any & out_free;
  assign lost_load = ~select_any & ~cmp_select_any & (lost_r != '0) & out_free;
  assign freed     = NUM_SLOTS'(load) << select;
  assign cmp_freed = NUM_PARTITIONS'(cmp_load) << cmp_select;

  assign lost_sum  = {1'b0, (lost_load ? '0 : lost_r)} + (LOST_WIDTH + 1)'(drop_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= '0;
      out_valid_r   <= 1'b0;
      lost_r        <= '0;
      cmp_pending_r <= '0;
    end else begin
      pending_r     <= (pending_r & ~freed) | arrive;
      cmp_pending_r <= (cmp_pending_r & ~cmp_freed) | cmp_arrive;
      if (load || cmp_load || lost_load) begin
        out_valid_r <= 1'b1;
      end else if (wr_ready) begin
        out_valid_r <= 1'b0;
      end
      lost_r <= lost_sum[LOST_WIDTH] ? LOST_MAX : lost_sum[LOST_WIDTH-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_rec_r <= select_rec;
    end else if (cmp_load) begin
      out_rec_r <= cmp_select_rec;
    end else if (lost_load) begin
      out_rec_r <= lost_rec;
    end
  end

  logic [LEVEL_WIDTH-1:0] wr_level_unused;
  logic [LEVEL_WIDTH-1:0] rd_level_unused;
  logic                   unused_levels;

  assign unused_levels = ^{wr_level_unused, rd_level_unused};

  // The clear drains the FIFO into the log, which counts what it receives
  // then as lost, so the FIFO itself is never flushed
  wjr_fifo_dc #(
    .WIDTH(FAIL_REC_WIDTH),
    .DEPTH(RECORD_DEPTH)
  ) u_fifo (
    .i_wr_clk  (i_clk),
    .i_wr_rst_n(i_rst_n),
    .i_wr_valid(out_valid_r),
    .o_wr_ready(wr_ready),
    .i_wr_data (out_rec_r),
    .o_wr_level(wr_level_unused),
    .o_wr_empty(wr_empty),
    .i_rd_clk  (i_core_clk),
    .i_rd_rst_n(i_core_rst_n),
    .o_rd_valid(o_rec_valid),
    .i_rd_ready(i_rec_ready),
    .o_rd_data (o_rec_data),
    .o_rd_level(rd_level_unused),
    .i_rd_flush(1'b0)
  );

  // ==========================================================================
  // Compare state
  // ==========================================================================
  // Every compare mismatch counts here, also one whose record is lost
  logic        [NUM_PARTITIONS-1:0] cmp_found;
  cmp_status_t [NUM_PARTITIONS-1:0] cmp_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      cmp_status_r <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        if (cmp_mismatch[p]) begin
          if (!cmp_status_r[p].found) begin
            cmp_status_r[p].found   <= 1'b1;
            cmp_status_r[p].pattern <= cmp_index_r;
            cmp_status_r[p].step    <= cmp_step_in_r;
          end
          if (cmp_status_r[p].count != CMP_COUNT_MAX) begin
            cmp_status_r[p].count <= cmp_status_r[p].count + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      cmp_found[p] = cmp_status_r[p].found;
    end
  end

  assign o_cmp_status = cmp_status_r;
  assign o_cmp_fail   = cmp_found;

  // ==========================================================================
  // Golden results and settle status
  // ==========================================================================
  logic [NUM_PARTITIONS-1:0] seen_r;
  logic [NUM_PARTITIONS-1:0] pass_r;
  logic [NUM_PARTITIONS-1:0] fail_r;
  logic                      settled_r;
  logic                      empty;
  logic                      arriving;

  assign empty    = ~|pending_r & ~|cmp_pending_r & ~out_valid_r & wr_empty & (lost_r == '0);
  assign arriving = |mismatch | |cmp_mismatch | |(i_compare_valid & i_part_en);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r      <= '0;
      pass_r      <= '0;
      fail_r      <= '0;
      settled_r   <= 1'b0;
      clear_ack_r <= 1'b0;
    end else begin
      if (clear) begin
        seen_r <= '0;
        pass_r <= '0;
        fail_r <= '0;
      end else begin
        for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
          if (i_part_en[p] && i_compare_valid[p]) begin
            seen_r[p] <= 1'b1;
            pass_r[p] <= i_compare_match[p];
            fail_r[p] <= ~i_compare_match[p];
          end
        end
      end

      // The results are complete and every record has reached the core side.
      // A mismatch clears the flag in the cycle it arrives, so the compare
      // state never changes under a settled flag.
      settled_r <= ((i_mode != MODE_LBIST) | (&(seen_r | ~i_part_en))) & empty & ~arriving & ~clear;
      clear_ack_r <= clear & empty;
    end
  end

  assign o_golden_pass = pass_r;
  assign o_golden_fail = fail_r;

  // ==========================================================================
  // Status into the core domain
  // ==========================================================================
  wjr_sync_bit #(
    .WIDTH      (2),
    .STAGES     (2),
    .RESET_VALUE(2'b00)
  ) u_status_sync (
    .i_clk  (i_core_clk),
    .i_rst_n(i_core_rst_n),
    .i_d    ({settled_r, clear_ack_r}),
    .o_q    ({o_settled, o_clear_ack})
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic check_off;

  wjr_assert_off #(
    .LOOK_BACK(1'b1)
  ) u_assert_off (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  // Mismatches since reset, compare mismatches included, equal the records
  // passed on, those still queued and those counted as lost
  logic [          63:0] sva_mismatches;
  logic [          63:0] sva_passed;
  logic [          63:0] sva_held;
  logic [DROP_WIDTH-1:0] mismatch_count;
  logic                  sva_saturated;

  always_comb begin
    mismatch_count = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      mismatch_count = mismatch_count + DROP_WIDTH'(mismatch[s]);
    end
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      mismatch_count = mismatch_count + DROP_WIDTH'(cmp_mismatch[p]);
    end
    sva_held = 64'(lost_r);
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      sva_held = sva_held + 64'(pending_r[s]);
    end
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      sva_held = sva_held + 64'(cmp_pending_r[p]);
    end
    if (out_valid_r) begin
      sva_held = sva_held + ((out_rec_r.kind == FAIL_KIND_NONE) ? 64'(out_rec_r.pattern) : 64'd1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_mismatches <= '0;
      sva_passed     <= '0;
      sva_saturated  <= 1'b0;
    end else begin
      sva_mismatches <= sva_mismatches + 64'(mismatch_count);
      if (out_valid_r && wr_ready) begin
        sva_passed <= sva_passed + ((out_rec_r.kind == FAIL_KIND_NONE) ? 64'(out_rec_r.pattern) : 64'd1);
      end
      if (lost_sum[LOST_WIDTH]) begin
        sva_saturated <= 1'b1;
      end
    end
  end

  // Exact until the lost count first saturates
  a_records_conserved :
  assert property (@(posedge i_clk) disable iff (check_off || sva_saturated)
    sva_mismatches == sva_passed + sva_held);

  // The lost count only grows until it leaves, and it saturates instead of wrapping
  a_lost_grows :
  assert property (@(posedge i_clk) disable iff (check_off) !lost_load |=> lost_r >= $past(lost_r));

  a_lost_saturates :
  assert property (@(posedge i_clk) disable iff (check_off)
    !lost_load && (lost_r == LOST_MAX) |=> (lost_r == LOST_MAX));

  // Only one source loads the output stage
  a_one_load :
  assert property (@(posedge i_clk) disable iff (check_off) $onehot0({load, cmp_load, lost_load}));

  // The group queues hold exactly the pending slots
  a_group_pending :
  assert property (@(posedge i_clk) disable iff (check_off)
    (!select_any || pending_r[select]) && (group_empty == (pending_r == '0)));

  a_cmp_group_pending :
  assert property (@(posedge i_clk) disable iff (check_off)
    (!cmp_select_any || cmp_pending_r[cmp_select]) && (cmp_group_empty == (cmp_pending_r == '0)));

  // Every slot of the current group is still pending
  a_current_pending :
  assert property (@(posedge i_clk) disable iff (check_off)
    (u_group_queue.current_r & ~pending_r) == '0);

  a_cmp_current_pending :
  assert property (@(posedge i_clk) disable iff (check_off)
    (u_cmp_group_queue.current_r & ~cmp_pending_r) == '0);

  // Compare records carry the difference in the low bits only
  a_cmp_record_diff :
  assert property (@(posedge i_clk) disable iff (check_off)
    out_valid_r && (out_rec_r.kind == FAIL_KIND_COMPARE)
      |-> (out_rec_r.signature[MISR_WIDTH-1:COMPACT_WIDTH] == '0) && (out_rec_r.signature != '0));

  // Differences arrive only in a compare session
  a_cmp_in_session :
  assert property (@(posedge i_clk) disable iff (check_off) |(i_cmp_valid & i_part_en) |-> i_compare);

  // The compare state of a partition moves only on its own mismatch, keeps
  // its first mismatch and saturates its count
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_cmp_check
    a_cmp_state_on_mismatch :
    assert property (@(posedge i_clk) disable iff (check_off)
      !clear && !cmp_mismatch[p] |=> $stable(
        cmp_status_r[p]
    ));

    a_cmp_first_kept :
    assert property (@(posedge i_clk) disable iff (check_off)
      !clear && cmp_status_r[p].found |=> cmp_status_r[p].found
        && $stable(
        cmp_status_r[p].pattern
    ) && $stable(
        cmp_status_r[p].step
    ));

    a_cmp_count_step :
    assert property (@(posedge i_clk) disable iff (check_off)
      !clear && cmp_mismatch[p] |=> cmp_status_r[p].found && ((cmp_status_r[p].count == $past(
        cmp_status_r[p].count
    ) + 1'b1) || (cmp_status_r[p].count == CMP_COUNT_MAX)));

    a_cmp_count_found :
    assert property (@(posedge i_clk) disable iff (check_off)
      cmp_status_r[p].found == (cmp_status_r[p].count != '0));

    a_cmp_clear :
    assert property (@(posedge i_clk) disable iff (check_off) clear |=> (cmp_status_r[p] == '0));
  end

  // Nothing the core samples moves under a settled flag
  a_settled_static :
  assert property (@(posedge i_clk) disable iff (check_off) settled_r |-> $stable(
      cmp_status_r
  ) && $stable(
      pass_r
  ) && $stable(
      fail_r
  ));

  // A loaded record is held until the FIFO takes it
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (check_off)
    out_valid_r && !wr_ready |=> out_valid_r && $stable(
      out_rec_r
  ));

  // The acknowledge is given only with nothing left on the shift side
  a_ack_empty :
  assert property (@(posedge i_clk) disable iff (check_off) clear_ack_r |-> $past(
      ~|pending_r && ~|cmp_pending_r && !out_valid_r && (lost_r == '0)
  ));
`endif

endmodule
