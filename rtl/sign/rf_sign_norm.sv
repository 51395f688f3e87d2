module rf_sign_norm #(
    parameter int unsigned NORM_W = 48
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic flush,
    input logic take,
    input logic s2,
    input logic signed [31:0] value,
    input logic [15:0] half_q,
    output logic busy,
    output logic [NORM_W-1:0] sum,
    output logic over,
    output logic s2_bad
);

  logic wide;
  logic [15:0] magnitude;
  logic stage;
  logic [15:0] stage_abs;
  logic square_valid;
  logic [31:0] square;

  // a value past 16 bits only marks the norm as over the bound
  assign wide = (value > 32'sd65535) || (value < -32'sd65535);
  assign magnitude = value[31] ? 16'(-value) : 16'(value);
  assign busy = stage || square_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= 1'b0;
      stage_abs <= '0;
      square_valid <= 1'b0;
      square <= '0;
      sum <= '0;
      over <= 1'b0;
      s2_bad <= 1'b0;
    end else if (flush) begin
      stage <= 1'b0;
      stage_abs <= '0;
      square_valid <= 1'b0;
      square <= '0;
      sum <= '0;
      over <= 1'b0;
      s2_bad <= 1'b0;
    end else begin
      stage <= take;
      stage_abs <= magnitude;
      square_valid <= stage;
      square <= 32'(stage_abs) * 32'(stage_abs);
      if (clear) begin
        sum <= '0;
        over <= 1'b0;
        s2_bad <= 1'b0;
      end else begin
        if (square_valid) sum <= sum + NORM_W'(square);
        if (take && wide) over <= 1'b1;
        if (take && s2 && (wide || magnitude > half_q)) s2_bad <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !busy && !take);
`endif

endmodule
