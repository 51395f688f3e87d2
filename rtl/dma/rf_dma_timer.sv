module rf_dma_timer (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic [31:0] limit,
    output logic due,
    output logic expired
);

  logic [31:0] count;
  logic [31:0] count_next;

  // due is registered, so it is high in any cycle in which the count can expire
  assign count_next = (count == '1) ? count : count + 1'b1;
  assign expired = stall && due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      due <= 1'b0;
    end else begin
      count <= stall ? count_next : '0;
      due <= stall && (limit != '0) && (count_next >= limit);
    end
  end

`ifndef SYNTHESIS
  a_same_expiry :
  assert property (@(posedge clk) disable iff (!rst_n)
    $stable(limit) |-> expired == (stall && (limit != '0) && (count >= limit)));
`endif

endmodule
