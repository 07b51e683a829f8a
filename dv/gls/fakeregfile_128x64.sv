// ============================================================================
// fakeregfile_128x64.sv : Behavioural model of the ASAP7 register file macro
// ============================================================================

`timescale 1ps / 1ps

module fakeregfile_128x64 (
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in,
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 6:0] raddr_in,
  output logic [63:0] rdata_out
);

  localparam int unsigned DEPTH = 128;

  logic [63:0] mem_r[DEPTH];

  // Write port, masked per bit. An unknown enable or write address spoils
  // every word, so that an unknown control cannot hide behind the model.
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < DEPTH; word++) begin
        mem_r[word] <= 'x;
      end
    end else if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

  // Registered read port, unknown on an unknown enable or address
  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

endmodule
