// ============================================================================
// wjr_ctrl_tb_stream.sv : Stream port stand-in for the control testbench
// ============================================================================

`timescale 1ns / 1ps

module wjr_ctrl_tb_stream #(
  parameter int unsigned ERROR_PRINT_LIMIT = 100
) (
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_session_open,
  input  logic        i_stream_abort,
  input  logic        i_egress_clear,
  output logic        o_end_of_set,
  output logic        o_proto_error,
  output logic [ 3:0] o_proto_code,
  output logic [ 2:0] o_proto_part,
  output logic [15:0] o_proto_headers,
  output logic        o_stray,
  output logic        o_egress_idle,
  output logic        o_ingress_idle
);

  // Knobs
  int unsigned flush_delay = 10;
  bit          egress_stuck = 1'b0;

  // Record
  int unsigned aborts = 0;
  int unsigned opens = 0;
  int unsigned flushes = 0;
  int unsigned errors = 0;

  int unsigned egress_busy = 0;
  int unsigned flush_count = 0;
  logic        open_seen = 1'b0;
  logic        clear_seen = 1'b0;

  initial begin
    o_end_of_set    = 1'b0;
    o_proto_error   = 1'b0;
    o_proto_code    = '0;
    o_proto_part    = '0;
    o_proto_headers = '0;
    o_stray         = 1'b0;
  end

  // Egress drains egress_busy cycles; a clear flushes both sides
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      egress_busy <= 0;
      flush_count <= 0;
      open_seen   <= 1'b0;
      clear_seen  <= 1'b0;
    end else begin
      open_seen  <= i_session_open;
      clear_seen <= i_egress_clear;
      if (i_session_open && !open_seen) begin
        opens++;
      end
      if (i_stream_abort) begin
        aborts++;
      end
      if (i_egress_clear && !clear_seen) begin
        flushes++;
        flush_count <= flush_delay;
      end else if (flush_count > 0) begin
        flush_count <= flush_count - 1;
        if (flush_count == 1) begin
          egress_busy <= 0;
        end
      end else if (egress_busy > 0 && !egress_stuck) begin
        egress_busy <= egress_busy - 1;
      end
      if (i_egress_clear && i_session_open) begin
        errors++;
        if (errors <= ERROR_PRINT_LIMIT) begin
          $display("[%0t] stream model: clear while the session is open", $time);
        end else if (errors == ERROR_PRINT_LIMIT + 1) begin
          $display(
              "[%0t] stream model: more than %0d errors, later ones are counted but not printed",
              $time, ERROR_PRINT_LIMIT);
        end
      end
    end
  end

  assign o_egress_idle = (egress_busy == 0) && (flush_count == 0) && !(egress_stuck && !clear_seen);
  assign o_ingress_idle = (flush_count == 0);

  // Stimulus tasks, driven on the falling edge for one cycle
  task automatic pulse_end_of_set();
    @(negedge i_clk);
    o_end_of_set = 1'b1;
    @(negedge i_clk);
    o_end_of_set = 1'b0;
  endtask

  task automatic pulse_proto_error(input logic [3:0] code, input logic [2:0] part,
                                   input logic [15:0] headers);
    @(negedge i_clk);
    o_proto_error   = 1'b1;
    o_proto_code    = code;
    o_proto_part    = part;
    o_proto_headers = headers;
    @(negedge i_clk);
    o_proto_error = 1'b0;
  endtask

  task automatic set_egress_busy(input int unsigned cycles);
    @(negedge i_clk);
    egress_busy = cycles;
  endtask

endmodule
