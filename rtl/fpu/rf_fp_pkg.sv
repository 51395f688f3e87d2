package rf_fp_pkg;

  localparam int unsigned RF_FP_ADD_STAGES = 4;
  localparam int unsigned RF_FP_MUL_STAGES = 5;
  localparam int unsigned RF_FP_CVT_STAGES = 3;
  localparam int unsigned RF_FP_DIV_STEPS = 28;
  localparam int unsigned RF_FP_SQRT_STEPS = 27;

  localparam int unsigned RF_FP_EXP_W = 11;
  localparam int unsigned RF_FP_FRAC_W = 52;
  localparam int unsigned RF_FP_SIG_W = 53;

  // signed exponent wide enough for a product or quotient of two subnormals
  localparam int unsigned RF_FP_WEXP_W = 14;

  // every arithmetic NaN result is the default quiet NaN
  localparam logic [63:0] RF_FP_QNAN = 64'h7ff8_0000_0000_0000;
  localparam logic [10:0] RF_FP_EXP_MAX = 11'h7ff;

  typedef logic signed [RF_FP_WEXP_W-1:0] rf_fp_wexp_t;

  function automatic logic fp_is_nan(logic [63:0] x);
    return (x[62:52] == RF_FP_EXP_MAX) && (x[51:0] != '0);
  endfunction

  function automatic logic fp_is_inf(logic [63:0] x);
    return (x[62:52] == RF_FP_EXP_MAX) && (x[51:0] == '0);
  endfunction

  function automatic logic fp_is_zero(logic [63:0] x);
    return x[62:0] == '0;
  endfunction

  // significand with the hidden bit, subnormals read with exponent 1
  function automatic logic [RF_FP_SIG_W-1:0] fp_sig(logic [63:0] x);
    return {x[62:52] != '0, x[51:0]};
  endfunction

  function automatic logic [RF_FP_EXP_W-1:0] fp_exp_eff(logic [63:0] x);
    return (x[62:52] == '0) ? 11'd1 : x[62:52];
  endfunction

  // leading zeros by halving, 64 for a zero word
  function automatic logic [6:0] fp_lzc64(logic [63:0] x);
    logic [63:0] work;
    logic [ 5:0] count;
    work = x;
    count[5] = work[63:32] == '0;
    if (count[5]) work = work << 32;
    count[4] = work[63:48] == '0;
    if (count[4]) work = work << 16;
    count[3] = work[63:56] == '0;
    if (count[3]) work = work << 8;
    count[2] = work[63:60] == '0;
    if (count[2]) work = work << 4;
    count[1] = work[63:62] == '0;
    if (count[1]) work = work << 2;
    count[0] = !work[63];
    return (x == '0) ? 7'd64 : {1'b0, count};
  endfunction

  // right shift with the lost bits folded into bit 0
  function automatic logic [55:0] fp_shift_sticky(logic [55:0] frame, logic [5:0] amount);
    logic [111:0] wide;
    wide = {frame, 56'b0} >> amount;
    return {wide[111:57], wide[56] | (wide[55:0] != '0)};
  endfunction

  // rounds a frame whose leading one sits at bit 55 (mantissa 55:3, guard 2, sticky below)
  // with biased exponent exp, gradual underflow included
  function automatic logic [63:0] fp_round(logic sign, rf_fp_wexp_t exp, logic [55:0] frame);
    logic [55:0] shifted;
    logic [5:0] amount;
    logic [10:0] exp_field;
    logic round_up;
    logic [62:0] packed_value;
    rf_fp_wexp_t deficit;
    deficit = rf_fp_wexp_t'(1) - exp;
    if (exp >= rf_fp_wexp_t'(1)) begin
      amount = '0;
      exp_field = exp[10:0];
    end else begin
      amount = (deficit > rf_fp_wexp_t'(63)) ? 6'd63 : deficit[5:0];
      exp_field = '0;
    end
    shifted = fp_shift_sticky(frame, amount);
    round_up = shifted[2] && (shifted[3] || shifted[1] || shifted[0]);
    packed_value = {exp_field, shifted[54:3]} + 63'(round_up);
    if (exp >= rf_fp_wexp_t'(RF_FP_EXP_MAX)) packed_value = {RF_FP_EXP_MAX, 52'b0};
    return {sign, packed_value};
  endfunction

  // multiply by one half, rounded to nearest even when the result is subnormal
  function automatic logic [63:0] fp_half(logic [63:0] x);
    logic [52:0] sig;
    logic [51:0] shifted;
    logic [62:0] packed_value;
    sig = {x[62:52] == 11'd1, x[51:0]};
    shifted = sig[52:1];
    packed_value = {11'b0, shifted} + 63'(sig[0] && shifted[0]);
    if (fp_is_nan(x)) return RF_FP_QNAN;
    if (x[62:52] == RF_FP_EXP_MAX) return x;
    if (x[62:52] > 11'd1) return {x[63], x[62:52] - 11'd1, x[51:0]};
    return {x[63], packed_value};
  endfunction

endpackage
