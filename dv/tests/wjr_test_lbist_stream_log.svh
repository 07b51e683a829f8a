// ============================================================================
// wjr_test_lbist_stream_log.svh : Checkpoint fail log in a stream session
// ============================================================================

// MISR of partition p of a predicted stream set just after observation
// step i of the response of pattern k
function automatic logic [63:0] stream_misr_after_step(wjr_tb_stream_set set, int unsigned p,
                                                       int unsigned k, int unsigned i);
  logic [63:0] state = set.predictor[p].slice.misr.start_value;
  int unsigned last = k * set.chain_len[p] + i;
  for (int s = 0; s <= last && s < set.predictor[p].slice.misr.steps.size(); s++) begin
    state = wjr_ref_pkg::misr_step(state, set.predictor[p].slice.misr.steps[s]);
  end
  return state;
endfunction

task automatic test_lbist_stream_log();
  wjr_tb_random            generator = new(seed_of(32'h4B05_0001));
  wjr_tb_stream_set        good;
  wjr_tb_stream_set        bad;
  ref_checkpoint_t         points       [16];
  logic             [31:0] status;
  logic             [ 7:0] active;
  int unsigned             patterns;
  int unsigned             channels;
  int unsigned             warmup;
  int unsigned             part;
  int unsigned             group;
  int unsigned             chain;
  int unsigned             position;
  int unsigned             entry = 0;
  logic                    level;
  wjr_ref_lbist            records;
  int unsigned             order        [4]  = '{0, 1, 2, 3};

  // ==========================================================================
  // Pattern set of this seed
  // ==========================================================================
  watchdog_limit = 400000;
  set_func_clocks(2083);
  set_shift_ratio(2);
  u_src.seed(seed_of(32'h4B05_0002));
  u_sink.seed(seed_of(32'h4B05_0003));
  u_src.valid_percent  = 60;
  u_sink.ready_percent = 70;

  patterns = generator.range(4, 6);
  case (generator.range(0, 2))
    0:       channels = 2;
    1:       channels = 4;
    default: channels = 8;
  endcase
  warmup = generator.range(2, 8);
  active = 8'(1 << generator.range(0, 7));
  while ($countones(active) < 3) active |= 8'(1 << generator.range(0, 7));
  part = generator.range(0, 7);
  while (!active[part]) part = (part + 1) % NUM_PARTITIONS;

  good = new(NUM_PARTITIONS, patterns, channels, warmup, active);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    int unsigned x_group;
    if (!active[p]) continue;
    good.chain_len[p] = generator.range(40, 64);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (c % 5 == 1) good.config_state[p].set_length(c, generator.range(good.chain_len[p] / 2,
                                                                          good.chain_len[p] - 1));
      else good.config_state[p].set_length(c, good.chain_len[p]);
    end
    x_group = generator.range(0, 31);
    good.static_mask[p] = 32'(1) << x_group;
    for (int c = x_group * 16; c < x_group * 16 + 16; c += 3) begin
      good.config_state[p].add_x_source(c, generator.range(0, good.config_state[p].length[c] - 1));
    end
  end
  for (int i = 3; i > 0; i--) begin
    int unsigned j = generator.range(0, i);
    int unsigned swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  for (int s = 0; s < 4; s++) good.capture_program[s] = '{1'b1, order[s], generator.range(1, 2)};
  group = generator.range(0, 31);
  while (good.static_mask[part][group]) group = (group + 1) % 32;
  good.draw(generator, 6, 32'(1) << group);
  good.predict();

  // ==========================================================================
  // Defect and checkpoints
  // ==========================================================================
  // The stuck level opposes the good capture of pattern 1, so the defect
  // shows from the response of pattern 1 at the latest
  chain    = group * 16 + generator.range(0, 15);
  position = generator.range(0, good.config_state[part].length[chain] - 1);
  level    = ~good.expected_capture[part][1].value[chain][position];
  bad      = new(NUM_PARTITIONS, patterns, channels, warmup, active);
  bad.capture_program = good.capture_program;
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    bad.chain_len[p]   = good.chain_len[p];
    bad.static_mask[p] = good.static_mask[p];
    bad.config_state[p].copy_from(good.config_state[p]);
    bad.stimulus[p] = good.stimulus[p];
    bad.mask[p]     = good.mask[p];
  end
  bad.config_state[part].add_stuck_at(chain, position, level);
  bad.predict();
  check(bad.expected_misr[part] != good.expected_misr[part], $sformatf(
        "model: the defect at partition %0d chain %0d cell %0d does not change the signature",
        part, chain, position));

  // Checkpoints pattern by pattern, every active partition, expected values
  // of the good set
  foreach (points[e]) points[e] = '0;
  for (int k = 0; k < patterns && entry < 16; k++) begin
    for (int p = 0; p < NUM_PARTITIONS && entry < 16; p++) begin
      int unsigned i;
      if (!active[p]) continue;
      // Steps of 16 and above keep one partition's checkpoints 16 apart
      i = generator.range(16, good.chain_len[p] - 1);
      points[entry] = '{1'b1, 3'(p), k, 8'(i), stream_misr_after_step(good, p, k, i)};
      entry++;
    end
  end

  // Records the design must write: the mismatches of the defective set,
  // ordered by step and, within one step, by partition
  records = new(NUM_CHAINS);
  for (int e = 0; e < entry; e++) begin
    int unsigned p = points[e].partition;
    logic [63:0] observed = stream_misr_after_step(bad, p, points[e].pattern, points[e].step);
    if (observed != points[e].expected)
      records.add_fail(p, 1, points[e].pattern, points[e].step, observed,
                       points[e].pattern * 256 + points[e].step);
  end
  check(records.fails.size() != 0 && records.fails[0].partition == part, $sformatf(
        "model: %0d checkpoint records predicted", records.fails.size()));

  // ==========================================================================
  // Session
  // ==========================================================================
  clear_records();
  apply_reset(20);
  stream_prepare(bad, generator);
  stream_program(bad, 0);
  for (int e = 0; e < 16; e++) begin
    write_reg(REG_CHECKPOINT + 12'(16 * e), points[e].pattern);
    write_reg(REG_CHECKPOINT + 12'(16 * e + 4), {
              points[e].valid, 20'd0, 3'(points[e].partition), points[e].step});
    u_apb.write64(REG_CHECKPOINT + 12'(16 * e + 8), points[e].expected);
  end
  stream_start();
  stream_send_all(bad);
  stream_wait_end(200000, status);
  stream_check_complete(bad, status);

  lbist_log_add(records, 1'b1);
  lbist_check_fail_log("stream session");
  finish_test($sformatf(", %0d channels, defect in partition %0d, %0d checkpoint records",
                        channels, part, records.fails.size()));
endtask
