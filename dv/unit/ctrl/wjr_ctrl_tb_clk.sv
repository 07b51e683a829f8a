// ============================================================================
// wjr_ctrl_tb_clk.sv : Clock controller stand-in for the control testbench
// ============================================================================

`timescale 1ns / 1ps

module wjr_ctrl_tb_clk #(
  parameter int unsigned ERROR_PRINT_LIMIT = 100
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clk_take,
  input  logic i_abort,
  output logic o_clk_taken,
  output logic o_clk_released,
  output logic o_take_late,
  output logic o_return_late,
  output logic o_shift_stop
);

  // Knobs, in core cycles
  int unsigned take_delay = 6;
  int unsigned release_delay = 8;
  int unsigned abort_stop = 4;
  int unsigned abort_release = 24;

  // A hand-over or return longer than this is reported late, the return in
  // the cycle before the release
  int unsigned late_limit = 512;

  // Record
  int unsigned takes = 0;
  int unsigned aborts = 0;
  int unsigned errors = 0;

  typedef enum int {
    C_IDLE,
    C_TAKING,
    C_TAKEN,
    C_RELEASING,
    C_ABORTING
  } state_e;

  state_e      state = C_IDLE;
  int unsigned count = 0;

  // The released status falls in the cycle after a take or an abort is seen
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      state          <= C_IDLE;
      count          <= 0;
      o_clk_taken    <= 1'b0;
      o_clk_released <= 1'b1;
      o_take_late    <= 1'b0;
      o_return_late  <= 1'b0;
      o_shift_stop   <= 1'b0;
    end else if (i_abort) begin
      o_take_late   <= 1'b0;
      o_return_late <= 1'b0;
      aborts++;
      state          <= C_ABORTING;
      count          <= 0;
      o_clk_taken    <= 1'b0;
      o_clk_released <= 1'b0;
      o_shift_stop   <= 1'b1;
    end else begin
      o_take_late   <= 1'b0;
      o_return_late <= 1'b0;
      case (state)
        C_IDLE: begin
          if (i_clk_take) begin
            takes++;
            state          <= C_TAKING;
            count          <= 0;
            o_clk_released <= 1'b0;
          end
        end
        C_TAKING: begin
          if (!i_clk_take) begin
            state <= C_RELEASING;
            count <= 0;
          end else if (count + 1 >= take_delay) begin
            o_clk_taken <= 1'b1;
            state       <= C_TAKEN;
          end else begin
            count       <= count + 1;
            o_take_late <= (count + 1 == late_limit);
          end
        end
        C_TAKEN: begin
          if (!i_clk_take) begin
            o_clk_taken <= 1'b0;
            state       <= C_RELEASING;
            count       <= 0;
          end
        end
        C_RELEASING: begin
          if (count + 1 >= release_delay) begin
            o_clk_released <= 1'b1;
            state          <= C_IDLE;
          end else begin
            count         <= count + 1;
            o_return_late <= (release_delay > late_limit) && (count + 2 == release_delay);
          end
        end
        default: begin
          count <= count + 1;
          if (count + 1 == abort_stop) begin
            o_shift_stop <= 1'b0;
          end
          if (count + 1 >= abort_release) begin
            o_clk_released <= 1'b1;
            state          <= C_IDLE;
          end else begin
            o_return_late <= (abort_release > late_limit) && (count + 2 == abort_release);
          end
        end
      endcase

      // A take must never arrive while the clocks are still on their way back
      if (i_clk_take && (state == C_RELEASING || state == C_ABORTING)) begin
        errors++;
        if (errors <= ERROR_PRINT_LIMIT) begin
          $display("[%0t] clk model: take while releasing", $time);
        end else if (errors == ERROR_PRINT_LIMIT + 1) begin
          $display("[%0t] clk model: more than %0d errors, later ones are counted but not printed",
                   $time, ERROR_PRINT_LIMIT);
        end
      end
    end
  end

endmodule
