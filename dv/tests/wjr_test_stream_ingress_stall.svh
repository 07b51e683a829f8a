// ============================================================================
// wjr_test_stream_ingress_stall.svh : Ingress stalls only on header beats
// ============================================================================

// ============================================================================
// Ingress monitor
// ============================================================================
// Cycles in which a beat is offered and not taken, by its position in its
// packet. Positions 0 and 1 are the header.
bit          ingress_watch = 1'b0;
int unsigned ingress_position = 0;
longint      ingress_payload_stalls = 0;
longint      ingress_header_stalls  [2];
longint      ingress_first_stall = -1;
int unsigned ingress_first_position = 0;

always @(posedge core_clk) begin
  if (ingress_watch) begin
    if (s_tvalid && !s_tready) begin
      if (ingress_position >= 2) begin
        ingress_payload_stalls++;
        if (ingress_first_stall < 0) begin
          ingress_first_stall    = core_cycle;
          ingress_first_position = ingress_position;
        end
      end else begin
        ingress_header_stalls[ingress_position]++;
      end
    end
    if (s_tvalid && s_tready) ingress_position = s_tlast ? 0 : ingress_position + 1;
  end
end

function automatic void ingress_watch_start();
  ingress_watch            = 1'b1;
  ingress_position         = 0;
  ingress_payload_stalls   = 0;
  ingress_header_stalls[0] = 0;
  ingress_header_stalls[1] = 0;
  ingress_first_stall      = -1;
  ingress_first_position   = 0;
endfunction

// ============================================================================
// Sessions
// ============================================================================
// Chains of L_p cells in every partition of active, L_p drawn from first to
// last, four domains of two pulses
function automatic wjr_tb_stream_set ingress_set(wjr_tb_random generator, logic [7:0] active,
                                                 int unsigned channels, int unsigned warmup,
                                                 int unsigned first, int unsigned last);
  wjr_tb_stream_set set = new(NUM_PARTITIONS, 6, channels, warmup, active);
  for (int p = 0; p < NUM_PARTITIONS; p++) begin
    if (!active[p]) continue;
    set.chain_len[p] = generator.range(first, last);
    for (int c = 0; c < NUM_CHAINS; c++) set.config_state[p].set_length(c, set.chain_len[p]);
  end
  for (int s = 0; s < 4; s++) set.capture_program[s] = '{1'b1, s, 2};
  set.draw(generator, 8, 32'h0);
  set.predict();
  return set;
endfunction

// One session checked against the model, with the stalls counted. Returns
// the header stall cycles.
task automatic ingress_session(wjr_tb_random generator, wjr_tb_stream_set set,
                               int unsigned valid_percent, int unsigned ready_percent,
                               string what, output longint header_stalls);
  logic [31:0] status;
  check(set.unknown_bits == 0, $sformatf("%s: model sees %0d unknown bits", what,
                                         set.unknown_bits));
  u_src.valid_percent  = valid_percent;
  u_sink.ready_percent = ready_percent;
  stream_prepare(set, generator);
  stream_program(set, 0);
  ingress_watch_start();
  stream_start();
  stream_send_all(set);
  stream_wait_end(120000, status);
  ingress_watch = 1'b0;
  stream_check_complete(set, status);
  header_stalls = ingress_header_stalls[0] + ingress_header_stalls[1];
  check(ingress_payload_stalls == 0, $sformatf(
        "%s: tready low in %0d cycles on a payload beat of an accepted packet, first at cycle %0d on beat %0d",
        what, ingress_payload_stalls, ingress_first_stall, ingress_first_position));
  $display(
      "INFO %s: %s: partitions 0x%02h, %0d channels, W = %0d: stalls on header beat 0 %0d, beat 1 %0d, payload %0d cycles",
      test_name, what, set.active, set.channels, set.warmup, ingress_header_stalls[0],
      ingress_header_stalls[1], ingress_payload_stalls);
endtask

// ============================================================================
// Test
// ============================================================================
// Partition 0 alone at 4 channels with W = 0 and L_0 = 23, so that each
// pattern packet is two header beats and two payload beats, and the source
// offers a beat in every cycle. Patterns 0 to 3 take the four mask entries,
// so the header of pattern 4 must wait. The same count then runs at 2 and
// 8 channels and over several partitions with a random source.
task automatic test_stream_ingress_stall();
  wjr_tb_random     generator = new(seed_of(32'h1A65_0001));
  wjr_tb_stream_set set;
  logic      [31:0] data;
  logic      [ 7:0] several = '0;
  longint           header_stalls;
  longint           directed_stalls;
  int unsigned      count = (NUM_PARTITIONS < 4) ? NUM_PARTITIONS : 4;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 400000;
  stream_clocks(2);
  u_src.seed(seed_of(32'h1A65_0101));
  u_sink.seed(seed_of(32'h1A65_0102));
  apply_reset(20);
  read_reg(REG_ID, data);

  // Directed
  set = ingress_set(generator, 8'h01, 4, 0, 23, 23);
  ingress_session(generator, set, 100, 100, "partition 0, 4 channels", directed_stalls);
  check(directed_stalls != 0, "no header waited for room in the directed session");

  // Other channel counts and warm-up
  set = ingress_set(generator, 8'h01, 2, 0, 23, 23);
  ingress_session(generator, set, 100, 100, "partition 0, 2 channels", header_stalls);
  set = ingress_set(generator, 8'h01, 8, 0, 23, 23);
  ingress_session(generator, set, 100, 100, "partition 0, 8 channels", header_stalls);
  set = ingress_set(generator, 8'h01, 4, generator.range(1, 8), 20, 40);
  ingress_session(generator, set, 100, 100, "partition 0, 4 channels with warm-up",
                  header_stalls);

  // Several partitions, random valid and ready
  while ($countones(several) < count) several[generator.range(0, NUM_PARTITIONS - 1)] = 1'b1;
  set = ingress_set(generator, several, 4, generator.range(0, 8), 20, 40);
  ingress_session(generator, set, 70, 80, "several partitions, 4 channels", header_stalls);
  set = ingress_set(generator, several, 2, generator.range(0, 8), 20, 40);
  ingress_session(generator, set, 70, 80, "several partitions, 2 channels", header_stalls);
  set = ingress_set(generator, several, 8, generator.range(0, 8), 20, 40);
  ingress_session(generator, set, 100, 100, "several partitions, 8 channels", header_stalls);

  finish_test($sformatf(", %0d header stall cycles in the directed session", directed_stalls));
endtask
