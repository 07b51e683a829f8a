// ============================================================================
// wjr_tap_network.sv : SIB chain with status and register-access segments
// ============================================================================

module wjr_tap_network
  import wjr_tap_pkg::*;
(
  input  logic                                i_tck,
  input  logic                                i_rst_n,
  input  logic                                i_clear,
  // Controller
  input  logic                                i_select,
  input  logic                                i_capture,
  input  logic                                i_shift,
  input  logic                                i_update,
  input  logic                                i_tdi,
  output logic                                o_tdo,
  // Status segment source, already in the TCK domain
  input  status_seg_t                         i_status,
  // Access unit
  output logic                                o_request,
  output logic                                o_write,
  output logic        [ACCESS_ADDR_WIDTH-1:0] o_addr,
  output logic        [ACCESS_DATA_WIDTH-1:0] o_wdata,
  input  logic                                i_busy,
  input  logic                                i_guard,
  input  logic                                i_error,
  input  logic        [ACCESS_DATA_WIDTH-1:0] i_rdata
);

  logic capture;
  logic shift;
  logic update;

  assign capture = i_select & i_capture;
  assign shift   = i_select & i_shift;
  assign update  = i_select & i_update;

  // ==========================================================================
  // Chain, TDI to TDO: access segment, SIB 1, status segment, SIB 0
  // ==========================================================================
  logic [        NUM_SIBS-1:0] sib_shift_r;
  logic [        NUM_SIBS-1:0] sib_update_r;
  logic [STATUS_SEG_WIDTH-1:0] status_shift_r;
  logic [ACCESS_SEG_WIDTH-1:0] access_shift_r;
  logic                        status_open;
  logic                        access_open;
  logic                        sib_access_in;
  logic                        status_in;
  logic                        sib_status_in;

  assign status_open   = sib_update_r[SIB_STATUS];
  assign access_open   = sib_update_r[SIB_ACCESS];

  // Each SIB takes its segment's last bit when open, else the chain input
  assign sib_access_in = access_open ? access_shift_r[0] : i_tdi;
  assign status_in     = sib_shift_r[SIB_ACCESS];
  assign sib_status_in = status_open ? status_shift_r[0] : status_in;

  assign o_tdo         = sib_shift_r[SIB_STATUS];

  // ==========================================================================
  // Shift registers
  // ==========================================================================
  access_capture_t                         access_capture;
  logic                                    overrun_r;
  logic            [ACCESS_ADDR_WIDTH-1:0] addr_last_r;

  always_comb begin
    access_capture         = '0;
    access_capture.busy    = i_busy & ~i_guard;
    access_capture.error   = i_error;
    access_capture.overrun = overrun_r;
    access_capture.rdata   = i_rdata;
    access_capture.addr    = addr_last_r;
  end

  // Capture loads every cell of the chain. A segment left out of the chain
  // keeps its state.
  always_ff @(posedge i_tck) begin
    if (capture) begin
      sib_shift_r <= sib_update_r;
      if (status_open) begin
        status_shift_r <= i_status;
      end
      if (access_open) begin
        access_shift_r <= access_capture;
      end
    end else if (shift) begin
      sib_shift_r[SIB_ACCESS] <= sib_access_in;
      sib_shift_r[SIB_STATUS] <= sib_status_in;
      if (status_open) begin
        status_shift_r <= {status_in, status_shift_r[STATUS_SEG_WIDTH-1:1]};
      end
      if (access_open) begin
        access_shift_r <= {i_tdi, access_shift_r[ACCESS_SEG_WIDTH-1:1]};
      end
    end
  end

  // ==========================================================================
  // Update registers and access request
  // ==========================================================================
  // The reserved update bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  access_update_t access_update;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           access_start;

  assign access_update = access_update_t'(access_shift_r);
  assign access_start  = update & access_open & access_update.start;
  assign o_request     = access_start & ~i_busy;
  assign o_write       = access_update.write;
  assign o_addr        = access_update.addr;
  assign o_wdata       = access_update.wdata;

  // Update bits, last address and overrun are reset by TRST without TCK
  always_ff @(posedge i_tck or negedge i_rst_n) begin
    if (!i_rst_n) begin
      sib_update_r <= '0;
      overrun_r    <= 1'b0;
      addr_last_r  <= '0;
    end else if (i_clear) begin
      sib_update_r <= '0;
      overrun_r    <= 1'b0;
      addr_last_r  <= '0;
    end else begin
      if (update) begin
        sib_update_r <= sib_shift_r;
      end
      if (o_request) begin
        addr_last_r <= access_update.addr;
      end
      if (access_start && i_busy) begin
        overrun_r <= 1'b1;
      end else if (capture && access_open) begin
        overrun_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  logic check_off;

  wjr_assert_off u_assert_off (
    .i_clk  (i_tck),
    .i_rst_n(i_rst_n),
    .o_off  (check_off)
  );

  // Capture, shift and update are exclusive controller states
  a_one_phase :
  assert property (@(posedge i_tck) disable iff (check_off) $onehot0(
      {i_capture, i_shift, i_update}
  ));

  // The chain changes only on an update
  a_sibs_on_update :
  assert property (@(posedge i_tck) disable iff (check_off || i_clear) !update |=> $stable(
      sib_update_r
  ));
`endif
`endif

endmodule
