package rf_sampz_pkg;

  localparam int unsigned TRIAL_INTERVAL = 13;
  localparam int unsigned TRIAL_LATENCY = 78;
  localparam int unsigned FADD_LATENCY = 4;
  localparam int unsigned FMUL_LATENCY = 5;
  localparam int unsigned HORNER_STEPS = 12;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned Z_W = 6;
  localparam int unsigned CDT_ENTRIES = 18;
  localparam int unsigned BASE_W = 72;

  // floating-point operations of one trial, carried as unit tags
  typedef enum logic [3:0] {
    OP_NONE = 4'd0,
    OP_R = 4'd1,
    OP_D = 4'd2,
    OP_X = 4'd3,
    OP_RR = 4'd4,
    OP_CCS = 4'd5,
    OP_SQR_SIGMA = 4'd6,
    OP_TAIL = 4'd7,
    OP_DD = 4'd8,
    OP_DDS = 4'd9,
    OP_SCALE = 4'd10,
    OP_SILN2 = 4'd11
  } trial_op_e;

  typedef struct packed {
    trial_op_e op;
    logic [SLOT_W-1:0] slot;
  } op_tag_t;

  // trial facts kept beside the arithmetic
  typedef struct packed {
    logic [63:0] accept;
    logic signed [Z_W-1:0] z;
    logic call;
  } trial_info_t;

  // exact conversion of a signed 32-bit integer
  function automatic logic [63:0] int_to_f64(logic signed [31:0] value);
    logic [31:0] magnitude;
    logic [30:0] shifted;
    int unsigned lead;
    magnitude = value[31] ? 32'(-value) : 32'(value);
    if (magnitude == '0) return 64'd0;
    lead = 0;
    for (int i = 0; i < 32; i++) begin
      if (magnitude[i]) lead = 31 - i;
    end
    shifted = 31'(magnitude << lead);
    return {value[31], 11'(1023 + 31 - lead), shifted, 21'd0};
  endfunction

  // mul(x, 0.5) with round to nearest even on subnormal results
  function automatic logic [63:0] f64_half(logic [63:0] x);
    logic [52:0] mant;
    logic [51:0] shifted;
    logic round_up;
    if (x[62:52] == 11'h7FF) return x;
    if (x[62:52] > 11'd1) return {x[63], x[62:52] - 11'd1, x[51:0]};
    mant = {x[62:52] == 11'd1, x[51:0]};
    shifted = mant[52:1];
    round_up = mant[0] && shifted[0];
    return {x[63], 63'(shifted) + 63'(round_up)};
  endfunction

  // float(trunc(x)) as a value
  function automatic logic [63:0] f64_trunc_value(logic [63:0] x);
    int signed exponent;
    logic [51:0] keep;
    exponent = int'(x[62:52]) - 1023;
    if (exponent < 0) return 64'd0;
    if (exponent >= 52) return x;
    keep = ~(52'hF_FFFF_FFFF_FFFF >> exponent);
    return {x[63:52], x[51:0] & keep};
  endfunction

  // min(trunc(x), 63) as unsigned, so a negative trunc counts as 63
  function automatic logic [5:0] f64_trunc_shift(logic [63:0] x);
    int signed exponent;
    logic [52:0] mant;
    logic [52:0] whole;
    exponent = int'(x[62:52]) - 1023;
    mant = {1'b1, x[51:0]};
    if (exponent < 0) return 6'd0;
    if (x[63] || exponent >= 6) return 6'd63;
    whole = mant >> (52 - exponent);
    return (whole > 53'd63) ? 6'd63 : whole[5:0];
  endfunction

  // (trunc(x * 2^63) mod 2^64) << 1
  function automatic logic [63:0] f64_fix63(logic [63:0] x);
    int signed shift;
    logic [52:0] mant;
    logic [63:0] magnitude;
    logic [63:0] value;
    mant  = {x[62:52] != '0, x[51:0]};
    shift = ((x[62:52] == '0) ? -1022 : int'(x[62:52]) - 1023) + 11;
    if (shift >= 64) magnitude = '0;
    else if (shift >= 0) magnitude = 64'(mant) << shift;
    else if (shift > -53) magnitude = 64'(mant >> (-shift));
    else magnitude = '0;
    value = x[63] ? -magnitude : magnitude;
    return value << 1;
  endfunction

endpackage
