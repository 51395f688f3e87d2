module rf_fp_add
  import rf_fp_pkg::*;
(
    input  logic        clk,
    input  logic        clear,
    input  logic [63:0] a,
    input  logic [63:0] b,
    input  logic        sub,
    output logic [63:0] y
);

  // stage 1: specials, magnitude order, exponent difference
  logic [63:0] b_eff;
  logic        swap;
  logic [63:0] larger;
  logic [63:0] smaller;
  logic        inf_clash;
  logic        in_nan;

  logic        s1_sign;
  logic        s1_eop;
  logic [10:0] s1_exp;
  logic [10:0] s1_diff;
  logic [52:0] s1_big_sig;
  logic [52:0] s1_small_sig;
  logic        s1_nan;
  logic        s1_inf;
  logic        s1_inf_sign;

  assign b_eff = {b[63] ^ sub, b[62:0]};
  assign swap = a[62:0] < b_eff[62:0];
  assign larger = swap ? b_eff : a;
  assign smaller = swap ? a : b_eff;
  assign inf_clash = fp_is_inf(a) && fp_is_inf(b_eff) && (a[63] != b_eff[63]);
  assign in_nan = fp_is_nan(a) || fp_is_nan(b_eff) || inf_clash;

  always_ff @(posedge clk) begin
    if (clear) begin
      s1_sign <= '0;
      s1_eop <= '0;
      s1_exp <= '0;
      s1_diff <= '0;
      s1_big_sig <= '0;
      s1_small_sig <= '0;
      s1_nan <= '0;
      s1_inf <= '0;
      s1_inf_sign <= '0;
    end else begin
      s1_sign <= larger[63];
      s1_eop <= a[63] ^ b_eff[63];
      s1_exp <= fp_exp_eff(larger);
      s1_diff <= fp_exp_eff(larger) - fp_exp_eff(smaller);
      s1_big_sig <= fp_sig(larger);
      s1_small_sig <= fp_sig(smaller);
      s1_nan <= in_nan;
      s1_inf <= fp_is_inf(a) || fp_is_inf(b_eff);
      s1_inf_sign <= fp_is_inf(a) ? a[63] : b_eff[63];
    end
  end

  // stage 2: align the smaller operand with a sticky bit below the round bit, then add or subtract
  logic [116:0] align_wide;
  logic [  5:0] align_amount;
  logic [ 55:0] aligned;
  logic [ 55:0] big_frame;
  logic [ 56:0] sum;

  logic         s2_sign;
  logic [ 10:0] s2_exp;
  logic [ 56:0] s2_sum;
  logic         s2_nan;
  logic         s2_inf;
  logic         s2_inf_sign;

  assign align_amount = (s1_diff > 11'd63) ? 6'd63 : s1_diff[5:0];
  assign align_wide = {s1_small_sig, 64'b0} >> align_amount;
  assign aligned = {align_wide[116:62], align_wide[61:0] != '0};
  assign big_frame = {s1_big_sig, 3'b0};
  assign sum = s1_eop ? {1'b0, big_frame} - {1'b0, aligned} : {1'b0, big_frame} + {1'b0, aligned};

  always_ff @(posedge clk) begin
    if (clear) begin
      s2_sign <= '0;
      s2_exp <= '0;
      s2_sum <= '0;
      s2_nan <= '0;
      s2_inf <= '0;
      s2_inf_sign <= '0;
    end else begin
      // an exact zero difference is +0, only -0 + -0 keeps the sign
      s2_sign <= (sum == '0) ? (s1_sign && !s1_eop) : s1_sign;
      s2_exp <= s1_exp;
      s2_sum <= sum;
      s2_nan <= s1_nan;
      s2_inf <= s1_inf;
      s2_inf_sign <= s1_inf_sign;
    end
  end

  // stage 3: normalize, never below the smallest normal exponent
  logic [ 6:0] lead_zeros;
  logic [10:0] shift_limit;
  logic [ 5:0] left_amount;

  logic        s3_sign;
  logic [55:0] s3_norm;
  logic [11:0] s3_exp;
  logic        s3_nan;
  logic        s3_inf;
  logic        s3_inf_sign;

  assign lead_zeros  = fp_lzc64({s2_sum[55:0], 8'hff});
  assign shift_limit = s2_exp - 11'd1;
  assign left_amount = (11'(lead_zeros) > shift_limit) ? shift_limit[5:0] : lead_zeros[5:0];

  always_ff @(posedge clk) begin
    if (clear) begin
      s3_sign <= '0;
      s3_norm <= '0;
      s3_exp <= '0;
      s3_nan <= '0;
      s3_inf <= '0;
      s3_inf_sign <= '0;
    end else begin
      s3_sign <= s2_sign;
      if (s2_sum[56]) begin
        s3_norm <= {s2_sum[56:2], s2_sum[1] | s2_sum[0]};
        s3_exp  <= {1'b0, s2_exp} + 12'd1;
      end else begin
        s3_norm <= s2_sum[55:0] << left_amount;
        s3_exp  <= {1'b0, s2_exp} - 12'(left_amount);
      end
      s3_nan <= s2_nan;
      s3_inf <= s2_inf;
      s3_inf_sign <= s2_inf_sign;
    end
  end

  // stage 4: round to nearest even and pack
  logic        round_up;
  logic [10:0] exp_field;
  logic [62:0] packed_value;

  assign round_up = s3_norm[2] && (s3_norm[3] || s3_norm[1] || s3_norm[0]);
  assign exp_field = s3_norm[55] ? s3_exp[10:0] : 11'd0;
  assign packed_value = {exp_field, s3_norm[54:3]} + 63'(round_up);

  always_ff @(posedge clk) begin
    if (clear) begin
      y <= '0;
    end else begin
      if (s3_nan) y <= RF_FP_QNAN;
      else if (s3_inf) y <= {s3_inf_sign, RF_FP_EXP_MAX, 52'b0};
      else if (s3_exp >= 12'(RF_FP_EXP_MAX)) y <= {s3_sign, RF_FP_EXP_MAX, 52'b0};
      else y <= {s3_sign, packed_value};
    end
  end

endmodule
