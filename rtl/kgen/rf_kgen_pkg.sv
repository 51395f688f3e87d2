package rf_kgen_pkg;

  localparam int unsigned KGEN_WORDS = 2048;
  localparam int unsigned KGEN_HALF_WORDS = KGEN_WORDS / 2;
  localparam int unsigned KGEN_WORD_W = 64;
  localparam int unsigned KGEN_LOGN_W = 4;

  // a base sample is at most 26 in magnitude and a coefficient sums at most 256 of them
  localparam int unsigned KGEN_SAMPLE_W = 6;
  localparam int unsigned KGEN_MAG_W = 13;
  localparam int unsigned KGEN_SQUARE_W = 2 * KGEN_MAG_W;
  localparam int unsigned KGEN_NORM_W = KGEN_SQUARE_W + $clog2(KGEN_WORDS);

  // take of the last word to done, take of the first word to done without stalls
  localparam int unsigned KGEN_DONE_DELAY = 8;
  localparam int unsigned KGEN_SAMPLE_LATENCY = KGEN_WORDS - 1 + KGEN_DONE_DELAY;

  // read request to response
  localparam int unsigned KGEN_READ_LATENCY = 3;

  // wipe cycle to wipe_done: one store row a cycle, then a read that clears the RAM outputs
  function automatic int unsigned kgen_wipe_latency(int unsigned max_logn);
    return (1 << max_logn) + 3;
  endfunction

  typedef enum logic [1:0] {
    KGEN_PASS   = 2'd0,
    KGEN_RANGE  = 2'd1,
    KGEN_PARITY = 2'd2,
    KGEN_NORM   = 2'd3
  } rf_kgen_reason_e;

  typedef struct packed {logic [KGEN_LOGN_W-1:0] logn;} rf_kgen_sample_cmd_t;

  typedef struct packed {rf_kgen_reason_e reason;} rf_kgen_sample_done_t;

  // store read, f (g = 0) or g coefficient index
  typedef struct packed {
    logic g;
    logic [rf_pkg::RF_LOGN_LIMIT-1:0] index;
  } rf_kgen_read_req_t;

  typedef struct packed {logic [rf_pkg::RF_COEF_W-1:0] value;} rf_kgen_read_rsp_t;

endpackage
