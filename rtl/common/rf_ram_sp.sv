module rf_ram_sp #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

`ifdef RF_ASAP7_MACROS
  localparam bit UseMacro = WIDTH * DEPTH > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef RF_ASAP7_MACROS
    rf_ram_sp_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiles (
        .clk(clk),
        .enable(enable),
        .write(write),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] array[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) array[addr] <= wdata;
      if (enable && !write) rdata <= array[addr];
    end
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) enable |-> 32'(addr) < DEPTH);
`endif

endmodule
