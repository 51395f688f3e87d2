module rf_formal_sampz_sva #(
  parameter int unsigned LATENCY = rf_sampz_pkg::TRIAL_LATENCY
) (
  input logic clk,
  input logic rst_n,
  input logic kill,
  input logic start,
  input logic start_call,
  input logic result_valid,
  input logic result_call
);

  // trials started in the last LATENCY cycles, cleared by a kill
  logic [LATENCY-1:0] history;
  logic [LATENCY-1:0] call_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
      call_history <= '0;
    end else if (kill) begin
      history <= '0;
      call_history <= '0;
    end else begin
      history <= {history[LATENCY-2:0], start};
      call_history <= {call_history[LATENCY-2:0], start_call};
    end
  end

  a_fixed_latency: assert property (@(posedge clk) disable iff (!rst_n)
    result_valid == history[LATENCY-1]);
  a_result_call: assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> result_call == call_history[LATENCY-1]);

endmodule
