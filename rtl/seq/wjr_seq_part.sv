// ============================================================================
// wjr_seq_part.sv : Per-partition pad, load and observation decode
// ============================================================================

module wjr_seq_part
  import wjr_lbist_pkg::*;
  import wjr_seq_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_core_rst_n,
  input  logic                            i_active,
  input  logic      [CHAIN_LEN_WIDTH-1:0] i_chain_len,
  input  logic      [CHAIN_LEN_WIDTH-1:0] i_load_len,
  input  logic                            i_compress,
  input  logic                            i_compare,
  input  logic                            i_clear,
  input  seq_step_t                       i_step,
  input  logic                            i_issue,
  input  logic                            i_drain,
  input  logic                            i_delivered,
  input  logic                            i_mask_pop,
  input  logic                            i_stim_ok,
  input  logic                            i_pair_ok,
  input  logic      [   MAX_CHANNELS-1:0] i_exp_data,
  input  logic                            i_resp_ok,
  output logic                            o_ready,
  output logic                            o_full_len,
  output logic                            o_stim_pop,
  output logic                            o_exp_pop,
  output logic                            o_ring_advance,
  output logic                            o_misr_absorb,
  output logic                            o_resp_push,
  output logic                            o_mask_pop,
  output logic                            o_cmp_en,
  output logic      [  COMPACT_WIDTH-1:0] o_cmp_expected
);

  // ==========================================================================
  // Pad length
  // ==========================================================================
  logic [CHAIN_LEN_WIDTH-1:0] pad_len_r;

  // Chain lengths are locked during a session, so this runs free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pad_len_r <= '0;
    end else begin
      pad_len_r <= i_load_len - i_chain_len;
    end
  end

  assign o_full_len = i_active && (pad_len_r == '0);

  // ==========================================================================
  // Step decode
  // ==========================================================================
  logic real_load;
  logic ring_need;
  logic pop_need;
  logic observe;
  logic push_need;
  logic unload;
  logic exp_need;
  logic data_ok;

  // In a compare session an unload cycle also takes the expected bits of its
  // observation step, ahead of the stimulus, and nothing is pushed
  always_comb begin
    real_load = (i_step.kind == STEP_ADVANCE) && !i_step.final_pass && (i_step.index >= pad_len_r);
    ring_need = real_load || (i_step.kind == STEP_WARMUP);
    pop_need  = ring_need && i_compress;
    observe   = i_step.obs_valid && i_step.observed && (i_step.obs_index < i_chain_len);
    push_need = observe && i_compress && !i_compare;
    unload    = (i_step.kind == STEP_ADVANCE) && i_step.observed && (i_step.index < i_chain_len);
    exp_need  = unload && i_compare;
    data_ok   = (pop_need && exp_need) ? i_pair_ok : (!(pop_need || exp_need) || i_stim_ok);
  end

  assign o_ready = !i_active || (data_ok && (!push_need || i_resp_ok));

  // ==========================================================================
  // Registered controls
  // ==========================================================================
  logic fire;
  logic stim_pop_r;
  logic ring_advance_r;
  logic misr_absorb_r;
  logic resp_push_r;
  logic exp_pop_r;
  logic cmp_en_r;

  assign fire = i_issue && i_active && (!i_drain || o_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stim_pop_r     <= 1'b0;
      ring_advance_r <= 1'b0;
      misr_absorb_r  <= 1'b0;
      resp_push_r    <= 1'b0;
    end else begin
      stim_pop_r     <= fire && pop_need;
      ring_advance_r <= fire && ring_need;
      misr_absorb_r  <= fire && observe;
      resp_push_r    <= fire && push_need;
    end
  end

  // ==========================================================================
  // Expected-bit stage
  // ==========================================================================
  // Loaded by the pop of unload cycle i and read at observation step i one
  // advance later, so it holds across stalls and the capture window
  logic [COMPACT_WIDTH-1:0] expected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_pop_r <= 1'b0;
      cmp_en_r  <= 1'b0;
    end else begin
      exp_pop_r <= fire && exp_need;
      cmp_en_r  <= fire && observe && i_compare;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      expected_r <= '0;
    end else if (exp_pop_r) begin
      expected_r <= COMPACT_WIDTH'(i_exp_data);
    end
  end

  assign o_exp_pop      = exp_pop_r;
  assign o_cmp_en       = cmp_en_r && i_delivered;
  assign o_cmp_expected = expected_r;

  assign o_stim_pop     = stim_pop_r;
  assign o_ring_advance = ring_advance_r;
  assign o_misr_absorb  = misr_absorb_r && i_delivered;
  assign o_resp_push    = resp_push_r && i_delivered;
  assign o_mask_pop     = i_mask_pop && i_active;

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

  a_pop_needs_data :
  assert property (@(posedge i_clk) disable iff (check_off) o_stim_pop |-> $past(i_stim_ok));

  a_push_needs_room :
  assert property (@(posedge i_clk) disable iff (check_off) o_resp_push |-> $past(i_resp_ok));

  a_pop_steps_ring :
  assert property (@(posedge i_clk) disable iff (check_off) o_stim_pop |-> o_ring_advance);

  a_push_is_observed :
  assert property (@(posedge i_clk) disable iff (check_off) o_resp_push |-> o_misr_absorb);

  a_observed_step_only :
  assert property (@(posedge i_clk) disable iff (check_off) o_misr_absorb |-> $past(
      i_step.obs_valid && i_step.observed && (i_step.obs_index < i_chain_len)
  ));

  // A core reset clears the configuration before this domain's reset
  // arrives, so the check that reads the compare flag pauses while the
  // internal core reset is low
  logic config_off;

  assign config_off = check_off || !i_core_rst_n;

  // Expected pops of a session and the stage they load
  logic [CHAIN_LEN_WIDTH:0] sva_exp_pops;
  logic                     sva_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sva_exp_pops <= '0;
      sva_held     <= 1'b0;
    end else begin
      if (i_issue && (i_step.kind == STEP_OBSERVE)) begin
        sva_exp_pops <= '0;
      end else if (o_exp_pop) begin
        sva_exp_pops <= sva_exp_pops + 1'b1;
      end
      if (o_exp_pop) begin
        sva_held <= 1'b1;
      end else if (cmp_en_r) begin
        sva_held <= 1'b0;
      end
    end
  end

  a_exp_pop_needs_data :
  assert property (@(posedge i_clk) disable iff (check_off) o_exp_pop |-> $past(i_stim_ok));

  a_pair_needs_data :
  assert property (@(posedge i_clk) disable iff (check_off) (o_exp_pop && o_stim_pop) |-> $past(
      i_pair_ok
  ));

  // Exactly L_p expected pops in an observed load of a compare session
  a_exp_pops_per_load :
  assert property (@(posedge i_clk) disable iff (config_off)
    (i_issue && i_active && !i_drain && (i_step.kind == STEP_OBSERVE))
    |-> (sva_exp_pops + (CHAIN_LEN_WIDTH + 1)'(o_exp_pop))
        == ((i_compare && i_step.observed) ? {1'b0, i_chain_len} : '0));

  // Every compare reads a held stage, and no stage is loaded before it is read
  a_compare_has_expected :
  assert property (@(posedge i_clk) disable iff (check_off) cmp_en_r |-> sva_held);

  a_stage_not_overwritten :
  assert property (@(posedge i_clk) disable iff (check_off) o_exp_pop |-> !sva_held || cmp_en_r);

  // Expected bits only with an advance on an unload cycle of a compare session
  a_exp_pop_on_unload :
  assert property (@(posedge i_clk) disable iff (check_off) o_exp_pop |-> $past(
      i_issue && i_compare && (i_step.kind == STEP_ADVANCE) && i_step.observed
      && (i_step.index < i_chain_len)
  ));

  a_compare_with_absorb :
  assert property (@(posedge i_clk) disable iff (check_off) o_cmp_en |-> o_misr_absorb);

  a_no_push_in_compare :
  assert property (@(posedge i_clk) disable iff (check_off) $past(i_compare) |-> !o_resp_push);

  a_inactive_quiet :
  assert property (@(posedge i_clk) disable iff (check_off) $past(
      !i_active
  ) |-> !(o_stim_pop || o_ring_advance || o_misr_absorb || o_mask_pop || o_exp_pop || o_cmp_en));
`endif

endmodule
