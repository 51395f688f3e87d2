package rf_ntru_solve_pkg;

  import rf_ntru_pkg::*;

  // fixed costs of the controller's own steps
  localparam int unsigned PRIME_COST = 3;
  localparam int unsigned SCHED_COST = 4;
  localparam int unsigned OP_GAP = 1;
  localparam int unsigned MOVE_PERIOD = 2;
  localparam int unsigned KQ_ROWS = 2;
  localparam int unsigned FALCON_Q = 12289;

  // jobs of the controller's row port
  typedef enum logic [2:0] {
    JOB_NONE,
    JOB_INTAKE,
    JOB_FILL,
    JOB_MOVE,
    JOB_CHECK,
    JOB_READ
  } row_job_e;

  localparam int unsigned PRIME_W = $clog2(rf_pkg::RF_KG_PRIME_LIMIT);
  localparam int unsigned DEPTH_W = rf_pkg::RF_KG_DEPTH_W;

  typedef logic [PRIME_W-1:0] prime_index_t;
  typedef logic [DEPTH_W-1:0] depth_t;

  // steps of the solver controller
  typedef enum logic [5:0] {
    ST_IDLE,
    ST_INTAKE,
    ST_ALIGN,
    ST_D_SCHED,
    ST_D_PRIME,
    ST_D_TWID,
    ST_D_RES_F,
    ST_D_FWD_F,
    ST_D_NORM_F,
    ST_D_INV_F,
    ST_D_RES_G,
    ST_D_FWD_G,
    ST_D_NORM_G,
    ST_D_INV_G,
    ST_D_END,
    ST_C_PRIME,
    ST_C_CRT,
    ST_C_CENTER,
    ST_G_SCHED,
    ST_G_RUN,
    ST_T_FILL,
    ST_T_MSUB_F,
    ST_T_MSUB_G,
    ST_T_END,
    ST_A_SCHED,
    ST_A_MOVE,
    ST_L_PRIME,
    ST_L_TWID,
    ST_L_RES_P,
    ST_L_FWD_P,
    ST_L_RES_S,
    ST_L_FWD_S,
    ST_L_LIFT,
    ST_L_TWR,
    ST_L_INV,
    ST_L_END,
    ST_R_START,
    ST_R_WAIT,
    ST_F_CHECK,
    ST_DONE,
    ST_READ,
    ST_WIPE
  } step_e;

  // the fields of the schedule rows and of a prime that the controller keeps
  typedef struct packed {
    logic [PRIME_W-1:0] fg_primes;
    logic [WORDS_W-1:0] fg_words;
    logic [BITS_W-1:0]  hi;
  } descent_row_t;

  typedef struct packed {
    logic [BITS_W-1:0] lo;
    logic [BITS_W-1:0] hi;
    logic [WORDS_W-1:0] fg_words;
    logic [BITS_W-1:0] lift_bits;
    logic [WORDS_W-1:0] lift_words;
    logic [PRIME_W-1:0] lift_primes;
    logic [9:0] steps;
    logic [WORDS_W-1:0] fg_big_words;
  } ascent_row_t;

  typedef struct packed {
    logic [WORDS_W-1:0] fg_words;
    logic [BITS_W-1:0]  fg_big_bits;
    logic [WORDS_W-1:0] fg_big_words;
  } gcd_row_t;

  typedef struct packed {
    word_t p;
    word_t p0i;
    word_t radix;
    word_t root;
    word_t crt;
    word_t half;
  } prime_words_t;

  function automatic int unsigned plane_rows(int unsigned logm);
    return (logm >= 2) ? (1 << (logm - 2)) : 1;
  endfunction

  function automatic int unsigned twiddle_logn(int unsigned logm);
    return (logm >= 2) ? logm : 2;
  endfunction

  function automatic int unsigned step_cost(rf_ntru_op_e op, int unsigned logn,
                                            int unsigned words = 0, int unsigned words2 = 0);
    return op_cycles(op, logn, words, words2) + OP_GAP;
  endfunction

  function automatic int unsigned fg_primes(int unsigned logn, int unsigned depth);
    return 32'(rf_ntru_map_pkg::sched_of(logn, depth).fg_primes);
  endfunction

  function automatic int unsigned fg_words(int unsigned logn, int unsigned depth);
    return 32'(rf_ntru_map_pkg::sched_of(logn, depth).fg_words);
  endfunction

  function automatic int unsigned lift_primes(int unsigned logn, int unsigned depth);
    return 32'(rf_ntru_map_pkg::sched_of(logn, depth).lift_primes);
  endfunction

  function automatic int unsigned big_words(int unsigned logn, int unsigned depth);
    return 32'(rf_ntru_map_pkg::sched_of(logn, depth).fg_big_words);
  endfunction

  // the CRT steps of one polynomial over k primes and its centering
  function automatic int unsigned crt_cost(int unsigned logm, int unsigned primes);
    int unsigned total;
    total = step_cost(NTRU_CENTER, logm, primes);
    for (int unsigned j = 0; j < primes; j++) total += PRIME_COST + step_cost(NTRU_CRT, logm, j);
    return total;
  endfunction

  // descent step from depth e - 1 to depth e, with its trace cycle
  function automatic int unsigned descent_step_cycles(int unsigned logn, int unsigned e);
    int unsigned logm;
    int unsigned per_prime;
    logm = logn - e + 1;
    per_prime = PRIME_COST + step_cost(NTRU_TWIDDLE, twiddle_logn(logm));
    per_prime += 2 * (step_cost(
        NTRU_RESIDUE, logm, fg_words(logn, e - 1)
    ) + step_cost(
        NTRU_FWD, logm
    ) + step_cost(
        NTRU_NORM, logm
    ) + step_cost(
        NTRU_INV, logm - 1
    ));
    return SCHED_COST + fg_primes(
        logn, e
    ) * per_prime + 2 * crt_cost(
        logm - 1, fg_primes(logn, e)
    ) + 1;
  endfunction

  function automatic int unsigned descent_cycles(int unsigned logn, int unsigned depth);
    int unsigned total;
    total = 0;
    for (int unsigned e = 1; e <= depth; e++) total += descent_step_cycles(logn, e);
    return total;
  endfunction

  // the gcd of the resultants
  function automatic int unsigned gcd_phase_cycles(int unsigned logn);
    return SCHED_COST + rf_ntru_gcd_pkg::gcd_latency(fg_words(logn, logn), 2) + OP_GAP;
  endfunction

  // F = q v and G = q u with their trace cycle
  function automatic int unsigned top_cycles(int unsigned logn);
    int unsigned words;
    words = big_words(logn, logn);
    return 2 * words + KQ_ROWS + 1 + 2 * step_cost(NTRU_MSUB, 0, words, fg_words(logn, logn)) + 1;
  endfunction

  // F and G of depth d + 1 moved to the rows of depth d
  function automatic int unsigned move_cycles(int unsigned logn, int unsigned depth);
    return 2 * MOVE_PERIOD * big_words(logn, depth + 1) * plane_rows(logn - depth - 1) + 3;
  endfunction

  // the lift of F and G at depth d with their CRT, centering and trace cycle, after the fetch of
  // the schedule rows that starts the depth
  function automatic int unsigned lift_cycles(int unsigned logn, int unsigned depth);
    int unsigned logm;
    int unsigned per_prime;
    logm = logn - depth;
    per_prime = PRIME_COST + step_cost(NTRU_TWIDDLE, twiddle_logn(logm));
    per_prime += step_cost(NTRU_RESIDUE, logm - 1, big_words(logn, depth + 1));
    if (logm >= 2) per_prime += step_cost(NTRU_FWD, logm - 1);
    per_prime += step_cost(NTRU_RESIDUE, logm, fg_words(logn, depth)) + step_cost(NTRU_FWD, logm);
    per_prime += step_cost(NTRU_LIFT, logm) + step_cost(NTRU_INV, logm);
    if (logm >= 3) per_prime += step_cost(NTRU_TWIDDLE, logm);
    return 2 * (lift_primes(
        logn, depth
    ) * per_prime + crt_cost(
        logm, lift_primes(logn, depth)
    )) + 1;
  endfunction

  function automatic int unsigned final_cycles(int unsigned logn);
    return 2 * plane_rows(logn) + 4;
  endfunction

  // a solve from the cycle after the last beat of g to its done pulse, without the cycles of
  // the reduction, and a solve that ends at the gcd
  function automatic int unsigned solve_cycles(int unsigned logn);
    int unsigned total;
    total = 1 + descent_cycles(logn, logn) + gcd_phase_cycles(logn) + top_cycles(logn);
    for (int unsigned d = 0; d < logn; d++) begin
      total += SCHED_COST + lift_cycles(logn, d);
      if (d + 2 <= logn) total += move_cycles(logn, d) + descent_cycles(logn, d);
    end
    return total + final_cycles(logn) + 1;
  endfunction

  function automatic int unsigned gcd_end_cycles(int unsigned logn);
    return 1 + descent_cycles(logn, logn) + gcd_phase_cycles(logn) + 1;
  endfunction

  // a wipe runs NTRU_CLEAR and the gcd wipe side by side
  function automatic int unsigned wipe_cycles(int unsigned max_logn);
    int unsigned clear;
    int unsigned gcd;
    clear = op_cycles(NTRU_CLEAR, max_logn);
    gcd   = rf_ntru_gcd_pkg::gcd_wipe_latency(rf_ntru_gcd_pkg::gcd_words(max_logn));
    return ((clear > gcd) ? clear : gcd) + 2;
  endfunction

endpackage
