module rf_ntt_modmul #(
    parameter int unsigned A_W = rf_pkg::RF_Q_W
) (
    input logic clk,
    input logic [rf_pkg::RF_Q_W-1:0] q,
    input logic [31:0] barrett,
    input logic [A_W-1:0] a,
    input logic [rf_pkg::RF_Q_W-1:0] b,
    output logic [A_W+rf_pkg::RF_Q_W-1:0] product,
    output logic [rf_pkg::RF_Q_W-1:0] result
);

  localparam int unsigned Q_W = rf_pkg::RF_Q_W;
  localparam int unsigned X_W = A_W + Q_W;
  localparam int unsigned R_W = Q_W + 1;

  logic [ X_W-1:0] full;
  logic [ X_W-1:0] full_late;
  logic [X_W+31:0] scaled;
  logic [ Q_W-1:0] quotient;
  logic [ R_W-1:0] rest;
  logic [ R_W-1:0] rest_less_q;

  // barrett with m = floor(2^32 / q): the quotient is low by at most one, so
  // the remainder lies in [0, 2q) and fits 15 bits
  assign scaled = X_W'(full) * (X_W + 32)'(barrett);
  assign rest = R_W'(full_late) - R_W'(quotient) * R_W'(q);
  assign rest_less_q = rest - R_W'(q);

  always_ff @(posedge clk) begin
    full <= X_W'(a) * X_W'(b);
    full_late <= full;
    quotient <= Q_W'(scaled >> 32);
    product <= full_late;
    result <= rest_less_q[R_W-1] ? rest[Q_W-1:0] : rest_less_q[Q_W-1:0];
  end

endmodule
