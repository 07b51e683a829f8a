// ============================================================================
// wjr_stream_tb_pkg.sv : Stream packet encoding and protocol reference
// ============================================================================

package wjr_stream_tb_pkg;

  localparam int MAX_PARTS = 8;

  typedef struct {
    bit [63:0] data;
    bit        last;
  } beat_s;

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

  // ==========================================================================
  // Protocol reference
  // ==========================================================================
  // Walks the beats as a parser of the specification would and returns the
  // first error. Codes are checked lowest first within a header beat.
  function automatic proto_ref_s proto_reference(beat_s beats[$], bit [MAX_PARTS-1:0] part_en,
                                                 int parts, int warmup, int chans,
                                                 int len[MAX_PARTS]);
    proto_ref_s      result;
    longint unsigned expected   [MAX_PARTS];
    bit              done       [MAX_PARTS];
    bit              last_known;
    longint unsigned last_index;
    int              pos;

    result     = '{found: 0, code: 0, part: 0, headers: 0, beat: 0};
    last_known = 0;
    last_index = 0;
    foreach (expected[p]) begin
      expected[p] = 0;
      done[p]     = 0;
    end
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
        else if (count != stim_beats(warmup, len[part], chans)) code = 4;
        else if (beats[pos].last) code = 5;
        else if (done[part] || (last_known &&
                                (last_flag ? (index != last_index) : (index >= last_index))))
          code = 6;
        else if (pos + 1 < beats.size() && beats[pos+1].last) begin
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
          if (code == 0 && pos + 1 < beats.size() && !beats[pos+1].last) begin
            code       = 5;
            error_beat = pos + 1;
          end
        end
      end else begin
        code = 1;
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
      if (kind == 1) begin
        expected[part] = index + 1;
        done[part]     = last_flag;
        if (last_flag && !last_known) begin
          last_known = 1;
          last_index = index;
        end
        pos += 2 + count;
      end else begin
        pos += 2;
      end
    end
    return result;
  endfunction

endpackage
