package rf_ntt_pkg;

  typedef enum logic [2:0] {
    LANE_CT,
    LANE_GS,
    LANE_MUL,
    LANE_SUB,
    LANE_VER,
    LANE_NORM,
    LANE_PASS
  } lane_mode_e;

  typedef enum logic [3:0] {
    PASS_FWD,
    PASS_INV,
    PASS_SCALE,
    PASS_MUL,
    PASS_SUB,
    PASS_VER,
    PASS_NORM,
    PASS_CHECK,
    PASS_PREFIX,
    PASS_POWER,
    PASS_BACK
  } pass_e;

  // lane input to write-back, and memory read to lane input (the request register in front
  // of the memory banks, the bank read register, the core's operand and held registers)
  localparam int unsigned LANE_LATENCY = 5;
  localparam int unsigned READ_LATENCY = 4;

endpackage
