// ============================================================================
// wjr_weight_fill.sv : Weight networks and per-group scan-in selection
// ============================================================================

module wjr_weight_fill
  import wjr_lbist_pkg::RING_WIDTH, wjr_lbist_pkg::CHAINS_PER_GROUP;
  import wjr_lbist_pkg::weight_code_e;
  import wjr_lbist_tables_pkg::*;
#(
  parameter  int unsigned NUM_CHAINS = 512,
  localparam int unsigned NUM_GROUPS = NUM_CHAINS / CHAINS_PER_GROUP
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic         [RING_WIDTH-1:0] i_ring_state,
  input  logic         [NUM_CHAINS-1:0] i_plain_scan_in,
  input  logic                          i_weight_on,
  input  weight_code_e [NUM_GROUPS-1:0] i_weight_code,
  output logic         [NUM_CHAINS-1:0] o_scan_in
);

  if (NUM_CHAINS > PS_ROWS) begin : g_size_check
    $error("wjr_weight_fill: NUM_CHAINS exceeds the weight-network tables");
  end

  localparam int unsigned SELECT_WIDTH = 4;
  localparam int unsigned SEL_AND_B = 0;
  localparam int unsigned SEL_OR_B = 1;
  localparam int unsigned SEL_AND_BC = 2;
  localparam int unsigned SEL_OR_BC = 3;

  logic [NUM_GROUPS-1:0][SELECT_WIDTH-1:0] select_r;
  logic [NUM_GROUPS-1:0][SELECT_WIDTH-1:0] select_nxt;
  logic [NUM_CHAINS-1:0]                   weight_b;
  logic [NUM_CHAINS-1:0]                   weight_c;

  // ==========================================================================
  // Weight networks
  // ==========================================================================
  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_network
    assign weight_b[chain] = i_ring_state[WEIGHT_B_TAPS[chain][0]]
        ^ i_ring_state[WEIGHT_B_TAPS[chain][1]]
        ^ i_ring_state[WEIGHT_B_TAPS[chain][2]];
    assign weight_c[chain] = i_ring_state[WEIGHT_C_TAPS[chain][0]]
        ^ i_ring_state[WEIGHT_C_TAPS[chain][1]]
        ^ i_ring_state[WEIGHT_C_TAPS[chain][2]];
  end

  // ==========================================================================
  // Group select
  // ==========================================================================
  // Codes 5 to 7 are never stored by the register file and select plain fill.
  always_comb begin
    select_nxt = '0;
    if (i_weight_on) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        case (i_weight_code[group])
          wjr_lbist_pkg::WEIGHT_QUARTER:       select_nxt[group][SEL_AND_B] = 1'b1;
          wjr_lbist_pkg::WEIGHT_THREE_QUARTER: select_nxt[group][SEL_OR_B] = 1'b1;
          wjr_lbist_pkg::WEIGHT_EIGHTH:        select_nxt[group][SEL_AND_BC] = 1'b1;
          wjr_lbist_pkg::WEIGHT_SEVEN_EIGHTH:  select_nxt[group][SEL_OR_BC] = 1'b1;
          default:                             select_nxt[group] = '0;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r <= '0;
    end else begin
      select_r <= select_nxt;
    end
  end

  // ==========================================================================
  // Chain selection
  // ==========================================================================
  // The group terms come from flops and settle long before the ring bits, so
  // each chain adds one AND-OR level after its XORs.
  logic [NUM_GROUPS-1:0] keep_a;
  logic [NUM_GROUPS-1:0] keep_ab;
  logic [NUM_GROUPS-1:0] pass_b;
  logic [NUM_GROUPS-1:0] pass_c;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_terms
    assign keep_a[group]  = !(select_r[group][SEL_AND_B] || select_r[group][SEL_AND_BC]);
    assign keep_ab[group] = !select_r[group][SEL_AND_BC];
    assign pass_b[group]  = select_r[group][SEL_OR_B] || select_r[group][SEL_OR_BC];
    assign pass_c[group]  = select_r[group][SEL_OR_BC];
  end

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_select
    localparam int unsigned GROUP = chain / CHAINS_PER_GROUP;

    logic a;
    logic b;
    logic c;

    assign a = i_plain_scan_in[chain];
    assign b = weight_b[chain];
    assign c = weight_c[chain];
    assign o_scan_in[chain] = (a & b & c) | (a & b & keep_ab[GROUP]) | (a & keep_a[GROUP])
        | (b & pass_b[GROUP]) | (c & pass_c[GROUP]);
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

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group_check
    a_select_onehot0 :
    assert property (@(posedge i_clk) disable iff (check_off) $onehot0(select_r[group]));
  end

  // i_weight_on comes from core registers, and a core edge that raises i_clk
  // can update it before or after the select flops take it. The copy below is
  // taken by this clock as the select flops are, so it holds either order.
  logic sva_weight_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_weight_on_r <= 1'b0;
    end else begin
      sva_weight_on_r <= i_weight_on;
    end
  end

  a_plain_when_off :
  assert property (@(posedge i_clk) disable iff (check_off)
    !sva_weight_on_r |-> (o_scan_in == i_plain_scan_in));
`endif

endmodule
