// ============================================================================
// wjr_stream_tb_pkg.sv : Stream packet encoding and protocol reference
// ============================================================================

package wjr_stream_tb_pkg;

  localparam int MAX_PARTS = 8;

  typedef struct {
    bit [63:0] data;
    bit        last;
  } beat_s;

  // Words that the reference parser writes into each ingress FIFO: the
  // header word of every accepted packet, then its payload beats up to the
  // first error
  bit [63:0] ref_fifo_words[MAX_PARTS][$];

  // First protocol error of a beat sequence
  typedef struct {
    bit found;
    int code;
    int part;
    int headers;
    int beat;
  } proto_ref_s;

  // ==========================================================================
  // Packet fields
  // ==========================================================================
  function automatic bit [63:0] header0(int kind, int part, int beats, bit last_flag,
                                        longint unsigned index);
    bit [63:0] word;
    word        = '0;
    word[3:0]   = 4'(kind);
    word[10:8]  = 3'(part);
    word[27:16] = 12'(beats);
    word[28]    = last_flag;
    word[63:32] = 32'(index);
    return word;
  endfunction

  function automatic int chans_of(int chan_mode);
    return (chan_mode == 0) ? 2 : (chan_mode == 1) ? 4 : 8;
  endfunction

  function automatic int ceil_div(int value, int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int stim_beats(int warmup, int len, int chans);
    return ceil_div((warmup + len) * chans, 64);
  endfunction

  function automatic int resp_beats(int len, int chans);
    return ceil_div(len * chans, 64);
  endfunction

  // Compare session: pattern k >= 1 carries the expected response of k-1
  function automatic int compare_beats(int warmup, int len, int chans);
    return ceil_div((warmup + 2 * len) * chans, 64);
  endfunction

  function automatic int unload_beats(int len, int chans);
    return ceil_div(len * chans, 64);
  endfunction

  // Header word of an accepted packet in its ingress FIFO
  function automatic bit [63:0] fifo_header(int kind, bit compare, longint unsigned index,
                                            bit last_flag, bit [31:0] mask);
    bit [63:0] word;
    word = '0;
    if (kind == 3) begin
      word[34] = 1'b1;
    end else begin
      word[31:0] = mask;
      word[32]   = last_flag;
      word[33]   = compare && (index >= 1);
    end
    return word;
  endfunction

  // Payload beats of a pattern packet of pattern k in a session
  function automatic int pattern_beats(bit compare, int k, int warmup, int len, int chans);
    return (compare && k >= 1) ? compare_beats(warmup, len, chans) : stim_beats(warmup, len, chans);
  endfunction

  // ==========================================================================
  // Protocol reference
  // ==========================================================================
  // Walks the beats as a parser of the specification would and returns the
  // first error. Codes are checked lowest first within a header beat. In a
  // compare session the packets of pattern k of every active partition come
  // before any packet of k+1, and the unload packets count as pattern N.
  function automatic proto_ref_s proto_reference(beat_s beats[$], bit [MAX_PARTS-1:0] part_en,
                                                 int parts, int warmup, int chans,
                                                 int len[MAX_PARTS], bit compare = 1'b0);
    proto_ref_s      result;
    longint unsigned expected   [MAX_PARTS];
    bit              done       [MAX_PARTS];
    bit              unloaded   [MAX_PARTS];
    bit              last_known;
    longint unsigned last_index;
    longint unsigned current;
    int              accepted;
    int              active;
    int              pos;

    result     = '{found: 0, code: 0, part: 0, headers: 0, beat: 0};
    last_known = 0;
    last_index = 0;
    current    = 0;
    accepted   = 0;
    active     = 0;
    foreach (expected[p]) begin
      expected[p] = 0;
      done[p]     = 0;
      unloaded[p] = 0;
      if (p < parts && part_en[p]) active++;
    end
    foreach (ref_fifo_words[p]) ref_fifo_words[p].delete();
    pos = 0;

    while (pos < beats.size()) begin
      bit              [63:0] word;
      int                     kind;
      int                     part;
      int                     count;
      bit                     last_flag;
      longint unsigned        index;
      int                     code;
      int                     error_part;
      int                     error_beat;

      word       = beats[pos].data;
      kind       = int'(word[3:0]);
      part       = int'(word[10:8]);
      count      = int'(word[27:16]);
      last_flag  = word[28];
      index      = longint'(word[63:32]);
      code       = 0;
      error_part = part;
      error_beat = pos;

      if (kind == 1) begin
        if (part >= parts || !part_en[part]) code = 2;
        else if (index != expected[part]) code = 3;
        else if (count != pattern_beats(compare, int'(index), warmup, len[part], chans)) code = 4;
        else if (beats[pos].last) code = 5;
        else if (done[part] || (last_known &&
                                (last_flag ? (index != last_index) : (index >= last_index))))
          code = 6;
        else if (compare && index > current) code = 10;
      end else if (kind == 3) begin
        // The partition's last pattern is known once its last-pattern packet
        // is in, so the index is checked from then on
        if (part >= parts || !part_en[part]) code = 2;
        else if (done[part] && index + 1 != expected[part]) code = 3;
        else if (count != unload_beats(len[part], chans)) code = 4;
        else if (beats[pos].last) code = 5;
        else if (!compare) code = 8;
        else if (!done[part] || unloaded[part]) code = 9;
        else if (index + 1 > current) code = 10;
      end else if (kind == 2) begin
        if (count != 0) code = 4;
        else if (beats[pos].last) code = 5;
        else begin
          for (int p = parts - 1; p >= 0; p--) begin
            if (part_en[p] && (!done[p] || expected[p] != index)) begin
              code       = 7;
              error_part = p;
            end
          end
          if (code == 0 && compare) begin
            for (int p = parts - 1; p >= 0; p--) begin
              if (part_en[p] && !unloaded[p]) begin
                code       = 9;
                error_part = p;
              end
            end
          end
          if (code == 0 && pos + 1 < beats.size() && !beats[pos+1].last) begin
            code       = 5;
            error_beat = pos + 1;
          end
        end
      end else begin
        code = 1;
      end

      // Header beat 1 and payload of a pattern or unload packet
      if (code == 0 && (kind == 1 || kind == 3)) begin
        if (pos + 1 < beats.size() && beats[pos+1].last) begin
          code       = 5;
          error_beat = pos + 1;
        end else begin
          for (int b = 0; b < count && code == 0; b++) begin
            if (pos + 2 + b < beats.size() && (beats[pos+2+b].last != (b == count - 1))) begin
              code       = 5;
              error_beat = pos + 2 + b;
            end
          end
        end
      end

      // FIFO words of an accepted packet, up to the failing beat
      if ((kind == 1 || kind == 3) && (code == 0 || error_beat > pos + 1)) begin
        ref_fifo_words[part].push_back(fifo_header(
                                       kind, compare, index, last_flag, beats[pos+1].data[31:0]));
        for (int b = pos + 2; b < pos + 2 + count && b < beats.size(); b++) begin
          if (code == 0 || b <= error_beat) ref_fifo_words[part].push_back(beats[b].data);
        end
      end

      // A header whose payload fails was accepted before the error
      if (code != 0) begin
        result = '{
            found: 1,
            code: code,
            part: error_part,
            headers: result.headers + ((error_beat > pos + 1) ? 1 : 0),
            beat: error_beat
        };
        return result;
      end

      // Accepted header
      result.headers++;
      if (kind == 1 || kind == 3) begin
        if (kind == 1) begin
          expected[part] = index + 1;
          done[part]     = last_flag;
          if (last_flag && !last_known) begin
            last_known = 1;
            last_index = index;
          end
        end else begin
          unloaded[part] = 1;
        end
        accepted++;
        if (accepted == active) begin
          current++;
          accepted = 0;
        end
        pos += 2 + count;
      end else begin
        pos += 2;
      end
    end
    return result;
  endfunction

endpackage
