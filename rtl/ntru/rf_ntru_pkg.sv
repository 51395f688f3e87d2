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

  // approximations take the top ten words of a value, and a row of four coefficients reaches the
  // stream after the read latency, the row buffer and four stages
  localparam int unsigned APPROX_WORDS = 10;
  localparam int unsigned APPROX_TAIL = 7;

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
    KIND_OUT,
    KIND_FOLD
  } round_kind_e;

  typedef struct packed {
    round_kind_e kind;
    logic [3:0] stage;
    round_group_t group;
    words_t word;
    logic first;
    logic last;
    logic write;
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

  // conversions below 16 coefficients: the residue chain of a coefficient splits into 2^s
  // interleaved word segments, and a word loop runs several consecutive words of a coefficient
  // a round on one word unit, so that the 16 items of a round stay in use
  localparam int unsigned GROUP_LOG = 4;
  localparam int unsigned SPLIT_W = 3;
  localparam int unsigned WORD_RUN_LOG = 2;

  typedef logic [SPLIT_W-1:0] split_t;

  // rounds of a residue chain over a word count in 2^split segments: the squarings that form
  // the stride and the fold weights, the segment rounds and one fold round a level. The CRT
  // step waits one more round for the folded value.
  function automatic int unsigned digit_rounds(int unsigned words, int unsigned split,
                                               logic settle);
    if (split == 0) return words;
    return 2 * split + ((words + (1 << split) - 1) >> split) + (settle ? 1 : 0);
  endfunction

  function automatic split_t digit_split(int unsigned logn, int unsigned words, logic settle);
    int unsigned best;
    best = 0;
    for (int unsigned split = 1; split <= GROUP_LOG; split++) begin
      if (logn + split <= GROUP_LOG && digit_rounds(
              words, split, settle
          ) < digit_rounds(
              words, best, settle
          )) begin
        best = split;
      end
    end
    return split_t'(best);
  endfunction

  // where an item of a round sits: its word segment and coefficient, and its row and word in
  // the run of rows the round reads or writes. Lane chains put segment s of coefficient c in
  // item s n + c, and word loops run consecutive words of a coefficient in consecutive phases
  // of one lane. From 16 coefficients both are item c.
  localparam int unsigned ROUND_ITEMS = GROUP_ROWS * ROW_WORDS;
  localparam int unsigned ROUND_ITEM_W = $clog2(ROUND_ITEMS);
  localparam int unsigned ROW_WORD_W = $clog2(ROW_WORDS);

  typedef logic [ROUND_ITEM_W-1:0] round_item_t;

  typedef struct packed {
    round_item_t segment;
    round_item_t coef;
    round_item_t row;
    logic [ROW_WORD_W-1:0] word;
    logic active;
  } rf_ntru_place_t;

  // coefficients of a group, as a power of two
  function automatic logic [2:0] group_log_of(logic [3:0] logn);
    return (logn >= 4'(GROUP_LOG)) ? 3'(GROUP_LOG) : 3'(logn);
  endfunction

  // rows of a plane inside a run of rows
  function automatic logic [1:0] run_shift_of(logic [3:0] logn);
    return (group_log_of(logn) >= 3'd2) ? 2'(group_log_of(logn) - 3'd2) : 2'd0;
  endfunction

  function automatic logic word_loop(round_kind_e kind);
    return kind inside {KIND_WORD, KIND_SIGN, KIND_OUT};
  endfunction

  function automatic rf_ntru_place_t place_of(int unsigned item, round_kind_e kind,
                                              logic [3:0] logn, split_t run_log);
    rf_ntru_place_t place;
    int unsigned slot;
    int unsigned coef_log;
    slot = item >> 1;
    coef_log = 32'(group_log_of(logn));
    place = '0;
    if (word_loop(kind)) begin
      place.segment = round_item_t'(slot & ((1 << run_log) - 1));
      place.coef = round_item_t'(((slot >> run_log) << 1) | (item & 1));
    end else begin
      place.segment = round_item_t'(item >> coef_log);
      place.coef = round_item_t'(item & ((1 << coef_log) - 1));
    end
    place.row =
        round_item_t'((32'(place.segment) << run_shift_of(logn)) + (32'(place.coef) >> ROW_WORD_W));
    place.word = ROW_WORD_W'(place.coef);
    place.active = 32'(place.coef) < (1 << coef_log);
    return place;
  endfunction

  // position of the bound inside a centered output word, B - 31 word
  function automatic logic signed [BITS_W+1:0] bound_offset(logic [BITS_W-1:0] bits, words_t word);
    return $signed({2'b00, bits}) - $signed({2'b00, BITS_W'(word) << 5}) +
        $signed({2'b00, BITS_W'(word)});
  endfunction

  // consecutive words of a coefficient in one round of a word loop
  function automatic split_t word_split(int unsigned logn);
    if (logn >= GROUP_LOG) return '0;
    if (logn + WORD_RUN_LOG >= GROUP_LOG) return split_t'(GROUP_LOG - logn);
    return split_t'(WORD_RUN_LOG);
  endfunction

  function automatic int unsigned word_rounds(int unsigned logn, int unsigned words);
    return (words + (1 << word_split(logn)) - 1) >> word_split(logn);
  endfunction

  // a word loop below 16 coefficients can store its last run in two blocks, one cycle apart
  function automatic int unsigned conv_tail(rf_ntru_op_e op, int unsigned logn);
    return CONV_TAIL + ((logn < GROUP_LOG && (op == NTRU_CRT || op == NTRU_CENTER)) ? 1 : 0);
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
      NTRU_RESIDUE: begin
        return groups_of(logn) * digit_rounds(words, 32'(digit_split(logn, words, 1'b0)), 1'b0);
      end
      NTRU_CRT: begin
        return groups_of(logn) * (digit_rounds(words, 32'(digit_split(logn, words, 1'b1)), 1'b1) +
                                  1 + word_rounds(logn, words + 1));
      end
      default: return groups_of(logn) * 2 * word_rounds(logn, words);
    endcase
  endfunction

  // reads of a row group of the approximation: the top plane for the signs, then the planes from
  // the lowest of the window, or the one plane of a one-word value
  function automatic int unsigned approx_reads(int unsigned words);
    int unsigned top;
    top = (words < APPROX_WORDS) ? words : APPROX_WORDS;
    return (top <= 1) ? 1 : top + 1;
  endfunction

  function automatic int unsigned approx_cycles(int unsigned logn, int unsigned words);
    int unsigned reads;
    int unsigned period;
    int unsigned groups;
    int unsigned coefs;
    reads  = approx_reads(words);
    period = (reads > ROW_WORDS) ? reads : ROW_WORDS;
    groups = (logn >= 2) ? 1 << (logn - 2) : 1;
    coefs  = (logn >= 2) ? ROW_WORDS : 1 << logn;
    return (groups - 1) * period + reads + coefs + APPROX_TAIL;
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
      NTRU_PMUL, NTRU_PSCALE, NTRU_LIFT: return 1 + pass_cycles(logn, POINT_PERIOD);
      NTRU_NORM: return 1 + pass_cycles((logn >= 1) ? logn - 1 : 0, POINT_PERIOD);
      NTRU_APPROX: return approx_cycles(logn, words);
      // the whole memory and a read of four rows, with logn given as MAX_LOGN of the build
      NTRU_CLEAR: return (2 << logn) / BANKS + 2;
      default: return ROUND_PERIOD * conv_rounds(op, logn, words) + conv_tail(op, logn);
    endcase
  endfunction

  // babai reduction of one depth of the ascent
  localparam int unsigned REDUCE_STEP_W = 10;

  typedef struct packed {
    logic [3:0] logn;
    logic [3:0] depth;
    row_addr_t base_f;
    row_addr_t base_g;
    logic [WORDS_W-1:0] fg_words;
    row_addr_t base_F;
    row_addr_t base_G;
    row_addr_t base_k;
    logic [BITS_W-1:0] lift_bits;
    logic [BITS_W-1:0] lo;
    logic [BITS_W-1:0] hi;
    logic [REDUCE_STEP_W-1:0] steps;
  } rf_ntru_reduce_t;

  typedef struct packed {
    rf_pkg::rf_solve_result_e result;
    logic [WORDS_W-1:0] words;
  } rf_ntru_reduce_done_t;

endpackage
