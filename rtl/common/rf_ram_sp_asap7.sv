module rf_ram_sp_asap7 #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 256
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int unsigned TILE_W = (WIDTH <= 32) ? 32 : (WIDTH <= 64) ? 64 : (WIDTH <= 128) ? 128 : 256;
  localparam int unsigned TILE_D = 256;
  localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [COLS*TILE_W-1:0] wide_wdata;
  logic [COLS*TILE_W-1:0] tile_rdata[ROWS];
  logic [SEL_W-1:0] row_sel;
  logic [SEL_W-1:0] row_sel_q;
  logic [7:0] tile_addr;

  assign wide_wdata = (COLS * TILE_W)'(wdata);
  assign tile_addr  = 8'(addr);

  if (ROWS > 1) begin : g_sel
    assign row_sel = SEL_W'(addr >> 8);
  end else begin : g_nosel
    assign row_sel = '0;
  end

  always_ff @(posedge clk) begin
    if (enable && !write) row_sel_q <= row_sel;
  end

  assign rdata = tile_rdata[row_sel_q][WIDTH-1:0];

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic ce;

      assign ce = enable && (row_sel == SEL_W'(r));

      if (TILE_W == 32) begin : g_32
        fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(write),
            .addr_in(tile_addr),
            .wd_in(wide_wdata[c*TILE_W+:TILE_W]),
            .rd_out(tile_rdata[r][c*TILE_W+:TILE_W])
        );
      end else if (TILE_W == 64) begin : g_64
        fakeram_256x64 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(write),
            .addr_in(tile_addr),
            .wd_in(wide_wdata[c*TILE_W+:TILE_W]),
            .rd_out(tile_rdata[r][c*TILE_W+:TILE_W])
        );
      end else if (TILE_W == 128) begin : g_128
        fakeram_256x128 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(write),
            .addr_in(tile_addr),
            .wd_in(wide_wdata[c*TILE_W+:TILE_W]),
            .rd_out(tile_rdata[r][c*TILE_W+:TILE_W])
        );
      end else begin : g_256
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(write),
            .addr_in(tile_addr),
            .wd_in(wide_wdata[c*TILE_W+:TILE_W]),
            .rd_out(tile_rdata[r][c*TILE_W+:TILE_W])
        );
      end
    end
  end

endmodule
