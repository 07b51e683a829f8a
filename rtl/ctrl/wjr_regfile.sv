// ============================================================================
// wjr_regfile.sv : APB4 register file
// ============================================================================

module wjr_regfile
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
#(
  parameter bit CAMERA = 1'b0
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  // APB4 slave
  input  logic                                    i_apb_psel,
  input  logic                                    i_apb_penable,
  input  logic                                    i_apb_pwrite,
  input  logic    [     APB_ADDR_WIDTH-1:0]       i_apb_paddr,
  input  logic    [     APB_DATA_WIDTH-1:0]       i_apb_pwdata,
  input  logic    [   APB_DATA_WIDTH/8-1:0]       i_apb_pstrb,
  input  logic    [                    2:0]       i_apb_pprot,
  output logic    [     APB_DATA_WIDTH-1:0]       o_apb_prdata,
  output logic                                    o_apb_pready,
  output logic                                    o_apb_pslverr,
  // Configuration and commands
  output cfg_t                                    o_cfg,
  output logic                                    o_cmd_start,
  output logic                                    o_cmd_abort,
  output logic                                    o_cmd_restart,
  // Session status
  input  logic                                    i_busy,
  input  status_t                                 i_status,
  input  logic    [      PATTERN_WIDTH-1:0]       i_pattern_index,
  input  logic    [     NUM_PARTITIONS-1:0]       i_result_pass,
  input  logic    [     NUM_PARTITIONS-1:0]       i_result_fail,
  input  logic    [     NUM_PARTITIONS-1:0][63:0] i_misr,
  // Stream port counters and protocol error
  input  logic                                    i_proto_error,
  input  logic    [   PROTO_CODE_WIDTH-1:0]       i_proto_code,
  input  logic    [                    2:0]       i_proto_part,
  input  logic    [PROTO_HEADERS_WIDTH-1:0]       i_proto_headers,
  input  logic    [                   31:0]       i_ingress_dropped,
  input  logic    [                   31:0]       i_egress_discarded,
  // Fail log
  input  logic    [   FAIL_COUNT_WIDTH-1:0]       i_fail_count,
  input  logic    [                   31:0]       i_fail_lost,
  output logic                                    o_fail_rd_en,
  output logic    [    FAIL_ADDR_WIDTH-1:0]       o_fail_rd_addr,
  input  logic    [    FAIL_WORD_WIDTH-1:0]       i_fail_rd_data,
  // Snapshots and capture statistics
  input  logic    [                   31:0]       i_snap_status,
  output logic                                    o_snap_rd_en,
  output logic    [    SNAP_WORD_WIDTH-1:0]       o_snap_rd_addr,
  input  logic    [     APB_DATA_WIDTH-1:0]       i_snap_rd_data,
  input  logic    [                   31:0]       i_capture_stats,
  // Errors, events and interrupt
  input  logic    [         NUM_ERRORS-1:0]       i_error_set,
  input  logic    [         NUM_EVENTS-1:0]       i_event_set,
  output logic                                    o_irq
);

  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  localparam int unsigned PART_INDEX_WIDTH = 3;
  localparam int unsigned ENTRY_WIDTH = 4;
  localparam logic [APB_DATA_WIDTH/8-1:0] STRB_ALL = '1;
  localparam word_t BUILD_VALUE = word_t'(NUM_PARTITIONS) << BUILD_PARTITIONS_LSB
                                | word_t'(NUM_CHAINS) << BUILD_CHAINS_LSB
                                | word_t'(MAX_CHAIN_LEN) << BUILD_MAX_LEN_LSB
                                | word_t'(CAMERA) << BUILD_CAMERA_BIT;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  typedef struct packed {
    logic hit;
    logic read_only;
    logic locked;
    logic fail_window;
    logic snap_window;
  } decode_t;

  function automatic logic in_range(input reg_addr_t addr, input reg_addr_t base,
                                    input int unsigned bytes);
    return (addr >= base) && (int'(addr) < int'(base) + int'(bytes));
  endfunction

  function automatic decode_t decode(input reg_addr_t addr);
    decode_t result;
    result = '0;
    if (addr[1:0] == 2'b00) begin
      unique case (addr)
        ADDR_ID, ADDR_BUILD, ADDR_STATUS, ADDR_PATTERN_INDEX, ADDR_RESULT, ADDR_PROTO_INFO,
        ADDR_INGRESS_DROPPED, ADDR_EGRESS_DISCARDED, ADDR_FAIL_COUNT, ADDR_FAIL_LOST,
        ADDR_SNAP_STATUS, ADDR_CAPTURE_STATS: begin
          result.hit       = 1'b1;
          result.read_only = 1'b1;
        end
        ADDR_CMD, ADDR_ERROR, ADDR_EVENT, ADDR_IRQ_ENABLE, ADDR_FAIL_SELECT: begin
          result.hit = 1'b1;
        end
        ADDR_CTRL, ADDR_PART_ENABLE, ADDR_SHIFT_CFG, ADDR_WINDOW_CFG, ADDR_CAPTURE_CFG,
        ADDR_PATTERN_COUNT, ADDR_RELOAD_INTERVAL, ADDR_SNAPSHOT_INTERVAL, ADDR_GRANT_TIMEOUT,
        ADDR_RUN_WATCHDOG, ADDR_SNAP_SELECT: begin
          result.hit    = 1'b1;
          result.locked = 1'b1;
        end
        ADDR_PIN_MAP: begin
          result.hit    = CAMERA;
          result.locked = 1'b1;
        end
        default: begin
          if (in_range(
                  addr, ADDR_CHAIN_LEN, STRIDE_WORD * MAP_PARTITIONS
              ) || in_range(
                  addr, ADDR_STATIC_MASK, STRIDE_WORD * MAP_PARTITIONS
              ) || in_range(
                  addr, ADDR_SEED, STRIDE_DWORD * NUM_SEEDS
              ) || in_range(
                  addr, ADDR_GOLDEN, STRIDE_DWORD * MAP_PARTITIONS
              ) || in_range(
                  addr, ADDR_MASK_TABLE, STRIDE_ENTRY * NUM_MASK_ENTRIES
              ) || in_range(
                  addr, ADDR_CHECKPOINT, STRIDE_ENTRY * NUM_CHECKPOINTS
              )) begin
            result.hit    = 1'b1;
            result.locked = 1'b1;
          end else if (in_range(addr, ADDR_DESKEW, STRIDE_WORD * NUM_DESKEW_REGS)) begin
            result.hit    = CAMERA;
            result.locked = 1'b1;
          end else if (in_range(addr, ADDR_MISR, STRIDE_DWORD * MAP_PARTITIONS)) begin
            result.hit       = 1'b1;
            result.read_only = 1'b1;
          end else if (in_range(addr, ADDR_SNAP_DATA, SNAP_DATA_BYTES)) begin
            result.hit         = 1'b1;
            result.read_only   = 1'b1;
            result.snap_window = 1'b1;
          end else if (in_range(addr, ADDR_FAIL_DATA, FAIL_DATA_BYTES)) begin
            result.hit         = 1'b1;
            result.read_only   = 1'b1;
            result.fail_window = 1'b1;
          end
        end
      endcase
    end
    return result;
  endfunction

  // ==========================================================================
  // Access pipeline
  // ==========================================================================
  // The decode, the write checks and the read data are captured in every
  // selected cycle that does not complete the transfer, so the access phase
  // only uses flops. These captures are not reset on purpose: a setup phase
  // that falls into reset is then still decoded, and the access completes in
  // the first cycle after reset.
  decode_t   setup_decode;
  decode_t   decode_r;
  reg_addr_t addr_r;
  logic      write_r;
  logic      strobe_ok_r;
  word_t     rdata_r;
  word_t     reg_rdata;
  word_t     window_rdata;
  logic      window_wait_r;

  logic      access;
  logic      access_done;
  logic      access_error;
  logic      locked_write;
  logic      write_fire;

  assign setup_decode = decode(i_apb_paddr);
  assign access = i_apb_psel & i_apb_penable;
  assign o_apb_pready = i_rst_n & (~(decode_r.fail_window | decode_r.snap_window) | window_wait_r);
  assign access_done = access & o_apb_pready;

  assign locked_write = write_r & decode_r.hit & decode_r.locked & i_busy;
  assign access_error = ~decode_r.hit
                      | (write_r & (decode_r.read_only | ~strobe_ok_r))
                      | locked_write;
  assign write_fire = access_done & write_r & ~access_error;

  always_ff @(posedge i_clk) begin
    if (i_apb_psel && !access_done) begin
      decode_r <= setup_decode;
      addr_r <= i_apb_paddr;
      write_r <= i_apb_pwrite;
      strobe_ok_r <= (i_apb_pstrb == STRB_ALL);
      rdata_r <= (decode_r.fail_window | decode_r.snap_window) && access ? window_rdata : reg_rdata;
    end
  end

  // The windows read their storage in the setup cycle and take one wait cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_wait_r <= 1'b0;
    end else begin
      window_wait_r <= access & (decode_r.fail_window | decode_r.snap_window) & ~window_wait_r;
    end
  end

  assign o_apb_prdata  = rdata_r;
  assign o_apb_pslverr = access_done & access_error;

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

  function automatic reg_addr_t array_addr(input reg_addr_t base, input int unsigned index,
                                           input int unsigned stride, input int unsigned offset);
    return base + reg_addr_t'(index * stride + offset);
  endfunction

  // Configuration writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (write_fire) begin
      unique case (addr_r)
        ADDR_CTRL:              cfg_r.mode <= mode_e'(i_apb_pwdata[1:0]);
        ADDR_PART_ENABLE:       cfg_r.part_en <= i_apb_pwdata[NUM_PARTITIONS-1:0];
        ADDR_SHIFT_CFG: begin
          cfg_r.shift_div <= shift_div_e'(i_apb_pwdata[SHIFT_DIV_LSB+:2]);
          cfg_r.chan_mode <= chan_mode_e'(i_apb_pwdata[CHAN_MODE_LSB+:2]);
          cfg_r.lp_weight <= i_apb_pwdata[LP_WEIGHT_LSB+:LP_WEIGHT_WIDTH];
          cfg_r.warmup    <= i_apb_pwdata[WARMUP_LSB+:WARMUP_WIDTH];
        end
        ADDR_WINDOW_CFG: begin
          cfg_r.settle_fall <= i_apb_pwdata[SETTLE_FALL_LSB+:SETTLE_WIDTH];
          cfg_r.settle_rise <= i_apb_pwdata[SETTLE_RISE_LSB+:SETTLE_WIDTH];
          cfg_r.window_min  <= i_apb_pwdata[WINDOW_MIN_LSB+:WINDOW_WIDTH];
        end
        ADDR_CAPTURE_CFG: begin
          for (int unsigned s = 0; s < NUM_CAPTURE_SLOTS; s++) begin
            cfg_r.capture[s].domain <= i_apb_pwdata[s*SLOT_STRIDE+SLOT_DOMAIN_LSB+:DOMAIN_WIDTH];
            cfg_r.capture[s].pulses_m1 <=
                i_apb_pwdata[s*SLOT_STRIDE+SLOT_PULSES_LSB+:PULSE_CNT_WIDTH];
            cfg_r.capture[s].enable <= i_apb_pwdata[s*SLOT_STRIDE+SLOT_ENABLE_BIT];
          end
        end
        ADDR_PATTERN_COUNT:     cfg_r.pattern_count <= i_apb_pwdata;
        ADDR_RELOAD_INTERVAL:   cfg_r.reload_interval <= i_apb_pwdata;
        ADDR_SNAPSHOT_INTERVAL: cfg_r.snapshot_interval <= i_apb_pwdata;
        ADDR_GRANT_TIMEOUT:     cfg_r.grant_timeout <= i_apb_pwdata;
        ADDR_RUN_WATCHDOG:      cfg_r.run_watchdog <= i_apb_pwdata;
        ADDR_SNAP_SELECT:       cfg_r.snap_select <= i_apb_pwdata[SNAP_SEL_WIDTH-1:0];
        ADDR_PIN_MAP: begin
          for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
            cfg_r.pin_base[p] <= i_apb_pwdata[p*PIN_BASE_WIDTH+:PIN_BASE_WIDTH];
          end
        end
        default: begin
        end
      endcase

      // Per-partition registers
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        if (addr_r == array_addr(ADDR_CHAIN_LEN, p, STRIDE_WORD, 0)) begin
          cfg_r.chain_len[p] <= i_apb_pwdata[CHAIN_LEN_WIDTH-1:0];
        end
        if (addr_r == array_addr(ADDR_STATIC_MASK, p, STRIDE_WORD, 0)) begin
          cfg_r.static_mask[p] <= i_apb_pwdata[MAX_GROUPS-1:0];
        end
        if (addr_r == array_addr(ADDR_GOLDEN, p, STRIDE_DWORD, 0)) begin
          cfg_r.golden[p][31:0] <= i_apb_pwdata;
        end
        if (addr_r == array_addr(ADDR_GOLDEN, p, STRIDE_DWORD, STRIDE_WORD)) begin
          cfg_r.golden[p][63:32] <= i_apb_pwdata;
        end
      end

      // Tester pin deskew
      for (int unsigned i = 0; i < NUM_DESKEW_REGS; i++) begin
        if (addr_r == array_addr(ADDR_DESKEW, i, STRIDE_WORD, 0)) begin
          for (int unsigned n = 0; n < PINS_PER_DESKEW; n++) begin
            cfg_r.deskew[i*PINS_PER_DESKEW+n] <= i_apb_pwdata[n*DESKEW_STRIDE+:DESKEW_WIDTH];
          end
        end
      end

      // Seed table
      for (int unsigned e = 0; e < NUM_SEEDS; e++) begin
        if (addr_r == array_addr(ADDR_SEED, e, STRIDE_DWORD, 0)) begin
          cfg_r.seed[e][31:0] <= i_apb_pwdata;
        end
        if (addr_r == array_addr(ADDR_SEED, e, STRIDE_DWORD, STRIDE_WORD)) begin
          cfg_r.seed[e][63:32] <= i_apb_pwdata;
        end
      end

      // Mask table
      for (int unsigned e = 0; e < NUM_MASK_ENTRIES; e++) begin
        if (addr_r == array_addr(ADDR_MASK_TABLE, e, STRIDE_ENTRY, 0)) begin
          cfg_r.mask_table[e].pattern <= i_apb_pwdata;
        end
        if (addr_r == array_addr(ADDR_MASK_TABLE, e, STRIDE_ENTRY, 4)) begin
          cfg_r.mask_table[e].part  <= i_apb_pwdata[MASK_PART_LSB+:PART_INDEX_WIDTH];
          cfg_r.mask_table[e].valid <= i_apb_pwdata[ENTRY_VALID_BIT];
        end
        if (addr_r == array_addr(ADDR_MASK_TABLE, e, STRIDE_ENTRY, 8)) begin
          cfg_r.mask_table[e].mask <= i_apb_pwdata[MAX_GROUPS-1:0];
        end
      end

      // Checkpoints
      for (int unsigned e = 0; e < NUM_CHECKPOINTS; e++) begin
        if (addr_r == array_addr(ADDR_CHECKPOINT, e, STRIDE_ENTRY, 0)) begin
          cfg_r.checkpoint[e].pattern <= i_apb_pwdata;
        end
        if (addr_r == array_addr(ADDR_CHECKPOINT, e, STRIDE_ENTRY, 4)) begin
          cfg_r.checkpoint[e].step  <= i_apb_pwdata[CKPT_STEP_LSB+:STEP_WIDTH];
          cfg_r.checkpoint[e].part  <= i_apb_pwdata[CKPT_PART_LSB+:PART_INDEX_WIDTH];
          cfg_r.checkpoint[e].valid <= i_apb_pwdata[ENTRY_VALID_BIT];
        end
        if (addr_r == array_addr(ADDR_CHECKPOINT, e, STRIDE_ENTRY, 8)) begin
          cfg_r.checkpoint[e].expected[31:0] <= i_apb_pwdata;
        end
        if (addr_r == array_addr(ADDR_CHECKPOINT, e, STRIDE_ENTRY, 12)) begin
          cfg_r.checkpoint[e].expected[63:32] <= i_apb_pwdata;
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

  assign cmd_write   = write_fire & (addr_r == ADDR_CMD);
  assign error_clear = (write_fire && addr_r == ADDR_ERROR) ? i_apb_pwdata[NUM_ERRORS-1:0] : '0;
  assign event_clear = (write_fire && addr_r == ADDR_EVENT) ? i_apb_pwdata[NUM_EVENTS-1:0] : '0;
  assign error_set   = i_error_set | (NUM_ERRORS'(access_done & locked_write) << ERR_LOCKED_WRITE);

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

      if (write_fire && addr_r == ADDR_IRQ_ENABLE) begin
        irq_error_en_r <= i_apb_pwdata[NUM_ERRORS-1:0];
        irq_event_en_r <= i_apb_pwdata[IRQ_EVENT_LSB+:NUM_EVENTS];
      end

      if (write_fire && addr_r == ADDR_FAIL_SELECT) begin
        fail_select_r <= i_apb_pwdata[FAIL_SEL_WIDTH-1:0];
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
  assign o_cmd_start   = cmd_write & i_apb_pwdata[CMD_START_BIT];
  assign o_cmd_abort   = cmd_write & i_apb_pwdata[CMD_ABORT_BIT];
  assign o_cmd_restart = cmd_write & i_apb_pwdata[CMD_RESTART_BIT];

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

  assign part_index  = i_apb_paddr[2+:PART_INDEX_WIDTH];
  assign seed_index  = i_apb_paddr[3+:ENTRY_WIDTH];
  assign entry_index = i_apb_paddr[4+:ENTRY_WIDTH];
  assign entry_word  = i_apb_paddr[3:2];
  assign dword_high  = i_apb_paddr[2];
  assign mask_entry  = cfg_r.mask_table[entry_index];
  assign ckpt_entry  = cfg_r.checkpoint[entry_index];

  // Partition arrays are indexed by the 8-byte word for GOLDEN and MISR
  logic [PART_INDEX_WIDTH-1:0] part_dword_index;
  assign part_dword_index = i_apb_paddr[3+:PART_INDEX_WIDTH];
  assign part_present     = int'(part_index) < NUM_PARTITIONS;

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
    unique case (i_apb_paddr)
      ADDR_ID:                reg_rdata = ID_VALUE;
      ADDR_BUILD:             reg_rdata = BUILD_VALUE;
      ADDR_CTRL:              reg_rdata = word_t'(cfg_r.mode);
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
      ADDR_PIN_MAP: begin
        for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
          reg_rdata[p*PIN_BASE_WIDTH+:PIN_BASE_WIDTH] = cfg_r.pin_base[p];
        end
      end
      default: begin
        if (in_range(i_apb_paddr, ADDR_CHAIN_LEN, STRIDE_WORD * MAP_PARTITIONS)) begin
          if (part_present) begin
            reg_rdata = word_t'(cfg_r.chain_len[part_index[PART_WIDTH-1:0]]);
          end
        end else if (in_range(i_apb_paddr, ADDR_STATIC_MASK, STRIDE_WORD * MAP_PARTITIONS)) begin
          if (part_present) begin
            reg_rdata = word_t'(cfg_r.static_mask[part_index[PART_WIDTH-1:0]]);
          end
        end else if (in_range(i_apb_paddr, ADDR_DESKEW, STRIDE_WORD * NUM_DESKEW_REGS)) begin
          for (int unsigned n = 0; n < PINS_PER_DESKEW; n++) begin
            reg_rdata[n*DESKEW_STRIDE+:DESKEW_WIDTH] =
                cfg_r.deskew[int'(i_apb_paddr[2])*PINS_PER_DESKEW+n];
          end
        end else if (in_range(i_apb_paddr, ADDR_SEED, STRIDE_DWORD * NUM_SEEDS)) begin
          reg_rdata = dword_high ? cfg_r.seed[seed_index][63:32] : cfg_r.seed[seed_index][31:0];
        end else if (in_range(i_apb_paddr, ADDR_GOLDEN, STRIDE_DWORD * MAP_PARTITIONS)) begin
          reg_rdata = dword_high ? golden_word[63:32] : golden_word[31:0];
        end else if (in_range(i_apb_paddr, ADDR_MISR, STRIDE_DWORD * MAP_PARTITIONS)) begin
          reg_rdata = dword_high ? misr_word[63:32] : misr_word[31:0];
        end else if (in_range(i_apb_paddr, ADDR_MASK_TABLE, STRIDE_ENTRY * NUM_MASK_ENTRIES)) begin
          unique case (entry_word)
            2'd0:    reg_rdata = mask_entry.pattern;
            2'd1: begin
              reg_rdata[MASK_PART_LSB+:PART_INDEX_WIDTH] = mask_entry.part;
              reg_rdata[ENTRY_VALID_BIT]                 = mask_entry.valid;
            end
            2'd2:    reg_rdata = word_t'(mask_entry.mask);
            default: reg_rdata = '0;
          endcase
        end else if (in_range(i_apb_paddr, ADDR_CHECKPOINT, STRIDE_ENTRY * NUM_CHECKPOINTS)) begin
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
        end
      end
    endcase
  end

  // ==========================================================================
  // Read windows
  // ==========================================================================
  logic fail_record_stored;

  assign o_fail_rd_en       = i_apb_psel & setup_decode.fail_window;
  assign o_fail_rd_addr     = {fail_select_r, i_apb_paddr[3]};
  assign o_snap_rd_en       = i_apb_psel & setup_decode.snap_window;
  assign o_snap_rd_addr     = i_apb_paddr[2+:SNAP_WORD_WIDTH];

  // Records above FAIL_COUNT hold data of an earlier session and read zero
  assign fail_record_stored = FAIL_COUNT_WIDTH'(fail_select_r) < i_fail_count;

  always_comb begin
    window_rdata = '0;
    if (decode_r.snap_window) begin
      window_rdata = i_snap_rd_data;
    end else if (fail_record_stored) begin
      window_rdata = addr_r[2] ? i_fail_rd_data[63:32] : i_fail_rd_data[31:0];
    end
  end

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^i_apb_pprot;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // No transfer completes while in reset
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready);

  // Locked configuration never changes while busy
  a_locked_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_busy
  ) && $past(
      i_rst_n
  ) |-> $stable(
      cfg_r
  ));

  // Error only on a completing transfer
  a_slverr_with_ready :
  assert property (@(posedge i_clk) o_apb_pslverr |-> access && o_apb_pready);

  // Commands are single pulses
  a_cmd_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cmd_start || o_cmd_abort || o_cmd_restart)
    |=> !(o_cmd_start || o_cmd_abort || o_cmd_restart));

  // Windows take exactly one wait cycle
  a_window_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && !o_apb_pready |=> o_apb_pready || !i_rst_n);

  // Master side: the access phase follows a setup phase with a stable address
  a_apb_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && i_apb_penable |-> $past(
      i_apb_psel
  ) && $stable(
      i_apb_paddr
  ));
`endif

endmodule
