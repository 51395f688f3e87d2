module rf_key_regions #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type req_t = rf_pkg::rf_region_req_t,
    parameter type rsp_t = rf_pkg::rf_region_rsp_t,
    localparam int unsigned REGIONS = rf_pkg::rf_regions(CFG),
    localparam int unsigned REGION_W = $clog2(rf_pkg::RF_REGION_LIMIT)
) (
    input logic clk,
    input logic rst_n,

    input rf_pkg::rf_region_owner_e [REGIONS-1:0] owner,
    input logic [REGIONS-1:0] wipe_start,
    output logic [REGIONS-1:0] wipe_busy,
    output logic [REGIONS-1:0] wipe_done,

    input logic [REGION_W-1:0] f_region,
    input logic f_req_valid,
    input req_t f_req,
    output logic f_rsp_valid,
    output rsp_t f_rsp
);

  localparam int unsigned ROWS = rf_pkg::rf_region_rows(CFG);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned WIDTH = rf_pkg::RF_ROW_W;

  // request stage
  logic req_valid_q;
  logic req_write_q;
  logic [REGION_W-1:0] req_region_q;
  logic [ROW_W-1:0] req_row_q;
  logic [WIDTH-1:0] req_wdata_q;
  logic req_span;

  // a row past the first region belongs to the second region of the slot
  assign req_span = f_req.row[ROW_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_write_q <= 1'b0;
      req_region_q <= '0;
      req_row_q <= '0;
    end else begin
      req_valid_q <= f_req_valid;
      if (f_req_valid) begin
        req_write_q <= f_req.write;
        req_region_q <= f_region + REGION_W'(req_span);
        req_row_q <= f_req.row[ROW_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (f_req_valid && f_req.write) req_wdata_q <= f_req.wdata;
  end

  // per region wipe sequencer and port multiplexer
  logic [REGIONS-1:0] f_enable;
  logic [  WIDTH-1:0] region_rdata[REGIONS];

  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    logic [ROW_W-1:0] wipe_row;
    logic ram_enable;
    logic ram_write;
    logic [ROW_W-1:0] ram_addr;
    logic [WIDTH-1:0] ram_wdata;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wipe_busy[r] <= 1'b0;
        wipe_row <= '0;
        wipe_done[r] <= 1'b0;
      end else begin
        wipe_done[r] <= 1'b0;
        if (wipe_start[r]) begin
          wipe_busy[r] <= 1'b1;
          wipe_row <= '0;
        end else if (wipe_busy[r]) begin
          wipe_row <= wipe_row + 1'b1;
          if (wipe_row == ROW_W'(ROWS - 1)) begin
            wipe_busy[r] <= 1'b0;
            wipe_done[r] <= 1'b1;
          end
        end
      end
    end

    assign f_enable[r] = req_valid_q && (req_region_q == REGION_W'(r)) &&
      (owner[r] == rf_pkg::RF_OWN_F) && !wipe_busy[r];

    always_comb begin
      if (wipe_busy[r]) begin
        ram_enable = 1'b1;
        ram_write  = 1'b1;
        ram_addr   = wipe_row;
        ram_wdata  = '0;
      end else begin
        ram_enable = f_enable[r];
        ram_write  = req_write_q;
        ram_addr   = req_row_q;
        ram_wdata  = req_wdata_q;
      end
    end

    rf_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(ROWS)
    ) u_ram (
        .clk(clk),
        .enable(ram_enable),
        .write(ram_write),
        .addr(ram_addr),
        .wdata(ram_wdata),
        .rdata(region_rdata[r])
    );
  end

  // read return, zero for an access the owner table cut
  logic rsp_valid_q;
  logic rsp_hit_q;
  logic [REGION_W-1:0] rsp_region_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_hit_q <= 1'b0;
      rsp_region_q <= '0;
    end else begin
      rsp_valid_q <= req_valid_q && !req_write_q;
      rsp_hit_q <= |f_enable;
      rsp_region_q <= req_region_q;
    end
  end

  assign f_rsp_valid = rsp_valid_q;

  always_comb begin
    f_rsp = '0;
    for (int r = 0; r < REGIONS; r++) begin
      if (rsp_hit_q && rsp_region_q == REGION_W'(r)) f_rsp.rdata = region_rdata[r];
    end
  end

`ifndef SYNTHESIS
  for (genvar r = 0; r < REGIONS; r++) begin : g_check
    a_wipe_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      wipe_busy[r] |-> owner[r] == rf_pkg::RF_OWN_WIPE);
    a_start_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      wipe_start[r] |-> owner[r] == rf_pkg::RF_OWN_WIPE);
    a_only_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      f_enable[r] |-> owner[r] == rf_pkg::RF_OWN_F && !wipe_busy[r]);
  end

  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) f_req_valid |-> 32'(f_req.row) < 2 * ROWS);
  a_region_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    f_req_valid |-> 32'(f_region) + 32'(req_span) < REGIONS);
`endif

endmodule
