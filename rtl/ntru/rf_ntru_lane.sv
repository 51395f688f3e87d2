module rf_ntru_lane (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input rf_ntru_pkg::lane_mode_e mode,
    input rf_ntru_pkg::word_t u,
    input rf_ntru_pkg::word_t v,
    input rf_ntru_pkg::word_t w,
    input rf_ntru_pkg::word_t p,
    input rf_ntru_pkg::word_t p0i,

    output logic out_valid,
    output rf_ntru_pkg::word_t out0,
    output rf_ntru_pkg::word_t out1
);

  import rf_ntru_pkg::*;

  localparam int unsigned KEEP_STAGES = MONT_LATENCY;

  function automatic word_t mod_add(word_t x, word_t y, word_t m);
    logic [WORD_W:0] total;
    logic [WORD_W:0] less;
    total = {1'b0, x} + {1'b0, y};
    less  = total - {1'b0, m};
    return less[WORD_W] ? total[WORD_W-1:0] : less[WORD_W-1:0];
  endfunction

  function automatic word_t mod_sub(word_t x, word_t y, word_t m);
    logic [WORD_W:0] diff;
    diff = {1'b0, x} - {1'b0, y};
    return diff[WORD_W] ? diff[WORD_W-1:0] + m : diff[WORD_W-1:0];
  endfunction

  // pre stage

  word_t mul_a;
  word_t keep;
  word_t mul_a_q;
  word_t mul_b_q;
  word_t p_q;
  word_t p0i_q;
  lane_mode_e mode_q[KEEP_STAGES+1];
  word_t keep_q[KEEP_STAGES+1];
  word_t modulus_q[KEEP_STAGES+1];
  logic pre_valid;

  always_comb begin
    mul_a = u;
    keep  = u;
    unique case (mode)
      LANE_CT:  mul_a = v;
      LANE_GS: begin
        mul_a = mod_sub(u, v, p);
        keep  = mod_add(u, v, p);
      end
      LANE_MAC: keep = v;
      default:  ;
    endcase
  end

  always_ff @(posedge clk) begin
    mul_a_q <= mul_a;
    mul_b_q <= w;
    p_q <= p;
    p0i_q <= p0i;
    mode_q[0] <= mode;
    keep_q[0] <= keep;
    modulus_q[0] <= p;
    for (int unsigned s = 1; s <= KEEP_STAGES; s++) begin
      mode_q[s] <= mode_q[s-1];
      keep_q[s] <= keep_q[s-1];
      modulus_q[s] <= modulus_q[s-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pre_valid <= 1'b0;
    else pre_valid <= in_valid;
  end

  // multiply

  logic  product_valid;
  word_t product;

  rf_ntru_mont u_mont (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(pre_valid),
      .a(mul_a_q),
      .b(mul_b_q),
      .p(p_q),
      .p0i(p0i_q),
      .out_valid(product_valid),
      .y(product)
  );

  // post stage

  lane_mode_e post_mode;
  word_t kept;
  word_t modulus;

  assign post_mode = mode_q[KEEP_STAGES];
  assign kept = keep_q[KEEP_STAGES];
  assign modulus = modulus_q[KEEP_STAGES];

  always_ff @(posedge clk) begin
    out0 <= product;
    out1 <= product;
    unique case (post_mode)
      LANE_CT: begin
        out0 <= mod_add(kept, product, modulus);
        out1 <= mod_sub(kept, product, modulus);
      end
      LANE_GS:  out0 <= kept;
      LANE_MAC: out0 <= mod_add(product, kept, modulus);
      default:  ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= product_valid;
  end

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##LANE_LATENCY out_valid == $past(
      in_valid, LANE_LATENCY
  ));
  a_operands :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> u < p && v < p && w < p);
`endif

endmodule
