// ============================================================================
// wjr_tb_x_mon.sv : Unknown-bit monitor of compactor and MISR inputs
// ============================================================================

`timescale 1ps / 1ps

module wjr_tb_x_mon
  import wjr_lbist_pkg::NUM_DOMAINS;
  import wjr_tb_pkg::*;
#(
  parameter int unsigned NUM_PARTITIONS = wjr_lbist_pkg::NUM_PARTITIONS,
  parameter int unsigned NUM_CHAINS     = wjr_lbist_pkg::NUM_CHAINS
) (
  input logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] i_part_clk,
  input logic [NUM_PARTITIONS-1:0]                  i_scan_en,
  input logic [NUM_PARTITIONS-1:0]                  i_test_mode,
  input logic [NUM_PARTITIONS-1:0][ NUM_CHAINS-1:0] i_scan_out_unknown
);

  localparam int unsigned NUM_GROUPS = NUM_CHAINS / 16;
  localparam int unsigned MODE_STREAM = 2;

  // ==========================================================================
  // Configuration seen on the register and stream ports
  // ==========================================================================
  int unsigned                  mode = 0;
  int unsigned                  chain_len          [NUM_PARTITIONS];
  logic        [NUM_GROUPS-1:0] static_mask        [NUM_PARTITIONS];
  int unsigned                  channels = 8;
  int unsigned                  start_pattern = 0;

  // Mask table entries, four words each
  logic        [          31:0] table_pattern      [            16];
  logic        [          31:0] table_control      [            16];
  logic        [NUM_GROUPS-1:0] table_mask         [            16];

  // Pattern masks of the stream session, by partition and pattern
  logic        [NUM_GROUPS-1:0] packet_mask        [NUM_PARTITIONS] [int unsigned];

  // ==========================================================================
  // Results
  // ==========================================================================
  int unsigned                  errors = 0;
  int unsigned                  input_hits = 0;
  int unsigned                  output_hits = 0;
  int unsigned                  misr_hits = 0;
  int unsigned                  observed_steps = 0;
  int unsigned                  unknown_masked = 0;

  // Progress of each partition in its session
  int unsigned                  load_index         [NUM_PARTITIONS];
  int unsigned                  advance            [NUM_PARTITIONS];

  // Masks and unknown flags of the latest observation step of each
  // partition, for the coverage model
  logic        [NUM_GROUPS-1:0] step_static        [NUM_PARTITIONS];
  logic        [NUM_GROUPS-1:0] step_pattern       [NUM_PARTITIONS];
  logic        [NUM_CHAINS-1:0] step_unknown       [NUM_PARTITIONS];
  int unsigned                  step_count         [NUM_PARTITIONS];

  initial begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      chain_len[p]   = 0;
      static_mask[p] = '0;
      load_index[p]  = 0;
      advance[p]     = 0;
      step_count[p]  = 0;
    end
    for (int e = 0; e < 16; e++) begin
      table_pattern[e] = '0;
      table_control[e] = '0;
      table_mask[e]    = '0;
    end
  end

  // ==========================================================================
  // Snooped accesses
  // ==========================================================================
  // Register writes that completed without PSLVERR, in either build
  function automatic void register_write(logic [11:0] address, logic [31:0] data);
    if (address == 12'h008) mode = 32'(data[1:0]);
    if (address == 12'h00C && (data[0] || data[2])) session_start(data[2]);
    if (address == 12'h024) begin
      case (data[5:4])
        2'd0:    channels = 2;
        2'd1:    channels = 4;
        default: channels = 8;
      endcase
    end
    if (address >= 12'h080 && 32'(address) < 32'h080 + 4 * NUM_PARTITIONS && address[1:0] == 0)
      chain_len[(address-12'h080)/4] = 32'(data[8:0]);
    if (address >= 12'h0A0 && 32'(address) < 32'h0A0 + 4 * NUM_PARTITIONS && address[1:0] == 0)
      static_mask[(address-12'h0A0)/4] = NUM_GROUPS'(data);
    if (address >= 12'h200 && address < 12'h300) begin
      int unsigned entry = (32'(address) - 32'h200) / 16;
      case (address[3:0])
        4'h0:    table_pattern[entry] = data;
        4'h4:    table_control[entry] = data;
        4'h8:    table_mask[entry] = NUM_GROUPS'(data);
        default: ;
      endcase
    end
  endfunction

  // A restart begins at the pattern of its snapshot, which only the test
  // knows, so the test states it after writing the restart.
  function automatic void restart_at(int unsigned pattern);
    start_pattern = pattern;
  endfunction

  function automatic void session_start(bit restart);
    if (!restart) start_pattern = 0;
    for (int p = 0; p < NUM_PARTITIONS; p++) packet_mask[p].delete();
  endfunction

  // Header of a pattern packet accepted on the ingress
  function automatic void pattern_header(logic [63:0] beat0, logic [63:0] beat1);
    if (beat0[3:0] == 4'd1 && 32'(beat0[10:8]) < NUM_PARTITIONS) begin
      packet_mask[beat0[10:8]][beat0[63:32]] = NUM_GROUPS'(beat1[31:0]);
    end
  endfunction

  // ==========================================================================
  // Mask of one response
  // ==========================================================================
  function automatic logic [NUM_GROUPS-1:0] pattern_mask(int unsigned p, int unsigned k);
    if (mode == MODE_STREAM) begin
      if (packet_mask[p].exists(k)) return packet_mask[p][k];
      return '0;
    end
    for (int e = 0; e < 16; e++) begin
      if (!table_control[e][31]) break;
      if (table_pattern[e] == k && 32'(table_control[e][2:0]) == p) return table_mask[e];
    end
    return '0;
  endfunction

  // ==========================================================================
  // Observation steps
  // ==========================================================================
  // The bit that leaves a chain on an advance is the registered scan-out
  // value before that edge, so its unknown flag is sampled on the same edge.
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    always @(posedge i_test_mode[p]) begin
      load_index[p] = 0;
      advance[p]    = 0;
    end

    always @(negedge i_scan_en[p]) begin
      if (i_test_mode[p]) begin
        load_index[p]++;
        advance[p] = 0;
      end
    end

    always @(posedge i_part_clk[p][0]) begin
      if (i_test_mode[p] && i_scan_en[p]) begin
        if (load_index[p] != 0 && advance[p] < chain_len[p]) begin
          observe(p, load_index[p], advance[p], i_scan_out_unknown[p]);
        end
        advance[p]++;
      end
    end
  end

  function automatic void observe(int unsigned p, int unsigned load, int unsigned step,
                                  logic [NUM_CHAINS-1:0] unknown);
    int unsigned                  pattern = start_pattern + load - 1;
    logic        [NUM_GROUPS-1:0] mask = static_mask[p] | pattern_mask(p, pattern);
    logic        [NUM_CHAINS-1:0] kept = '0;
    logic        [           7:0] o8_unknown = '0;
    logic        [           3:0] o4_unknown;
    logic        [           1:0] o2_unknown;
    bit                           folded_unknown;

    observed_steps++;
    step_static[p]  = static_mask[p];
    step_pattern[p] = pattern_mask(p, pattern);
    step_unknown[p] = unknown;
    step_count[p]++;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      kept[c] = unknown[c] && !mask[c/16];
      if (unknown[c] && mask[c/16]) unknown_masked++;
      if (kept[c]) o8_unknown[c%8] = 1'b1;
    end
    o4_unknown = o8_unknown[3:0] | o8_unknown[7:4];
    o2_unknown = o4_unknown[1:0] | o4_unknown[3:2];
    case (channels)
      2:       folded_unknown = |o2_unknown;
      4:       folded_unknown = |o4_unknown;
      default: folded_unknown = |o8_unknown;
    endcase

    if (kept != '0) begin
      input_hits++;
      if (errors < ERROR_PRINT_LIMIT) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (kept[c]) begin
            $display(
                "ERROR X monitor: unknown bit at compactor input, partition %0d pattern %0d step %0d chain %0d (group %0d, mask 0x%08h) at %0t",
                p, pattern, step, c, c / 16, mask, $time);
            break;
          end
        end
      end else if (errors == ERROR_PRINT_LIMIT) begin
        $display("ERROR X monitor: more than %0d errors, later ones are counted but not printed",
                 ERROR_PRINT_LIMIT);
      end
      errors++;
    end
    if (o8_unknown != '0 || folded_unknown) output_hits++;
    if (o8_unknown != '0) misr_hits++;
  endfunction

  function automatic string summary();
    return $sformatf(
        "%0d steps observed, %0d masked unknown bits, unknown at %0d compactor inputs, %0d outputs, %0d MISR inputs",
        observed_steps,
        unknown_masked,
        input_hits,
        output_hits,
        misr_hits
    );
  endfunction

endmodule
