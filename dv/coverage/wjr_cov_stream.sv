// ============================================================================
// wjr_cov_stream.sv : Stream-port covergroups of the central-compute build
// ============================================================================

module wjr_cov_stream
  import wjr_lbist_regs_pkg::*;
  import wjr_cov_pkg::*;
(
  input logic        i_core_clk,
  input logic        i_core_rst_n,
  input logic        i_s_tvalid,
  input logic        i_s_tready,
  input logic [63:0] i_s_tdata,
  input logic        i_s_tlast,
  input logic        i_m_tvalid,
  input logic        i_m_tready,
  input logic        i_apb_psel,
  input logic        i_apb_penable,
  input logic        i_apb_pwrite,
  input logic        i_apb_pready,
  input logic [11:0] i_apb_paddr,
  input logic [31:0] i_apb_prdata
);

  // A stall this long at the final advance of a load is longer than any
  // shift period
  localparam int unsigned STALL_CYCLES = 16;

  // ==========================================================================
  // Protocol error codes
  // ==========================================================================
  // The code is read from PROTO_INFO after STATUS has shown a session that
  // ended with cause PROTOCOL, once per session. This module is bound into
  // the central-compute testbench only, because the camera build has no
  // stream port and its PROTO_INFO never holds a code.
  covergroup cg_proto with function sample (logic [PROTO_CODE_WIDTH-1:0] code);
    cp_code: coverpoint code {
      bins unknown_type = {1};
      bins inactive_partition = {2};
      bins pattern_index = {3};
      bins beat_count = {4};
      bins tlast_place = {5};
      bins after_last = {6};
      bins end_count = {7};
    }
  endgroup

  cg_proto            proto_cov = new();

  logic        [31:0] last_status = '0;
  int unsigned        proto_session = 0;

  always @(posedge i_core_clk) begin
    if (i_apb_psel && i_apb_penable && i_apb_pready && !i_apb_pwrite) begin
      if (i_apb_paddr == ADDR_PROTO_INFO && last_status[2] && last_status[6:4] == 3'd3
          && last_status[11:8] == 4'(CAUSE_PROTOCOL) && proto_session != session_starts) begin
        proto_cov.sample(i_apb_prdata[PROTO_CODE_LSB+:PROTO_CODE_WIDTH]);
        proto_session = session_starts;
      end
      if (i_apb_paddr == 12'h010) last_status = i_apb_prdata;
    end
  end

  // ==========================================================================
  // Pattern count of the session
  // ==========================================================================
  int unsigned beat = 0;

  always @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      beat = 0;
    end else if (i_s_tvalid && i_s_tready) begin
      if (beat == 0 && i_s_tdata[3:0] == 4'd1 && i_s_tdata[28])
        session_patterns = i_s_tdata[63:32] + 1;
      beat = i_s_tlast ? 0 : beat + 1;
    end
  end

  // ==========================================================================
  // Stall at the final advance before a capture
  // ==========================================================================
  // Egress full: the sink held a response beat back in every cycle of the
  // stall. Ingress empty: the sink took a beat or had none offered in some
  // cycle of it, so the response side was moving and stimulus is missing.
  covergroup cg_last_stall with function sample (bit egress_full);
    cp_cause: coverpoint egress_full {bins ingress_empty = {0}; bins egress_full = {1};}
  endgroup

  cg_last_stall stall_cov = new();

  int unsigned  stall_length = 0;
  bit           egress_held_all;

  always @(posedge i_core_clk) begin
    bit egress_held;
    egress_held = i_m_tvalid && !i_m_tready;
    if (session_phase == PHASE_SHIFT && !session_frozen && session_len != 0
        && load_advances == session_len - 1
        && (session_patterns == 0 || loads_done < session_patterns)) begin
      if (stall_length == 0) begin
        egress_held_all = 1'b1;
      end
      stall_length++;
      egress_held_all &= egress_held;
      if (stall_length == STALL_CYCLES) stall_cov.sample(egress_held_all);
    end else begin
      stall_length = 0;
    end
  end

endmodule
