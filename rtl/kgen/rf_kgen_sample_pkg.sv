package rf_kgen_sample_pkg;

  localparam int unsigned KGEN_WORDS = 2048;
  localparam int unsigned KGEN_HALF_WORDS = KGEN_WORDS / 2;
  localparam int unsigned KGEN_WORD_W = 64;

  // a base sample is at most 26 in magnitude and a coefficient sums at most 256 of them
  localparam int unsigned KGEN_SAMPLE_W = 6;
  localparam int unsigned KGEN_MAG_W = 13;
  localparam int unsigned KGEN_SQUARE_W = 2 * KGEN_MAG_W;
  localparam int unsigned KGEN_NORM_W = KGEN_SQUARE_W + $clog2(KGEN_WORDS);

  // take of the last word to done, take of the first word to done without stalls
  localparam int unsigned KGEN_DONE_DELAY = 8;
  localparam int unsigned KGEN_SAMPLE_LATENCY = KGEN_WORDS - 1 + KGEN_DONE_DELAY;

  // wipe cycle to wipe_done: one store row a cycle, then a read that clears the RAM outputs
  function automatic int unsigned kgen_wipe_latency(int unsigned max_logn);
    return (1 << max_logn) + 3;
  endfunction

endpackage
