module rf_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic write,
    input logic [$clog2(DEPTH)-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic read,
    input logic [$clog2(DEPTH)-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] array[DEPTH];

  // read and write of one address in one cycle returns the old value
  always_ff @(posedge clk) begin
    if (write) array[waddr] <= wdata;
    if (read) rdata <= array[raddr];
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) write |-> 32'(waddr) < DEPTH);
  a_raddr_range :
  assert property (@(posedge clk) read |-> 32'(raddr) < DEPTH);
`endif

endmodule
