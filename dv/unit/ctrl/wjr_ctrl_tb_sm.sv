// ============================================================================
// wjr_ctrl_tb_sm.sv : Safety manager stand-in for the control testbench
// ============================================================================

`timescale 1ns / 1ps

module wjr_ctrl_tb_sm (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_req,
  output logic o_gnt,
  input  logic i_done,
  input  logic i_pass
);

  // Knobs. In manual mode the testbench drives manual_gnt itself.
  bit          manual = 1'b0;
  logic        manual_gnt = 1'b0;
  bit          refuse = 1'b0;
  int unsigned grant_delay = 5;
  int unsigned revoke_after = 0;
  int unsigned release_delay = 3;

  // Record
  int unsigned grants = 0;
  int unsigned dones = 0;
  int unsigned revokes = 0;
  logic        last_pass = 1'b0;

  typedef enum int {
    M_IDLE,
    M_WAIT,
    M_GRANTED,
    M_RELEASE,
    M_REQ_LOW
  } state_e;

  state_e      state = M_IDLE;
  int unsigned count = 0;
  logic        auto_gnt;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      state    <= M_IDLE;
      count    <= 0;
      auto_gnt <= 1'b0;
    end else begin
      case (state)
        M_IDLE: begin
          if (i_req && !refuse) begin
            state <= M_WAIT;
            count <= 0;
          end
        end
        M_WAIT: begin
          if (!i_req) begin
            state <= M_IDLE;
          end else if (count + 1 >= grant_delay) begin
            grants++;
            auto_gnt <= 1'b1;
            state    <= M_GRANTED;
            count    <= 0;
          end else begin
            count <= count + 1;
          end
        end
        M_GRANTED: begin
          count <= count + 1;
          if (i_done) begin
            dones++;
            last_pass <= i_pass;
            state     <= M_RELEASE;
            count     <= 0;
          end else if (!i_req) begin
            auto_gnt <= 1'b0;
            state    <= M_IDLE;
          end else if (revoke_after != 0 && count + 1 == revoke_after) begin
            revokes++;
            auto_gnt <= 1'b0;
            state    <= M_REQ_LOW;
          end
        end
        M_RELEASE: begin
          if (count + 1 >= release_delay) begin
            auto_gnt <= 1'b0;
            state    <= M_REQ_LOW;
          end else begin
            count <= count + 1;
          end
        end
        default: begin
          if (!i_req && !i_done) begin
            state <= M_IDLE;
          end
        end
      endcase
    end
  end

  assign o_gnt = manual ? manual_gnt : auto_gnt;

endmodule
