// ============================================================================
// wjr_cov_compare.sv : Compare-session covergroups at the ports
// ============================================================================

module wjr_cov_compare
  import wjr_cov_pkg::*;
#(
  parameter int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS
) (
  input logic                      i_core_clk,
  input logic                      i_core_rst_n,
  input logic [NUM_PARTITIONS-1:0] i_test_mode,
  input logic                      i_s_tvalid,
  input logic                      i_s_tready,
  input logic [              63:0] i_s_tdata,
  input logic                      i_s_tlast,
  input logic                      i_apb_psel,
  input logic                      i_apb_penable,
  input logic                      i_apb_pwrite,
  input logic                      i_apb_pready,
  input logic                      i_apb_pslverr,
  input logic [              11:0] i_apb_paddr,
  input logic [              31:0] i_apb_pwdata,
  input logic [              31:0] i_apb_prdata
);

  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_CMD = 12'h00C;
  localparam logic [11:0] ADDR_STATUS = 12'h010;
  localparam logic [11:0] ADDR_SHIFT_CFG = 12'h024;
  localparam logic [11:0] ADDR_PROTO_INFO = 12'h04C;
  localparam logic [11:0] ADDR_FAIL_COUNT = 12'h058;
  localparam logic [11:0] ADDR_FAIL_LOST = 12'h05C;
  localparam logic [11:0] ADDR_CHAIN_LEN = 12'h080;
  localparam logic [11:0] ADDR_CMP_STATUS = 12'h680;
  localparam logic [11:0] ADDR_CMP_STATUS_END = 12'h700;
  localparam int unsigned MAP_PARTITIONS = 8;
  localparam int unsigned LOG_RECORDS = 64;
  localparam logic [1:0] MODE_STREAM_CODE = 2'd2;
  localparam logic [2:0] RESULT_PASS_CODE = 3'd1;
  localparam logic [2:0] RESULT_FAIL_CODE = 3'd2;
  localparam logic [2:0] RESULT_INCOMPL_CODE = 3'd3;
  localparam logic [3:0] CAUSE_PROTOCOL_CODE = 4'd3;
  localparam logic [3:0] TYPE_PATTERN = 4'd1;
  localparam logic [3:0] PROTO_BEATS = 4'd4;
  localparam logic [3:0] PROTO_UNLOAD_MODE = 4'd8;
  localparam logic [3:0] PROTO_UNLOAD_ORDER = 4'd9;
  localparam logic [3:0] PROTO_STRICT_ORDER = 4'd10;

  typedef enum int {
    STAGE_HANDOVER,
    STAGE_SHIFT,
    STAGE_CAPTURE,
    STAGE_END
  } stage_e;

  typedef enum int {
    ERROR_BEATS_COMPARE,
    ERROR_UNLOAD_MODE,
    ERROR_UNLOAD_ORDER,
    ERROR_STRICT_ORDER
  } error_e;

  // ==========================================================================
  // Covergroups
  // ==========================================================================
  covergroup cg_compare_mode with function sample (logic [1:0] chan_mode, bit compare);
    cp_chan: coverpoint chan_mode {bins two = {0}; bins four = {1}; bins eight = {2};}
    cp_compare: coverpoint compare {bins off = {0}; bins on = {1};}
    x_chan_compare: cross cp_chan, cp_compare;
  endgroup

  // First mismatch of a partition in the first or last observation step of
  // an unload, in a load or in the final pass
  covergroup cg_compare_first with function sample (bit last_step, bit final_pass);
    cp_step: coverpoint last_step {bins first = {0}; bins last = {1};}
    cp_unload: coverpoint final_pass {bins load = {0}; bins final_pass = {1};}
    x_step_unload: cross cp_step, cp_unload;
  endgroup

  // Records lost in a compare session, with the log full or not
  covergroup cg_compare_overflow with function sample (bit log_full);
    cp_cause: coverpoint log_full {bins collector = {0}; bins log_full = {1};}
  endgroup

  // Protocol errors of the feature by the phase in which the faulty header
  // was first offered
  covergroup cg_compare_proto with function sample (error_e error, stage_e stage);
    cp_error: coverpoint error {
      bins beats_compare = {ERROR_BEATS_COMPARE};
      bins unload_mode = {ERROR_UNLOAD_MODE};
      bins unload_order = {ERROR_UNLOAD_ORDER};
      bins strict_order = {ERROR_STRICT_ORDER};
    }
    cp_stage: coverpoint stage {
      bins handover = {STAGE_HANDOVER};
      bins shift = {STAGE_SHIFT};
      bins capture = {STAGE_CAPTURE};
    }
    x_error_stage: cross cp_error, cp_stage;
  endgroup

  cg_compare_mode     mode_cov = new();
  cg_compare_first    first_cov = new();
  cg_compare_overflow overflow_cov = new();
  cg_compare_proto    proto_cov = new();

  // ==========================================================================
  // Configuration and session
  // ==========================================================================
  logic        [31:0] ctrl = '0;
  logic        [ 1:0] chan_mode = '0;
  int unsigned        chain_len             [MAP_PARTITIONS];
  bit                 start_pending = 1'b0;
  bit                 session_compare = 1'b0;
  bit                 session_stream = 1'b0;
  logic        [31:0] last_status = '0;
  logic        [31:0] fail_count = '0;
  bit                 last_pattern_known = 1'b0;
  logic        [31:0] last_pattern = '0;
  logic        [31:0] first_pattern         [MAP_PARTITIONS];
  bit                 first_pattern_read    [MAP_PARTITIONS];
  bit                 first_sampled         [MAP_PARTITIONS];
  bit                 proto_sampled = 1'b0;
  bit                 overflow_sampled = 1'b0;
  stage_e             header_stage          [$];
  int unsigned        beat = 0;
  bit                 offered = 1'b0;
  logic               test_mode_any_r = 1'b0;

  initial begin
    for (int p = 0; p < MAP_PARTITIONS; p++) begin
      chain_len[p]          = 0;
      first_pattern[p]      = '0;
      first_pattern_read[p] = 1'b0;
      first_sampled[p]      = 1'b0;
    end
  end

  function automatic stage_e stage_now();
    case (session_phase)
      PHASE_HANDOVER: return STAGE_HANDOVER;
      PHASE_SHIFT:    return STAGE_SHIFT;
      PHASE_CLEAR:    return STAGE_END;
      default:        return STAGE_CAPTURE;
    endcase
  endfunction

  // A session has ended and its status has been read since
  function automatic bit ended();
    return !last_status[0] && last_status[2];
  endfunction

  function automatic void note_start();
    start_pending      = 1'b1;
    session_stream     = ctrl[1:0] == MODE_STREAM_CODE;
    session_compare    = session_stream && ctrl[2];
    last_status        = '0;
    fail_count         = '0;
    last_pattern_known = 1'b0;
    proto_sampled      = 1'b0;
    overflow_sampled   = 1'b0;
    header_stage.delete();
    for (int p = 0; p < MAP_PARTITIONS; p++) begin
      first_pattern_read[p] = 1'b0;
      first_sampled[p]      = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Register accesses
  // ==========================================================================
  always @(posedge i_core_clk) begin
    if (i_apb_psel && i_apb_penable && i_apb_pready && !i_apb_pslverr) begin
      if (i_apb_pwrite) begin
        if (i_apb_paddr == ADDR_CTRL) ctrl = i_apb_pwdata;
        if (i_apb_paddr == ADDR_SHIFT_CFG) chan_mode = i_apb_pwdata[5:4];
        if (i_apb_paddr >= ADDR_CHAIN_LEN && i_apb_paddr < ADDR_CHAIN_LEN + 12'(4 * MAP_PARTITIONS))
          chain_len[3'((i_apb_paddr-ADDR_CHAIN_LEN)>>2)] = 32'(i_apb_pwdata[8:0]);
        if (i_apb_paddr == ADDR_CMD && i_apb_pwdata[0] && i_apb_pwdata[2:1] == 2'b00) note_start();
      end else begin
        read_done(i_apb_paddr, i_apb_prdata);
      end
    end
  end

  function automatic void read_done(logic [11:0] address, logic [31:0] data);
    if (address == ADDR_STATUS) last_status = data;
    if (!ended()) return;

    // Protocol error of the session
    if (address == ADDR_PROTO_INFO && !proto_sampled && last_status[6:4] == RESULT_INCOMPL_CODE
        && last_status[11:8] == CAUSE_PROTOCOL_CODE && session_stream) begin
      int unsigned headers = 32'(data[31:16]);
      proto_sampled = 1'b1;
      if (headers < header_stage.size()) begin
        case (data[3:0])
          PROTO_BEATS: if (session_compare) proto_cov.sample(ERROR_BEATS_COMPARE, header_stage[headers]);
          PROTO_UNLOAD_MODE: proto_cov.sample(ERROR_UNLOAD_MODE, header_stage[headers]);
          PROTO_UNLOAD_ORDER: proto_cov.sample(ERROR_UNLOAD_ORDER, header_stage[headers]);
          PROTO_STRICT_ORDER: proto_cov.sample(ERROR_STRICT_ORDER, header_stage[headers]);
          default: ;
        endcase
      end
    end

    // Results of a compare session that ended normally
    if (!session_compare || !(last_status[6:4] inside {RESULT_PASS_CODE, RESULT_FAIL_CODE})) return;
    if (address == ADDR_FAIL_COUNT) fail_count = data;
    if (address == ADDR_FAIL_LOST && data != 0 && !overflow_sampled) begin
      overflow_cov.sample(fail_count == LOG_RECORDS);
      overflow_sampled = 1'b1;
    end
    if (address >= ADDR_CMP_STATUS && address < ADDR_CMP_STATUS_END) begin
      int unsigned p = 32'(address[6:4]);
      int unsigned word = 32'(address[3:2]);
      if (word == 0) begin
        first_pattern[p]      = data;
        first_pattern_read[p] = 1'b1;
      end
      if (word == 1 && data[31] && first_pattern_read[p] && !first_sampled[p] && last_pattern_known
          && chain_len[p] > 1) begin
        if (data[7:0] == 0 || data[7:0] == 8'(chain_len[p] - 1)) begin
          first_cov.sample(data[7:0] != 0, first_pattern[p] == last_pattern);
        end
        first_sampled[p] = 1'b1;
      end
    end
  endfunction

  // ==========================================================================
  // Clock hand-over and ingress headers
  // ==========================================================================
  always @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      beat    = 0;
      offered = 1'b0;
    end else if (i_s_tvalid) begin
      if (beat == 0 && !offered) begin
        header_stage.push_back(stage_now());
        offered = 1'b1;
      end
      if (i_s_tready) begin
        if (beat == 0 && i_s_tdata[3:0] == TYPE_PATTERN && i_s_tdata[28]) begin
          last_pattern       = i_s_tdata[63:32];
          last_pattern_known = 1'b1;
        end
        offered = 1'b0;
        beat    = i_s_tlast ? 0 : beat + 1;
      end
    end

    if ((|i_test_mode) && !test_mode_any_r && start_pending) begin
      start_pending = 1'b0;
      if (session_stream) mode_cov.sample(chan_mode, session_compare);
    end
    test_mode_any_r = |i_test_mode;
  end

endmodule
