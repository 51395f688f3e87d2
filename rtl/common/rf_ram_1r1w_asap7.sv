module rf_ram_1r1w_asap7 #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 1024
) (
    input logic clk,
    input logic write,
    input logic [$clog2(DEPTH)-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic read,
    input logic [$clog2(DEPTH)-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  // tile shape
  localparam int unsigned TILE_D = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned TILE_W = (TILE_D == 32) ? 46 : 64;

  // narrow words share a macro row through the bit write mask
  localparam int unsigned PACK = (DEPTH <= TILE_D || WIDTH > TILE_W / 2) ? 1 :
    (WIDTH <= TILE_W / 8) ? 8 : (WIDTH <= TILE_W / 4) ? 4 : 2;
  localparam int unsigned LANE_W = (PACK > 1) ? $clog2(PACK) : 1;
  localparam int unsigned LINE_W = PACK * WIDTH;
  localparam int unsigned LINES = (DEPTH + PACK - 1) / PACK;
  localparam int unsigned COLS = (LINE_W + TILE_W - 1) / TILE_W;
  localparam int unsigned ROWS = (LINES + TILE_D - 1) / TILE_D;
  localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_D);
  localparam int unsigned LINE_ADDR_W = (LINES > 1) ? $clog2(LINES) : 1;

  logic [LINE_ADDR_W-1:0] wline;
  logic [LINE_ADDR_W-1:0] rline;
  logic [LANE_W-1:0] wlane;
  logic [LANE_W-1:0] rlane_q;
  logic [SEL_W-1:0] wrow;
  logic [SEL_W-1:0] rrow;
  logic [SEL_W-1:0] rrow_q;
  logic [COLS*TILE_W-1:0] wide_wdata;
  logic [COLS*TILE_W-1:0] wide_wmask;
  logic [COLS*TILE_W-1:0] tile_rdata[ROWS];
  logic [LINE_W-1:0] line_rdata;

  // address split
  if (PACK > 1) begin : g_pack
    assign wline = LINE_ADDR_W'(waddr >> LANE_W);
    assign rline = LINE_ADDR_W'(raddr >> LANE_W);
    assign wlane = waddr[LANE_W-1:0];

    always_ff @(posedge clk) begin
      if (read) rlane_q <= raddr[LANE_W-1:0];
    end
  end else begin : g_nopack
    assign wline   = LINE_ADDR_W'(waddr);
    assign rline   = LINE_ADDR_W'(raddr);
    assign wlane   = '0;
    assign rlane_q = '0;
  end

  if (ROWS > 1) begin : g_sel
    assign wrow = SEL_W'(wline >> TILE_ADDR_W);
    assign rrow = SEL_W'(rline >> TILE_ADDR_W);
  end else begin : g_nosel
    assign wrow = '0;
    assign rrow = '0;
  end

  always_ff @(posedge clk) begin
    if (read) rrow_q <= rrow;
  end

  // write lane and mask
  always_comb begin
    wide_wdata = '0;
    wide_wmask = '0;
    for (int unsigned l = 0; l < PACK; l++) begin
      wide_wdata[l*WIDTH+:WIDTH] = wdata;
      if (LANE_W'(l) == wlane) wide_wmask[l*WIDTH+:WIDTH] = '1;
    end
  end

  assign line_rdata = tile_rdata[rrow_q][LINE_W-1:0];
  assign rdata = line_rdata[rlane_q*WIDTH+:WIDTH];

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic wen;
    logic ren;

    assign wen = write && (wrow == SEL_W'(r));
    assign ren = read && (rrow == SEL_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (TILE_D == 32) begin : g_32
        fakeregfile_32x46 u_macro (
            .rclk(clk),
            .ren_in(ren),
            .raddr_in(TILE_ADDR_W'(rline)),
            .rdata_out(tile_rdata[r][c*TILE_W+:TILE_W]),
            .wclk(clk),
            .wen_in(wen),
            .waddr_in(TILE_ADDR_W'(wline)),
            .wdata_in(wide_wdata[c*TILE_W+:TILE_W]),
            .wmask_in(wide_wmask[c*TILE_W+:TILE_W])
        );
      end else if (TILE_D == 64) begin : g_64
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .ren_in(ren),
            .raddr_in(TILE_ADDR_W'(rline)),
            .rdata_out(tile_rdata[r][c*TILE_W+:TILE_W]),
            .wclk(clk),
            .wen_in(wen),
            .waddr_in(TILE_ADDR_W'(wline)),
            .wdata_in(wide_wdata[c*TILE_W+:TILE_W]),
            .wmask_in(wide_wmask[c*TILE_W+:TILE_W])
        );
      end else begin : g_128
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(ren),
            .raddr_in(TILE_ADDR_W'(rline)),
            .rdata_out(tile_rdata[r][c*TILE_W+:TILE_W]),
            .wclk(clk),
            .wen_in(wen),
            .waddr_in(TILE_ADDR_W'(wline)),
            .wdata_in(wide_wdata[c*TILE_W+:TILE_W]),
            .wmask_in(wide_wmask[c*TILE_W+:TILE_W])
        );
      end
    end
  end

endmodule
