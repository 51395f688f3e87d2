module rf_ntt_lane (
    input logic clk,
    input logic [rf_pkg::RF_Q_W-1:0] q,
    input logic [31:0] barrett,
    input rf_ntt_pkg::lane_mode_e mode,
    input logic [rf_pkg::RF_Q_W-1:0] u,
    input logic [rf_pkg::RF_Q_W-1:0] v,
    input logic [rf_pkg::RF_Q_W-1:0] w,
    output logic [rf_pkg::RF_COEF_W-1:0] out0,
    output logic [rf_pkg::RF_COEF_W-1:0] out1,
    output logic [2*rf_pkg::RF_Q_W-1:0] square
);

  import rf_ntt_pkg::*;

  localparam int unsigned Q_W = rf_pkg::RF_Q_W;
  localparam int unsigned C_W = rf_pkg::RF_COEF_W;
  localparam int unsigned MUL_STAGES = 3;

  typedef logic [Q_W-1:0] value_t;

  function automatic value_t mod_add(value_t x, value_t y, value_t m);
    logic [Q_W:0] sum;
    logic [Q_W:0] less;
    sum  = {1'b0, x} + {1'b0, y};
    less = sum - {1'b0, m};
    return less[Q_W] ? sum[Q_W-1:0] : less[Q_W-1:0];
  endfunction

  function automatic value_t mod_sub(value_t x, value_t y, value_t m);
    logic [Q_W:0] diff;
    diff = {1'b0, x} - {1'b0, y};
    return diff[Q_W] ? value_t'(diff[Q_W-1:0] + m) : diff[Q_W-1:0];
  endfunction

  // pre stage

  value_t sum;
  value_t diff;
  value_t centre_in;
  logic centre_negative;
  value_t magnitude;
  value_t mul_a;
  value_t mul_b;
  logic [C_W-1:0] keep;

  assign sum = mod_add(u, v, q);
  assign diff = mod_sub(u, v, q);
  assign centre_in = (mode == LANE_VER) ? diff : u;
  assign centre_negative = {centre_in, 1'b0} >= {1'b0, q};
  assign magnitude = centre_negative ? value_t'(q - centre_in) : centre_in;

  always_comb begin
    mul_a = u;
    mul_b = w;
    keep  = C_W'(u);
    unique case (mode)
      LANE_CT:  mul_a = v;
      LANE_GS: begin
        mul_a = diff;
        keep  = C_W'(sum);
      end
      LANE_MUL: mul_b = v;
      LANE_SUB: keep = C_W'(diff);
      LANE_VER, LANE_NORM: begin
        mul_a = magnitude;
        mul_b = magnitude;
        keep  = centre_negative ? C_W'(-magnitude) : C_W'(magnitude);
      end
      default:  ;
    endcase
  end

  lane_mode_e mode_q[MUL_STAGES+1];
  logic [C_W-1:0] keep_q[MUL_STAGES+1];
  value_t mul_a_q;
  value_t mul_b_q;

  always_ff @(posedge clk) begin
    mode_q[0] <= mode;
    keep_q[0] <= keep;
    mul_a_q   <= mul_a;
    mul_b_q   <= mul_b;
    for (int unsigned s = 1; s <= MUL_STAGES; s++) begin
      mode_q[s] <= mode_q[s-1];
      keep_q[s] <= keep_q[s-1];
    end
  end

  // multiply

  logic [2*Q_W-1:0] product;
  value_t reduced;

  rf_ntt_modmul u_mul (
      .clk(clk),
      .q(q),
      .barrett(barrett),
      .a(mul_a_q),
      .b(mul_b_q),
      .product(product),
      .result(reduced)
  );

  // post stage

  lane_mode_e post_mode;
  value_t kept;

  assign post_mode = mode_q[MUL_STAGES];
  assign kept = keep_q[MUL_STAGES][Q_W-1:0];

  always_ff @(posedge clk) begin
    out0   <= keep_q[MUL_STAGES];
    out1   <= C_W'(reduced);
    square <= product;
    unique case (post_mode)
      LANE_CT: begin
        out0 <= C_W'(mod_add(kept, reduced, q));
        out1 <= C_W'(mod_sub(kept, reduced, q));
      end
      LANE_MUL: out0 <= C_W'(reduced);
      default:  ;
    endcase
  end

endmodule
