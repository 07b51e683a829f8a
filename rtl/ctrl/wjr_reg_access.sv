// ============================================================================
// wjr_reg_access.sv : APB4 and TAP access ports of the register file
// ============================================================================

module wjr_reg_access
  import wjr_lbist_pkg::*;
  import wjr_lbist_regs_pkg::*;
#(
  parameter bit CAMERA = 1'b0
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  // APB4 slave
  input  logic                             i_apb_psel,
  input  logic                             i_apb_penable,
  input  logic                             i_apb_pwrite,
  input  logic      [  APB_ADDR_WIDTH-1:0] i_apb_paddr,
  input  logic      [  APB_DATA_WIDTH-1:0] i_apb_pwdata,
  input  logic      [APB_DATA_WIDTH/8-1:0] i_apb_pstrb,
  output logic      [  APB_DATA_WIDTH-1:0] o_apb_prdata,
  output logic                             o_apb_pready,
  output logic                             o_apb_pslverr,
  // TAP register access, core domain
  input  logic                             i_tap_req,
  input  logic                             i_tap_write,
  input  logic      [  APB_ADDR_WIDTH-1:0] i_tap_addr,
  input  logic      [  APB_DATA_WIDTH-1:0] i_tap_wdata,
  output logic                             o_tap_ack,
  output logic      [  APB_DATA_WIDTH-1:0] o_tap_rdata,
  output logic                             o_tap_err,
  // Session state
  input  logic                             i_busy,
  // Register storage
  output logic                             o_wr_fire,
  output reg_addr_t                        o_wr_addr,
  output logic      [  APB_DATA_WIDTH-1:0] o_wr_data,
  output logic      [  APB_DATA_WIDTH-1:0] o_wr_mask,
  output logic                             o_locked_write,
  output reg_addr_t                        o_rd_addr,
  input  logic      [  APB_DATA_WIDTH-1:0] i_rd_data,
  input  logic      [  APB_DATA_WIDTH-1:0] i_weight_word,
  // Read windows
  output logic                             o_fail_rd_en,
  output logic                             o_snap_rd_en,
  input  logic                             i_fail_stored,
  input  logic      [ FAIL_WORD_WIDTH-1:0] i_fail_rd_data,
  input  logic      [  APB_DATA_WIDTH-1:0] i_snap_rd_data
);

  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  localparam logic [APB_DATA_WIDTH/8-1:0] STRB_ALL = '1;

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
        ADDR_RUN_WATCHDOG, ADDR_SNAP_SELECT, ADDR_WEIGHT_ENABLE: begin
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
          end else if (in_range(addr, ADDR_WEIGHT, STRIDE_ENTRY * MAP_PARTITIONS)) begin
            result.hit    = 1'b1;
            result.locked = 1'b1;
          end else if (in_range(addr, ADDR_DESKEW, STRIDE_WORD * NUM_DESKEW_REGS)) begin
            result.hit    = CAMERA;
            result.locked = 1'b1;
          end else if (in_range(addr, ADDR_MISR, STRIDE_DWORD * MAP_PARTITIONS)) begin
            result.hit       = 1'b1;
            result.read_only = 1'b1;
          end else if (in_range(addr, ADDR_CMP_STATUS, STRIDE_ENTRY * MAP_PARTITIONS)) begin
            result.hit       = ~CAMERA;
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

  // WEIGHT takes any strobes and has its own write check
  function automatic logic is_weight(input reg_addr_t addr);
    return in_range(addr, ADDR_WEIGHT, STRIDE_ENTRY * MAP_PARTITIONS);
  endfunction

  function automatic logic weight_refused(input reg_addr_t addr, input word_t merged);
    return is_weight(addr) && weight_reserved(merged & weight_stored_bits(addr[6:4], addr[3:2]));
  endfunction

  // ==========================================================================
  // TAP access state
  // ==========================================================================
  typedef enum logic [2:0] {
    T_IDLE   = 3'd0,
    T_READY  = 3'd1,
    T_WINDOW = 3'd2,
    T_ACK    = 3'd3,
    T_DROP   = 3'd4
  } tap_state_e;

  tap_state_e tap_state_r;
  decode_t    tap_decode_r;
  logic       tap_write_r;
  reg_addr_t  tap_addr_r;
  word_t      tap_wdata_r;
  word_t      tap_rdata_r;
  logic       tap_err_r;
  logic       tap_reserved_r;
  logic       tap_go;
  logic       tap_locked;
  logic       tap_refused;
  logic       tap_error;

  // ==========================================================================
  // APB access pipeline
  // ==========================================================================
  // The decode, the write checks and the read data are captured in every
  // selected cycle that does not complete the transfer, so the access phase
  // only uses flops. These captures are not reset on purpose: a setup phase
  // that falls into reset is then still decoded, and the access completes in
  // the first cycle after reset.
  decode_t    setup_decode;
  decode_t    decode_r;
  reg_addr_t  addr_r;
  logic       write_r;
  logic       strobe_ok_r;
  logic       reserved_r;
  word_t      rdata_r;
  word_t      window_rdata;
  logic       window_wait_r;
  logic       stall_r;

  logic       access;
  logic       access_done;
  logic       access_error;
  logic       locked_write;
  logic       apb_write_fire;
  logic       is_window;
  word_t      setup_strobe;
  word_t      setup_merged;

  assign setup_decode = decode(i_apb_paddr);

  // A WEIGHT write is checked in its setup cycle on the word it would store.
  // A TAP write in that cycle costs a wait state, in which the check is
  // made again on the new contents.
  assign setup_strobe = strobe_bits(i_apb_pstrb);
  assign setup_merged = (i_apb_pwdata & setup_strobe) | (i_weight_word & ~setup_strobe);
  assign access = i_apb_psel & i_apb_penable;
  assign is_window = decode_r.fail_window | decode_r.snap_window;
  assign o_apb_pready = i_rst_n & ~stall_r & (~is_window | window_wait_r);
  assign access_done = access & o_apb_pready;

  assign locked_write = write_r & decode_r.hit & decode_r.locked & i_busy;
  assign access_error = ~decode_r.hit
                      | (write_r & (decode_r.read_only | ~strobe_ok_r | reserved_r))
                      | locked_write;
  assign apb_write_fire = access_done & write_r & ~access_error;

  always_ff @(posedge i_clk) begin
    if (i_apb_psel && !access_done) begin
      decode_r    <= setup_decode;
      addr_r      <= i_apb_paddr;
      write_r     <= i_apb_pwrite;
      strobe_ok_r <= (i_apb_pstrb == STRB_ALL) | is_weight(i_apb_paddr);
      reserved_r  <= weight_refused(i_apb_paddr, setup_merged);
      rdata_r     <= (is_window && access) ? window_rdata : i_rd_data;
    end
  end

  // A window read takes one wait cycle, and a setup phase that the TAP
  // access used takes one more
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_wait_r <= 1'b0;
      stall_r       <= 1'b0;
    end else begin
      window_wait_r <= access & is_window & ~window_wait_r & ~stall_r;
      stall_r       <= tap_go & i_apb_psel;
    end
  end

  assign o_apb_prdata  = rdata_r;
  assign o_apb_pslverr = access_done & access_error;

  // ==========================================================================
  // TAP access
  // ==========================================================================
  // A TAP access is performed in a cycle without an APB access phase, so it
  // sees every APB write that completed before it. It may use an APB setup
  // cycle, which then costs the APB transfer one wait state.
  assign tap_go        = (tap_state_r == T_READY) & ~access;
  assign tap_locked    = tap_write_r & tap_decode_r.hit & tap_decode_r.locked & i_busy;
  assign tap_refused   = tap_write_r & (tap_decode_r.read_only | tap_reserved_r);
  assign tap_error     = ~tap_decode_r.hit | tap_refused | tap_locked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_state_r    <= T_IDLE;
      tap_decode_r   <= '0;
      tap_write_r    <= 1'b0;
      tap_addr_r     <= '0;
      tap_wdata_r    <= '0;
      tap_rdata_r    <= '0;
      tap_err_r      <= 1'b0;
      tap_reserved_r <= 1'b0;
    end else begin
      unique case (tap_state_r)
        T_IDLE: begin
          if (i_tap_req) begin
            tap_decode_r   <= decode(i_tap_addr);
            tap_write_r    <= i_tap_write;
            tap_addr_r     <= i_tap_addr;
            tap_wdata_r    <= i_tap_wdata;
            tap_reserved_r <= weight_refused(i_tap_addr, i_tap_wdata);
            tap_state_r    <= T_READY;
          end
        end
        T_READY: begin
          if (tap_go) begin
            tap_err_r   <= tap_error;
            tap_rdata_r <= tap_write_r ? '0 : i_rd_data;
            if (!tap_write_r && (tap_decode_r.fail_window || tap_decode_r.snap_window)) begin
              tap_state_r <= T_WINDOW;
            end else begin
              tap_state_r <= T_ACK;
            end
          end
        end
        T_WINDOW: begin
          tap_rdata_r <= window_rdata;
          tap_state_r <= T_ACK;
        end
        T_ACK: begin
          tap_state_r <= T_DROP;
        end
        default: begin
          // A request still high after the acknowledge is the same access
          if (!i_tap_req) begin
            tap_state_r <= T_IDLE;
          end
        end
      endcase
    end
  end

  assign o_tap_ack   = (tap_state_r == T_ACK);
  assign o_tap_rdata = tap_rdata_r;
  assign o_tap_err   = tap_err_r;

  // ==========================================================================
  // Storage ports
  // ==========================================================================
  logic read_fail_window;
  logic read_snap_window;

  assign o_wr_fire        = apb_write_fire | (tap_go & tap_write_r & ~tap_error);
  assign o_wr_addr        = tap_go ? tap_addr_r : addr_r;
  assign o_wr_data        = tap_go ? tap_wdata_r : i_apb_pwdata;
  assign o_wr_mask        = tap_go ? '1 : setup_strobe;
  assign o_locked_write   = (access_done & locked_write) | (tap_go & tap_locked);

  // The shared read mux and the windows follow the TAP only in its cycle
  assign o_rd_addr        = tap_go ? tap_addr_r : i_apb_paddr;
  assign read_fail_window = tap_go ? tap_decode_r.fail_window : setup_decode.fail_window;
  assign read_snap_window = tap_go ? tap_decode_r.snap_window : setup_decode.snap_window;
  assign o_fail_rd_en     = (tap_go | i_apb_psel) & read_fail_window;
  assign o_snap_rd_en     = (tap_go | i_apb_psel) & read_snap_window;

  // Window data belongs to the read issued in the cycle before
  logic window_snap_r;
  logic window_high_r;
  logic window_stored_r;

  always_ff @(posedge i_clk) begin
    window_snap_r   <= read_snap_window;
    window_high_r   <= o_rd_addr[2];
    window_stored_r <= i_fail_stored;
  end

  always_comb begin
    window_rdata = '0;
    if (window_snap_r) begin
      window_rdata = i_snap_rd_data;
    end else if (window_stored_r) begin
      window_rdata = window_high_r ? i_fail_rd_data[63:32] : i_fail_rd_data[31:0];
    end
  end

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

  // No transfer completes while in reset
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready);

  // Error only on a completing transfer
  a_slverr_with_ready :
  assert property (@(posedge i_clk) o_apb_pslverr |-> access && o_apb_pready);

  // A window read or a used setup phase costs at most two wait cycles
  a_apb_waits :
  assert property (@(posedge i_clk) disable iff (check_off)
    access && !o_apb_pready ##1 access && !o_apb_pready |=> o_apb_pready || !i_rst_n);

  // The two masters never write in the same cycle
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (check_off) !(apb_write_fire && tap_go));

  // The TAP acknowledge is a single pulse
  a_tap_ack_pulse :
  assert property (@(posedge i_clk) disable iff (check_off) o_tap_ack |=> !o_tap_ack);

  // TAP request held until acknowledged
  a_tap_req_held :
  assert property (@(posedge i_clk) disable iff (check_off)
    (tap_state_r == T_READY) || (tap_state_r == T_WINDOW) |-> i_tap_req);

  // Master side: the access phase follows a setup phase with a stable address
  a_apb_setup_first :
  assert property (@(posedge i_clk) disable iff (check_off) i_apb_psel && i_apb_penable |-> $past(
      i_apb_psel
  ) && $stable(
      i_apb_paddr
  ));

  // Master side: write data and strobes held from the setup phase, which the
  // WEIGHT check was made on
  a_apb_write_stable :
  assert property (@(posedge i_clk) disable iff (check_off)
    i_apb_psel && i_apb_penable && i_apb_pwrite |-> $stable(
      {i_apb_pwdata, i_apb_pstrb}
  ));
`endif

endmodule
