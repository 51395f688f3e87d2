module rf_keccak_reduce #(
    parameter int unsigned STEPS_PER_STAGE = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [rf_pkg::RF_Q_W-1:0] modulus,
    input logic in_valid,
    input logic [15:0] in_value,
    output logic out_valid,
    output logic [15:0] out_value
);

  localparam int unsigned VALUE_W = 16;
  localparam int unsigned WIDE_W = VALUE_W + rf_pkg::RF_Q_W;
  localparam int unsigned STAGES = VALUE_W / STEPS_PER_STAGE;

  logic [STAGES:0] valid;
  logic [VALUE_W-1:0] residue[STAGES+1];

  assign valid[0]   = in_valid;
  assign residue[0] = in_value;

  // one compare and subtract of q * 2^k per step, k from 15 down to 0
  function automatic logic [VALUE_W-1:0] ladder(
      logic [VALUE_W-1:0] value, logic [rf_pkg::RF_Q_W-1:0] q, int unsigned first_shift);
    logic [WIDE_W-1:0] rest;
    logic [WIDE_W-1:0] multiple;
    rest = WIDE_W'(value);
    for (int unsigned i = 0; i < STEPS_PER_STAGE; i++) begin
      multiple = WIDE_W'(q) << (first_shift - i);
      if (rest >= multiple) rest = rest - multiple;
    end
    return rest[VALUE_W-1:0];
  endfunction

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid[s+1] <= 1'b0;
      else if (flush) valid[s+1] <= 1'b0;
      else valid[s+1] <= valid[s];
    end

    always_ff @(posedge clk) begin
      if (flush) residue[s+1] <= '0;
      else if (valid[s]) begin
        residue[s+1] <= ladder(residue[s], modulus, VALUE_W - 1 - s * STEPS_PER_STAGE);
      end
    end
  end

  assign out_valid = valid[STAGES];
  assign out_value = residue[STAGES];

`ifndef SYNTHESIS
  a_result_reduced :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && modulus != '0 |-> out_value < 16'(modulus));
`endif

endmodule
