module rf_ntru_msub_mul (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [rf_ntru_pkg::DIGIT_W-1:0] a,
    input logic [rf_ntru_pkg::DIGIT_W-1:0] b,

    output logic out_valid,
    output logic [2*rf_ntru_pkg::DIGIT_W-1:0] product
);

  import rf_ntru_pkg::*;

  localparam int unsigned HALF_W = 16;
  localparam int unsigned TOP_W = DIGIT_W - HALF_W;
  localparam int unsigned PRODUCT_W = 2 * DIGIT_W;
  localparam int unsigned LATENCY = 4;

  typedef logic [HALF_W-1:0] half_t;
  typedef logic [TOP_W-1:0] top_t;

  // partial products of 16 x 16 and 15 x 16 bits

  word_t low_low;
  word_t low_high;
  word_t high_low;
  word_t high_high;

  always_ff @(posedge clk) begin
    low_low   <= word_t'(half_t'(a)) * word_t'(half_t'(b));
    low_high  <= word_t'(half_t'(a)) * word_t'(top_t'(b >> HALF_W));
    high_low  <= word_t'(top_t'(a >> HALF_W)) * word_t'(half_t'(b));
    high_high <= word_t'(top_t'(a >> HALF_W)) * word_t'(top_t'(b >> HALF_W));
  end

  // middle sum

  logic [WORD_W:0] middle;
  word_t low_low_q;
  word_t high_high_q;

  always_ff @(posedge clk) begin
    middle <= {1'b0, low_high} + {1'b0, high_low};
    low_low_q <= low_low;
    high_high_q <= high_high;
  end

  // low word, with its carry into the high word

  logic [WORD_W:0] low_sum;
  logic [WORD_W-HALF_W:0] middle_high;
  word_t high_high_qq;

  always_ff @(posedge clk) begin
    low_sum <= {1'b0, low_low_q} + {1'b0, middle[HALF_W-1:0], {HALF_W{1'b0}}};
    middle_high <= middle[WORD_W:HALF_W];
    high_high_qq <= high_high_q;
  end

  // high word

  word_t high_sum;
  word_t low_word;

  always_ff @(posedge clk) begin
    high_sum <= high_high_qq + word_t'(middle_high) + word_t'(low_sum[WORD_W]);
    low_word <= low_sum[WORD_W-1:0];
  end

  assign product = PRODUCT_W'({high_sum, low_word});

  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_pipe[LATENCY-1];

`ifndef SYNTHESIS
  a_product :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> product == PRODUCT_W'($past(
      a, LATENCY
  )) * PRODUCT_W'($past(
      b, LATENCY
  )));
`endif

endmodule
