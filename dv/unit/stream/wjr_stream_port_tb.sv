// ============================================================================
// wjr_stream_port_tb.sv : Stream port testbench with DMA and sequencer models
// ============================================================================

module wjr_stream_port_tb;

  import wjr_lbist_pkg::*;
  import wjr_stream_tb_pkg::*;

  localparam int PARTS = NUM_PARTITIONS;
  localparam int CORE_HALF_PS = 1042;
  localparam int SHIFT_OFFSET_PS = 300;
  localparam int SESSION_LIMIT = 400000;
  localparam int MAX_REPORTS = 20;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  int   shift_div = 2;
  int   seed = 1;
  logic core_clk = 1'b0;
  logic shift_clk = 1'b0;

  initial begin
    void'($value$plusargs("div=%d", shift_div));
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
  end

  always #(CORE_HALF_PS) core_clk = ~core_clk;

  // The shift clock is divided from the core clock and lags it slightly
  initial begin
    #(SHIFT_OFFSET_PS);
    forever #(CORE_HALF_PS * shift_div) shift_clk = ~shift_clk;
  end

  // Core reset waits for the shift domain, as in the clock controller
  logic       reset_pin_n = 1'b0;
  logic [1:0] shift_reset_sync = 2'b00;
  logic [1:0] core_reset_sync = 2'b00;
  logic       shift_rst_n;
  logic       core_rst_n;

  always @(posedge shift_clk) shift_reset_sync <= {shift_reset_sync[0], reset_pin_n};
  assign shift_rst_n = shift_reset_sync[1];

  always @(posedge core_clk) core_reset_sync <= {core_reset_sync[0], reset_pin_n & shift_rst_n};
  assign core_rst_n = core_reset_sync[1];

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                               s_tvalid = 1'b0;
  logic                                               s_tready;
  logic       [  AXIS_WIDTH-1:0]                      s_tdata = '0;
  logic                                               s_tlast = 1'b0;
  logic                                               m_tvalid;
  logic                                               m_tready = 1'b0;
  logic       [  AXIS_WIDTH-1:0]                      m_tdata;
  logic                                               m_tlast;
  logic       [       PARTS-1:0]                      stim_pop = '0;
  logic       [       PARTS-1:0][   MAX_CHANNELS-1:0] stim_data;
  logic       [       PARTS-1:0]                      stim_ok;
  logic       [       PARTS-1:0]                      pair_ok;
  logic       [       PARTS-1:0]                      exp_pop = '0;
  logic       [       PARTS-1:0][   MAX_CHANNELS-1:0] exp_data;
  logic       [       PARTS-1:0]                      next_ok;
  logic       [       PARTS-1:0]                      last_flag;
  logic       [       PARTS-1:0]                      resp_push = '0;
  logic       [       PARTS-1:0][  COMPACT_WIDTH-1:0] resp_data = '0;
  logic       [       PARTS-1:0]                      resp_ok;
  logic       [       PARTS-1:0][               31:0] mask_head;
  logic       [       PARTS-1:0]                      mask_pop = '0;
  logic                                               stream_clear = 1'b0;
  logic                                               stream_clear_done;
  logic       [       PARTS-1:0]                      part_en = '0;
  chan_mode_e                                         chan_mode = CHAN_8;
  logic       [WARMUP_WIDTH-1:0]                      warmup = '0;
  logic       [       PARTS-1:0][CHAIN_LEN_WIDTH-1:0] chain_len = '0;
  logic                                               session_open = 1'b0;
  logic                                               compare = 1'b0;
  logic                                               abort = 1'b0;
  logic                                               egress_clear = 1'b0;
  logic                                               proto_error;
  logic       [             3:0]                      proto_code;
  logic       [             2:0]                      proto_part;
  logic       [            15:0]                      proto_headers;
  logic                                               end_of_set;
  logic                                               egress_idle;
  logic                                               ingress_idle;
  logic       [            31:0]                      ingress_dropped;
  logic       [            31:0]                      egress_discarded;
  logic                                               stray;

  wjr_stream_port #(
    .NUM_PARTITIONS(PARTS)
  ) u_dut (
    .i_core_clk         (core_clk),
    .i_core_rst_n       (core_rst_n),
    .i_shift_clk        (shift_clk),
    .i_shift_rst_n      (shift_rst_n),
    .i_s_axis_tvalid    (s_tvalid),
    .o_s_axis_tready    (s_tready),
    .i_s_axis_tdata     (s_tdata),
    .i_s_axis_tlast     (s_tlast),
    .o_m_axis_tvalid    (m_tvalid),
    .i_m_axis_tready    (m_tready),
    .o_m_axis_tdata     (m_tdata),
    .o_m_axis_tlast     (m_tlast),
    .i_stim_pop         (stim_pop),
    .o_stim_data        (stim_data),
    .o_stim_ok          (stim_ok),
    .o_pair_ok          (pair_ok),
    .i_exp_pop          (exp_pop),
    .o_exp_data         (exp_data),
    .o_next_ok          (next_ok),
    .o_last             (last_flag),
    .i_resp_push        (resp_push),
    .i_resp_data        (resp_data),
    .o_resp_ok          (resp_ok),
    .o_mask             (mask_head),
    .i_mask_pop         (mask_pop),
    .i_stream_clear     (stream_clear),
    .o_stream_clear_done(stream_clear_done),
    .i_part_en          (part_en),
    .i_chan_mode        (chan_mode),
    .i_warmup           (warmup),
    .i_chain_len        (chain_len),
    .i_compare          (compare),
    .i_session_open     (session_open),
    .i_abort            (abort),
    .i_egress_clear     (egress_clear),
    .o_proto_error      (proto_error),
    .o_proto_code       (proto_code),
    .o_proto_part       (proto_part),
    .o_proto_headers    (proto_headers),
    .o_end_of_set       (end_of_set),
    .o_egress_idle      (egress_idle),
    .o_ingress_idle     (ingress_idle),
    .o_ingress_dropped  (ingress_dropped),
    .o_egress_discarded (egress_discarded),
    .o_stray            (stray)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  int     errors = 0;
  int     sessions_run = 0;
  int     error_cases = 0;
  longint stim_checked = 0;
  longint resp_checked = 0;
  longint packets_checked = 0;
  longint masks_checked = 0;
  longint ingress_beats = 0;
  longint egress_beats = 0;
  longint stall_slots = 0;
  longint resp_stalls = 0;
  longint window_stalls = 0;
  longint idle_violations = 0;
  longint burst_stalls = 0;
  int     reset_cases = 0;
  int     abort_cases = 0;
  int     credit_cases = 0;
  int     compare_cases = 0;
  longint fifo_words_checked = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("%0t ERROR: %s", $time, message);
    end else if (errors == MAX_REPORTS + 1) begin
      $display("%0t ERROR: more than %0d errors, later ones are counted but not printed", $time,
               MAX_REPORTS);
    end
  endfunction

  // ==========================================================================
  // Session configuration and expected data
  // ==========================================================================
  typedef struct {
    bit [PARTS-1:0] pop;
    bit [PARTS-1:0] exp;
    bit [PARTS-1:0] push;
    bit [PARTS-1:0] mask_pop;
    bit             last_advance;
    bit             in_window;
    int             pattern;
  } slot_s;

  int                       cfg_patterns;
  int                       cfg_chans;
  int                       cfg_warmup;
  int                       cfg_len                [MAX_PARTS];
  bit           [PARTS-1:0] cfg_part_en;
  int                       cfg_big_len;
  bit                       cfg_compare = 0;

  beat_s                    source_q               [        $];
  int                       source_total;
  longint                   burst_beats;
  byte unsigned             stim_q                 [    PARTS] [$];
  byte unsigned             exp_q                  [    PARTS] [$];
  bit           [     31:0] mask_of                [    PARTS] [$];
  slot_s                    slots                  [        $];

  // Response side
  bit           [     63:0] resp_words_q           [    PARTS] [$];
  int                       resp_ready             [    PARTS];
  int                       resp_pattern           [    PARTS];
  int                       resp_step              [    PARTS];
  bit           [     63:0] resp_acc               [    PARTS];
  int                       resp_acc_bits          [    PARTS];
  longint                   completion_q           [        $];
  time                      completion_time        [    PARTS] [$];
  longint                   completed_total;

  // ==========================================================================
  // DMA source
  // ==========================================================================
  int                       source_valid_pct = 100;
  bit                       source_enable = 0;
  bit                       source_restart = 0;
  longint                   source_handshakes = 0;
  longint                   closed_handshakes = 0;
  longint                   burst_base = 0;
  time                      first_accept_time = 0;
  longint                   core_cycle = 0;

  always @(posedge core_clk) begin
    core_cycle++;
    if (s_tvalid && s_tready) begin
      source_handshakes++;
      ingress_beats++;
      if (!session_open) begin
        closed_handshakes++;
      end
      if (first_accept_time == 0) begin
        first_accept_time = $time;
      end
      void'(source_q.pop_front());
    end
    // A restarted source withdraws its beat, only while the port is in reset
    if (source_restart) begin
      s_tvalid <= 1'b0;
    end else if (!s_tvalid || s_tready) begin
      if (source_enable && source_q.size() != 0 && ($urandom_range(99, 0) < source_valid_pct)) begin
        s_tvalid <= 1'b1;
        s_tdata  <= source_q[0].data;
        s_tlast  <= source_q[0].last;
      end else begin
        s_tvalid <= 1'b0;
      end
    end
  end

  // Ingress stall cycles while a burst must flow freely
  always @(posedge core_clk) begin
    if (burst_beats > 0 && (source_handshakes - burst_base) < burst_beats && s_tvalid &&
        !s_tready && core_rst_n) begin
      burst_stalls++;
    end
  end

  // ==========================================================================
  // Egress sink and response scoreboard
  // ==========================================================================
  int                 sink_ready_pct = 100;
  bit                 sink_hold = 0;
  bit                 sink_hold_at_last = 0;
  bit                 sink_zero_ok = 0;
  int                 sink_beat = 0;
  int                 sink_part = 0;
  int                 sink_left = 0;
  int                 egress_next           [PARTS];
  longint             packets_started = 0;
  longint             packets_finished = 0;
  longint             rr_checks = 0;
  time                beat_time             [    2];
  bit     [PARTS-1:0] owed                  [PARTS];
  bit     [PARTS-1:0] served                [PARTS];
  bit                 busy_check = 0;
  longint             busy_margin = 32;
  longint             completion_seen = 0;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      sink_beat = 0;
    end else if (m_tvalid && m_tready) begin
      egress_beats++;
      if (sink_beat == 0) begin
        bit [63:0] expected;
        int        part;
        part      = int'(m_tdata[10:8]);
        sink_part = part;
        packets_started++;
        if (part < PARTS) round_robin_check(part);
        if (m_tdata[3:0] != 4'h8) fail($sformatf("egress type %0h", m_tdata[3:0]));
        if (part >= PARTS || !cfg_part_en[part]) begin
          fail($sformatf("egress packet for inactive partition %0d", part));
        end else begin
          expected = header0(8, part, resp_beats(cfg_len[part], cfg_chans), 1'b0,
                             longint'(egress_next[part]));
          if (m_tdata != expected) begin
            fail($sformatf("egress header0 %h expected %h", m_tdata, expected));
          end
          if (resp_ready[part] == 0) begin
            fail($sformatf("egress packet of partition %0d before its response", part));
          end else begin
            resp_ready[part]--;
          end
          egress_next[part]++;
          sink_left = resp_beats(cfg_len[part], cfg_chans);
        end
        if (m_tlast) fail("tlast on egress header0");
        sink_beat = 1;
      end else if (sink_beat == 1) begin
        bit [63:0] expected;
        expected        = '0;
        expected[15:0]  = 16'(cfg_len[sink_part]);
        expected[19:16] = 4'(cfg_chans);
        if (m_tdata != expected)
          fail($sformatf("egress header1 %h expected %h", m_tdata, expected));
        if (m_tlast) fail("tlast on egress header1");
        sink_beat = 2;
      end else begin
        bit [63:0] expected;
        expected = (resp_words_q[sink_part].size() != 0) ? resp_words_q[sink_part].pop_front() : '0;
        if (m_tdata != expected && !(sink_zero_ok && m_tdata == '0)) begin
          fail($sformatf("egress payload p%0d %h expected %h", sink_part, m_tdata, expected));
        end
        resp_checked++;
        sink_left--;
        if (m_tlast != (sink_left == 0)) fail("egress tlast misplaced");
        if (sink_left == 0) begin
          sink_beat = 0;
          packets_finished++;
          packets_checked++;
        end
      end
      beat_time[1] = beat_time[0];
      beat_time[0] = $time;
    end
    // Hold the sink on a last beat that was offered and not taken
    if (sink_hold_at_last && core_rst_n && m_tvalid && m_tlast && !m_tready &&
        completion_seen > packets_started) begin
      sink_hold = 1;
    end
    m_tready <= !sink_hold && ($urandom_range(99, 0) < sink_ready_pct);
  end

  // The header of a packet enters the egress buffer no earlier than the
  // handshake two beats before it, so a partition with a packet complete well
  // before that time was waiting when the packet was granted. Round robin
  // serves every such partition before the granted one comes round again.
  function automatic void round_robin_check(int part);
    time horizon;
    horizon = beat_time[1] - time'(busy_margin * 2 * CORE_HALF_PS);
    if ((owed[part] & ~served[part]) != '0) begin
      fail($sformatf(
           "round robin: partition %0d served again before %b", part, owed[part] & ~served[part]));
    end
    rr_checks++;
    owed[part]   = '0;
    served[part] = '0;
    for (int q = 0; q < PARTS; q++) begin
      int old_complete;
      served[q][part] = 1'b1;
      old_complete    = 0;
      foreach (completion_time[q][i]) begin
        if (completion_time[q][i] <= horizon) old_complete++;
      end
      if (q != part && old_complete > egress_next[q]) owed[part][q] = 1'b1;
    end
  endfunction

  // A complete packet that the core has had time to see keeps the egress busy
  always @(posedge core_clk) begin
    while (completion_seen < longint'(completion_q.size()) &&
           completion_q[completion_seen] + busy_margin <= core_cycle) begin
      completion_seen++;
    end
    if (busy_check && core_rst_n && !m_tvalid && completion_seen > packets_finished) begin
      idle_violations++;
      if (idle_violations <= 5) fail("egress idle with a complete packet waiting");
    end
  end

  // Egress idle must be low while response data is anywhere in the port: a
  // packer holds part of a packet, a word has not left, or a packet is open.
  // The shift-side part reaches the core through a synchronizer, so a first
  // push into an empty port is given that long.
  int     idle_grace;
  int     data_age = 0;
  longint idle_checks = 0;
  bit     port_cleared = 0;

  always @(posedge stream_clear) port_cleared = 1;
  always @(negedge core_rst_n) port_cleared = 1;

  always @(posedge core_clk) begin
    bit holding;
    holding = !port_cleared && ((sink_beat != 0) || (packets_finished < completed_total));
    for (int p = 0; p < PARTS; p++) begin
      if (!port_cleared && (resp_step[p] != 0 || resp_acc_bits[p] != 0
                            || resp_words_q[p].size() != 0)) begin
        holding = 1;
      end
    end
    data_age = (holding && core_rst_n && !egress_clear) ? data_age + 1 : 0;
    if (data_age > idle_grace) begin
      idle_checks++;
      if (egress_idle) fail("egress idle while response data is in the port");
    end
  end

  // ==========================================================================
  // Reset and status monitors
  // ==========================================================================
  bit     reset_seen = 0;
  int     proto_seen = 0;
  int     seen_code;
  int     seen_part;
  int     seen_headers;
  int     end_of_set_seen = 0;
  longint stray_seen = 0;
  time    reset_release_time = 0;

  always @(posedge core_clk) begin
    // No transfer while the port is in reset
    if (reset_seen && s_tready) fail("tready high in reset");
    if (reset_seen && m_tvalid) fail("egress tvalid high in reset");
    if (!core_rst_n) begin
      reset_seen = 1;
    end else begin
      if (reset_seen) begin
        reset_release_time = $time;
      end
      reset_seen = 0;
    end

    if (proto_error) begin
      proto_seen++;
      seen_code    = int'(proto_code);
      seen_part    = int'(proto_part);
      seen_headers = int'(proto_headers);
    end
    if (end_of_set) end_of_set_seen++;
    if (stray) stray_seen++;
  end

  // ==========================================================================
  // Ingress stalls
  // ==========================================================================
  // Beats are placed in their packets as the source sends them (header beat
  // 0, header beat 1, payload up to tlast). A header that waits for credit
  // may stall the port on beat 1 only, and no payload beat is ever stalled.
  int     in_beat_pos = 0;
  longint payload_stalls = 0;
  longint head0_stalls = 0;
  longint head1_stalls = 0;

  bit     in_reset_before = 1;

  always @(posedge core_clk) begin
    if (!core_rst_n || !session_open) begin
      in_beat_pos = 0;
    end else begin
      if (s_tvalid && !s_tready && proto_seen == 0 && !in_reset_before) begin
        if (in_beat_pos == 0) begin
          head0_stalls++;
          if (head0_stalls <= 3) fail("ingress stalled on header beat 0");
        end else if (in_beat_pos == 1) begin
          head1_stalls++;
        end else begin
          payload_stalls++;
          if (payload_stalls <= 3) fail("ingress stalled on a payload beat");
        end
      end
      if (s_tvalid && s_tready) begin
        if (in_beat_pos == 0) in_beat_pos = 1;
        else if (s_tlast) in_beat_pos = 0;
        else in_beat_pos = 2;
      end
    end
    in_reset_before = !core_rst_n;
  end

  // ==========================================================================
  // Ingress FIFO write sides
  // ==========================================================================
  // Every word written into an ingress FIFO is the next one that the
  // reference parser wrote for that partition
  bit        fifo_check_on = 0;
  bit [63:0] fifo_words_q      [PARTS][$];

  always @(posedge core_clk) begin
    if (fifo_check_on && core_rst_n) begin
      for (int p = 0; p < PARTS; p++) begin
        if (u_dut.u_ingress.o_fifo_valid[p]) begin
          if (fifo_words_q[p].size() == 0) begin
            fail($sformatf("extra ingress FIFO word p%0d %h", p, u_dut.u_ingress.o_fifo_data));
          end else begin
            bit [63:0] expected;
            expected = fifo_words_q[p].pop_front();
            if (u_dut.u_ingress.o_fifo_data != expected) begin
              fail($sformatf(
                   "ingress FIFO word p%0d %h expected %h", p, u_dut.u_ingress.o_fifo_data, expected
                   ));
            end
            fifo_words_checked++;
          end
        end
      end
    end
  end

  // Expected words of the source about to be sent
  function automatic proto_ref_s expect_fifo_words();
    proto_ref_s reference;
    beat_s      sent_copy [$];
    sent_copy = source_q;
    reference = proto_reference(sent_copy, MAX_PARTS'(cfg_part_en), PARTS, cfg_warmup, cfg_chans,
                                cfg_len, cfg_compare);
    for (int p = 0; p < PARTS; p++) fifo_words_q[p] = ref_fifo_words[p];
    return reference;
  endfunction

  function automatic void check_fifo_words_done();
    for (int p = 0; p < PARTS; p++) begin
      if (fifo_words_q[p].size() != 0) begin
        fail($sformatf("%0d ingress FIFO words of p%0d never written", fifo_words_q[p].size(), p));
      end
    end
    fifo_check_on = 0;
  endfunction

  // ==========================================================================
  // Sequencer model
  // ==========================================================================
  // Plans the action of the next shift cycle from the channel interface
  // outputs of this cycle, as the contract allows, and checks every channel
  // cycle and mask that the action consumes.
  bit     consumer_run = 0;
  bit     check_last = 1;
  int     mask_index       [PARTS];
  longint exp_checked = 0;
  longint pair_stalls = 0;
  int     slot_pos = 0;

  function automatic void account_current();
    for (int p = 0; p < PARTS; p++) begin
      // Expected bits lead the stimulus of their advance in the stream
      if (exp_pop[p]) begin
        if (exp_q[p].size() == 0) begin
          fail($sformatf("expected pop on partition %0d beyond the expected bits", p));
        end else begin
          byte unsigned expected;
          expected = exp_q[p].pop_front();
          if (exp_data[p] != expected) begin
            fail($sformatf("expected bits p%0d got %0h expected %0h", p, exp_data[p], expected));
          end
          exp_checked++;
        end
      end

      // A compare session frees its mask entries without responses
      if (mask_pop[p] && cfg_compare) begin
        if (mask_index[p] >= mask_of[p].size()) begin
          fail($sformatf("mask pop on partition %0d beyond the patterns", p));
        end else if (mask_head[p] != mask_of[p][mask_index[p]]) begin
          fail($sformatf(
               "mask p%0d pattern %0d got %h expected %h",
               p,
               mask_index[p],
               mask_head[p],
               mask_of[p][mask_index[p]]
               ));
        end else begin
          masks_checked++;
        end
        mask_index[p]++;
      end

      if (stim_pop[p]) begin
        byte unsigned expected;
        byte unsigned channel_mask;
        channel_mask = byte'((1 << cfg_chans) - 1);
        if (stim_q[p].size() == 0) begin
          fail($sformatf("pop on partition %0d beyond the stimulus", p));
        end else begin
          expected = stim_q[p].pop_front();
          if ((stim_data[p] & channel_mask) != expected) begin
            fail($sformatf(
                 "stimulus p%0d got %0h expected %0h", p, stim_data[p] & channel_mask, expected));
          end
          stim_checked++;
        end
      end

      if (resp_push[p]) begin
        if (resp_pattern[p] >= mask_of[p].size()) begin
          fail($sformatf("push on partition %0d beyond the patterns", p));
        end else if (mask_head[p] != mask_of[p][resp_pattern[p]]) begin
          fail($sformatf(
               "mask p%0d pattern %0d got %h expected %h",
               p,
               resp_pattern[p],
               mask_head[p],
               mask_of[p][resp_pattern[p]]
               ));
        end else begin
          masks_checked++;
        end
        for (int b = 0; b < cfg_chans; b++) begin
          resp_acc[p][resp_acc_bits[p]] = resp_data[p][b];
          resp_acc_bits[p]++;
        end
        if (resp_acc_bits[p] == 64) begin
          resp_words_q[p].push_back(resp_acc[p]);
          resp_acc[p]      = '0;
          resp_acc_bits[p] = 0;
        end
        resp_step[p]++;
        if (resp_step[p] == cfg_len[p]) begin
          if (resp_acc_bits[p] != 0) begin
            resp_words_q[p].push_back(resp_acc[p]);
            resp_acc[p]      = '0;
            resp_acc_bits[p] = 0;
          end
          resp_step[p] = 0;
          resp_pattern[p]++;
          resp_ready[p]++;
          completed_total++;
          completion_q.push_back(core_cycle);
          completion_time[p].push_back($time);
        end
      end
    end
  endfunction

  always @(posedge shift_clk) begin
    if (!shift_rst_n) begin
      stim_pop  <= '0;
      exp_pop   <= '0;
      resp_push <= '0;
      mask_pop  <= '0;
    end else begin
      slot_s slot;
      bit    allowed;
      account_current();

      stim_pop  <= '0;
      exp_pop   <= '0;
      resp_push <= '0;
      mask_pop  <= '0;
      if (consumer_run && slot_pos < slots.size()) begin
        slot    = slots[slot_pos];
        allowed = 1;
        for (int p = 0; p < PARTS; p++) begin
          if ((slot.pop[p] || slot.exp[p]) && !stim_ok[p]) allowed = 0;
          if (slot.pop[p] && slot.exp[p] && !pair_ok[p]) begin
            allowed = 0;
            pair_stalls++;
          end
          if (slot.push[p] && !resp_ok[p]) begin
            allowed = 0;
            resp_stalls++;
          end
        end
        if (slot.last_advance) begin
          for (int p = 0; p < PARTS; p++) begin
            if (cfg_part_en[p]) begin
              if (check_last && last_flag[p] != (slot.pattern == cfg_patterns - 1)) begin
                fail($sformatf("last flag p%0d load %0d", p, slot.pattern));
              end
              if (slot.pattern != cfg_patterns - 1 && !next_ok[p]) allowed = 0;
            end
          end
        end
        if (allowed) begin
          stim_pop  <= slot.pop;
          exp_pop   <= slot.exp;
          resp_push <= slot.push;
          mask_pop  <= slot.mask_pop;
          for (int p = 0; p < PARTS; p++) begin
            resp_data[p] <= COMPACT_WIDTH'($urandom());
          end
          slot_pos++;
        end else begin
          stall_slots++;
          if (slot.in_window && slot.pop != '0) begin
            window_stalls++;
            fail($sformatf("stimulus stall inside window %0d", slot.pattern));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Session building
  // ==========================================================================
  function automatic void build_slots();
    bit    [PARTS-1:0] active;
    slot_s             slot;
    active = cfg_part_en;
    slots.delete();
    foreach (mask_index[p]) mask_index[p] = 0;

    // Session warm-up
    for (int t = 0; t < cfg_warmup; t++) begin
      slot = '{
          pop: active,
          exp: '0,
          push: '0,
          mask_pop: '0,
          last_advance: 0,
          in_window: 0,
          pattern: 0
      };
      slots.push_back(slot);
    end

    // Loads and windows, then the final pass as load N
    for (int k = 0; k <= cfg_patterns; k++) begin
      int capture;
      int warm_here;
      int window_len;
      for (int i = 0; i < cfg_big_len; i++) begin
        slot = '{
            pop: '0,
            exp: '0,
            push: '0,
            mask_pop: '0,
            last_advance: (i == cfg_big_len - 1) && (k < cfg_patterns),
            in_window: 0,
            pattern: k
        };
        for (int p = 0; p < PARTS; p++) begin
          if (active[p]) begin
            slot.pop[p]      = (k < cfg_patterns) && (i >= cfg_big_len - cfg_len[p]);
            slot.exp[p]      = cfg_compare && (k >= 1) && (i < cfg_len[p]);
            slot.push[p]     = !cfg_compare && (k >= 1) && (i >= 1) && (i <= cfg_len[p]);
            slot.mask_pop[p] = (k >= 1) && (i == cfg_len[p]);
          end
        end
        slots.push_back(slot);
      end

      // Window, or the final observation step after the final pass
      capture    = (k < cfg_patterns) ? $urandom_range(12, 1) : 0;
      warm_here  = (k < cfg_patterns - 1) ? cfg_warmup : 0;
      window_len = 1 + ((warm_here > capture) ? warm_here : capture);
      for (int w = 0; w < window_len; w++) begin
        slot = '{
            pop: '0,
            exp: '0,
            push: '0,
            mask_pop: '0,
            last_advance: 0,
            in_window: 1,
            pattern: k
        };
        for (int p = 0; p < PARTS; p++) begin
          if (active[p]) begin
            slot.mask_pop[p] = (w == 0) && (k >= 1) && (cfg_len[p] == cfg_big_len);
            slot.push[p]     = !cfg_compare && slot.mask_pop[p];
            slot.pop[p]      = (w >= 1) && (w <= warm_here);
          end
        end
        slots.push_back(slot);
      end
    end
  endfunction

  // Packets of pattern k for every partition precede any packet of k+2
  typedef struct {
    int k;
    int p;
  } order_s;

  function automatic void build_source(bit interleave);
    order_s order      [$];
    order_s swap;
    int     active_list[$];

    for (int p = 0; p < PARTS; p++) begin
      if (cfg_part_en[p]) active_list.push_back(p);
    end
    for (int k = 0; k < cfg_patterns; k++) begin
      active_list.shuffle();
      foreach (active_list[i]) order.push_back('{k: k, p: active_list[i]});
    end

    // Unload packets count as pattern N
    if (cfg_compare) begin
      active_list.shuffle();
      foreach (active_list[i]) order.push_back('{k: cfg_patterns, p: active_list[i]});
    end
    if (interleave) begin
      for (int i = 0; i + 1 < order.size(); i++) begin
        if (order[i].k + 1 == order[i+1].k && order[i].p != order[i+1].p && $urandom_range(
                2, 0
            ) == 0) begin
          swap       = order[i];
          order[i]   = order[i+1];
          order[i+1] = swap;
          i++;
        end
      end
    end

    emit_source(order);
  endfunction

  function automatic void emit_source(order_s order[$]);
    source_q.delete();
    foreach (stim_q[p]) stim_q[p].delete();
    foreach (exp_q[p]) exp_q[p].delete();
    foreach (mask_of[p]) mask_of[p].delete();
    for (int p = 0; p < PARTS; p++) begin
      for (int k = 0; k < cfg_patterns; k++) mask_of[p].push_back($urandom());
    end

    foreach (order[i]) begin
      int                  k;
      int                  p;
      int                  cycles;
      int                  beats;
      bit           [63:0] word;
      int                  fill;
      byte unsigned        value;
      if (cfg_compare) begin
        emit_compare_packet(order[i].k, order[i].p);
        continue;
      end
      k      = order[i].k;
      p      = order[i].p;
      cycles = cfg_warmup + cfg_len[p];
      beats  = stim_beats(cfg_warmup, cfg_len[p], cfg_chans);
      source_q.push_back('{data: header0(1, p, beats, k == cfg_patterns - 1, longint'(k)), last: 0
                         });
      source_q.push_back('{data: {32'h0, mask_of[p][k]}, last: 0});

      // Channel bit b of cycle t is payload bit t*C + b; the tail is random
      word = {$urandom(), $urandom()};
      fill = 0;
      for (int t = 0; t < cycles; t++) begin
        value = byte'($urandom() & ((1 << cfg_chans) - 1));
        stim_q[p].push_back(value);
        for (int b = 0; b < cfg_chans; b++) word[fill+b] = value[b];
        fill += cfg_chans;
        if (fill == 64 || t == cycles - 1) begin
          source_q.push_back('{data: word, last: (t == cycles - 1)});
          word = {$urandom(), $urandom()};
          fill = 0;
        end
      end
    end
    source_q.push_back('{data: header0(2, 0, 0, 0, longint'(cfg_patterns)), last: 0});
    source_q.push_back('{data: {$urandom(), $urandom()} & 64'hFFFF_FFFF_0000_0000, last: 1});
    source_total = source_q.size();
  endfunction

  // Random C-bit value of one channel cycle or observation step
  function automatic byte unsigned channel_value();
    return byte'($urandom() & ((1 << cfg_chans) - 1));
  endfunction

  // Payload bits packed from bit 0, with a random tail and tlast on the last
  function automatic void emit_payload(bit bits[$]);
    bit [63:0] word;
    int        fill;
    word = {$urandom(), $urandom()};
    fill = 0;
    foreach (bits[i]) begin
      word[fill] = bits[i];
      fill++;
      if (fill == 64 || i == bits.size() - 1) begin
        source_q.push_back('{data: word, last: (i == bits.size() - 1)});
        word = {$urandom(), $urandom()};
        fill = 0;
      end
    end
  endfunction

  // Compare session packet of pattern k, or the unload packet for k = N.
  // Within an advance the expected bits come before the stimulus.
  function automatic void emit_compare_packet(int k, int p);
    bit           bits  [$];
    byte unsigned value;
    int           len;
    len = cfg_len[p];
    if (k == cfg_patterns) begin
      source_q.push_back('{
                         data:
                         header0
                         (
                             3,
                             p,
                             unload_beats
                             (
                                 len, cfg_chans
                             ),
                             1'(
                             $urandom_range(1, 0)
                             ),
                             longint'(
                             k) - 1
                         ),
                         last: 0});
      source_q.push_back('{data: {$urandom(), $urandom()}, last: 0});
      for (int i = 0; i < len; i++) begin
        value = channel_value();
        exp_q[p].push_back(value);
        for (int b = 0; b < cfg_chans; b++) bits.push_back(value[b]);
      end
    end else begin
      source_q.push_back('{
                         data:
                         header0
                         (
                             1,
                             p,
                             pattern_beats
                             (
                                 1'b1, k, cfg_warmup, len, cfg_chans
                             ),
                             k
                             ==
                             cfg_patterns
                             - 1,
                             longint'(
                             k)
                         ),
                         last: 0});
      source_q.push_back('{data: {32'h0, mask_of[p][k]}, last: 0});
      for (int t = 0; t < cfg_warmup; t++) begin
        value = channel_value();
        stim_q[p].push_back(value);
        for (int b = 0; b < cfg_chans; b++) bits.push_back(value[b]);
      end
      for (int i = 0; i < cfg_big_len; i++) begin
        if (k >= 1 && i < len) begin
          value = channel_value();
          exp_q[p].push_back(value);
          for (int b = 0; b < cfg_chans; b++) bits.push_back(value[b]);
        end
        if (i >= cfg_big_len - len) begin
          value = channel_value();
          stim_q[p].push_back(value);
          for (int b = 0; b < cfg_chans; b++) bits.push_back(value[b]);
        end
      end
    end
    emit_payload(bits);
  endfunction

  function automatic void set_config(int chan_sel, int warm, int patterns, bit [PARTS-1:0] enable,
                                     int lengths[MAX_PARTS]);
    cfg_compare  = 0;
    compare      = 1'b0;
    cfg_chans    = chans_of(chan_sel);
    cfg_warmup   = warm;
    cfg_patterns = patterns;
    cfg_part_en  = enable;
    cfg_big_len  = 0;
    for (int p = 0; p < PARTS; p++) begin
      cfg_len[p] = lengths[p];
      if (enable[p] && lengths[p] > cfg_big_len) cfg_big_len = lengths[p];
    end
    chan_mode = chan_mode_e'(chan_sel);
    warmup    = WARMUP_WIDTH'(warm);
    part_en   = enable;
    for (int p = 0; p < PARTS; p++) chain_len[p] = CHAIN_LEN_WIDTH'(lengths[p]);
  endfunction

  function automatic void random_config();
    int             lengths[MAX_PARTS];
    bit [PARTS-1:0] enable;
    int             top;
    enable = PARTS'($urandom());
    if (enable == '0) enable[$urandom_range(PARTS-1, 0)] = 1'b1;
    top = ($urandom_range(3, 0) == 0) ? MAX_CHAIN_LEN : $urandom_range(MAX_CHAIN_LEN, 1);
    for (int p = 0; p < MAX_PARTS; p++) begin
      lengths[p] = ($urandom_range(2, 0) == 0) ? top : $urandom_range(top, 1);
    end
    set_config($urandom_range(2, 0), ($urandom_range(3, 0) == 0) ? 0 : $urandom_range(63, 1),
               $urandom_range(7, 2), enable, lengths);
  endfunction

  function automatic void reset_scoreboard();
    for (int p = 0; p < PARTS; p++) begin
      resp_words_q[p].delete();
      resp_ready[p]    = 0;
      resp_pattern[p]  = 0;
      resp_step[p]     = 0;
      resp_acc[p]      = '0;
      resp_acc_bits[p] = 0;
      egress_next[p]   = 0;
    end
    completion_q.delete();
    foreach (completion_time[p]) completion_time[p].delete();
    owed             = '{default: '0};
    served           = '{default: '0};
    beat_time        = '{default: 0};
    completion_seen  = 0;
    completed_total  = 0;
    packets_started  = 0;
    packets_finished = 0;
    slot_pos         = 0;
    proto_seen       = 0;
    end_of_set_seen  = 0;
    sink_zero_ok     = 0;
    burst_beats      = 0;
  endfunction

  // ==========================================================================
  // Session control, as the session controller does it
  // ==========================================================================
  task automatic wait_core(int cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  task automatic wait_shift(int cycles);
    repeat (cycles) @(posedge shift_clk);
  endtask

  task automatic clear_step(bit open_packet = 1'b0);
    int guard;
    @(posedge shift_clk);
    stream_clear <= 1'b1;
    @(posedge core_clk);
    egress_clear <= 1'b1;
    guard = 0;
    while (!stream_clear_done && guard < 4000) begin
      @(posedge shift_clk);
      guard++;
    end
    if (!stream_clear_done) fail("clear step never acknowledged");
    @(posedge shift_clk);
    stream_clear <= 1'b0;
    @(posedge core_clk);
    egress_clear <= 1'b0;
    wait_core(8);
    if (!ingress_idle) fail("ingress not idle after the clear step");
    if (!egress_idle && !open_packet) fail("egress not idle after the clear step");
  endtask

  task automatic open_session();
    if ($test$plusargs("verbose")) begin
      $display("%0t session %0d: C=%0d W=%0d N=%0d enable=%b", $time,
               sessions_run + error_cases + abort_cases, cfg_chans, cfg_warmup, cfg_patterns,
               cfg_part_en);
    end
    reset_scoreboard();
    build_slots();
    void'(expect_fifo_words());
    fifo_check_on = 1;
    port_cleared  = 0;
    @(posedge core_clk);
    session_open <= 1'b1;
  endtask

  // Runs until the model has finished the final pass and every response
  // packet has left
  task automatic finish_session();
    int guard;
    guard = 0;
    while (guard < SESSION_LIMIT &&
           !(slot_pos == slots.size() && packets_finished == completed_total &&
             completed_total == (cfg_compare ? 64'd0 : longint'(cfg_patterns * $countones(
        cfg_part_en
    ))) && source_q.size() == 0 && end_of_set_seen != 0 && egress_idle)) begin
      @(posedge core_clk);
      guard++;
    end
    if (guard >= SESSION_LIMIT) begin
      fail($sformatf(
           "session watchdog: slot %0d of %0d, packets %0d of %0d, source left %0d",
           slot_pos,
           slots.size(),
           packets_finished,
           completed_total,
           source_q.size()
           ));
      $fatal(1, "FAIL wjr_stream_port_tb: watchdog");
    end
    for (int p = 0; p < PARTS; p++) begin
      if (stim_q[p].size() != 0) fail($sformatf("stimulus left on partition %0d", p));
      if (exp_q[p].size() != 0) fail($sformatf("expected bits left on partition %0d", p));
      if (resp_words_q[p].size() != 0) fail($sformatf("response words left on partition %0d", p));
    end
    if (proto_seen != 0) fail($sformatf("unexpected protocol error %0d", seen_code));
    if (end_of_set_seen != 1) fail("end of set not reported once");
    check_fifo_words_done();
    consumer_run = 0;
    busy_check   = 0;
    @(posedge core_clk);
    session_open <= 1'b0;
    source_enable = 0;
    clear_step();
    sessions_run++;
  endtask

  task automatic normal_session(int valid_pct, int ready_pct, bit interleave);
    longint dropped_before;
    dropped_before = longint'(ingress_dropped);
    build_source(interleave);
    open_session();
    source_valid_pct = valid_pct;
    sink_ready_pct   = ready_pct;
    busy_margin      = 2 * shift_div + 24;
    busy_check       = 1;
    source_enable    = 1;
    consumer_run     = 1;
    finish_session();
    if (longint'(ingress_dropped) != dropped_before) fail("beats dropped in a clean session");
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  // Full-size set at full rate. The model holds off until patterns 0 and 1
  // are in, which the credits must take without a single stall cycle.
  task automatic throughput_session();
    int lengths      [MAX_PARTS];
    int packet_beats;
    foreach (lengths[p]) lengths[p] = MAX_CHAIN_LEN;
    set_config(2, 16, 6, '1, lengths);
    build_source(0);
    burst_beats = 0;
    open_session();
    burst_base       = source_handshakes;
    packet_beats     = 2 + stim_beats(cfg_warmup, MAX_CHAIN_LEN, cfg_chans);
    burst_beats      = longint'(2 * PARTS * packet_beats);
    source_valid_pct = 100;
    sink_ready_pct   = 100;
    busy_margin      = 2 * shift_div + 24;
    busy_check       = 1;
    source_enable    = 1;
    wait (source_handshakes - burst_base >= burst_beats);
    consumer_run = 1;
    finish_session();
    if (burst_stalls != 0) fail($sformatf("%0d ingress stall cycles with room", burst_stalls));
  endtask

  // Slow source: the next pattern trickles in while the model waits on it,
  // so the window must not start before the warm-up words are present
  task automatic starved_session(int chan_sel, int valid_pct);
    int lengths[MAX_PARTS];
    foreach (lengths[p]) lengths[p] = $urandom_range(MAX_CHAIN_LEN, 8);
    lengths[$urandom_range(PARTS-1, 0)] = MAX_CHAIN_LEN;
    set_config(chan_sel, 63, 6, '1, lengths);
    normal_session(valid_pct, 100, 1);
  endtask

  // Sink held off until the model stalls on a full egress FIFO
  task automatic egress_full_session();
    int     lengths       [MAX_PARTS];
    longint stalls_before;
    foreach (lengths[p]) lengths[p] = MAX_CHAIN_LEN;
    set_config(2, 8, 8, '1, lengths);
    build_source(1);
    open_session();
    source_valid_pct = 100;
    sink_ready_pct   = 100;
    sink_hold        = 1;
    busy_margin      = 2 * shift_div + 24;
    busy_check       = 1;
    source_enable    = 1;
    consumer_run     = 1;
    stalls_before    = resp_stalls;
    wait (resp_stalls > stalls_before + 64);
    wait_core(50);
    sink_hold = 0;
    finish_session();
  endtask

  // Beats outside a session are discarded and flagged
  task automatic stray_case();
    longint dropped_before;
    longint stray_before;
    longint count;
    dropped_before = longint'(ingress_dropped);
    stray_before   = stray_seen;
    count          = longint'($urandom_range(12, 3));
    source_q.delete();
    for (longint i = 0; i < count; i++)
      source_q.push_back('{data: {$urandom(), $urandom()}, last: 1});
    source_valid_pct = 100;
    source_enable    = 1;
    wait (source_q.size() == 0);
    wait_core(6);
    source_enable = 0;
    if (longint'(ingress_dropped) - dropped_before != count) begin
      fail($sformatf(
           "stray beats dropped %0d of %0d", longint'(ingress_dropped) - dropped_before, count));
    end
    if (stray_seen - stray_before != count) fail("stray beats not flagged");
  endtask

  typedef enum int {
    INJECT_TYPE,
    INJECT_PART,
    INJECT_INDEX,
    INJECT_BEATS,
    INJECT_TLAST_HEAD0,
    INJECT_TLAST_HEAD1,
    INJECT_TLAST_EARLY,
    INJECT_TLAST_MISSING,
    INJECT_TLAST_END,
    INJECT_AFTER_LAST,
    INJECT_LAST_INDEX,
    INJECT_COUNT
  } inject_e;

  // Beat position of every header in the source queue
  function automatic void header_positions(ref int heads[$]);
    int pos;
    heads.delete();
    pos = 0;
    while (pos < source_q.size()) begin
      heads.push_back(pos);
      pos += 2 + int'(source_q[pos].data[27:16]);
    end
  endfunction

  function automatic int expected_code(inject_e inject);
    case (inject)
      INJECT_TYPE:                          return 1;
      INJECT_PART:                          return 2;
      INJECT_INDEX:                         return 3;
      INJECT_BEATS:                         return 4;
      INJECT_AFTER_LAST, INJECT_LAST_INDEX: return 6;
      INJECT_COUNT:                         return 7;
      default:                              return 5;
    endcase
  endfunction

  function automatic void inject_error(inject_e inject);
    int heads  [$];
    int victim;
    int pos;
    int part;
    int beats;
    header_positions(heads);

    // Victim: a pattern packet past the first pattern
    victim = heads[$urandom_range(heads.size()-2, $countones(cfg_part_en))];
    part   = int'(source_q[victim].data[10:8]);
    beats  = int'(source_q[victim].data[27:16]);
    case (inject)
      INJECT_TYPE:          source_q[victim].data[3:0] = 4'h4 + 4'($urandom_range(3, 0));
      INJECT_PART: begin
        int idle_part;
        idle_part = 0;
        for (int p = 0; p < PARTS; p++) if (!cfg_part_en[p]) idle_part = p;
        source_q[victim].data[10:8] = 3'(idle_part);
      end
      INJECT_INDEX:         source_q[victim].data[63:32] += 32'($urandom_range(3, 1));
      INJECT_BEATS: begin
        source_q[victim].data[27:16]  = 12'(beats + 1);
        source_q[victim+1+beats].last = 0;
        source_q.insert(victim + 2 + beats, '{data: {$urandom(), $urandom()}, last: 1});
      end
      INJECT_TLAST_HEAD0:   source_q[victim].last = 1;
      INJECT_TLAST_HEAD1:   source_q[victim+1].last = 1;
      INJECT_TLAST_EARLY:   source_q[victim+2].last = 1;
      INJECT_TLAST_MISSING: source_q[victim+1+beats].last = 0;
      INJECT_TLAST_END:     source_q[heads[heads.size()-1]+1].last = 0;
      INJECT_AFTER_LAST: begin
        // Repeat the partition's last packet with the next index
        int last_head;
        last_head = 0;
        foreach (heads[i]) begin
          if (int'(source_q[heads[i]].data[3:0]) == 1 && int'(source_q[heads[i]].data[10:8]) ==
              part)
            last_head = heads[i];
        end
        pos = heads[heads.size()-1];
        for (int b = 0; b < 2 + beats; b++) source_q.insert(pos + b, source_q[last_head+b]);
        source_q[pos].data[63:32] = 32'(cfg_patterns);
      end
      INJECT_LAST_INDEX: begin
        foreach (heads[i]) begin
          if (int'(source_q[heads[i]].data[3:0]) == 1 && int'(source_q[heads[i]].data[10:8]) ==
              part && int'(source_q[heads[i]].data[63:32]) == cfg_patterns - 2)
            source_q[heads[i]].data[28] = 1;
        end
      end
      INJECT_COUNT:         source_q[heads[heads.size()-1]].data[63:32] = 32'(cfg_patterns + 1);
      default:              ;
    endcase
    source_total = source_q.size();
  endfunction

  // One protocol error, found by the parser, then abort and clear
  task automatic error_session(inject_e inject);
    int             lengths[MAX_PARTS];
    bit [PARTS-1:0] enable;

    // Two partitions or more, one left idle for the partition error
    enable          = PARTS'($urandom()) | PARTS'(3);
    enable[PARTS-1] = 1'b0;
    foreach (lengths[p]) lengths[p] = $urandom_range(96, 40);
    set_config($urandom_range(2, 0), $urandom_range(12, 0), 5, enable, lengths);
    build_source(1);
    inject_error(inject);
    check_last = (inject != INJECT_LAST_INDEX);
    run_error_case(expected_code(inject), int'(inject), 1'b1);
  endtask

  // Runs the source until the parser reports the error that the reference
  // finds, then aborts and clears. Without the consumer every packet before
  // the error must fit its FIFO.
  task automatic run_error_case(int code, int case_id, bit consume);
    proto_ref_s reference;
    longint     dropped_before;
    longint     handshakes_before;
    longint     stray_before;
    longint     closed_before;
    longint     after_error;
    int         guard;

    reference = expect_fifo_words();
    if (!reference.found || reference.code != code) begin
      $fatal(1, "testbench: case %0d gave reference code %0d, expected %0d", case_id,
             reference.code, code);
    end

    dropped_before    = longint'(ingress_dropped);
    handshakes_before = source_handshakes;
    stray_before      = stray_seen;
    closed_before     = closed_handshakes;
    open_session();
    source_valid_pct = ($urandom_range(1, 0) != 0) ? 100 : 60;
    sink_ready_pct   = 80;
    source_enable    = 1;
    consumer_run     = consume;

    guard            = 0;
    while (proto_seen == 0 && guard < SESSION_LIMIT) begin
      @(posedge core_clk);
      guard++;
    end
    if (proto_seen == 0)
      $fatal(1, "FAIL wjr_stream_port_tb: no protocol error for case %0d", case_id);
    if (seen_code != reference.code) begin
      fail($sformatf("protocol code %0d expected %0d (case %0d)", seen_code, reference.code, case_id
           ));
    end
    if (seen_part != reference.part) begin
      fail($sformatf("protocol partition %0d expected %0d", seen_part, reference.part));
    end
    if (seen_headers != reference.headers) begin
      fail($sformatf("protocol header count %0d expected %0d", seen_headers, reference.headers));
    end

    // Abort, keep discarding for a while, then close and clear
    @(posedge core_clk);
    abort <= 1'b1;
    @(posedge core_clk);
    abort <= 1'b0;
    consumer_run = 0;
    repeat (40) begin
      @(posedge core_clk);
      if (s_tvalid && !s_tready) fail("tready low after a protocol error");
    end
    session_open <= 1'b0;
    wait_core(30);
    source_enable = 0;
    wait_core(4);
    sink_zero_ok = 1;
    clear_step();
    check_fifo_words_done();

    // Every beat after the offending one is dropped, and those taken after
    // the session closed are stray
    after_error = source_handshakes - handshakes_before - (longint'(reference.beat) + 1);
    if (longint'(ingress_dropped) - dropped_before != after_error) begin
      fail(
          $sformatf(
          "dropped %0d beats, expected %0d", longint'(ingress_dropped) - dropped_before, after_error
          ));
    end
    if (proto_seen != 1) fail("protocol error reported more than once");
    if (stray_seen - stray_before != closed_handshakes - closed_before) begin
      fail("stray count after a protocol error");
    end
    check_last = 1;
    error_cases++;
    source_q.delete();
  endtask

  // Abort with the sink stalled inside a packet: the packet is finished with
  // zeros once the clear step has emptied its FIFO, and nothing follows it.
  // With hold_through the sink stays stalled until the clear step has ended,
  // so the open packet must keep taking zeros afterwards. With late_packet
  // the responses run on after the abort, as the sequencer's do, until a
  // packet completes just before the clear.
  //
  // With at_last the sink is held on the last beat of a packet while another
  // complete packet waits, so the next header would queue behind it. That
  // packet never left and must be discarded, not sent.
  task automatic abort_session(bit hold_through, bit late_packet, bit at_last = 1'b0);
    int     lengths          [MAX_PARTS];
    longint discarded_before;
    longint started_at_abort;
    longint completed_at;
    int     guard;
    foreach (lengths[p]) lengths[p] = $urandom_range(MAX_CHAIN_LEN, 96);
    set_config(2, 4, 8, PARTS'($urandom()) | PARTS'(1), lengths);
    build_source(1);
    discarded_before = longint'(egress_discarded);
    open_session();
    source_valid_pct = 100;
    sink_ready_pct   = at_last ? 10 : 70;
    busy_margin      = 2 * shift_div + 24;
    source_enable    = 1;
    consumer_run     = 1;

    // Stall the sink on a payload beat that is not the last, or on the last
    guard            = 0;
    if (at_last) begin
      // Hold inside a packet until another one is complete
      wait (packets_started >= 2);
      sink_hold = 1;
      while (guard < SESSION_LIMIT && completion_seen <= packets_started) begin
        @(posedge core_clk);
        guard++;
      end
      sink_hold_at_last = 1;
      sink_hold         = 0;
      while (guard < SESSION_LIMIT && !sink_hold) begin
        @(posedge core_clk);
        guard++;
      end
      sink_hold_at_last = 0;
      wait_core(4);
    end else begin
      while (guard < SESSION_LIMIT &&
             !(packets_started >= 2 && sink_beat >= 2 && sink_left > 2 && m_tvalid)) begin
        @(posedge core_clk);
        guard++;
      end
    end
    if (guard >= SESSION_LIMIT) $fatal(1, "FAIL wjr_stream_port_tb: no packet to abort");
    sink_hold = 1;

    // Let complete packets pile up behind the stalled one
    guard     = 0;
    while (guard < SESSION_LIMIT && completed_total < packets_started + (late_packet ? 1 : 3)) begin
      @(posedge core_clk);
      guard++;
    end
    @(posedge core_clk);
    abort <= 1'b1;
    if (!late_packet) consumer_run = 0;
    @(posedge core_clk);
    abort        <= 1'b0;
    session_open <= 1'b0;
    source_enable = 0;
    if (late_packet) begin
      // Session control raises the egress clear before the stream clear has
      // crossed into the shift domain. The responses run on until then, and
      // the egress clear starts one push before a packet completes.
      guard = 0;
      while (guard < 20000 && !one_push_left()) begin
        @(posedge shift_clk);
        guard++;
      end
      completed_at = completed_total;
      @(posedge core_clk);
      egress_clear <= 1'b1;
      wait_shift(4);
      consumer_run = 0;
      if (completed_total == completed_at) fail("no packet completed after the egress clear");
    end else begin
      wait_core(64 + 8 * shift_div);
    end
    started_at_abort = packets_started;
    sink_zero_ok     = 1;

    // Clear with the sink still held, then let it drain
    fork
      clear_step(hold_through);
      begin
        if (hold_through) begin
          wait (egress_clear);
          wait (!egress_clear);
          wait_core(30);
          if (!m_tvalid || sink_beat == 0) fail("aborted egress packet not held open");
        end else begin
          wait_core(20);
        end
        sink_hold = 0;
      end
    join
    wait_core(200);
    if (sink_beat != 0) fail("aborted egress packet not finished");
    if (packets_started != started_at_abort) fail("egress packet started after an abort");
    if (completed_total - packets_started < (late_packet || at_last ? 2 : 3)) begin
      fail("abort case without waiting packets");
    end
    if (longint'(egress_discarded) - discarded_before != completed_total - packets_started) begin
      fail($sformatf(
           "discarded %0d packets, expected %0d",
           longint'(egress_discarded) - discarded_before,
           completed_total - packets_started
           ));
    end
    fifo_check_on = 0;
    abort_cases++;
    source_q.delete();
  endtask

  // Some active partition is one response push short of a complete packet
  function automatic bit one_push_left();
    for (int p = 0; p < PARTS; p++) begin
      if (cfg_part_en[p] && resp_step[p] == cfg_len[p] - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Header credit with the packet order that the specification allows:
  // partition 0 runs two patterns ahead of partition 1 while the sequencer
  // waits. With short packets the four mask entries of partition 0 run out
  // first, with long ones its FIFO room, and the next header of partition 0
  // must wait until the sequencer frees an entry or words.
  task automatic credit_session(bit long_packets);
    int     lengths      [MAX_PARTS];
    order_s order        [        $];
    int     held_head;
    int     packet_words;
    longint head_pos;
    longint taken;
    foreach (lengths[p]) lengths[p] = long_packets ? MAX_CHAIN_LEN : 16;
    set_config(long_packets ? 2 : 0, long_packets ? 16 : 4, 8, PARTS'(3), lengths);
    order.push_back('{k: 0, p: 0});
    order.push_back('{k: 1, p: 0});
    order.push_back('{k: 0, p: 1});
    for (int k = 2; k < cfg_patterns; k++) begin
      order.push_back('{k: k, p: 0});
      order.push_back('{k: k - 1, p: 1});
    end
    order.push_back('{k: cfg_patterns - 1, p: 1});
    emit_source(order);
    open_session();

    // Partition 0 holds patterns 0 to 3 (masks) or as many as its FIFO takes
    // (a header needs room for its whole packet). Beat 0 of the waiting
    // header is taken and the port stops on its beat 1.
    packet_words = stim_beats(cfg_warmup, cfg_len[0], cfg_chans) + 1;
    held_head    = FIFO_DEPTH / packet_words;
    if (held_head > 4) held_head = 4;
    head_pos = -1;
    foreach (source_q[i]) begin
      if (head_pos < 0 && source_q[i].data[3:0] == 4'h1 && source_q[i].data[10:8] == 3'd0
          && int'(source_q[i].data[63:32]) == held_head) begin
        head_pos = longint'(i);
      end
    end
    source_valid_pct = 100;
    sink_ready_pct   = 100;
    source_enable    = 1;
    wait_core(4000);
    taken = longint'(source_total) - longint'(source_q.size());
    if (taken != head_pos + 1) begin
      fail($sformatf(
           "credit: %0d beats taken, header of pattern %0d at beat %0d", taken, held_head, head_pos
           ));
    end
    credit_cases++;

    // The sequencer frees room and the session completes
    busy_margin  = 2 * shift_div + 24;
    busy_check   = 1;
    consumer_run = 1;
    finish_session();
  endtask

  // One partition of short packets (header, two payload beats) at full rate
  // while the sequencer waits: pattern 4 finds no mask entry, and its header
  // must stop the port on beat 1 with no payload beat taken
  task automatic header_wait_session();
    int     lengths  [MAX_PARTS];
    longint head_pos;
    longint taken;
    foreach (lengths[p]) lengths[p] = 23;
    set_config(1, 0, 6, PARTS'(1), lengths);
    build_source(0);
    open_session();
    head_pos = -1;
    foreach (source_q[i]) begin
      if (head_pos < 0 && source_q[i].data[3:0] == 4'h1 && int'(source_q[i].data[63:32]) == 4) begin
        head_pos = longint'(i);
      end
    end
    source_valid_pct = 100;
    sink_ready_pct   = 100;
    source_enable    = 1;
    wait_core(400);
    taken = longint'(source_total) - longint'(source_q.size());
    if (taken != head_pos + 1) begin
      fail($sformatf(
           "header wait: %0d beats taken, header of pattern 4 at beat %0d", taken, head_pos));
    end
    if (!s_tvalid || s_tready) fail("header wait: port not stopped");
    credit_cases++;
    busy_margin  = 2 * shift_div + 24;
    busy_check   = 1;
    consumer_run = 1;
    finish_session();
  endtask

  // Core reset in mid-traffic, then a new session whose first beat is taken
  // in the first cycle after the reset ends
  task automatic reset_session();
    int guard;
    random_config();
    build_source(1);
    open_session();
    source_valid_pct = 60;
    sink_ready_pct   = 60;
    source_enable    = 1;
    consumer_run     = 1;
    wait (slot_pos > slots.size() / 3);
    @(posedge core_clk);
    fifo_check_on = 0;
    reset_pin_n <= 1'b0;
    consumer_run  = 0;
    source_enable = 0;
    wait (!core_rst_n && !shift_rst_n);
    source_restart = 1;
    wait_core(3);
    source_restart = 0;

    // Next session presented while the port is still in reset
    random_config();
    build_source(1);
    reset_scoreboard();
    port_cleared = 0;
    build_slots();
    void'(expect_fifo_words());
    fifo_check_on = 1;
    session_open <= 1'b1;
    source_valid_pct  = 100;
    sink_ready_pct    = 60;
    source_enable     = 1;
    first_accept_time = 0;
    wait_core(6);
    reset_pin_n <= 1'b1;
    guard = 0;
    while (!core_rst_n && guard < 1000) begin
      @(posedge core_clk);
      guard++;
    end
    @(posedge core_clk);
    @(posedge core_clk);
    if (first_accept_time != reset_release_time + 2 * CORE_HALF_PS) begin
      fail($sformatf(
           "first beat after reset taken at %0t, reset ended at %0t",
           first_accept_time,
           reset_release_time
           ));
    end
    source_valid_pct = 60;
    busy_margin      = 2 * shift_div + 24;
    busy_check       = 1;
    wait (shift_rst_n);
    consumer_run = 1;
    finish_session();
    reset_cases++;
  endtask

  // ==========================================================================
  // Compare session parser cases
  // ==========================================================================
  // These run without the sequencer model, so every packet up to the end of
  // the set or the error must fit its FIFO and the four mask entries.
  typedef enum int {
    CMP_ORDINARY_ORDER,
    CMP_UNLOAD_AHEAD,
    CMP_BEATS_FIRST,
    CMP_BEATS_PATTERN,
    CMP_BEATS_UNLOAD,
    CMP_UNLOAD_INDEX,
    CMP_UNLOAD_EARLY,
    CMP_UNLOAD_TWICE,
    CMP_END_EARLY,
    CMP_UNLOAD_STREAM
  } compare_case_e;

  function automatic int compare_code(compare_case_e which);
    case (which)
      CMP_ORDINARY_ORDER, CMP_UNLOAD_AHEAD:                 return 10;
      CMP_BEATS_FIRST, CMP_BEATS_PATTERN, CMP_BEATS_UNLOAD: return 4;
      CMP_UNLOAD_INDEX:                                     return 3;
      CMP_UNLOAD_STREAM:                                    return 8;
      default:                                              return 9;
    endcase
  endfunction

  function automatic void set_compare();
    cfg_compare = 1;
    compare     = 1'b1;
  endfunction

  // Beat position of the header of a packet, or -1
  function automatic int find_header(int kind, int part, int index);
    int heads[$];
    header_positions(heads);
    foreach (heads[i]) begin
      if (int'(source_q[heads[i]].data[3:0]) == kind && int'(source_q[heads[i]].data[10:8]) == part
          && int'(source_q[heads[i]].data[63:32]) == index)
        return heads[i];
    end
    return -1;
  endfunction

  // Moves a whole packet so that it starts at beat position to
  function automatic void move_packet(int from, int to);
    beat_s packet[$];
    int    span;
    span = 2 + int'(source_q[from].data[27:16]);
    for (int b = 0; b < span; b++) packet.push_back(source_q[from+b]);
    for (int b = 0; b < span; b++) source_q.delete(from);
    if (to > from) to -= span;
    foreach (packet[b]) source_q.insert(to + b, packet[b]);
  endfunction

  // Beat count of a packet changed, payload cut or padded to match
  function automatic void resize_packet(int head, int beats);
    int old_beats;
    old_beats                       = int'(source_q[head].data[27:16]);
    source_q[head].data[27:16]      = 12'(beats);
    source_q[head+1+old_beats].last = 0;
    for (int b = old_beats; b < beats; b++) begin
      source_q.insert(head + 2 + b, '{data: {$urandom(), $urandom()}, last: 0});
    end
    for (int b = beats; b < old_beats; b++) source_q.delete(head + 2 + beats);
    source_q[head+1+beats].last = 1;
  endfunction

  task automatic compare_error_session(compare_case_e which);
    int                 lengths[MAX_PARTS];
    bit     [PARTS-1:0] enable;
    int                 part;
    int                 last;
    int                 head;
    order_s             order  [        $];

    // Full-size packets at 8 channels, and partition 0 runs a pattern ahead
    // of partition 1 as the order of a stream session allows. The sequencer
    // model runs, so the set would hang on credit without the order check.
    if (which == CMP_ORDINARY_ORDER) begin
      foreach (lengths[p]) lengths[p] = MAX_CHAIN_LEN;
      set_config(2, 16, 8, PARTS'(3), lengths);
      set_compare();
      order.push_back('{k: 0, p: 0});
      order.push_back('{k: 1, p: 0});
      order.push_back('{k: 0, p: 1});
      for (int k = 2; k < cfg_patterns; k++) begin
        order.push_back('{k: k, p: 0});
        order.push_back('{k: k - 1, p: 1});
      end
      order.push_back('{k: cfg_patterns - 1, p: 1});
      order.push_back('{k: cfg_patterns, p: 0});
      order.push_back('{k: cfg_patterns, p: 1});
      emit_source(order);
      run_error_case(compare_code(which), 100 + int'(which), 1'b1);
      compare_cases++;
      return;
    end

    // Chains of 32 cells or more, so a compare packet is longer than a
    // stream packet at every channel count
    enable = PARTS'($urandom()) | PARTS'(3);
    foreach (lengths[p]) lengths[p] = $urandom_range(48, 32);
    set_config($urandom_range(2, 0), $urandom_range(12, 0), $urandom_range(4, 3), enable, lengths);
    if (which != CMP_UNLOAD_STREAM) set_compare();
    build_source(0);
    part = $urandom_range(1, 0);
    last = cfg_patterns - 1;
    case (which)
      CMP_UNLOAD_AHEAD: begin
        // The first partition whose last pattern comes unloads at once
        head = find_header(1, 0, last);
        for (int p = 1; p < PARTS; p++) begin
          if (cfg_part_en[p] && find_header(1, p, last) < head) head = find_header(1, p, last);
        end
        part = int'(source_q[head].data[10:8]);
        move_packet(find_header(3, part, last), head + 2 + int'(source_q[head].data[27:16]));
      end
      CMP_BEATS_FIRST: begin
        head = find_header(1, part, 0);
        resize_packet(head, compare_beats(cfg_warmup, cfg_len[part], cfg_chans));
      end
      CMP_BEATS_PATTERN: begin
        head = find_header(1, part, $urandom_range(last, 1));
        resize_packet(head, stim_beats(cfg_warmup, cfg_len[part], cfg_chans));
      end
      CMP_BEATS_UNLOAD: begin
        head = find_header(3, part, last);
        resize_packet(head, unload_beats(cfg_len[part], cfg_chans) + 1);
      end
      CMP_UNLOAD_INDEX: begin
        head                       = find_header(3, part, last);
        source_q[head].data[63:32] = ($urandom_range(1, 0) != 0) ? 32'(last + 1) : 32'(last - 1);
      end
      CMP_UNLOAD_EARLY: begin
        move_packet(find_header(3, part, last), find_header(1, part, last));
      end
      CMP_UNLOAD_TWICE: begin
        beat_s packet[$];
        head = find_header(3, part, last);
        for (int b = 0; b < 2 + int'(source_q[head].data[27:16]); b++) begin
          packet.push_back(source_q[head+b]);
        end
        foreach (packet[b]) source_q.insert(head + packet.size() + b, packet[b]);
      end
      CMP_END_EARLY: begin
        int heads[$];
        header_positions(heads);
        head = heads[heads.size()-2];
        for (int b = 2 + int'(source_q[head].data[27:16]); b > 0; b--) source_q.delete(head);
      end
      CMP_UNLOAD_STREAM: begin
        // An unload packet as a compare session has it, after the last pattern
        int unload_head;
        unload_head = source_q.size();
        cfg_compare = 1;
        emit_compare_packet(cfg_patterns, part);
        cfg_compare = 0;
        head        = find_header(1, part, last);
        move_packet(unload_head, head + 2 + int'(source_q[head].data[27:16]));
      end
      default: ;
    endcase
    source_total = source_q.size();
    run_error_case(compare_code(which), 100 + int'(which), 1'b0);
    compare_cases++;
  endtask

  // Strict order, every pattern and unload packet, checked at the FIFO write
  // sides. Four patterns use every mask entry, and the unload packets that
  // follow take none.
  task automatic compare_parse_session(int chan_sel);
    int                 lengths        [MAX_PARTS];
    bit     [PARTS-1:0] enable;
    int                 warm;
    int                 chans;
    int                 guard;
    longint             dropped_before;

    chans  = chans_of(chan_sel);
    warm   = $urandom_range(63, 0);
    enable = PARTS'($urandom());
    if (enable == '0) enable[$urandom_range(PARTS-1, 0)] = 1'b1;
    foreach (lengths[p]) begin
      lengths[p] = $urandom_range(MAX_CHAIN_LEN, 1);
      while (1 + stim_beats(
          warm, lengths[p], chans
      ) + 3 * (1 + compare_beats(
          warm, lengths[p], chans
      )) + 1 + unload_beats(
          lengths[p], chans
      ) > FIFO_DEPTH) begin
        lengths[p] = (lengths[p] + 1) / 2;
      end
    end
    set_config(chan_sel, warm, 4, enable, lengths);
    set_compare();
    build_source(0);
    dropped_before = longint'(ingress_dropped);
    open_session();
    source_valid_pct = $urandom_range(100, 40);
    source_enable    = 1;
    consumer_run     = 0;
    guard            = 0;
    while (guard < SESSION_LIMIT && !(source_q.size() == 0 && end_of_set_seen != 0)) begin
      @(posedge core_clk);
      guard++;
    end
    if (guard >= SESSION_LIMIT)
      fail($sformatf("compare set not taken: %0d beats left", source_q.size()));
    wait_core(8);
    if (proto_seen != 0) fail($sformatf("unexpected protocol error %0d", seen_code));
    if (end_of_set_seen != 1) fail("end of set not reported once");
    if (longint'(ingress_dropped) != dropped_before) fail("beats dropped in a compare set");
    check_fifo_words_done();
    session_open <= 1'b0;
    source_enable = 0;
    wait_core(4);
    clear_step();
    compare_cases++;
  endtask

  // Compare session through the channel interface: every expected and
  // stimulus cycle reaches its pop in stream order, the egress stays silent
  task automatic compare_session(int chan_sel, int warm, bit full_len, int valid_pct);
    int                 lengths       [MAX_PARTS];
    bit     [PARTS-1:0] enable;
    longint             egress_before;
    int                 top;
    enable = full_len ? '1 : PARTS'($urandom());
    if (enable == '0) enable[$urandom_range(PARTS-1, 0)] = 1'b1;
    top = full_len ? MAX_CHAIN_LEN : $urandom_range(MAX_CHAIN_LEN, 1);
    foreach (lengths[p])
      lengths[p] = (full_len || $urandom_range(2, 0) == 0) ? top : $urandom_range(top, 1);
    set_config(chan_sel, warm, $urandom_range(6, 1), enable, lengths);
    set_compare();
    egress_before = egress_beats;
    normal_session(valid_pct, 100, 0);
    if (egress_beats != egress_before) fail("egress beats in a compare session");
    compare_cases++;
  endtask

  // A source slower than two channel cycles of 8 bits per shift cycle,
  // so advances wait on a pair of expected and stimulus cycles mid-load
  task automatic compare_starved_session();
    int     lengths      [MAX_PARTS];
    longint pairs_before;
    foreach (lengths[p]) lengths[p] = MAX_CHAIN_LEN;
    set_config(2, 5, 3, PARTS'(3), lengths);
    set_compare();
    pairs_before = pair_stalls;
    normal_session(2, 100, 0);
    if (pair_stalls == pairs_before) fail("no advance waited on a pair of cycles");
    compare_cases++;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int        lengths     [MAX_PARTS];
    static int source_rates[        4] = '{100, 60, 30, 15};
    idle_grace = 4 + 2 * shift_div;
    wait_core(4);
    reset_pin_n <= 1'b1;
    wait (core_rst_n);
    wait_core(4);
    if (!s_tready) fail("tready low after reset");

    throughput_session();

    // Full-size set at 60% source valid with random egress backpressure
    foreach (lengths[p]) lengths[p] = MAX_CHAIN_LEN;
    set_config(2, 16, 8, '1, lengths);
    normal_session(60, 50, 1);

    egress_full_session();
    stray_case();
    starved_session(2, 15);
    starved_session(0, 10);
    starved_session(1, 25);

    for (int i = 0; i < 10; i++) begin
      random_config();
      normal_session(source_rates[$urandom_range(3, 0)], $urandom_range(100, 20), 1);
    end

    for (int c = INJECT_TYPE; c <= INJECT_COUNT; c++) begin
      error_session(inject_e'(c));
    end

    abort_session(1'b0, 1'b0);
    abort_session(1'b1, 1'b0);
    abort_session(1'b0, 1'b1);
    abort_session(1'b1, 1'b1);
    abort_session(1'b0, 1'b0, 1'b1);
    abort_session(1'b1, 1'b0, 1'b1);
    credit_session(1'b0);
    credit_session(1'b1);
    header_wait_session();
    reset_session();

    // A clean session after the special cases
    random_config();
    normal_session(60, 70, 1);
    stray_case();

    // Compare sessions at the parser
    for (int c = CMP_ORDINARY_ORDER; c <= CMP_UNLOAD_STREAM; c++) begin
      compare_error_session(compare_case_e'(c));
    end
    for (int chan_sel = 0; chan_sel < 3; chan_sel++) compare_parse_session(chan_sel);

    // Compare sessions through the channel interface
    compare_session(2, 16, 1'b1, 100);
    compare_session(2, 1, 1'b1, 60);
    compare_starved_session();
    for (int i = 0; i < 6; i++) begin
      compare_session($urandom_range(2, 0), $urandom_range(63, 0), 1'b0,
                      source_rates[$urandom_range(3, 0)]);
    end
    random_config();
    normal_session(60, 70, 1);

    if (errors == 0 && window_stalls == 0 && idle_violations == 0 && burst_stalls == 0 &&
        payload_stalls == 0 && head0_stalls == 0) begin
      $display("PASS wjr_stream_port_tb div=%0d seed=%0d: %0d sessions, %0d error cases,",
               shift_div, seed, sessions_run, error_cases);
      $display("  %0d abort, %0d reset, %0d channel cycles, %0d masks, %0d packets, %0d words,",
               abort_cases, reset_cases, stim_checked, masks_checked, packets_checked,
               resp_checked);
      $display("  %0d ingress beats, %0d egress beats, %0d stall slots, %0d response stalls,",
               ingress_beats, egress_beats, stall_slots, resp_stalls);
      $display("  %0d round-robin checks, %0d credit cases, %0d egress idle checks", rr_checks,
               credit_cases, idle_checks);
      $display("  %0d compare cases, %0d ingress FIFO words", compare_cases, fifo_words_checked);
      $display("  %0d expected cycles, %0d stalls on a pair of cycles", exp_checked, pair_stalls);
      $display("  %0d ingress stalls on header beat 1", head1_stalls);
      $finish;
    end else begin
      $display("FAIL wjr_stream_port_tb div=%0d seed=%0d: %0d errors", shift_div, seed, errors);
      $display("  window stalls %0d, egress idle violations %0d, ingress burst stalls %0d",
               window_stalls, idle_violations, burst_stalls);
      $display("  ingress stalls on header beat 0 %0d, on payload beats %0d", head0_stalls,
               payload_stalls);
      $fatal(1);
    end
  end

  // Cycle watchdog over the whole run
  initial begin
    wait_core(40 * SESSION_LIMIT);
    $fatal(1, "FAIL wjr_stream_port_tb: run watchdog");
  end

endmodule
