module rf_dma_timer (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic [31:0] limit,
    output logic expired
);

  logic [31:0] count;

  assign expired = stall && (limit != '0) && (count >= limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= '0;
    else if (!stall) count <= '0;
    else if (count != '1) count <= count + 1'b1;
  end

endmodule
