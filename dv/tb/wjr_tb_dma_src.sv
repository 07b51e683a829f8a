// ============================================================================
// wjr_tb_dma_src.sv : AXI4-Stream DMA source with programmable valid rate
// ============================================================================

module wjr_tb_dma_src
  import wjr_tb_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_tvalid,
  input  logic        i_tready,
  output logic [63:0] o_tdata,
  output logic        o_tlast
);

  typedef struct packed {
    logic        last;
    logic [63:0] data;
  } beat_t;

  int unsigned  valid_percent = 100;
  bit           hold_off = 1'b0;
  wjr_tb_random generator = new(32'h5EED_0001);
  beat_t        pending                        [$];
  longint       beats_sent = 0;
  longint       packets_sent = 0;
  longint       cycles_valid = 0;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tlast  = 1'b0;
  end

  function automatic void seed(logic [31:0] value);
    generator = new(value);
  endfunction

  // A packet is queued whole, tlast goes on its final word
  function automatic void send(logic [63:0] words[$]);
    foreach (words[i]) pending.push_back({i == words.size() - 1, words[i]});
  endfunction

  // A packet with tlast where the test puts it
  function automatic void send_framed(logic [63:0] words[$], bit lasts[$]);
    foreach (words[i]) pending.push_back({lasts[i], words[i]});
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !o_tvalid;
  endfunction

  function automatic void flush();
    pending.delete();
  endfunction

  // ==========================================================================
  // Beat driver
  // ==========================================================================
  // tvalid is offered at the programmed rate and, once offered, held with
  // its beat until it is accepted.
  // A beat still offered when reset arrives goes back to the head of the
  // queue, so a reset never loses stimulus on the source side.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (o_tvalid) pending.push_front({o_tlast, o_tdata});
      o_tvalid <= 1'b0;
      o_tdata  <= '0;
      o_tlast  <= 1'b0;
    end else if (!o_tvalid || i_tready) begin
      if (o_tvalid) begin
        beats_sent++;
        if (o_tlast) packets_sent++;
      end
      if (pending.size() != 0 && !hold_off && generator.percent(valid_percent)) begin
        beat_t beat;
        beat = pending.pop_front();
        o_tvalid <= 1'b1;
        o_tdata  <= beat.data;
        o_tlast  <= beat.last;
      end else begin
        o_tvalid <= 1'b0;
      end
    end
    if (o_tvalid) cycles_valid++;
  end

endmodule
