// ============================================================================
// wjr_tb_pkg.sv : Testbench partition state and capture function
// ============================================================================

package wjr_tb_pkg;

  import wjr_lbist_pkg::NUM_CHAINS;
  import wjr_lbist_pkg::MAX_CHAIN_LEN;
  import wjr_lbist_pkg::NUM_DOMAINS;

  typedef logic [MAX_CHAIN_LEN-1:0] cells_t;
  typedef logic [NUM_CHAINS-1:0] chain_bits_t;

  // Error lines printed by each checker and model
  localparam int unsigned ERROR_PRINT_LIMIT = 100;

  // ==========================================================================
  // Register map and codes
  // ==========================================================================
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_CMD = 12'h00C;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_ERROR = 12'h014;
  localparam logic [11:0] REG_EVENT = 12'h018;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] REG_PART_ENABLE = 12'h020;
  localparam logic [11:0] REG_SHIFT_CFG = 12'h024;
  localparam logic [11:0] REG_WINDOW_CFG = 12'h028;
  localparam logic [11:0] REG_CAPTURE_CFG = 12'h02C;
  localparam logic [11:0] REG_PATTERN_COUNT = 12'h030;
  localparam logic [11:0] REG_RELOAD_INTERVAL = 12'h034;
  localparam logic [11:0] REG_SNAPSHOT_INTERVAL = 12'h038;
  localparam logic [11:0] REG_GRANT_TIMEOUT = 12'h03C;
  localparam logic [11:0] REG_RUN_WATCHDOG = 12'h040;
  localparam logic [11:0] REG_PATTERN_INDEX = 12'h044;
  localparam logic [11:0] REG_RESULT = 12'h048;
  localparam logic [11:0] REG_PROTO_INFO = 12'h04C;
  localparam logic [11:0] REG_INGRESS_DROPPED = 12'h050;
  localparam logic [11:0] REG_EGRESS_DISCARDED = 12'h054;
  localparam logic [11:0] REG_FAIL_COUNT = 12'h058;
  localparam logic [11:0] REG_FAIL_LOST = 12'h05C;
  localparam logic [11:0] REG_CAPTURE_STATS = 12'h06C;
  localparam logic [11:0] REG_CHAIN_LEN = 12'h080;
  localparam logic [11:0] REG_STATIC_MASK = 12'h0A0;
  localparam logic [11:0] REG_SEED = 12'h100;
  localparam logic [11:0] REG_GOLDEN = 12'h180;
  localparam logic [11:0] REG_MISR = 12'h1C0;
  localparam logic [11:0] REG_MASK_TABLE = 12'h200;
  localparam logic [11:0] REG_CHECKPOINT = 12'h300;

  localparam logic [31:0] ID_VALUE = 32'h574A_4C42;

  localparam logic [31:0] CMD_START = 32'h1;
  localparam logic [31:0] CMD_ABORT = 32'h2;
  localparam logic [31:0] CMD_RESTART = 32'h4;

  localparam int unsigned RESULT_NONE = 0;
  localparam int unsigned RESULT_PASS = 1;
  localparam int unsigned RESULT_FAIL = 2;
  localparam int unsigned RESULT_INCOMPL = 3;
  localparam int unsigned RESULT_GNT_TO = 4;
  localparam int unsigned RESULT_COMPLETE = 5;

  // ==========================================================================
  // Capture capture_program
  // ==========================================================================
  typedef struct {
    bit          enable;
    int unsigned domain;
    int unsigned pulses;
  } slot_t;

  typedef slot_t program_t[4];

  function automatic logic [31:0] capture_cfg_word(program_t capture_program);
    logic [31:0] word = '0;
    for (int s = 0; s < 4; s++) begin
      word[8*s+:2]   = capture_program[s].domain[1:0];
      word[8*s+2+:2] = 2'(capture_program[s].pulses - 1);
      word[8*s+4]    = capture_program[s].enable;
    end
    return word;
  endfunction

  function automatic int unsigned program_pulses(program_t capture_program, int unsigned domain);
    for (int s = 0; s < 4; s++) begin
      if (capture_program[s].enable && capture_program[s].domain == domain)
        return capture_program[s].pulses;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Pseudo-random source
  // ==========================================================================
  // xorshift32 so that every model draws from its own fixed-seed sequence
  class wjr_tb_random;
    logic [31:0] state;

    function new(logic [31:0] seed);
      state = (seed == 0) ? 32'h1 : seed;
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function bit percent(int unsigned chance);
      return (next() % 100) < chance;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + (next() % (high - low + 1));
    endfunction
  endclass

  // ==========================================================================
  // Cell placement
  // ==========================================================================
  // Chains are spread over the domains by a scrambled index, so every
  // compactor output and every chain group sees cells of all four domains.
  function automatic int unsigned chain_domain(int unsigned chain);
    return (chain ^ (chain >> 2) ^ (chain >> 5)) % NUM_DOMAINS;
  endfunction

  function automatic cells_t length_mask(int unsigned length);
    cells_t ones = '1;
    if (length == 0) return '0;
    return ones >> (MAX_CHAIN_LEN - length);
  endfunction

  // ==========================================================================
  // Partition state
  // ==========================================================================
  // Cell i of a chain is bit i, with cell 0 at the scan-out end. Every cell
  // carries a value and an unknown flag, and cells beyond the chain length
  // are kept known zero.
  class wjr_tb_part_state;
    int unsigned num_chains;
    int unsigned length     [];
    cells_t      value      [];
    cells_t      unknown    [];
    cells_t      x_source   [];
    cells_t      stuck_mask [];
    cells_t      stuck_value[];
    int unsigned pulses     [NUM_DOMAINS];
    int unsigned shifts     [NUM_DOMAINS];

    function new(int unsigned chains);
      num_chains  = chains;
      length      = new[chains];
      value       = new[chains];
      unknown     = new[chains];
      x_source    = new[chains];
      stuck_mask  = new[chains];
      stuck_value = new[chains];
      for (int unsigned c = 0; c < chains; c++) begin
        length[c]      = MAX_CHAIN_LEN;
        value[c]       = '0;
        unknown[c]     = '0;
        x_source[c]    = '0;
        stuck_mask[c]  = '0;
        stuck_value[c] = '0;
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        pulses[d] = 0;
        shifts[d] = 0;
      end
    endfunction

    // Configuration
    function void set_length(int unsigned chain, int unsigned cells);
      length[chain] = cells;
      value[chain] &= length_mask(cells);
      unknown[chain] &= length_mask(cells);
    endfunction

    function void add_x_source(int unsigned chain, int unsigned position);
      x_source[chain][position] = 1'b1;
    endfunction

    function void add_stuck_at(int unsigned chain, int unsigned position, logic level);
      stuck_mask[chain][position]  = 1'b1;
      stuck_value[chain][position] = level;
    endfunction

    function void clear_defects();
      for (int unsigned c = 0; c < num_chains; c++) begin
        x_source[c]    = '0;
        stuck_mask[c]  = '0;
        stuck_value[c] = '0;
      end
    endfunction

    // Power-up content, all of it unknown
    function void scramble(wjr_tb_random generator);
      for (int unsigned c = 0; c < num_chains; c++) begin
        for (int w = 0; w < MAX_CHAIN_LEN / 32; w++) value[c][32*w+:32] = generator.next();
        value[c] &= length_mask(length[c]);
        unknown[c] = length_mask(length[c]);
      end
    endfunction

    function void copy_from(wjr_tb_part_state other);
      for (int unsigned c = 0; c < num_chains; c++) begin
        length[c]      = other.length[c];
        value[c]       = other.value[c];
        unknown[c]     = other.unknown[c];
        x_source[c]    = other.x_source[c];
        stuck_mask[c]  = other.stuck_mask[c];
        stuck_value[c] = other.stuck_value[c];
      end
    endfunction

    // Shift of every chain of one domain
    function void shift(int unsigned domain, chain_bits_t scan_in);
      for (int unsigned c = 0; c < num_chains; c++) begin
        if (chain_domain(c) == domain && length[c] != 0) begin
          value[c]              = value[c] >> 1;
          unknown[c]            = unknown[c] >> 1;
          value[c][length[c]-1] = scan_in[c];
        end
      end
      shifts[domain]++;
    endfunction

    function chain_bits_t scan_out();
      chain_bits_t bits = '0;
      for (int unsigned c = 0; c < num_chains; c++) bits[c] = value[c][0];
      return bits;
    endfunction

    function chain_bits_t scan_out_unknown();
      chain_bits_t bits = '0;
      for (int unsigned c = 0; c < num_chains; c++) bits[c] = unknown[c][0];
      return bits;
    endfunction

    // One capture pulse of one domain. Every cell of the domain takes
    //   own ^ (next cell & cell of partner chain) ^ ~(cell of neighbour chain)
    // from the state before the pulse, where partner and neighbour are chains
    // 5c+1 and c+3 counted within the chain's own group of 16. The AND term
    // keeps the function nonlinear, the own term makes a second pulse differ
    // from the first, and keeping the terms inside the group keeps an X
    // inside the group of its source. X sources capture unknown with a
    // flipped value, stuck-at cells capture their level.
    function void pulse(int unsigned domain);
      cells_t next_value  [] = new[num_chains];
      cells_t next_unknown[] = new[num_chains];
      for (int unsigned c = 0; c < num_chains; c++) begin
        int unsigned base = c - c % 16;
        int unsigned partner = base + (5 * (c % 16) + 1) % 16;
        int unsigned neighbour = base + (c % 16 + 3) % 16;
        cells_t      mask = length_mask(length[c]);
        cells_t b_value, b_unknown, e_value, e_unknown, g_value, g_unknown;
        cells_t and_value, and_unknown;
        next_value[c]   = value[c];
        next_unknown[c] = unknown[c];
        if (chain_domain(c) != domain) continue;
        b_value         = value[c] >> 1;
        b_unknown       = unknown[c] >> 1;
        e_value         = value[partner];
        e_unknown       = unknown[partner];
        g_value         = ~value[neighbour] & length_mask(length[neighbour]);
        g_unknown       = unknown[neighbour];
        and_value       = b_value & e_value;
        and_unknown     = (b_unknown | e_unknown) & (b_unknown | b_value) & (e_unknown | e_value);
        next_value[c]   = (value[c] ^ and_value ^ g_value) & mask;
        next_unknown[c] = (unknown[c] | and_unknown | g_unknown) & mask;
        next_value[c]   = next_value[c] ^ x_source[c];
        next_unknown[c] = next_unknown[c] | x_source[c];
        next_value[c]   = (next_value[c] & ~stuck_mask[c]) | (stuck_value[c] & stuck_mask[c]);
        next_unknown[c] = next_unknown[c] & ~stuck_mask[c];
        next_value[c] &= mask;
        next_unknown[c] &= mask;
      end
      for (int unsigned c = 0; c < num_chains; c++) begin
        value[c]   = next_value[c];
        unknown[c] = next_unknown[c];
      end
      pulses[domain]++;
    endfunction

    // Capture capture_program applied as the partition sees it
    function void capture(program_t capture_program);
      for (int s = 0; s < 4; s++) begin
        if (capture_program[s].enable) begin
          for (int n = 0; n < capture_program[s].pulses; n++) pulse(capture_program[s].domain);
        end
      end
    endfunction

    // Cell-by-cell comparison, value of known cells and every unknown flag
    function int unsigned compare(wjr_tb_part_state other, output string first);
      int unsigned errors = 0;
      first = "";
      for (int unsigned c = 0; c < num_chains; c++) begin
        cells_t diff = (unknown[c] ^ other.unknown[c]) |
                       ((value[c] ^ other.value[c]) & ~unknown[c] & ~other.unknown[c]);
        diff &= length_mask(length[c]);
        if (diff != '0) begin
          if (errors == 0) begin
            for (int i = 0; i < MAX_CHAIN_LEN; i++) begin
              if (diff[i]) begin
                first = $sformatf(
                    "chain %0d cell %0d: %0b/%0b against %0b/%0b (value/unknown)",
                    c,
                    i,
                    value[c][i],
                    unknown[c][i],
                    other.value[c][i],
                    other.unknown[c][i]
                );
                break;
              end
            end
          end
          errors += $countones(diff);
        end
      end
      return errors;
    endfunction
  endclass

  // ==========================================================================
  // Scan-in statistics of one load
  // ==========================================================================
  // Ones of every chain over the real load cycles, and ones shared by chains
  // c and c+1 in one shift cycle (same), with c one cycle ahead (up) and
  // with c+1 one cycle ahead (down)
  class wjr_tb_fill_load;
    int unsigned cycles;
    int unsigned ones   [NUM_CHAINS];
    int unsigned same   [NUM_CHAINS];
    int unsigned up     [NUM_CHAINS];
    int unsigned down   [NUM_CHAINS];

    function new(chain_bits_t bits[$]);
      chain_bits_t previous = '0;
      cycles = bits.size();
      for (int c = 0; c < NUM_CHAINS; c++) begin
        ones[c] = 0;
        same[c] = 0;
        up[c]   = 0;
        down[c] = 0;
      end
      foreach (bits[j]) begin
        chain_bits_t next_up = bits[j] >> 1;
        chain_bits_t both_same = bits[j] & next_up;
        chain_bits_t both_up = previous & next_up;
        chain_bits_t both_down = (previous >> 1) & bits[j];
        for (int c = 0; c < NUM_CHAINS; c++) begin
          ones[c] += bits[j][c];
          same[c] += both_same[c];
          if (j > 0) begin
            up[c] += both_up[c];
            down[c] += both_down[c];
          end
        end
        previous = bits[j];
      end
    endfunction
  endclass

endpackage
