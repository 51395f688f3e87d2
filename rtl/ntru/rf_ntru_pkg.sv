package rf_ntru_pkg;

  localparam int unsigned WORD_W = 32;
  localparam int unsigned ROW_WORDS = 4;
  localparam int unsigned ROW_W = WORD_W * ROW_WORDS;
  localparam int unsigned BANKS = 4;
  localparam int unsigned GROUP_ROWS = 4;
  localparam int unsigned LANES = 2;

  // solver memory of 2^(max_logn + 3) words, addressed by row
  localparam int unsigned ROW_ADDR_W = rf_pkg::RF_LOGN_LIMIT + 1;

  // montgomery product and lane, input to registered output
  localparam int unsigned MONT_LATENCY = 6;
  localparam int unsigned LANE_LATENCY = MONT_LATENCY + 2;

  // a butterfly group takes four cycles and reads data rows in phase 0 and twiddle rows in
  // phase 1, and a pointwise group takes eight and reads a and b in phases 0 and 1
  localparam int unsigned BFLY_PERIOD = 4;
  localparam int unsigned POINT_PERIOD = 8;

  // conversion rounds of 16 chained items, two a cycle on the lanes or the word units
  localparam int unsigned ROUND_PERIOD = 8;
  localparam int unsigned DIGIT_W = 31;
  localparam int unsigned WORDS_W = 9;
  localparam int unsigned BITS_W = 14;

  // psi of the prime table has order 2^ROOT_LOG, so TW[2^s] = psi^(2^(ROOT_LOG - 2 - s))
  localparam int unsigned ROOT_LOG = 11;
  localparam int unsigned CHAIN_ROUNDS = ROOT_LOG - 2;
  localparam int unsigned SEED_LOG = 4;
  localparam int unsigned SEED_ROUNDS = CHAIN_ROUNDS + SEED_LOG;
  localparam int unsigned SCALE_GAP = 2;
  localparam int unsigned CONV_TAIL = 2 * ROUND_PERIOD + 2;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [ROW_WORDS-1:0][WORD_W-1:0] row_t;

  typedef enum logic [3:0] {
    NTRU_FWD,
    NTRU_INV,
    NTRU_PMUL,
    NTRU_PSCALE,
    NTRU_TWIDDLE,
    NTRU_RESIDUE,
    NTRU_CRT,
    NTRU_CENTER,
    NTRU_NORM,
    NTRU_LIFT,
    NTRU_MSUB,
    NTRU_SUBSH,
    NTRU_APPROX,
    NTRU_CLEAR
  } rf_ntru_op_e;

  typedef enum logic [1:0] {
    LANE_CT,
    LANE_GS,
    LANE_MUL,
    LANE_MAC
  } lane_mode_e;

  typedef enum logic [1:0] {
    WORD_MAC,
    WORD_SIGN,
    WORD_OUT
  } word_op_e;

  // a conversion round and the counters that place it
  typedef logic [rf_pkg::RF_LOGN_LIMIT-4:0] round_group_t;
  typedef logic [WORDS_W:0] round_index_t;
  typedef logic [WORDS_W-1:0] words_t;
  typedef logic [3:0] round_pass_t;
  typedef logic [1:0] round_gap_t;

  typedef enum logic [3:0] {
    KIND_NONE,
    KIND_CHAIN,
    KIND_SEED,
    KIND_SCALE,
    KIND_DIGIT,
    KIND_DIFF,
    KIND_WORD,
    KIND_SIGN,
    KIND_OUT
  } round_kind_e;

  typedef struct packed {
    round_kind_e kind;
    logic [3:0] stage;
    round_group_t group;
    words_t word;
    logic first;
    logic last;
    logic write;
    logic top;
    logic [DIGIT_W-1:0] mask;
  } rf_ntru_round_t;

  // one prime: p = 1 mod 2^(max_logn + 1), p < 2^31, and p0i = -1/p mod 2^32
  typedef struct packed {
    word_t p;
    word_t p0i;
  } rf_ntru_prime_t;

  typedef struct packed {
    rf_ntru_op_e op;
    logic [3:0] logn;
    row_addr_t a;
    row_addr_t b;
    row_addr_t y;
    row_addr_t tw;
    logic [WORDS_W-1:0] words;
    logic [WORDS_W-1:0] words2;
    logic [BITS_W-1:0] bits;
    logic [BITS_W-1:0] shift;
    word_t scale;
    word_t radix;
    rf_ntru_prime_t prime;
  } rf_ntru_cmd_t;

  typedef struct packed {
    rf_ntru_op_e op;
    logic size;
  } rf_ntru_done_t;

  function automatic logic conv_op(rf_ntru_op_e op);
    return op == NTRU_TWIDDLE || op == NTRU_RESIDUE || op == NTRU_CRT || op == NTRU_CENTER;
  endfunction

  function automatic logic ntt_op(rf_ntru_op_e op);
    return op inside {NTRU_FWD, NTRU_INV, NTRU_PMUL, NTRU_PSCALE, NTRU_NORM, NTRU_LIFT};
  endfunction

  function automatic logic msub_op(rf_ntru_op_e op);
    return op == NTRU_MSUB || op == NTRU_SUBSH;
  endfunction

  // checkpoints of a solve, for the testbench
  typedef enum logic [2:0] {
    TRACE_FG,
    TRACE_FG_TOP,
    TRACE_LIFT,
    TRACE_K,
    TRACE_STEP
  } rf_ntru_trace_e;

  typedef struct packed {
    rf_ntru_trace_e kind;
    logic [3:0] depth;
    logic [9:0] step;
    row_addr_t base_f;
    row_addr_t base_g;
    logic [WORDS_W-1:0] words;
  } rf_ntru_trace_t;

  // write request of a group in a phase that reads nothing, and the drain after the last
  // group of a pass, so that the next pass reads only rows already written
  function automatic int unsigned write_hold(int unsigned period);
    int unsigned phase;
    phase = (4 + LANE_LATENCY) % period;
    for (int unsigned h = 0; h < period; h++) begin
      if ((phase + h) % period >= 2) return h;
    end
    return 0;
  endfunction

  function automatic int unsigned write_offset(int unsigned period);
    return 4 + period + LANE_LATENCY + write_hold(period);
  endfunction

  function automatic int unsigned drain_cycles(int unsigned period);
    return write_offset(period) + 1 - period;
  endfunction

  function automatic int unsigned pass_cycles(int unsigned logn, int unsigned period);
    int unsigned groups;
    groups = (logn >= 4) ? (1 << (logn - 4)) : 1;
    return groups * period + drain_cycles(period);
  endfunction

  function automatic int unsigned groups_of(int unsigned logn);
    return (logn >= 4) ? (1 << (logn - 4)) : 1;
  endfunction

  // rounds of a conversion, with the idle rounds before each twiddle scale pass
  function automatic int unsigned conv_rounds(rf_ntru_op_e op, int unsigned logn,
                                              int unsigned words);
    int unsigned total;
    unique case (op)
      NTRU_TWIDDLE: begin
        total = SEED_ROUNDS;
        for (int unsigned s = SEED_LOG; s < logn; s++) total += SCALE_GAP + (1 << (s - SEED_LOG));
        return total;
      end
      NTRU_RESIDUE: return groups_of(logn) * words;
      NTRU_CRT: return groups_of(logn) * (2 * words + 2);
      default: return groups_of(logn) * 2 * words;
    endcase
  endfunction

  // multiply-subtract: periods of four cycles, memory reads in phases 0 and 2 for the fetch and
  // 1 for the result, writes in phase 3, and the result stages at fixed offsets from the last
  // cycle of each word slot
  localparam int unsigned MSUB_PERIOD = 4;
  localparam int unsigned MSUB_READ_LATENCY = 2;
  localparam int unsigned MSUB_READ_AT = 10;
  localparam int unsigned MSUB_SUBTRACT_AT = MSUB_READ_AT + 3;
  localparam int unsigned MSUB_WRITE_AT = MSUB_READ_AT + 6;
  localparam int unsigned MSUB_TAIL = MSUB_PERIOD + 1 + MSUB_WRITE_AT;

  // a term on the multipliers, and where it stands in its column and row
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic group_first;
  } msub_term_t;

  // word slots of one row of y: a slot per word of f (or b) and the words above it up to the
  // larger of the words of y over the shift and the words of the shifted product
  function automatic int unsigned msub_slots(rf_ntru_op_e op, int unsigned words,
                                             int unsigned words2, int unsigned shift);
    int unsigned quotient;
    int unsigned frame;
    quotient = (shift * 16913) >> 19;
    frame = words2 + ((op == NTRU_MSUB) ? 3 : 1);
    return (words > quotient && words - quotient > frame) ? words - quotient : frame;
  endfunction

  function automatic int unsigned msub_cycles(rf_ntru_op_e op, int unsigned logn,
                                              int unsigned words, int unsigned words2,
                                              int unsigned shift);
    int unsigned rows;
    int unsigned prologue;
    int unsigned slots;
    int unsigned load;
    int unsigned group;
    rows = (logn >= 2) ? (1 << (logn - 2)) : 1;
    prologue = (logn >= 4) ? 1 : 0;
    slots = msub_slots(op, words, words2, shift);
    if (op == NTRU_MSUB) begin
      load  = (logn >= 4) ? rows / 2 : rows;
      group = MSUB_PERIOD * (words2 * (rows + prologue) + slots - words2);
    end else begin
      load  = 0;
      group = MSUB_PERIOD * slots;
    end
    return MSUB_TAIL + MSUB_PERIOD * load + rows * group;
  endfunction

  // command accept to done, a function of the operation, logn and the word counts, and for the
  // multiply-subtract also of the shift
  function automatic int unsigned op_cycles(rf_ntru_op_e op, int unsigned logn,
                                            int unsigned words = 0, int unsigned words2 = 0,
                                            int unsigned shift = 0);
    unique case (op)
      NTRU_MSUB, NTRU_SUBSH: return msub_cycles(op, logn, words, words2, shift);
      NTRU_FWD: return 1 + logn * pass_cycles(logn, BFLY_PERIOD);
      NTRU_INV: return 1 + logn * pass_cycles(logn, BFLY_PERIOD) + pass_cycles(logn, POINT_PERIOD);
      NTRU_PMUL, NTRU_PSCALE: return 1 + pass_cycles(logn, POINT_PERIOD);
      default: return ROUND_PERIOD * conv_rounds(op, logn, words) + CONV_TAIL;
    endcase
  endfunction

endpackage
