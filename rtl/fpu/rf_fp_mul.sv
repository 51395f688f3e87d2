module rf_fp_mul
  import rf_fp_pkg::*;
(
    input  logic        clk,
    input  logic        clear,
    input  logic [63:0] a,
    input  logic [63:0] b,
    output logic [63:0] y
);

  localparam int unsigned CHUNK_W = 14;
  localparam int unsigned CHUNKS = 4;
  localparam int unsigned PP_W = 2 * CHUNK_W;
  localparam int unsigned ROW_W = 106;

  typedef logic [ROW_W-1:0] row_t;

  function automatic logic [2*ROW_W-1:0] compress_3to2(row_t first, row_t second, row_t third);
    row_t carry;
    carry = ((first & second) | (first & third) | (second & third)) << 1;
    return {first ^ second ^ third, carry};
  endfunction

  function automatic logic [2*ROW_W-1:0] compress_4to2(row_t first, row_t second, row_t third,
                                                       row_t fourth);
    logic [2*ROW_W-1:0] partial;
    partial = compress_3to2(first, second, third);
    return compress_3to2(partial[2*ROW_W-1:ROW_W], partial[ROW_W-1:0], fourth);
  endfunction

  // stage 1: specials and normalization of subnormal significands
  logic        [ 6:0] a_zeros;
  logic        [ 6:0] b_zeros;
  rf_fp_wexp_t        a_exp;
  rf_fp_wexp_t        b_exp;
  logic               inf_times_zero;
  logic               in_nan;

  logic               s1_sign;
  logic        [55:0] s1_a_sig;
  logic        [55:0] s1_b_sig;
  rf_fp_wexp_t        s1_exp;
  logic               s1_nan;
  logic               s1_inf;
  logic               s1_zero;

  assign a_zeros = fp_lzc64({fp_sig(a), 11'h7ff});
  assign b_zeros = fp_lzc64({fp_sig(b), 11'h7ff});
  assign a_exp = rf_fp_wexp_t'(fp_exp_eff(a)) - rf_fp_wexp_t'(a_zeros);
  assign b_exp = rf_fp_wexp_t'(fp_exp_eff(b)) - rf_fp_wexp_t'(b_zeros);
  assign inf_times_zero = (fp_is_inf(a) && fp_is_zero(b)) || (fp_is_inf(b) && fp_is_zero(a));
  assign in_nan = fp_is_nan(a) || fp_is_nan(b) || inf_times_zero;

  always_ff @(posedge clk) begin
    if (clear) begin
      s1_sign  <= '0;
      s1_a_sig <= '0;
      s1_b_sig <= '0;
      s1_exp   <= '0;
      s1_nan   <= '0;
      s1_inf   <= '0;
      s1_zero  <= '0;
    end else begin
      s1_sign  <= a[63] ^ b[63];
      s1_a_sig <= {3'b0, fp_sig(a) << a_zeros[5:0]};
      s1_b_sig <= {3'b0, fp_sig(b) << b_zeros[5:0]};
      s1_exp   <= a_exp + b_exp - rf_fp_wexp_t'(1023);
      s1_nan   <= in_nan;
      s1_inf   <= fp_is_inf(a) || fp_is_inf(b);
      s1_zero  <= fp_is_zero(a) || fp_is_zero(b);
    end
  end

  // stage 2: sixteen 14 x 14 partial products
  logic        [PP_W-1:0] s2_pp   [CHUNKS][CHUNKS];
  logic                   s2_sign;
  rf_fp_wexp_t            s2_exp;
  logic                   s2_nan;
  logic                   s2_inf;
  logic                   s2_zero;

  always_ff @(posedge clk) begin
    if (clear) begin
      s2_pp   <= '{default: '0};
      s2_sign <= '0;
      s2_exp  <= '0;
      s2_nan  <= '0;
      s2_inf  <= '0;
      s2_zero <= '0;
    end else begin
      for (int i = 0; i < CHUNKS; i++) begin
        for (int j = 0; j < CHUNKS; j++) begin
          s2_pp[i][j] <= PP_W'(s1_a_sig[i*CHUNK_W+:CHUNK_W]) * PP_W'(s1_b_sig[j*CHUNK_W+:CHUNK_W]);
        end
      end
      s2_sign <= s1_sign;
      s2_exp  <= s1_exp;
      s2_nan  <= s1_nan;
      s2_inf  <= s1_inf;
      s2_zero <= s1_zero;
    end
  end

  // stage 3: carry-save tree down to two rows, modulo 2^106 because the product is below it
  row_t pp_rows[CHUNKS*CHUNKS];
  row_t level1[8];
  row_t level2[4];
  logic [2*ROW_W-1:0] level3;

  always_comb begin
    for (int i = 0; i < CHUNKS; i++) begin
      for (int j = 0; j < CHUNKS; j++) begin
        pp_rows[i*CHUNKS+j] = row_t'(s2_pp[i][j]) << (CHUNK_W * (i + j));
      end
    end
    for (int k = 0; k < 4; k++) begin
      {level1[2*k], level1[2*k+1]} =
          compress_4to2(pp_rows[4*k], pp_rows[4*k+1], pp_rows[4*k+2], pp_rows[4*k+3]);
    end
    for (int k = 0; k < 2; k++) begin
      {level2[2*k], level2[2*k+1]} =
          compress_4to2(level1[4*k], level1[4*k+1], level1[4*k+2], level1[4*k+3]);
    end
    level3 = compress_4to2(level2[0], level2[1], level2[2], level2[3]);
  end

  row_t        s3_sum;
  row_t        s3_carry;
  logic        s3_sign;
  rf_fp_wexp_t s3_exp;
  logic        s3_nan;
  logic        s3_inf;
  logic        s3_zero;

  always_ff @(posedge clk) begin
    if (clear) begin
      s3_sum   <= '0;
      s3_carry <= '0;
      s3_sign  <= '0;
      s3_exp   <= '0;
      s3_nan   <= '0;
      s3_inf   <= '0;
      s3_zero  <= '0;
    end else begin
      s3_sum   <= level3[2*ROW_W-1:ROW_W];
      s3_carry <= level3[ROW_W-1:0];
      s3_sign  <= s2_sign;
      s3_exp   <= s2_exp;
      s3_nan   <= s2_nan;
      s3_inf   <= s2_inf;
      s3_zero  <= s2_zero;
    end
  end

  // stage 4: carry-select final addition in two halves
  logic [56:0] low_half;
  logic [49:0] high_plain;
  logic [49:0] high_carry;

  assign low_half   = {1'b0, s3_sum[55:0]} + {1'b0, s3_carry[55:0]};
  assign high_plain = s3_sum[ROW_W-1:56] + s3_carry[ROW_W-1:56];
  assign high_carry = s3_sum[ROW_W-1:56] + s3_carry[ROW_W-1:56] + 50'd1;

  logic        [105:0] s4_product;
  logic                s4_sign;
  rf_fp_wexp_t         s4_exp;
  logic                s4_nan;
  logic                s4_inf;
  logic                s4_zero;

  always_ff @(posedge clk) begin
    if (clear) begin
      s4_product <= '0;
      s4_sign <= '0;
      s4_exp <= '0;
      s4_nan <= '0;
      s4_inf <= '0;
      s4_zero <= '0;
    end else begin
      s4_product <= {low_half[56] ? high_carry : high_plain, low_half[55:0]};
      s4_sign <= s3_sign;
      s4_exp <= s3_exp;
      s4_nan <= s3_nan;
      s4_inf <= s3_inf;
      s4_zero <= s3_zero;
    end
  end

  // stage 5: one-bit normalization, gradual underflow, rounding
  logic [105:0] norm;
  rf_fp_wexp_t norm_exp;
  logic [55:0] frame;

  assign norm = s4_product[105] ? s4_product : {s4_product[104:0], 1'b0};
  assign norm_exp = s4_product[105] ? s4_exp + rf_fp_wexp_t'(1) : s4_exp;
  assign frame = {norm[105:51], norm[50:0] != '0};

  always_ff @(posedge clk) begin
    if (clear) begin
      y <= '0;
    end else begin
      if (s4_nan) y <= RF_FP_QNAN;
      else if (s4_inf) y <= {s4_sign, RF_FP_EXP_MAX, 52'b0};
      else if (s4_zero) y <= {s4_sign, 63'b0};
      else y <= fp_round(s4_sign, norm_exp, frame);
    end
  end

endmodule
