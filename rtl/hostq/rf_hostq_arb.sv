module rf_hostq_arb #(
    parameter int unsigned N = rf_pkg::RF_QUEUES,
    localparam int unsigned SEL_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] request,
    input logic weighted,
    input logic [N-1:0][7:0] weights,
    input logic advance,
    output logic [N-1:0] grant,
    output logic [SEL_W-1:0] grant_index
);

  logic [SEL_W-1:0] turn;
  logic [7:0] used;
  logic [7:0] turn_weight;
  logic turn_keeps;
  logic [SEL_W-1:0] lowest;
  logic lowest_found;
  logic [SEL_W-1:0] rotated;
  logic rotated_found;

  assign turn_weight = (weights[turn] == '0) ? 8'd1 : weights[turn];
  assign turn_keeps  = request[turn] && (used < turn_weight);

  // strict priority and the next waiting queue after the turn
  always_comb begin
    lowest = '0;
    lowest_found = 1'b0;
    for (int i = N - 1; i >= 0; i--) begin
      if (request[i]) begin
        lowest = SEL_W'(i);
        lowest_found = 1'b1;
      end
    end
    rotated = '0;
    rotated_found = 1'b0;
    for (int step = N; step >= 1; step--) begin
      if (request[SEL_W'(turn+SEL_W'(step))]) begin
        rotated = SEL_W'(turn + SEL_W'(step));
        rotated_found = 1'b1;
      end
    end
  end

  always_comb begin
    grant = '0;
    grant_index = '0;
    if (!weighted) begin
      grant_index   = lowest;
      grant[lowest] = lowest_found;
    end else if (turn_keeps) begin
      grant_index = turn;
      grant[turn] = 1'b1;
    end else begin
      grant_index = rotated;
      grant[rotated] = rotated_found;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn <= '0;
      used <= '0;
    end else if (advance && grant != '0 && weighted) begin
      if (grant_index == turn && turn_keeps) begin
        used <= used + 1'b1;
      end else begin
        turn <= grant_index;
        used <= 8'd1;
      end
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) |-> (grant != '0));
`endif

endmodule
