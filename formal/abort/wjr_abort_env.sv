// ============================================================================
// wjr_abort_env.sv : Reset and configuration assumptions of the proof
// ============================================================================

`ifndef WJR_RESET_CYCLES
`define WJR_RESET_CYCLES 12
`endif

// Read by the Yosys Verilog frontend for its global clock
module wjr_abort_env #(
  parameter int unsigned NUM_DOMAINS       = 4,
  parameter int unsigned NUM_PARTITIONS    = 2,
  parameter int unsigned NUM_CAPTURE_SLOTS = 4,
  parameter int unsigned SLOT_WIDTH        = 5,
  parameter int unsigned RESET_CYCLES      = `WJR_RESET_CYCLES,
  parameter int unsigned PROG_WIDTH        = NUM_CAPTURE_SLOTS * SLOT_WIDTH
) (
  input logic                      i_core_clk,
  input logic [   NUM_DOMAINS-1:0] i_func_clk,
  input logic                      i_core_rst_n,
  input logic [               1:0] i_shift_div,
  input logic [NUM_PARTITIONS-1:0] i_part_en,
  input logic [    PROG_WIDTH-1:0] i_capture_prog,
  input logic                      i_config_open
);

  localparam int unsigned RESET_WIDTH = $clog2(RESET_CYCLES + 1);

  // Capture slot fields, from the most significant bit
  localparam int unsigned SLOT_ENABLE = SLOT_WIDTH - 1;
  localparam int unsigned SLOT_DOMAIN = SLOT_WIDTH - 3;

  (* gclk *)wire                    step_clk;

  logic                   core_prev_r = 1'b0;
  logic [NUM_DOMAINS-1:0] func_prev_r = '0;

  always_ff @(posedge step_clk) begin
    core_prev_r <= i_core_clk;
    func_prev_r <= i_func_clk;
  end

  // ==========================================================================
  // Power-up reset
  // ==========================================================================
  // The pin reset lasts RESET_CYCLES edges of every clock, so that the
  // unreset interlock flops have settled when it ends
  logic [            RESET_WIDTH-1:0] core_edges_r = '0;
  logic [NUM_DOMAINS*RESET_WIDTH-1:0] func_edges_r = '0;
  logic                               reset_done;

  always_ff @(posedge step_clk) begin
    if (i_core_clk && !core_prev_r && core_edges_r != RESET_WIDTH'(RESET_CYCLES)) begin
      core_edges_r <= core_edges_r + 1'b1;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (i_func_clk[d] && !func_prev_r[d]
          && func_edges_r[d*RESET_WIDTH+:RESET_WIDTH] != RESET_WIDTH'(RESET_CYCLES)) begin
        func_edges_r[d*RESET_WIDTH+:RESET_WIDTH] <= func_edges_r[d*RESET_WIDTH+:RESET_WIDTH] + 1'b1;
      end
    end
  end

  always_comb begin
    reset_done = (core_edges_r == RESET_WIDTH'(RESET_CYCLES));
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      reset_done &= (func_edges_r[d*RESET_WIDTH+:RESET_WIDTH] == RESET_WIDTH'(RESET_CYCLES));
    end
    assume (i_core_rst_n == reset_done);
  end

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // Free at the start, then changed only while the clocks are released
  logic [               1:0] shift_div_prev_r;
  logic [NUM_PARTITIONS-1:0] part_en_prev_r;
  logic [    PROG_WIDTH-1:0] prog_prev_r;
  logic                      prog_ok;

  always_ff @(posedge step_clk) begin
    shift_div_prev_r <= i_shift_div;
    part_en_prev_r   <= i_part_en;
    prog_prev_r      <= i_capture_prog;
  end

  // Slots 0 to n-1 enabled, each domain at most once
  always_comb begin
    prog_ok = i_capture_prog[SLOT_ENABLE];
    for (int s = 1; s < NUM_CAPTURE_SLOTS; s++) begin
      if (i_capture_prog[s*SLOT_WIDTH+SLOT_ENABLE]
          && !i_capture_prog[(s-1)*SLOT_WIDTH+SLOT_ENABLE]) begin
        prog_ok = 1'b0;
      end
      for (int t = 0; t < s; t++) begin
        if (i_capture_prog[s*SLOT_WIDTH+SLOT_ENABLE]
            && i_capture_prog[s*SLOT_WIDTH+SLOT_DOMAIN+:2]
               == i_capture_prog[t*SLOT_WIDTH+SLOT_DOMAIN+:2]) begin
          prog_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    assume (i_shift_div != 2'd3);
    assume (prog_ok);
    if (!i_config_open) begin
      assume (i_shift_div == shift_div_prev_r);
      assume (i_part_en == part_en_prev_r);
      assume (i_capture_prog == prog_prev_r);
    end
  end

endmodule
