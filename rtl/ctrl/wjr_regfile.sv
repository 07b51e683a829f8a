// ============================================================================
// wjr_regfile.sv : APB4 register file
// ============================================================================

module wjr_regfile
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
#(
  parameter bit CAMERA = 1'b0
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  // APB4 slave
  input  logic                                        i_apb_psel,
  input  logic                                        i_apb_penable,
  input  logic                                        i_apb_pwrite,
  input  logic        [     APB_ADDR_WIDTH-1:0]       i_apb_paddr,
  input  logic        [     APB_DATA_WIDTH-1:0]       i_apb_pwdata,
  input  logic        [   APB_DATA_WIDTH/8-1:0]       i_apb_pstrb,
  input  logic        [                    2:0]       i_apb_pprot,
  output logic        [     APB_DATA_WIDTH-1:0]       o_apb_prdata,
  output logic                                        o_apb_pready,
  output logic                                        o_apb_pslverr,
  // TAP register access, core domain
  input  logic                                        i_tap_req,
  input  logic                                        i_tap_write,
  input  logic        [     APB_ADDR_WIDTH-1:0]       i_tap_addr,
  input  logic        [     APB_DATA_WIDTH-1:0]       i_tap_wdata,
  output logic                                        o_tap_ack,
  output logic        [     APB_DATA_WIDTH-1:0]       o_tap_rdata,
  output logic                                        o_tap_err,
  // Configuration and commands
  output cfg_t                                        o_cfg,
  output logic                                        o_cmd_start,
  output logic                                        o_cmd_abort,
  output logic                                        o_cmd_restart,
  // Session status
  input  logic                                        i_busy,
  input  status_t                                     i_status,
  input  logic        [      PATTERN_WIDTH-1:0]       i_pattern_index,
  input  logic        [     NUM_PARTITIONS-1:0]       i_result_pass,
  input  logic        [     NUM_PARTITIONS-1:0]       i_result_fail,
  input  logic        [     NUM_PARTITIONS-1:0][63:0] i_misr,
  input  cmp_status_t [     NUM_PARTITIONS-1:0]       i_cmp_status,
  // Stream port counters and protocol error
  input  logic                                        i_proto_error,
  input  logic        [   PROTO_CODE_WIDTH-1:0]       i_proto_code,
  input  logic        [                    2:0]       i_proto_part,
  input  logic        [PROTO_HEADERS_WIDTH-1:0]       i_proto_headers,
  input  logic        [                   31:0]       i_ingress_dropped,
  input  logic        [                   31:0]       i_egress_discarded,
  // Fail log
  input  logic        [   FAIL_COUNT_WIDTH-1:0]       i_fail_count,
  input  logic        [                   31:0]       i_fail_lost,
  output logic                                        o_fail_rd_en,
  output logic        [    FAIL_ADDR_WIDTH-1:0]       o_fail_rd_addr,
  input  logic        [    FAIL_WORD_WIDTH-1:0]       i_fail_rd_data,
  // Snapshots and capture statistics
  input  logic        [                   31:0]       i_snap_status,
  output logic                                        o_snap_rd_en,
  output logic        [    SNAP_WORD_WIDTH-1:0]       o_snap_rd_addr,
  input  logic        [     APB_DATA_WIDTH-1:0]       i_snap_rd_data,
  input  logic        [                   31:0]       i_capture_stats,
  // Errors, events and interrupt
  input  logic        [         NUM_ERRORS-1:0]       i_error_set,
  input  logic        [         NUM_EVENTS-1:0]       i_event_set,
  output logic                                        o_irq
);

  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  localparam int unsigned PART_INDEX_WIDTH = 3;
  localparam int unsigned ENTRY_WIDTH = 4;
  localparam word_t BUILD_VALUE = word_t'(NUM_PARTITIONS) << BUILD_PARTITIONS_LSB
                                | word_t'(NUM_CHAINS) << BUILD_CHAINS_LSB
                                | word_t'(MAX_CHAIN_LEN) << BUILD_MAX_LEN_LSB
                                | word_t'(CAMERA) << BUILD_CAMERA_BIT;

  // ==========================================================================
  // Access ports
  // ==========================================================================
  logic      wr_fire;
  reg_addr_t wr_addr;
  word_t     wr_data;
  word_t     wr_mask;
  logic      locked_write;
  reg_addr_t rd_addr;
  word_t     reg_rdata;
  word_t     weight_rdata;
  logic      fail_record_stored;

  wjr_reg_access #(
    .CAMERA(CAMERA)
  ) u_access (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_apb_psel    (i_apb_psel),
    .i_apb_penable (i_apb_penable),
    .i_apb_pwrite  (i_apb_pwrite),
    .i_apb_paddr   (i_apb_paddr),
    .i_apb_pwdata  (i_apb_pwdata),
    .i_apb_pstrb   (i_apb_pstrb),
    .o_apb_prdata  (o_apb_prdata),
    .o_apb_pready  (o_apb_pready),
    .o_apb_pslverr (o_apb_pslverr),
    .i_tap_req     (i_tap_req),
    .i_tap_write   (i_tap_write),
    .i_tap_addr    (i_tap_addr),
    .i_tap_wdata   (i_tap_wdata),
    .o_tap_ack     (o_tap_ack),
    .o_tap_rdata   (o_tap_rdata),
    .o_tap_err     (o_tap_err),
    .i_busy        (i_busy),
    .o_wr_fire     (wr_fire),
    .o_wr_addr     (wr_addr),
    .o_wr_data     (wr_data),
    .o_wr_mask     (wr_mask),
    .o_locked_write(locked_write),
    .o_rd_addr     (rd_addr),
    .i_rd_data     (reg_rdata),
    .i_weight_word (weight_rdata),
    .o_fail_rd_en  (o_fail_rd_en),
    .o_snap_rd_en  (o_snap_rd_en),
    .i_fail_stored (fail_record_stored),
    .i_fail_rd_data(i_fail_rd_data),
    .i_snap_rd_data(i_snap_rd_data)
  );

  // ==========================================================================
  // Storage
  // ==========================================================================
  cfg_t                       cfg_r;
  logic  [    NUM_ERRORS-1:0] error_r;
  logic  [    NUM_EVENTS-1:0] event_r;
  logic  [    NUM_ERRORS-1:0] irq_error_en_r;
  logic  [    NUM_EVENTS-1:0] irq_event_en_r;
  logic  [FAIL_SEL_WIDTH-1:0] fail_select_r;
  word_t                      proto_info_r;
  logic                       irq_r;

  // WEIGHT word w of partition p as stored, with the groups the build lacks at zero
  function automatic word_t weight_word(input weight_code_e [MAX_GROUPS-1:0] codes,
                                        input int unsigned index);
    word_t       word;
    int unsigned group;
    word = '0;
    for (int unsigned i = 0; i < WEIGHT_CODES_PER_WORD; i++) begin
      group = index * WEIGHT_CODES_PER_WORD + i;
      if (group < MAX_GROUPS) begin
        word[i*WEIGHT_CODE_WIDTH+:WEIGHT_CODE_WIDTH] = codes[group];
      end
    end
    return word;
  endfunction

  function automatic reg_addr_t array_addr(input reg_addr_t base, input int unsigned index,
                                           input int unsigned stride, input int unsigned offset);
    return base + reg_addr_t'(index * stride + offset);
  endfunction

  // Stored and merged weight words
  word_t [NUM_PARTITIONS-1:0][WEIGHT_WORDS-1:0] weight_stored;
  word_t [NUM_PARTITIONS-1:0][WEIGHT_WORDS-1:0] weight_merged;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      for (int unsigned w = 0; w < WEIGHT_WORDS; w++) begin
        weight_stored[p][w] = weight_word(cfg_r.weight[p], w);
        weight_merged[p][w] = (wr_data & wr_mask) | (weight_stored[p][w] & ~wr_mask);
      end
    end
  end

  // Configuration writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (wr_fire) begin
      unique case (wr_addr)
        ADDR_CTRL: begin
          cfg_r.mode <= mode_e'(wr_data[CTRL_MODE_LSB+:2]);
          // Reserved in the camera build, which has no stream session
          if (!CAMERA) begin
            cfg_r.compare <= wr_data[CTRL_COMPARE_BIT];
          end
        end
        ADDR_PART_ENABLE:       cfg_r.part_en <= wr_data[NUM_PARTITIONS-1:0];
        ADDR_SHIFT_CFG: begin
          cfg_r.shift_div <= shift_div_e'(wr_data[SHIFT_DIV_LSB+:2]);
          cfg_r.chan_mode <= chan_mode_e'(wr_data[CHAN_MODE_LSB+:2]);
          cfg_r.lp_weight <= wr_data[LP_WEIGHT_LSB+:LP_WEIGHT_WIDTH];
          cfg_r.warmup    <= wr_data[WARMUP_LSB+:WARMUP_WIDTH];
        end
        ADDR_WINDOW_CFG: begin
          cfg_r.settle_fall <= wr_data[SETTLE_FALL_LSB+:SETTLE_WIDTH];
          cfg_r.settle_rise <= wr_data[SETTLE_RISE_LSB+:SETTLE_WIDTH];
          cfg_r.window_min  <= wr_data[WINDOW_MIN_LSB+:WINDOW_WIDTH];
        end
        ADDR_CAPTURE_CFG: begin
          for (int unsigned s = 0; s < NUM_CAPTURE_SLOTS; s++) begin
            cfg_r.capture[s].domain    <= wr_data[s*SLOT_STRIDE+SLOT_DOMAIN_LSB+:DOMAIN_WIDTH];
            cfg_r.capture[s].pulses_m1 <= wr_data[s*SLOT_STRIDE+SLOT_PULSES_LSB+:PULSE_CNT_WIDTH];
            cfg_r.capture[s].enable    <= wr_data[s*SLOT_STRIDE+SLOT_ENABLE_BIT];
          end
        end
        ADDR_PATTERN_COUNT:     cfg_r.pattern_count <= wr_data;
        ADDR_RELOAD_INTERVAL:   cfg_r.reload_interval <= wr_data;
        ADDR_SNAPSHOT_INTERVAL: cfg_r.snapshot_interval <= wr_data;
        ADDR_GRANT_TIMEOUT:     cfg_r.grant_timeout <= wr_data;
        ADDR_RUN_WATCHDOG:      cfg_r.run_watchdog <= wr_data;
        ADDR_SNAP_SELECT:       cfg_r.snap_select <= wr_data[SNAP_SEL_WIDTH-1:0];
        ADDR_WEIGHT_ENABLE:     cfg_r.weight_enable <= wr_data[NUM_SEEDS-1:0];
        ADDR_PIN_MAP: begin
          for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
            cfg_r.pin_base[p] <= wr_data[p*PIN_BASE_WIDTH+:PIN_BASE_WIDTH];
          end
        end
        default: begin
        end
      endcase

      // Per-partition registers
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        if (wr_addr == array_addr(ADDR_CHAIN_LEN, p, STRIDE_WORD, 0)) begin
          cfg_r.chain_len[p] <= wr_data[CHAIN_LEN_WIDTH-1:0];
        end
        if (wr_addr == array_addr(ADDR_STATIC_MASK, p, STRIDE_WORD, 0)) begin
          cfg_r.static_mask[p] <= wr_data[MAX_GROUPS-1:0];
        end
        if (wr_addr == array_addr(ADDR_GOLDEN, p, STRIDE_DWORD, 0)) begin
          cfg_r.golden[p][31:0] <= wr_data;
        end
        if (wr_addr == array_addr(ADDR_GOLDEN, p, STRIDE_DWORD, STRIDE_WORD)) begin
          cfg_r.golden[p][63:32] <= wr_data;
        end
      end

      // Weight table, merged by byte strobe. The access port has refused a
      // write that would store a reserved code.
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        for (int unsigned w = 0; w < WEIGHT_WORDS; w++) begin
          if (wr_addr == array_addr(ADDR_WEIGHT, p, STRIDE_ENTRY, w * STRIDE_WORD)) begin
            for (int unsigned i = 0; i < WEIGHT_CODES_PER_WORD; i++) begin
              if (w * WEIGHT_CODES_PER_WORD + i < MAX_GROUPS) begin
                cfg_r.weight[p][w*WEIGHT_CODES_PER_WORD+i] <=
                    weight_code_e'(weight_merged[p][w][i*WEIGHT_CODE_WIDTH+:WEIGHT_CODE_WIDTH]);
              end
            end
          end
        end
      end

      // Tester pin deskew
      for (int unsigned i = 0; i < NUM_DESKEW_REGS; i++) begin
        if (wr_addr == array_addr(ADDR_DESKEW, i, STRIDE_WORD, 0)) begin
          for (int unsigned n = 0; n < PINS_PER_DESKEW; n++) begin
            cfg_r.deskew[i*PINS_PER_DESKEW+n] <= wr_data[n*DESKEW_STRIDE+:DESKEW_WIDTH];
          end
        end
      end

      // Seed table
      for (int unsigned e = 0; e < NUM_SEEDS; e++) begin
        if (wr_addr == array_addr(ADDR_SEED, e, STRIDE_DWORD, 0)) begin
          cfg_r.seed[e][31:0] <= wr_data;
        end
        if (wr_addr == array_addr(ADDR_SEED, e, STRIDE_DWORD, STRIDE_WORD)) begin
          cfg_r.seed[e][63:32] <= wr_data;
        end
      end

      // Mask table
      for (int unsigned e = 0; e < NUM_MASK_ENTRIES; e++) begin
        if (wr_addr == array_addr(ADDR_MASK_TABLE, e, STRIDE_ENTRY, 0)) begin
          cfg_r.mask_table[e].pattern <= wr_data;
        end
        if (wr_addr == array_addr(ADDR_MASK_TABLE, e, STRIDE_ENTRY, 4)) begin
          cfg_r.mask_table[e].part  <= wr_data[MASK_PART_LSB+:PART_INDEX_WIDTH];
          cfg_r.mask_table[e].valid <= wr_data[ENTRY_VALID_BIT];
        end
        if (wr_addr == array_addr(ADDR_MASK_TABLE, e, STRIDE_ENTRY, 8)) begin
          cfg_r.mask_table[e].mask <= wr_data[MAX_GROUPS-1:0];
        end
      end

      // Checkpoints
      for (int unsigned e = 0; e < NUM_CHECKPOINTS; e++) begin
        if (wr_addr == array_addr(ADDR_CHECKPOINT, e, STRIDE_ENTRY, 0)) begin
          cfg_r.checkpoint[e].pattern <= wr_data;
        end
        if (wr_addr == array_addr(ADDR_CHECKPOINT, e, STRIDE_ENTRY, 4)) begin
          cfg_r.checkpoint[e].step  <= wr_data[CKPT_STEP_LSB+:STEP_WIDTH];
          cfg_r.checkpoint[e].part  <= wr_data[CKPT_PART_LSB+:PART_INDEX_WIDTH];
          cfg_r.checkpoint[e].valid <= wr_data[ENTRY_VALID_BIT];
        end
        if (wr_addr == array_addr(ADDR_CHECKPOINT, e, STRIDE_ENTRY, 8)) begin
          cfg_r.checkpoint[e].expected[31:0] <= wr_data;
        end
        if (wr_addr == array_addr(ADDR_CHECKPOINT, e, STRIDE_ENTRY, 12)) begin
          cfg_r.checkpoint[e].expected[63:32] <= wr_data;
        end
      end
    end
  end

  assign o_cfg = cfg_r;

  // Control, sticky bits and protocol error capture
  logic [NUM_ERRORS-1:0] error_clear;
  logic [NUM_EVENTS-1:0] event_clear;
  logic [NUM_ERRORS-1:0] error_set;
  logic                  cmd_write;

  assign cmd_write   = wr_fire & (wr_addr == ADDR_CMD);
  assign error_clear = (wr_fire && wr_addr == ADDR_ERROR) ? wr_data[NUM_ERRORS-1:0] : '0;
  assign event_clear = (wr_fire && wr_addr == ADDR_EVENT) ? wr_data[NUM_EVENTS-1:0] : '0;
  assign error_set   = i_error_set | (NUM_ERRORS'(locked_write) << ERR_LOCKED_WRITE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r        <= '0;
      event_r        <= '0;
      irq_error_en_r <= '0;
      irq_event_en_r <= '0;
      fail_select_r  <= '0;
      proto_info_r   <= '0;
      irq_r          <= 1'b0;
    end else begin
      // A set in the same cycle as its clear wins, so no event is lost
      error_r <= (error_r & ~error_clear) | error_set;
      event_r <= (event_r & ~event_clear) | i_event_set;

      if (wr_fire && wr_addr == ADDR_IRQ_ENABLE) begin
        irq_error_en_r <= wr_data[NUM_ERRORS-1:0];
        irq_event_en_r <= wr_data[IRQ_EVENT_LSB+:NUM_EVENTS];
      end

      if (wr_fire && wr_addr == ADDR_FAIL_SELECT) begin
        fail_select_r <= wr_data[FAIL_SEL_WIDTH-1:0];
      end

      if (i_proto_error) begin
        proto_info_r <= word_t'(i_proto_code) << PROTO_CODE_LSB
                      | word_t'(i_proto_part) << PROTO_PART_LSB
                      | word_t'(i_proto_headers) << PROTO_HEADERS_LSB;
      end

      irq_r <= |(error_r & irq_error_en_r) | |(event_r & irq_event_en_r);
    end
  end

  // Commands act in the cycle of their write, so the next access already
  // reads the session state that follows them
  assign o_irq         = irq_r;
  assign o_cmd_start   = cmd_write & wr_data[CMD_START_BIT];
  assign o_cmd_abort   = cmd_write & wr_data[CMD_ABORT_BIT];
  assign o_cmd_restart = cmd_write & wr_data[CMD_RESTART_BIT];

  // ==========================================================================
  // Read mux
  // ==========================================================================
  logic        [PART_INDEX_WIDTH-1:0] part_index;
  logic        [     ENTRY_WIDTH-1:0] seed_index;
  logic        [     ENTRY_WIDTH-1:0] entry_index;
  logic        [                 1:0] entry_word;
  logic                               dword_high;
  logic                               part_present;
  mask_entry_t                        mask_entry;
  ckpt_entry_t                        ckpt_entry;
  logic        [                63:0] golden_word;
  logic        [                63:0] misr_word;
  logic        [PART_INDEX_WIDTH-1:0] weight_part;
  logic        [PART_INDEX_WIDTH-1:0] cmp_part;
  cmp_status_t                        cmp_entry;

  assign part_index  = rd_addr[2+:PART_INDEX_WIDTH];
  assign seed_index  = rd_addr[3+:ENTRY_WIDTH];
  assign entry_index = rd_addr[4+:ENTRY_WIDTH];
  assign entry_word  = rd_addr[3:2];
  assign dword_high  = rd_addr[2];
  assign weight_part = rd_addr[4+:PART_INDEX_WIDTH];
  assign cmp_part    = rd_addr[4+:PART_INDEX_WIDTH];
  assign mask_entry  = cfg_r.mask_table[entry_index];
  assign ckpt_entry  = cfg_r.checkpoint[entry_index];

  // Partition arrays are indexed by the 8-byte word for GOLDEN and MISR
  logic [PART_INDEX_WIDTH-1:0] part_dword_index;
  assign part_dword_index = rd_addr[3+:PART_INDEX_WIDTH];
  assign part_present     = int'(part_index) < NUM_PARTITIONS;

  // The access port also checks WEIGHT writes against this word
  always_comb begin
    weight_rdata = '0;
    if (int'(weight_part) < NUM_PARTITIONS) begin
      weight_rdata = weight_stored[weight_part[PART_WIDTH-1:0]][entry_word];
    end
  end

  // Compare results of the partitions the build has
  always_comb begin
    cmp_entry = '0;
    if (int'(cmp_part) < NUM_PARTITIONS) begin
      cmp_entry = i_cmp_status[cmp_part[PART_WIDTH-1:0]];
    end
  end

  always_comb begin
    golden_word = '0;
    misr_word   = '0;
    if (int'(part_dword_index) < NUM_PARTITIONS) begin
      golden_word = cfg_r.golden[part_dword_index[PART_WIDTH-1:0]];
      misr_word   = i_misr[part_dword_index[PART_WIDTH-1:0]];
    end
  end

  always_comb begin
    reg_rdata = '0;
    unique case (rd_addr)
      ADDR_ID:                reg_rdata = ID_VALUE;
      ADDR_BUILD:             reg_rdata = BUILD_VALUE;
      ADDR_CTRL: begin
        reg_rdata[CTRL_MODE_LSB+:2] = cfg_r.mode;
        reg_rdata[CTRL_COMPARE_BIT] = cfg_r.compare;
      end
      ADDR_STATUS: begin
        reg_rdata[STATUS_BUSY_BIT]      = i_busy;
        reg_rdata[STATUS_CLOCKS_BIT]    = i_status.clocks;
        reg_rdata[STATUS_DONE_BIT]      = i_status.done;
        reg_rdata[STATUS_RESULT_LSB+:3] = i_status.result;
        reg_rdata[STATUS_CAUSE_LSB+:4]  = i_status.cause;
      end
      ADDR_ERROR:             reg_rdata = word_t'(error_r);
      ADDR_EVENT:             reg_rdata = word_t'(event_r);
      ADDR_IRQ_ENABLE: begin
        reg_rdata[NUM_ERRORS-1:0]            = irq_error_en_r;
        reg_rdata[IRQ_EVENT_LSB+:NUM_EVENTS] = irq_event_en_r;
      end
      ADDR_PART_ENABLE:       reg_rdata = word_t'(cfg_r.part_en);
      ADDR_SHIFT_CFG: begin
        reg_rdata[SHIFT_DIV_LSB+:2]               = cfg_r.shift_div;
        reg_rdata[CHAN_MODE_LSB+:2]               = cfg_r.chan_mode;
        reg_rdata[LP_WEIGHT_LSB+:LP_WEIGHT_WIDTH] = cfg_r.lp_weight;
        reg_rdata[WARMUP_LSB+:WARMUP_WIDTH]       = cfg_r.warmup;
      end
      ADDR_WINDOW_CFG: begin
        reg_rdata[SETTLE_FALL_LSB+:SETTLE_WIDTH] = cfg_r.settle_fall;
        reg_rdata[SETTLE_RISE_LSB+:SETTLE_WIDTH] = cfg_r.settle_rise;
        reg_rdata[WINDOW_MIN_LSB+:WINDOW_WIDTH]  = cfg_r.window_min;
      end
      ADDR_CAPTURE_CFG: begin
        for (int unsigned s = 0; s < NUM_CAPTURE_SLOTS; s++) begin
          reg_rdata[s*SLOT_STRIDE+SLOT_DOMAIN_LSB+:DOMAIN_WIDTH]    = cfg_r.capture[s].domain;
          reg_rdata[s*SLOT_STRIDE+SLOT_PULSES_LSB+:PULSE_CNT_WIDTH] = cfg_r.capture[s].pulses_m1;
          reg_rdata[s*SLOT_STRIDE+SLOT_ENABLE_BIT]                  = cfg_r.capture[s].enable;
        end
      end
      ADDR_PATTERN_COUNT:     reg_rdata = cfg_r.pattern_count;
      ADDR_RELOAD_INTERVAL:   reg_rdata = cfg_r.reload_interval;
      ADDR_SNAPSHOT_INTERVAL: reg_rdata = cfg_r.snapshot_interval;
      ADDR_GRANT_TIMEOUT:     reg_rdata = cfg_r.grant_timeout;
      ADDR_RUN_WATCHDOG:      reg_rdata = cfg_r.run_watchdog;
      ADDR_PATTERN_INDEX:     reg_rdata = i_pattern_index;
      ADDR_RESULT: begin
        reg_rdata[RESULT_PASS_LSB+:NUM_PARTITIONS] = i_result_pass;
        reg_rdata[RESULT_FAIL_LSB+:NUM_PARTITIONS] = i_result_fail;
      end
      ADDR_PROTO_INFO:        reg_rdata = proto_info_r;
      ADDR_INGRESS_DROPPED:   reg_rdata = i_ingress_dropped;
      ADDR_EGRESS_DISCARDED:  reg_rdata = i_egress_discarded;
      ADDR_FAIL_COUNT:        reg_rdata = word_t'(i_fail_count);
      ADDR_FAIL_LOST:         reg_rdata = i_fail_lost;
      ADDR_SNAP_SELECT:       reg_rdata = word_t'(cfg_r.snap_select);
      ADDR_SNAP_STATUS:       reg_rdata = i_snap_status;
      ADDR_FAIL_SELECT:       reg_rdata = word_t'(fail_select_r);
      ADDR_CAPTURE_STATS:     reg_rdata = i_capture_stats;
      ADDR_WEIGHT_ENABLE:     reg_rdata = word_t'(cfg_r.weight_enable);
      ADDR_PIN_MAP: begin
        for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
          reg_rdata[p*PIN_BASE_WIDTH+:PIN_BASE_WIDTH] = cfg_r.pin_base[p];
        end
      end
      default: begin
        if (in_range(rd_addr, ADDR_CHAIN_LEN, STRIDE_WORD * MAP_PARTITIONS)) begin
          if (part_present) begin
            reg_rdata = word_t'(cfg_r.chain_len[part_index[PART_WIDTH-1:0]]);
          end
        end else if (in_range(rd_addr, ADDR_STATIC_MASK, STRIDE_WORD * MAP_PARTITIONS)) begin
          if (part_present) begin
            reg_rdata = word_t'(cfg_r.static_mask[part_index[PART_WIDTH-1:0]]);
          end
        end else if (in_range(rd_addr, ADDR_DESKEW, STRIDE_WORD * NUM_DESKEW_REGS)) begin
          for (int unsigned n = 0; n < PINS_PER_DESKEW; n++) begin
            reg_rdata[n*DESKEW_STRIDE+:DESKEW_WIDTH] =
                cfg_r.deskew[int'(rd_addr[2])*PINS_PER_DESKEW+n];
          end
        end else if (in_range(rd_addr, ADDR_SEED, STRIDE_DWORD * NUM_SEEDS)) begin
          reg_rdata = dword_high ? cfg_r.seed[seed_index][63:32] : cfg_r.seed[seed_index][31:0];
        end else if (in_range(rd_addr, ADDR_GOLDEN, STRIDE_DWORD * MAP_PARTITIONS)) begin
          reg_rdata = dword_high ? golden_word[63:32] : golden_word[31:0];
        end else if (in_range(rd_addr, ADDR_MISR, STRIDE_DWORD * MAP_PARTITIONS)) begin
          reg_rdata = dword_high ? misr_word[63:32] : misr_word[31:0];
        end else if (in_range(rd_addr, ADDR_MASK_TABLE, STRIDE_ENTRY * NUM_MASK_ENTRIES)) begin
          unique case (entry_word)
            2'd0:    reg_rdata = mask_entry.pattern;
            2'd1: begin
              reg_rdata[MASK_PART_LSB+:PART_INDEX_WIDTH] = mask_entry.part;
              reg_rdata[ENTRY_VALID_BIT]                 = mask_entry.valid;
            end
            2'd2:    reg_rdata = word_t'(mask_entry.mask);
            default: reg_rdata = '0;
          endcase
        end else if (in_range(rd_addr, ADDR_CHECKPOINT, STRIDE_ENTRY * NUM_CHECKPOINTS)) begin
          unique case (entry_word)
            2'd0:    reg_rdata = ckpt_entry.pattern;
            2'd1: begin
              reg_rdata[CKPT_STEP_LSB+:STEP_WIDTH]       = ckpt_entry.step;
              reg_rdata[CKPT_PART_LSB+:PART_INDEX_WIDTH] = ckpt_entry.part;
              reg_rdata[ENTRY_VALID_BIT]                 = ckpt_entry.valid;
            end
            2'd2:    reg_rdata = ckpt_entry.expected[31:0];
            default: reg_rdata = ckpt_entry.expected[63:32];
          endcase
        end else if (in_range(rd_addr, ADDR_WEIGHT, STRIDE_ENTRY * MAP_PARTITIONS)) begin
          reg_rdata = weight_rdata;
        end else if (in_range(rd_addr, ADDR_CMP_STATUS, STRIDE_ENTRY * MAP_PARTITIONS)) begin
          unique case (entry_word)
            2'(CMP_WORD_PATTERN): reg_rdata = cmp_entry.pattern;
            2'(CMP_WORD_STEP): begin
              reg_rdata[CMP_STEP_LSB+:STEP_WIDTH] = cmp_entry.step;
              reg_rdata[CMP_FOUND_BIT]            = cmp_entry.found;
            end
            2'(CMP_WORD_COUNT):   reg_rdata = cmp_entry.count;
            default:              reg_rdata = '0;
          endcase
        end
      end
    endcase
  end

  // ==========================================================================
  // Read windows
  // ==========================================================================
  assign o_fail_rd_addr     = {fail_select_r, rd_addr[3]};
  assign o_snap_rd_addr     = rd_addr[2+:SNAP_WORD_WIDTH];

  // Records above FAIL_COUNT hold data of an earlier session and read zero
  assign fail_record_stored = FAIL_COUNT_WIDTH'(fail_select_r) < i_fail_count;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^i_apb_pprot;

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

  // Locked configuration never changes while busy
  a_locked_stable :
  assert property (@(posedge i_clk) disable iff (check_off) $past(
      i_busy
  ) && $past(
      i_rst_n
  ) |-> $stable(
      cfg_r
  ));

  function automatic logic weight_table_legal(
      input weight_code_e [NUM_PARTITIONS-1:0][MAX_GROUPS-1:0] table_codes);
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
        if (table_codes[p][g] > WEIGHT_SEVEN_EIGHTH) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // No stored weight code is reserved
  a_weight_legal :
  assert property (@(posedge i_clk) disable iff (check_off) weight_table_legal(cfg_r.weight));

  // CTRL.COMPARE is reserved in the camera build
  if (CAMERA) begin : g_compare_reserved
    a_compare_reserved :
    assert property (@(posedge i_clk) disable iff (check_off) !cfg_r.compare);
  end

  // Commands only from a write to CMD
  a_cmd_write :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_cmd_start || o_cmd_abort || o_cmd_restart |-> wr_fire && (wr_addr == ADDR_CMD));
`endif

endmodule
