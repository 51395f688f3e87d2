module rf_formal_skid_sva #(
  parameter int unsigned DATA_W = 8
) (
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic in_ready,
  input logic [DATA_W-1:0] in_data,
  input logic out_valid,
  input logic out_ready,
  input logic [DATA_W-1:0] out_data
);

  // shadow of the two entries the buffer can hold
  logic [DATA_W-1:0] shadow[2];
  logic [1:0] held;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (pop) begin
        shadow[0] <= shadow[1];
        if (push && held == 2'd1) shadow[0] <= in_data;
        if (push && held == 2'd2) shadow[1] <= in_data;
      end else if (push) begin
        shadow[held[0]] <= in_data;
      end
      held <= held + 2'(push) - 2'(pop);
    end
  end

  a_held_bound: assert property (@(posedge clk) disable iff (!rst_n) held <= 2'd2);
  a_valid_exact: assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != '0));
  a_ready_exact: assert property (@(posedge clk) disable iff (!rst_n) in_ready == (held < 2'd2));
  a_hold: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_order: assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_data == shadow[0]);

endmodule
