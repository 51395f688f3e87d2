module rf_sampz_fmul #(
    parameter type tag_t = logic [3:0]
) (
    input logic clk,
    input logic rst_n,
    input logic kill,
    input logic in_valid,
    input logic [63:0] in_a,
    input logic [63:0] in_b,
    input tag_t in_tag,
    output logic out_valid,
    output logic [63:0] out_y,
    output tag_t out_tag
);

  localparam int unsigned STAGES = rf_sampz_pkg::FMUL_LATENCY;

  logic [STAGES-1:0] valid_q;
  tag_t tag_q[STAGES];

  rf_fp_mul u_mul (
      .clk  (clk),
      .clear(kill),
      .a    (in_a),
      .b    (in_b),
      .y    (out_y)
  );

  // valid and tag pipeline beside the shared multiplier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (kill) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag;
    for (int i = 1; i < STAGES; i++) tag_q[i] <= tag_q[i-1];
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_tag   = tag_q[STAGES-1];

  // the lane schedule is built on this latency
  if (STAGES != rf_fp_pkg::RF_FP_MUL_STAGES) begin : g_latency_check
    $error("multiplier latency differs from rf_fp_mul");
  end

endmodule
