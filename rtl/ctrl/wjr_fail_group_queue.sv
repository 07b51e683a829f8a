// ============================================================================
// wjr_fail_group_queue.sv : Fail record slot groups in arrival order
// ============================================================================

module wjr_fail_group_queue #(
  parameter int unsigned NUM_SLOTS = 16,
  parameter int unsigned DEPTH     = 16
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic [        NUM_SLOTS-1:0] i_arrive,
  input  logic                         i_taken,
  output logic                         o_valid,
  output logic [$clog2(NUM_SLOTS)-1:0] o_select,
  output logic                         o_empty
);

  localparam int unsigned SLOT_WIDTH = $clog2(NUM_SLOTS);
  localparam int unsigned PTR_WIDTH = $clog2(DEPTH);

  // ==========================================================================
  // Group queue
  // ==========================================================================
  // The slots filled in one cycle form a group. Groups leave in the order
  // they arrived, and the slots of a group lowest first. Every group holds
  // at least one pending slot, so the owner sizes DEPTH to the number of
  // groups that can be pending at once.
  logic [ NUM_SLOTS-1:0] group_r      [DEPTH];
  logic [   PTR_WIDTH:0] group_wr_r;
  logic [   PTR_WIDTH:0] group_rd_r;
  logic [ NUM_SLOTS-1:0] current_r;
  logic [ NUM_SLOTS-1:0] current_left;
  logic [ NUM_SLOTS-1:0] freed;
  logic                  group_empty;
  logic                  group_push;
  logic                  group_pop;
  logic                  group_bypass;
  logic [SLOT_WIDTH-1:0] select;

  assign group_empty = (group_wr_r == group_rd_r);

  // Lowest slot of the current group first
  always_comb begin
    select = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (current_r[s]) begin
        select = SLOT_WIDTH'(s);
      end
    end
  end

  assign freed        = NUM_SLOTS'(i_taken) << select;

  // The current group refills in the cycle its last slot is taken
  assign current_left = current_r & ~freed;
  assign group_pop    = (current_left == '0) && !group_empty;
  assign group_bypass = (current_left == '0) && group_empty && (i_arrive != '0);
  assign group_push   = (i_arrive != '0) && !group_bypass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r  <= '0;
      group_wr_r <= '0;
      group_rd_r <= '0;
    end else begin
      if (group_pop) begin
        current_r  <= group_r[group_rd_r[PTR_WIDTH-1:0]];
        group_rd_r <= group_rd_r + 1'b1;
      end else if (group_bypass) begin
        current_r <= i_arrive;
      end else begin
        current_r <= current_left;
      end
      if (group_push) begin
        group_wr_r <= group_wr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_push) begin
      group_r[group_wr_r[PTR_WIDTH-1:0]] <= i_arrive;
    end
  end

  assign o_valid  = |current_r;
  assign o_select = select;
  assign o_empty  = ~|current_r & group_empty;

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if ((NUM_SLOTS < 2) || (DEPTH < 2) || (DEPTH != (1 << PTR_WIDTH))) begin : g_size_check
    $error("wjr_fail_group_queue: NUM_SLOTS must be at least 2, DEPTH a power of two");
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

  // Slots held by the current group or waiting in the queue
  logic [NUM_SLOTS-1:0] sva_held;
  logic [  PTR_WIDTH:0] sva_level;

  assign sva_level = group_wr_r - group_rd_r;

  always_comb begin
    sva_held = current_r;
    for (int unsigned d = 0; d < DEPTH; d++) begin
      if ((PTR_WIDTH + 1)'(d) < sva_level) begin
        sva_held = sva_held | group_r[PTR_WIDTH'(group_rd_r[PTR_WIDTH-1:0]+PTR_WIDTH'(d))];
      end
    end
  end

  // No push when full
  a_room :
  assert property (@(posedge i_clk) disable iff (check_off)
    group_push |-> sva_level < (PTR_WIDTH + 1)'(DEPTH));

  // A slot is taken only while one is selected, and it is the lowest one
  a_taken_selected :
  assert property (@(posedge i_clk) disable iff (check_off) i_taken |-> o_valid);

  a_select_lowest :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_valid |-> current_r[select] && ((current_r & ((NUM_SLOTS'(1) << select) - 1'b1)) == '0));

  // A slot arrives again only once it has been taken
  a_arrive_free :
  assert property (@(posedge i_clk) disable iff (check_off) (i_arrive & sva_held & ~freed) == '0);

  // An empty current group has no group waiting behind it
  a_current_first :
  assert property (@(posedge i_clk) disable iff (check_off) !o_valid |-> group_empty);
`endif

endmodule
