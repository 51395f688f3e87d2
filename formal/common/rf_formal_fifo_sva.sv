module rf_formal_fifo_sva #(
  parameter int unsigned DATA_W = 8,
  parameter int unsigned DEPTH = 4
) (
  input logic clk,
  input logic rst_n,
  input logic flush,
  input logic in_valid,
  input logic in_ready,
  input logic [DATA_W-1:0] in_data,
  input logic out_valid,
  input logic out_ready,
  input logic [DATA_W-1:0] out_data,
  input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // shadow queue of accepted entries
  logic [DATA_W-1:0] shadow[DEPTH];
  logic [COUNT_W-1:0] held;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (flush) begin
      held <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (pop) begin
          if (i + 1 < DEPTH) shadow[i] <= shadow[i+1];
          if (push && 32'(held) == i + 1) shadow[i] <= in_data;
        end else if (push && 32'(held) == i) begin
          shadow[i] <= in_data;
        end
      end
      held <= held + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  a_count_bound: assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  a_count_exact: assert property (@(posedge clk) disable iff (!rst_n) count == held);
  a_valid_exact: assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != '0));
  a_ready_exact: assert property (@(posedge clk) disable iff (!rst_n) in_ready == (32'(held) < DEPTH));
  a_order: assert property (@(posedge clk) disable iff (!rst_n || flush) pop |-> out_data == shadow[0]);

endmodule
