// ============================================================================
// wjr_ckpt_walk.sv : Checkpoint pointer and compare of one partition
// ============================================================================

module wjr_ckpt_walk
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::ckpt_entry_t;
  import wjr_lbist_regs_pkg::STEP_WIDTH;
  import wjr_sig_pkg::CKPT_PTR_WIDTH;
#(
  parameter int unsigned PARTITION_INDEX = 0
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  // Static configuration
  input  logic        [CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input  ckpt_entry_t [NUM_CHECKPOINTS-1:0] i_table,
  // Session start and clear
  input  logic                              i_start,
  input  logic                              i_restart,
  input  logic        [ CKPT_PTR_WIDTH-1:0] i_restart_ptr,
  input  logic                              i_restart_used,
  input  logic                              i_clear,
  // Observation
  input  logic                              i_absorb,
  input  logic        [SHIFT_CNT_WIDTH-1:0] i_obs_step,
  input  logic        [  PATTERN_WIDTH-1:0] i_unload_index,
  input  logic        [     MISR_WIDTH-1:0] i_misr,
  // Pointer for the snapshot
  output logic        [ CKPT_PTR_WIDTH-1:0] o_ptr,
  output logic                              o_used,
  // Compare result
  output logic                              o_valid,
  output logic                              o_match,
  output logic        [  PATTERN_WIDTH-1:0] o_pattern,
  output logic        [     STEP_WIDTH-1:0] o_step,
  output logic        [     MISR_WIDTH-1:0] o_signature
);

  // ==========================================================================
  // Entries of this partition
  // ==========================================================================
  // The first invalid entry ends the table. An entry whose step is at or
  // above the chain length can never be observed, so it is left out here
  // and never holds the pointer.
  logic [NUM_CHECKPOINTS-1:0] own_r;
  logic [NUM_CHECKPOINTS-1:0] in_table;

  always_comb begin
    for (int unsigned e = 0; e < NUM_CHECKPOINTS; e++) begin
      in_table[e] = 1'b1;
      for (int unsigned earlier = 0; earlier <= e; earlier++) begin
        in_table[e] = in_table[e] && i_table[earlier].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_CHECKPOINTS; e++) begin
        own_r[e] <= in_table[e]
                  && (i_table[e].part == 3'(PARTITION_INDEX))
                  && (CHAIN_LEN_WIDTH'(i_table[e].step) < i_chain_len);
      end
    end
  end

  // ==========================================================================
  // Next own entry
  // ==========================================================================
  logic [CKPT_PTR_WIDTH-1:0] ptr_r;
  logic                      used_r;
  logic [CKPT_PTR_WIDTH-1:0] first;
  logic                      first_none;
  logic [CKPT_PTR_WIDTH-1:0] next;
  logic                      next_none;

  always_comb begin
    first      = '0;
    first_none = 1'b1;
    next       = '0;
    next_none  = 1'b1;
    for (int e = NUM_CHECKPOINTS - 1; e >= 0; e--) begin
      if (own_r[e]) begin
        first      = CKPT_PTR_WIDTH'(e);
        first_none = 1'b0;
        if (e > int'(ptr_r)) begin
          next      = CKPT_PTR_WIDTH'(e);
          next_none = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================
  logic [PATTERN_WIDTH-1:0] entry_pattern;
  logic [   STEP_WIDTH-1:0] entry_step;
  logic                     running_r;
  logic                     hit;
  logic                     behind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else if (i_clear) begin
      running_r <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
    end
  end

  assign entry_pattern = i_table[ptr_r].pattern;
  assign entry_step = i_table[ptr_r].step;
  assign hit    = running_r && !used_r && own_r[ptr_r] && i_absorb
               && (entry_pattern == i_unload_index)
               && (SHIFT_CNT_WIDTH'(entry_step) == i_obs_step);

  // A restored pointer may sit on an entry of an edited table, and an
  // entry for a pattern already unloaded is passed over without a compare
  assign behind = !used_r && (!own_r[ptr_r] || (entry_pattern < i_unload_index));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r  <= '0;
      used_r <= 1'b1;
    end else if (i_start) begin
      if (i_restart) begin
        ptr_r  <= i_restart_used ? '0 : i_restart_ptr;
        used_r <= i_restart_used;
      end else begin
        ptr_r  <= first;
        used_r <= first_none;
      end
    end else if (running_r && (hit || behind)) begin
      ptr_r  <= next_none ? '0 : next;
      used_r <= next_none;
    end
  end

  assign o_ptr  = ptr_r;
  assign o_used = used_r;

  // ==========================================================================
  // Compare after the step
  // ==========================================================================
  // The MISR shows the absorbed step one cycle after the hit, so the entry
  // index is kept for that cycle and the table read again.
  logic                      hit_r;
  logic [CKPT_PTR_WIDTH-1:0] hit_entry_r;
  logic                      valid_r;
  logic                      match_r;
  logic [CKPT_PTR_WIDTH-1:0] out_entry_r;
  logic [    MISR_WIDTH-1:0] signature_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r   <= 1'b0;
      valid_r <= 1'b0;
    end else if (i_clear || i_start) begin
      hit_r   <= 1'b0;
      valid_r <= 1'b0;
    end else begin
      hit_r   <= hit;
      valid_r <= hit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hit) begin
      hit_entry_r <= ptr_r;
    end
    if (hit_r) begin
      out_entry_r <= hit_entry_r;
      match_r     <= (i_misr == i_table[hit_entry_r].expected);
      signature_r <= i_misr;
    end
  end

  assign o_valid     = valid_r;
  assign o_match     = match_r;
  assign o_pattern   = i_table[out_entry_r].pattern;
  assign o_step      = i_table[out_entry_r].step;
  assign o_signature = signature_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The pointer rests only on an entry of this partition
  a_ptr_on_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !used_r && $past(
      running_r && !i_start && (hit || behind)
  ) |-> own_r[ptr_r]);

  a_used_ptr_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r |-> (ptr_r == '0));
`endif

endmodule
