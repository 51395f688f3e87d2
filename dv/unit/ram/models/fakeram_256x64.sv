module fakeram_256x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] array[256];

  // a write leaves the output as it was, a disabled cycle holds it
  always_ff @(posedge clk) begin
    if (ce_in && we_in) array[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= array[addr_in];
  end

endmodule
