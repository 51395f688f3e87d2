module rf_ntru_msub_digits (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic idle,

    input rf_ntru_pkg::msub_term_t term,
    input logic [rf_pkg::RF_LOGN_LIMIT-1:0] index,
    input logic multiply,
    input logic operand,
    input logic top,
    input rf_ntru_pkg::row_addr_t group,
    input logic [3:0] logn,
    input logic [2:0] coefs,
    input rf_ntru_pkg::row_t factor_issue,
    input logic [rf_ntru_pkg::ROW_WORDS-1:0] sign_issue,
    input rf_ntru_pkg::row_t current,
    input rf_ntru_pkg::row_t next,
    input logic [$clog2(rf_ntru_pkg::DIGIT_W)-1:0] remainder,

    output logic shifted_valid,
    output logic [rf_ntru_pkg::ROW_WORDS-1:0][rf_ntru_pkg::DIGIT_W-1:0] shifted
);

  import rf_ntru_pkg::*;

  localparam int unsigned MULS = ROW_WORDS;
  localparam int unsigned REMAINDER_W = $clog2(DIGIT_W);
  localparam int unsigned ACC_W = 44;
  localparam int unsigned CARRY_W = ACC_W + 1 - DIGIT_W;
  localparam int unsigned PRODUCT_W = 2 * DIGIT_W;
  localparam int unsigned MUL_LATENCY = 4;

  typedef logic [DIGIT_W-1:0] digit_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [CARRY_W-1:0] carry_t;

  // operands: |k_i| against the word of f that lands on each coefficient of the row, with the
  // signs of k_i, of the top word of f and of the wrap of c - i below 0

  digit_t [MULS-1:0] mul_a;
  digit_t [MULS-1:0] mul_b;
  logic [MULS-1:0] mul_negate;
  msub_term_t issued;

  always_ff @(posedge clk) begin
    for (int unsigned u = 0; u < MULS; u++) begin
      logic [1:0] offset;
      digit_t factor_digit;
      logic factor_negative;
      digit_t factor_magnitude;
      digit_t digit;
      logic negative;
      logic wrap;
      offset = 2'(u) - index[1:0];
      factor_digit = digit_t'(factor_issue[index[1:0]]);
      factor_negative = sign_issue[index[1:0]];
      factor_magnitude = factor_negative ? digit_t'(-factor_digit) : factor_digit;
      if (!multiply) digit = digit_t'(current[u]);
      else if (logn < 4'd2) digit = digit_t'(current[offset&2'((1<<logn)-1)]);
      else if (2'(u) >= index[1:0]) digit = digit_t'(current[offset]);
      else digit = digit_t'(next[offset]);
      negative = top && digit[DIGIT_W-1];
      wrap = 32'(index) > ((logn >= 4'd2) ? 32'({group, 2'(u)}) : 32'(u));
      mul_a[u] <= '0;
      mul_b[u] <= '0;
      mul_negate[u] <= 1'b0;
      if (term.valid && 3'(u) < coefs && multiply) begin
        mul_a[u] <= factor_magnitude;
        mul_b[u] <= negative ? digit_t'(-digit) : digit;
        mul_negate[u] <= factor_negative ^ wrap ^ negative;
      end else if (term.valid && 3'(u) < coefs && operand) begin
        mul_a[u] <= digit_t'(1);
        mul_b[u] <= negative ? digit_t'(-digit) : digit;
        mul_negate[u] <= negative;
      end
    end
    if (idle) begin
      mul_a <= '0;
      mul_b <= '0;
      mul_negate <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issued <= '0;
    else if (flush || idle) issued <= '0;
    else issued <= term;
  end

  // exact word products

  logic [MULS-1:0] product_valid;
  logic [MULS-1:0][PRODUCT_W-1:0] product;

  for (genvar u = 0; u < MULS; u++) begin : g_mul
    rf_ntru_msub_mul u_mul (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(issued.valid),
        .a(mul_a[u]),
        .b(mul_b[u]),
        .out_valid(product_valid[u]),
        .product(product[u])
    );
  end

  msub_term_t [MUL_LATENCY-1:0] flag_pipe;
  logic [MUL_LATENCY-1:0][MULS-1:0] negate_pipe;
  msub_term_t landed;
  logic [MULS-1:0] landed_negate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_pipe   <= '0;
      negate_pipe <= '0;
    end else if (flush || idle) begin
      flag_pipe   <= '0;
      negate_pipe <= '0;
    end else begin
      flag_pipe[0]   <= issued;
      negate_pipe[0] <= mul_negate;
      for (int unsigned s = 1; s < MUL_LATENCY; s++) begin
        flag_pipe[s]   <= flag_pipe[s-1];
        negate_pipe[s] <= negate_pipe[s-1];
      end
    end
  end

  assign landed = flag_pipe[MUL_LATENCY-1];
  assign landed_negate = negate_pipe[MUL_LATENCY-1];

  // column sums of the low and high halves of the products

  acc_t [MULS-1:0] sum_low;
  acc_t [MULS-1:0] sum_high;
  logic closed_valid;
  logic closed_first;

  always_ff @(posedge clk) begin
    for (int unsigned u = 0; u < MULS; u++) begin
      acc_t low;
      acc_t high;
      low  = acc_t'(product[u][DIGIT_W-1:0]);
      high = acc_t'(product[u][PRODUCT_W-1:DIGIT_W]);
      if (landed.valid) begin
        sum_low[u] <= (landed.first ? acc_t'(0) : sum_low[u]) +
            (low ^ {ACC_W{landed_negate[u]}}) + acc_t'(landed_negate[u]);
        sum_high[u] <= (landed.first ? acc_t'(0) : sum_high[u]) +
            (high ^ {ACC_W{landed_negate[u]}}) + acc_t'(landed_negate[u]);
      end
    end
    if (idle) begin
      sum_low  <= '0;
      sum_high <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_valid <= 1'b0;
      closed_first <= 1'b0;
    end else if (flush || idle) begin
      closed_valid <= 1'b0;
      closed_first <= 1'b0;
    end else begin
      closed_valid <= landed.valid && landed.last;
      closed_first <= landed.group_first;
    end
  end

  // digits of k f (or b): column sum plus the high half of the column below, plus the carry,
  // then the bit offset of the shift

  acc_t [MULS-1:0] column;
  acc_t [MULS-1:0] high_below;
  carry_t [MULS-1:0] carry;
  digit_t [MULS-1:0] digit;
  digit_t [MULS-1:0] digit_below;
  logic columned_valid;
  logic columned_first;
  logic digited_valid;
  logic digited_first;

  always_ff @(posedge clk) begin
    for (int unsigned u = 0; u < MULS; u++) begin
      if (closed_valid) begin
        column[u] <= sum_low[u] + (closed_first ? acc_t'(0) : high_below[u]);
        high_below[u] <= sum_high[u];
      end
      if (columned_valid) begin
        logic signed [ACC_W:0] total;
        total = $signed({column[u][ACC_W-1], column[u]}) +
            (columned_first ? '0 : (ACC_W + 1)'(carry[u]));
        digit[u] <= total[DIGIT_W-1:0];
        carry[u] <= carry_t'(total >>> DIGIT_W);
      end
      if (digited_valid) begin
        logic [PRODUCT_W-1:0] pair;
        pair = {digit[u], digited_first ? digit_t'(0) : digit_below[u]};
        shifted[u] <= digit_t'(pair >> (REMAINDER_W'(DIGIT_W) - remainder));
        digit_below[u] <= digit[u];
      end
    end
    if (idle) begin
      column <= '0;
      high_below <= '0;
      carry <= '0;
      digit <= '0;
      digit_below <= '0;
      shifted <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      columned_valid <= 1'b0;
      columned_first <= 1'b0;
      digited_valid  <= 1'b0;
      digited_first  <= 1'b0;
      shifted_valid  <= 1'b0;
    end else if (flush || idle) begin
      columned_valid <= 1'b0;
      columned_first <= 1'b0;
      digited_valid  <= 1'b0;
      digited_first  <= 1'b0;
      shifted_valid  <= 1'b0;
    end else begin
      columned_valid <= closed_valid;
      columned_first <= closed_first;
      digited_valid  <= columned_valid;
      digited_first  <= columned_first;
      shifted_valid  <= digited_valid;
    end
  end

`ifndef SYNTHESIS
  a_product_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    landed.valid |-> product_valid == '1);
  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) idle && $past(
      idle
  ) |-> mul_a == '0 && mul_b == '0 && sum_low == '0 && sum_high == '0 && carry == '0 &&
      shifted == '0);
`endif

endmodule
