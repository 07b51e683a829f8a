// ============================================================================
// wjr_ctrl_tb_seq.sv : Sequencer stand-in for the control testbench
// ============================================================================

`timescale 1ns / 1ps

module wjr_ctrl_tb_seq
  import wjr_lbist_pkg::*;
(
  input  logic                             i_core_clk,
  input  logic                             i_core_rst_n,
  input  logic                             i_shift_clk,
  input  logic                             i_shift_rst_n,
  input  logic                             i_run,
  input  logic                             i_clear,
  output logic                             o_run_done,
  output logic                             o_clear_ack,
  input  mode_e                            i_mode,
  input  logic  [NUM_PARTITIONS-1:0]       i_part_en,
  output logic  [NUM_PARTITIONS-1:0]       o_compare_valid,
  output logic  [NUM_PARTITIONS-1:0]       o_compare_match,
  output logic  [NUM_PARTITIONS-1:0][63:0] o_misr
);

  // Knobs
  int unsigned                            run_cycles = 40;
  bit                                     hang = 1'b0;
  logic        [NUM_PARTITIONS-1:0]       match_plan = '1;
  logic        [NUM_PARTITIONS-1:0][63:0] misr_plan = '0;
  int unsigned                            clear_delay = 6;

  // Record
  int unsigned                            runs = 0;
  int unsigned                            clears = 0;
  int unsigned                            compares = 0;

  typedef enum int {
    Q_IDLE,
    Q_RUN,
    Q_COMPARE,
    Q_WAIT,
    Q_DONE
  } state_e;

  state_e      state = Q_IDLE;
  int unsigned count = 0;
  int unsigned clear_count = 0;
  logic        run_meta;
  logic        run_sync;
  logic        clear_meta;
  logic        clear_sync;
  logic        run_done_shift;
  logic        ack_shift;
  logic        done_meta;
  logic        ack_meta;

  // Core to shift
  always @(posedge i_shift_clk) begin
    if (!i_shift_rst_n) begin
      run_meta   <= 1'b0;
      run_sync   <= 1'b0;
      clear_meta <= 1'b0;
      clear_sync <= 1'b0;
    end else begin
      run_meta   <= i_run;
      run_sync   <= run_meta;
      clear_meta <= i_clear;
      clear_sync <= clear_meta;
    end
  end

  always @(posedge i_shift_clk) begin
    if (!i_shift_rst_n) begin
      state           <= Q_IDLE;
      count           <= 0;
      clear_count     <= 0;
      run_done_shift  <= 1'b0;
      ack_shift       <= 1'b0;
      o_compare_valid <= '0;
      o_compare_match <= '0;
    end else if (clear_sync) begin
      if (clear_count == 0) begin
        clears++;
      end
      state           <= Q_IDLE;
      run_done_shift  <= 1'b0;
      o_compare_valid <= '0;
      clear_count     <= clear_count + 1;
      ack_shift       <= (clear_count + 1 >= clear_delay);
    end else begin
      clear_count <= 0;
      ack_shift   <= 1'b0;
      case (state)
        Q_IDLE: begin
          if (run_sync) begin
            runs++;
            state <= Q_RUN;
            count <= 0;
          end
        end
        Q_RUN: begin
          // The signature moves while the patterns run
          for (int p = 0; p < NUM_PARTITIONS; p++) begin
            o_misr[p] <= {$urandom, $urandom};
          end
          if (!hang && (count + 1 >= run_cycles)) begin
            state <= Q_COMPARE;
          end else begin
            count <= count + 1;
          end
        end
        Q_COMPARE: begin
          o_misr <= misr_plan;
          if (i_mode == MODE_LBIST) begin
            compares++;
            o_compare_valid <= i_part_en;
            o_compare_match <= match_plan;
          end
          state <= Q_WAIT;
          count <= 0;
        end
        Q_WAIT: begin
          o_compare_valid <= '0;
          count           <= count + 1;
          if (count + 1 >= 3) begin
            run_done_shift <= 1'b1;
            state          <= Q_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Shift to core
  always @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      done_meta   <= 1'b0;
      o_run_done  <= 1'b0;
      ack_meta    <= 1'b0;
      o_clear_ack <= 1'b0;
    end else begin
      done_meta   <= run_done_shift;
      o_run_done  <= done_meta;
      ack_meta    <= ack_shift;
      o_clear_ack <= ack_meta;
    end
  end

endmodule
