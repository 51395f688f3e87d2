module rf_ntru_mont (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic in_valid,
    input rf_ntru_pkg::word_t a,
    input rf_ntru_pkg::word_t b,
    input rf_ntru_pkg::word_t p,
    input rf_ntru_pkg::word_t p0i,

    output logic out_valid,
    output rf_ntru_pkg::word_t y
);

  import rf_ntru_pkg::*;

  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned PRODUCT_W = 2 * WORD_W;

  typedef logic [HALF_W-1:0] half_t;
  typedef logic [WORD_W-1:0] partial_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  // the modulus rides along with its operands, so a lane may change primes between issues
  word_t p_q[MONT_LATENCY-1];
  word_t p0i_q[2];
  logic [MONT_LATENCY-1:0] valid_q;

  // stage 1: partial products of a b

  partial_t ab_low;
  partial_t ab_cross_a;
  partial_t ab_cross_b;
  partial_t ab_high;

  always_ff @(posedge clk) begin
    ab_low <= partial_t'(half_t'(a)) * partial_t'(half_t'(b));
    ab_cross_a <= partial_t'(half_t'(a)) * partial_t'(half_t'(b >> HALF_W));
    ab_cross_b <= partial_t'(half_t'(a >> HALF_W)) * partial_t'(half_t'(b));
    ab_high <= partial_t'(half_t'(a >> HALF_W)) * partial_t'(half_t'(b >> HALF_W));
  end

  // stage 2: t = a b

  product_t t_q;

  always_ff @(posedge clk) begin
    t_q <= product_t'(ab_low) + (product_t'(ab_cross_a) << HALF_W) +
      (product_t'(ab_cross_b) << HALF_W) + (product_t'(ab_high) << WORD_W);
  end

  // stage 3: m = t p0i mod 2^32, of which only the low half of the cross products is needed

  half_t t_low;
  half_t t_mid;
  half_t q_low;
  half_t q_high;
  partial_t m_low_product;
  half_t m_high;
  word_t m_q;
  product_t t_qq;

  assign t_low = half_t'(t_q);
  assign t_mid = half_t'(t_q >> HALF_W);
  assign q_low = half_t'(p0i_q[1]);
  assign q_high = half_t'(p0i_q[1] >> HALF_W);
  assign m_low_product = partial_t'(t_low) * partial_t'(q_low);
  assign m_high = half_t'(m_low_product >> HALF_W) + half_t'(t_low * q_high) + half_t'(t_mid * q_low);

  always_ff @(posedge clk) begin
    m_q  <= {m_high, half_t'(m_low_product)};
    t_qq <= t_q;
  end

  // stage 4: partial products of m p

  partial_t mp_low;
  partial_t mp_cross_a;
  partial_t mp_cross_b;
  partial_t mp_high;
  product_t t_qqq;

  always_ff @(posedge clk) begin
    mp_low <= partial_t'(half_t'(m_q)) * partial_t'(half_t'(p_q[2]));
    mp_cross_a <= partial_t'(half_t'(m_q)) * partial_t'(half_t'(p_q[2] >> HALF_W));
    mp_cross_b <= partial_t'(half_t'(m_q >> HALF_W)) * partial_t'(half_t'(p_q[2]));
    mp_high <= partial_t'(half_t'(m_q >> HALF_W)) * partial_t'(half_t'(p_q[2] >> HALF_W));
    t_qqq <= t_qq;
  end

  // stage 5: u = (t + m p) / 2^32, below 2p because a and b are below p

  product_t sum;
  word_t u_q;

  assign sum = t_qqq + product_t'(mp_low) + (product_t'(mp_cross_a) << HALF_W) +
    (product_t'(mp_cross_b) << HALF_W) + (product_t'(mp_high) << WORD_W);

  always_ff @(posedge clk) u_q <= word_t'(sum >> WORD_W);

  // stage 6: final subtraction

  logic [WORD_W:0] less;

  assign less = {1'b0, u_q} - {1'b0, p_q[MONT_LATENCY-2]};

  always_ff @(posedge clk) y <= less[WORD_W] ? u_q : less[WORD_W-1:0];

  // modulus and valid pipes

  always_ff @(posedge clk) begin
    p_q[0]   <= p;
    p0i_q[0] <= p0i;
    p0i_q[1] <= p0i_q[0];
    for (int unsigned s = 1; s < MONT_LATENCY - 1; s++) p_q[s] <= p_q[s-1];
  end

  // a clear drops every product in flight, including one issued in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else if (clear) valid_q <= '0;
    else valid_q <= {valid_q[MONT_LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_q[MONT_LATENCY-1];

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !clear ##1 !clear [* MONT_LATENCY - 1] |=> out_valid);
  a_issued :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, MONT_LATENCY));
  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !out_valid [* MONT_LATENCY]);
  a_operands :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> a < p && b < p && p[0] && p < 32'h8000_0000 && p * p0i == 32'hFFFF_FFFF);
`endif

endmodule
