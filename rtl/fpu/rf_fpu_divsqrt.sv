module rf_fpu_divsqrt
  import rf_fp_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    input  logic        start,
    input  logic        start_sqrt,
    input  logic [63:0] start_a,
    input  logic [63:0] start_b,
    output logic        busy,
    output logic        done,
    output logic [63:0] result
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PREP,
    ST_ITER,
    ST_ROUND
  } state_e;

  state_e state;
  logic [4:0] steps_left;
  logic is_sqrt;
  logic [63:0] in_a;
  logic [63:0] in_b;

  // operand decode and normalization of subnormal significands
  logic [6:0] a_zeros;
  logic [6:0] b_zeros;
  logic [52:0] a_sig;
  logic [52:0] b_sig;
  rf_fp_wexp_t a_exp;
  rf_fp_wexp_t b_exp;
  rf_fp_wexp_t sqrt_unbiased;
  logic prep_nan;
  logic prep_inf;
  logic prep_zero;

  assign a_zeros = fp_lzc64({fp_sig(in_a), 11'h7ff});
  assign b_zeros = fp_lzc64({fp_sig(in_b), 11'h7ff});
  assign a_sig = fp_sig(in_a) << a_zeros[5:0];
  assign b_sig = fp_sig(in_b) << b_zeros[5:0];
  assign a_exp = rf_fp_wexp_t'(fp_exp_eff(in_a)) - rf_fp_wexp_t'(a_zeros);
  assign b_exp = rf_fp_wexp_t'(fp_exp_eff(in_b)) - rf_fp_wexp_t'(b_zeros);
  assign sqrt_unbiased = a_exp - rf_fp_wexp_t'(1023);

  always_comb begin
    if (is_sqrt) begin
      prep_nan  = fp_is_nan(in_a) || (in_a[63] && !fp_is_zero(in_a));
      prep_inf  = fp_is_inf(in_a);
      prep_zero = fp_is_zero(in_a);
    end else begin
      prep_nan = fp_is_nan(in_a) || fp_is_nan(in_b) || (fp_is_zero(in_a) && fp_is_zero(in_b)) ||
          (fp_is_inf(in_a) && fp_is_inf(in_b));
      prep_inf = fp_is_inf(in_a) || fp_is_zero(in_b);
      prep_zero = fp_is_zero(in_a) || fp_is_inf(in_b);
    end
  end

  // iteration registers
  logic               sign;
  rf_fp_wexp_t        exp;
  logic               special_nan;
  logic               special_inf;
  logic               special_zero;
  logic        [56:0] remainder;
  logic        [52:0] divisor;
  logic        [54:0] divisor3;
  logic        [54:0] quotient;
  logic        [59:0] root_rem;
  logic        [53:0] root;
  logic        [55:0] root3;
  logic        [55:0] root3_inc;
  logic        [55:0] radicand;

  // radix-4 division step, the three multiples are compared in parallel
  logic        [57:0] div_try1;
  logic        [57:0] div_try2;
  logic        [57:0] div_try3;
  logic        [ 1:0] div_digit;
  logic        [56:0] div_next;

  assign div_try1 = {1'b0, remainder} - {5'b0, divisor};
  assign div_try2 = {1'b0, remainder} - {4'b0, divisor, 1'b0};
  assign div_try3 = {1'b0, remainder} - {3'b0, divisor3};

  always_comb begin
    if (!div_try3[57]) begin
      div_digit = 2'd3;
      div_next  = div_try3[56:0];
    end else if (!div_try2[57]) begin
      div_digit = 2'd2;
      div_next  = div_try2[56:0];
    end else if (!div_try1[57]) begin
      div_digit = 2'd1;
      div_next  = div_try1[56:0];
    end else begin
      div_digit = 2'd0;
      div_next  = remainder;
    end
  end

  // radix-4 square root step, 3 * root and 3 * root + 1 are kept so every trial is a concatenation
  logic [59:0] sqrt_shifted;
  logic [60:0] sqrt_try1;
  logic [60:0] sqrt_try2;
  logic [60:0] sqrt_try3;
  logic [ 1:0] sqrt_digit;
  logic [59:0] sqrt_next;
  logic [55:0] root3_plus2;
  logic [55:0] root3_next;
  logic [55:0] root3_inc_next;

  assign sqrt_shifted = {root_rem[55:0], radicand[55:52]};
  assign sqrt_try1 = {1'b0, sqrt_shifted} - {4'b0, root, 3'b001};
  assign sqrt_try2 = {1'b0, sqrt_shifted} - {3'b0, root, 4'b0100};
  assign sqrt_try3 = {1'b0, sqrt_shifted} - {2'b0, root3_inc, 3'b001};
  assign root3_plus2 = root3_inc + 56'd1;

  always_comb begin
    if (!sqrt_try3[60]) begin
      sqrt_digit = 2'd3;
      sqrt_next = sqrt_try3[59:0];
      root3_next = 56'({root3_plus2, 2'b01});
      root3_inc_next = 56'({root3_plus2, 2'b10});
    end else if (!sqrt_try2[60]) begin
      sqrt_digit = 2'd2;
      sqrt_next = sqrt_try2[59:0];
      root3_next = 56'({root3_inc, 2'b10});
      root3_inc_next = 56'({root3_inc, 2'b11});
    end else if (!sqrt_try1[60]) begin
      sqrt_digit = 2'd1;
      sqrt_next = sqrt_try1[59:0];
      root3_next = 56'({root3, 2'b11});
      root3_inc_next = 56'({root3_inc, 2'b00});
    end else begin
      sqrt_digit = 2'd0;
      sqrt_next = sqrt_shifted;
      root3_next = 56'({root3, 2'b00});
      root3_inc_next = 56'({root3, 2'b01});
    end
  end

  // final rounding
  logic [55:0] frame;
  rf_fp_wexp_t round_exp;
  logic [63:0] rounded;

  always_comb begin
    if (is_sqrt) begin
      frame = {root, 1'b0, root_rem != '0};
      round_exp = exp;
    end else if (quotient[54]) begin
      frame = {quotient[54:0], remainder != '0};
      round_exp = exp + rf_fp_wexp_t'(1);
    end else begin
      frame = {quotient[53:0], 1'b0, remainder != '0};
      round_exp = exp;
    end
    rounded = fp_round(sign, round_exp, frame);
    if (special_nan) rounded = RF_FP_QNAN;
    else if (special_inf) rounded = {sign, RF_FP_EXP_MAX, 52'b0};
    else if (special_zero) rounded = {sign, 63'b0};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      steps_left <= '0;
      is_sqrt <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        ST_IDLE: begin
          if (start) begin
            state   <= ST_PREP;
            is_sqrt <= start_sqrt;
          end
        end
        ST_PREP: begin
          state <= ST_ITER;
          steps_left <= is_sqrt ? 5'(RF_FP_SQRT_STEPS - 1) : 5'(RF_FP_DIV_STEPS - 1);
        end
        ST_ITER: begin
          if (steps_left == '0) state <= ST_ROUND;
          steps_left <= steps_left - 5'd1;
        end
        ST_ROUND: begin
          state <= ST_IDLE;
          done  <= 1'b1;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      in_a <= '0;
      in_b <= '0;
      special_nan <= '0;
      special_inf <= '0;
      special_zero <= '0;
      quotient <= '0;
      remainder <= '0;
      divisor <= '0;
      divisor3 <= '0;
      root_rem <= '0;
      root <= '0;
      root3 <= '0;
      root3_inc <= '0;
      sign <= '0;
      exp <= '0;
      radicand <= '0;
      result <= '0;
    end else begin
      if (state == ST_IDLE && start) begin
        in_a <= start_a;
        in_b <= start_b;
      end

      if (state == ST_PREP) begin
        special_nan <= prep_nan;
        special_inf <= prep_inf;
        special_zero <= prep_zero;
        quotient <= '0;
        remainder <= {4'b0, a_sig};
        divisor <= b_sig;
        divisor3 <= {2'b0, b_sig} + {1'b0, b_sig, 1'b0};
        root_rem <= '0;
        root <= '0;
        root3 <= '0;
        root3_inc <= 56'd1;
        if (is_sqrt) begin
          sign <= in_a[63];
          // an odd exponent moves one bit into the radicand so the root exponent is exact
          exp <= (sqrt_unbiased >>> 1) + rf_fp_wexp_t'(1023);
          radicand <= sqrt_unbiased[0] ? {a_sig, 3'b0} : {1'b0, a_sig, 2'b0};
        end else begin
          sign <= in_a[63] ^ in_b[63];
          exp <= a_exp - b_exp + rf_fp_wexp_t'(1022);
          radicand <= '0;
        end
      end

      if (state == ST_ITER) begin
        if (is_sqrt) begin
          root_rem <= sqrt_next;
          root <= {root[51:0], sqrt_digit};
          root3 <= root3_next;
          root3_inc <= root3_inc_next;
          radicand <= {radicand[51:0], 4'b0};
        end else begin
          remainder <= 57'({div_next, 2'b0});
          quotient  <= 55'({quotient, div_digit});
        end
      end

      if (state == ST_ROUND) result <= rounded;
    end
  end

  assign busy = (state != ST_IDLE);

endmodule
