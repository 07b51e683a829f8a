// ============================================================================
// wjr_test_weight_regs_lib.svh : Weight register rules for both testbenches
// ============================================================================

localparam logic [11:0] WEIGHT_ENABLE_ADDR = 12'h074;
localparam logic [11:0] WEIGHT_ADDR = 12'h600;
localparam int unsigned WEIGHT_WORDS = 4;
localparam int unsigned WEIGHT_MAP_PARTITIONS = 8;
localparam int unsigned WEIGHT_FIELDS = 10;
localparam int unsigned WEIGHT_GROUPS = NUM_CHAINS / 16;
localparam int unsigned WEIGHT_LAST_CODE = 4;
localparam logic [31:0] WEIGHT_ENABLE_BITS = 32'h0000_FFFF;
localparam int unsigned WEIGHT_LOCKED_WRITE_BIT = 9;

typedef logic [31:0] weight_reg_words_t[WEIGHT_MAP_PARTITIONS][WEIGHT_WORDS];

function automatic logic [11:0] weight_reg_address(int unsigned p, int unsigned w);
  return WEIGHT_ADDR + 12'(16 * p + 4 * w);
endfunction

// Bits of word w of partition p that hold a code of a group the build has
function automatic logic [31:0] weight_reg_stored_bits(int unsigned p, int unsigned w);
  logic [31:0] bits = '0;
  if (p >= NUM_PARTITIONS) return bits;
  for (int i = 0; i < WEIGHT_FIELDS; i++) begin
    int unsigned group = WEIGHT_FIELDS * w + i;
    if (group < WEIGHT_GROUPS && group < 32) bits[3*i+:3] = 3'b111;
  end
  return bits;
endfunction

function automatic logic [31:0] weight_reg_lane_bits(logic [3:0] strobe);
  logic [31:0] bits;
  for (int b = 0; b < 4; b++) bits[8*b+:8] = {8{strobe[b]}};
  return bits;
endfunction

// Word that a write would store after the byte merge, and whether the
// merged word holds a reserved code in a stored field
function automatic bit weight_reg_merge(int unsigned p, int unsigned w, logic [31:0] old,
                                    logic [31:0] data, logic [3:0] strobe,
                                    output logic [31:0] stored);
  logic [31:0] keep = weight_reg_stored_bits(p, w);
  logic [31:0] lanes = weight_reg_lane_bits(strobe);
  stored = ((old & ~lanes) | (data & lanes)) & keep;
  for (int i = 0; i < WEIGHT_FIELDS; i++) begin
    if (keep[3*i] && stored[3*i+:3] > WEIGHT_LAST_CODE) return 1'b1;
  end
  return 1'b0;
endfunction

// Legal codes in bits 29:0, random reserved bits above them
function automatic logic [31:0] weight_reg_legal_word(wjr_tb_random source);
  logic [31:0] word = source.next();
  for (int i = 0; i < WEIGHT_FIELDS; i++) word[3*i+:3] = 3'(source.range(0, WEIGHT_LAST_CODE));
  return word;
endfunction

// Codes of one partition in the form of the reference model
function automatic logic [wjr_lbist_pkg::MAX_GROUPS-1:0][2:0] weight_reg_codes_of(
    weight_reg_words_t words, int unsigned p);
  logic [wjr_lbist_pkg::MAX_GROUPS-1:0][2:0] codes = '0;
  for (int g = 0; g < WEIGHT_GROUPS; g++) begin
    codes[g] = words[p][g/WEIGHT_FIELDS][3*(g%WEIGHT_FIELDS)+:3];
  end
  return codes;
endfunction
