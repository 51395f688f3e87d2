module rf_fpu_cvt
  import rf_pkg::*;
  import rf_fp_pkg::*;
(
    input  logic               clk,
    input  logic               clear,
    input  rf_fdiv_op_e        op,
    input  logic        [63:0] a,
    input  logic        [63:0] b,
    output logic        [63:0] y
);

  localparam logic [63:0] INT_MAX = 64'h7fff_ffff_ffff_ffff;
  localparam logic [63:0] INT_MIN = 64'h8000_0000_0000_0000;
  localparam logic [10:0] EXP_UNIT = 11'd1075;
  localparam logic [10:0] EXP_LIMIT = 11'd1086;

  // stage 1: integer magnitude, float to integer alignment, comparison
  logic [ 10:0] exp_field;
  logic [ 52:0] sig;
  logic [108:0] right_wide;
  logic [ 10:0] right_amount;
  logic [ 63:0] left_value;
  logic [  3:0] left_amount;
  logic         less_equal;

  assign exp_field = a[62:52];
  assign sig = fp_sig(a);
  assign right_amount = EXP_UNIT - exp_field;
  assign left_amount = 4'(exp_field - EXP_UNIT);
  assign right_wide = {sig, 56'b0} >> ((right_amount > 11'd55) ? 6'd55 : right_amount[5:0]);
  assign left_value = 64'(sig) << left_amount;

  always_comb begin
    if (fp_is_nan(a) || fp_is_nan(b)) less_equal = 1'b0;
    else if (fp_is_zero(a) && fp_is_zero(b)) less_equal = 1'b1;
    else if (a[63] != b[63]) less_equal = a[63];
    else if (a[63]) less_equal = a[62:0] >= b[62:0];
    else less_equal = a[62:0] <= b[62:0];
  end

  rf_fdiv_op_e        s1_op;
  logic        [63:0] s1_value;
  logic               s1_guard;
  logic               s1_sticky;
  logic               s1_sign;
  logic               s1_saturate;
  logic               s1_nan;

  always_ff @(posedge clk) begin
    if (clear) begin
      s1_op <= rf_fdiv_op_e'('0);
      s1_sign <= '0;
      s1_guard <= '0;
      s1_sticky <= '0;
      s1_saturate <= '0;
      s1_nan <= '0;
      s1_value <= '0;
    end else begin
      s1_op <= op;
      s1_sign <= a[63];
      s1_guard <= 1'b0;
      s1_sticky <= 1'b0;
      s1_saturate <= (exp_field >= EXP_LIMIT);
      s1_nan <= fp_is_nan(a);
      case (op)
        RF_FDIV_I2F: s1_value <= a[63] ? -a : a;
        RF_FDIV_CMP_LE: s1_value <= 64'(less_equal);
        default: begin
          if (exp_field >= EXP_UNIT) begin
            s1_value <= left_value;
          end else begin
            s1_value  <= 64'(right_wide[108:56]);
            s1_guard  <= right_wide[55];
            s1_sticky <= right_wide[54:0] != '0;
          end
        end
      endcase
    end
  end

  // stage 2: normalize the integer, or round the float
  logic round_up;
  logic [6:0] lead_zeros;

  assign lead_zeros = fp_lzc64(s1_value);
  assign round_up = (s1_op == RF_FDIV_FLOOR) ? s1_sign && (s1_guard || s1_sticky) :
      s1_guard && (s1_sticky || s1_value[0]);

  rf_fdiv_op_e        s2_op;
  logic        [63:0] s2_value;
  logic        [ 6:0] s2_zeros;
  logic               s2_sign;
  logic               s2_saturate;
  logic               s2_nan;

  always_ff @(posedge clk) begin
    if (clear) begin
      s2_op <= rf_fdiv_op_e'('0);
      s2_sign <= '0;
      s2_zeros <= '0;
      s2_saturate <= '0;
      s2_nan <= '0;
      s2_value <= '0;
    end else begin
      s2_op <= s1_op;
      s2_sign <= s1_sign;
      s2_zeros <= lead_zeros;
      s2_saturate <= s1_saturate;
      s2_nan <= s1_nan;
      case (s1_op)
        RF_FDIV_I2F: s2_value <= s1_value << lead_zeros[5:0];
        RF_FDIV_CMP_LE: s2_value <= s1_value;
        default: s2_value <= s1_value + 64'(round_up);
      endcase
    end
  end

  // stage 3: pack
  logic [10:0] int_exp;
  logic        int_round_up;
  logic [62:0] int_packed;

  assign int_exp = EXP_LIMIT - 11'(s2_zeros);
  assign int_round_up = s2_value[10] && (s2_value[11] || (s2_value[9:0] != '0));
  assign int_packed = {int_exp, s2_value[62:11]} + 63'(int_round_up);

  always_ff @(posedge clk) begin
    if (clear) begin
      y <= '0;
    end else begin
      case (s2_op)
        RF_FDIV_I2F: y <= (s2_value == '0) ? '0 : {s2_sign, int_packed};
        RF_FDIV_CMP_LE: y <= s2_value;
        default: begin
          // out-of-range values saturate and NaN gives the largest positive integer
          if (s2_saturate) y <= (s2_sign && !s2_nan) ? INT_MIN : INT_MAX;
          else y <= s2_sign ? -s2_value : s2_value;
        end
      endcase
    end
  end

endmodule
