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
    logic        held;
    logic        last;
    logic [63:0] data;
  } beat_t;

  typedef struct {
    logic [63:0] header;
    longint      accepted;
  } header_t;

  int unsigned  valid_percent = 100;
  bit           hold_off = 1'b0;
  wjr_tb_random generator = new(32'h5EED_0001);
  beat_t        pending                        [$];
  longint       beats_sent = 0;
  longint       packets_sent = 0;
  longint       cycles_valid = 0;
  bit           gate_closed = 1'b0;
  bit           packet_open = 1'b0;
  header_t      headers                        [$];
  longint       cycle = 0;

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
    foreach (words[i]) pending.push_back({1'b0, i == words.size() - 1, words[i]});
  endfunction

  // A packet with tlast where the test puts it
  function automatic void send_framed(logic [63:0] words[$], bit lasts[$]);
    foreach (words[i]) pending.push_back({1'b0, lasts[i], words[i]});
  endfunction

  // A packet that waits at the head of the queue, with everything queued
  // behind it, until the gate opens
  function automatic void send_held(logic [63:0] words[$]);
    foreach (words[i]) pending.push_back({i == 0, i == words.size() - 1, words[i]});
  endfunction

  function automatic void close_gate();
    gate_closed = 1'b1;
  endfunction

  function automatic void open_gate();
    gate_closed = 1'b0;
  endfunction

  function automatic bit waits_at_gate();
    return gate_closed && pending.size() != 0 && pending[0].held && !o_tvalid;
  endfunction

  function automatic void clear_headers();
    headers.delete();
  endfunction

  // ==========================================================================
  // Packet order of a compare session
  // ==========================================================================
  // Every accepted header of a pattern or unload packet must follow the
  // packets of the pattern before it of every active partition. Unload
  // packets stand for pattern N, the end-of-set packet for pattern N + 1.
  // Returns the index of the first header out of order, -1 when none is.
  function automatic int strict_order_break(logic [7:0] active, int unsigned patterns);
    int unsigned taken[8];
    int unsigned current = 0;
    foreach (taken[p]) taken[p] = 0;
    foreach (headers[n]) begin
      logic [ 3:0] kind = headers[n].header[3:0];
      int unsigned part = 32'(headers[n].header[10:8]);
      int unsigned pattern;
      case (kind)
        4'd1:    pattern = headers[n].header[63:32];
        4'd3:    pattern = patterns;
        4'd2:    pattern = patterns + 1;
        default: return n;
      endcase
      while (current < pattern && complete(active, taken, current)) current++;
      if (pattern != current) return n;
      if (kind != 4'd2) taken[part]++;
    end
    return -1;
  endfunction

  function automatic bit complete(logic [7:0] active, int unsigned taken[8], int unsigned pattern);
    for (int p = 0; p < 8; p++) begin
      if (active[p] && taken[p] < pattern + 1) return 1'b0;
    end
    return 1'b1;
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
    cycle++;
    if (!i_rst_n) begin
      if (o_tvalid) pending.push_front({1'b0, o_tlast, o_tdata});
      o_tvalid    <= 1'b0;
      o_tdata     <= '0;
      o_tlast     <= 1'b0;
      packet_open = 1'b0;
    end else if (!o_tvalid || i_tready) begin
      if (o_tvalid) begin
        beats_sent++;
        if (!packet_open) headers.push_back('{o_tdata, cycle});
        packet_open = !o_tlast;
        if (o_tlast) packets_sent++;
      end
      if (pending.size() != 0 && !hold_off && !(gate_closed && pending[0].held)
          && generator.percent(valid_percent)) begin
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
