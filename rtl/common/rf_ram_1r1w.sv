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

`ifdef RF_ASAP7_MACROS
  localparam bit UseMacro = WIDTH * DEPTH > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef RF_ASAP7_MACROS
    rf_ram_1r1w_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiles (
        .clk  (clk),
        .write(write),
        .waddr(waddr),
        .wdata(wdata),
        .read (read),
        .raddr(raddr),
        .rdata(rdata)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] array[DEPTH];

    // read and write of one address in one cycle returns the old value
    always_ff @(posedge clk) begin
      if (write) array[waddr] <= wdata;
      if (read) rdata <= array[raddr];
    end
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) write |-> 32'(waddr) < DEPTH);
  a_raddr_range :
  assert property (@(posedge clk) read |-> 32'(raddr) < DEPTH);
`endif

endmodule
