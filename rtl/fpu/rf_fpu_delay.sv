module rf_fpu_delay #(
    parameter type data_t = logic [63:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic  clk,
    input  logic  clear,
    input  data_t in_data,
    output data_t out_data
);

  data_t stages[DEPTH];

  always_ff @(posedge clk) begin
    if (clear) begin
      stages <= '{default: '0};
    end else begin
      stages[0] <= in_data;
      for (int i = 1; i < DEPTH; i++) stages[i] <= stages[i-1];
    end
  end

  assign out_data = stages[DEPTH-1];

endmodule
