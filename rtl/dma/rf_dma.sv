module rf_dma #(
    // verilator lint_off UNUSEDPARAM
    // the build options do not change the master, the port is kept for uniform instancing
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter type cmd_t = rf_pkg::rf_dma_cmd_t,
    parameter type rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type wbeat_t = rf_pkg::rf_dma_wbeat_t,
    parameter type wresp_t = rf_pkg::rf_dma_wresp_t,
    localparam int unsigned RD = rf_pkg::RF_DMA_RD_CLIENTS,
    localparam int unsigned WR = rf_pkg::RF_DMA_WR_CLIENTS,
    localparam int unsigned ADDR_W = rf_pkg::RF_AXI_ADDR_W,
    localparam int unsigned DATA_W = rf_pkg::RF_AXI_DATA_W,
    localparam int unsigned ID_W = rf_pkg::RF_AXI_ID_W
) (
    input logic clk,
    input logic rst_n,
    input logic [31:0] timeout,

    // read clients
    input logic [RD-1:0] rd_cmd_valid,
    output logic [RD-1:0] rd_cmd_ready,
    input cmd_t rd_cmd[RD],
    output logic [RD-1:0] rd_beat_valid,
    input logic [RD-1:0] rd_beat_ready,
    output rbeat_t rd_beat[RD],

    // write clients
    input logic [WR-1:0] wr_cmd_valid,
    output logic [WR-1:0] wr_cmd_ready,
    input cmd_t wr_cmd[WR],
    input logic [WR-1:0] wr_beat_valid,
    output logic [WR-1:0] wr_beat_ready,
    input wbeat_t wr_beat[WR],
    output logic [WR-1:0] wr_resp_valid,
    output wresp_t wr_resp[WR],

    // cancel per client, held until the client is idle
    // the defaults keep an instance that leaves cancel open from cancelling at random
    input  logic [RD-1:0] rd_cancel = '0,
    input  logic [WR-1:0] wr_cancel = '0,
    output logic [RD-1:0] rd_idle,
    output logic [WR-1:0] wr_idle,

    // read buffer clear per client, held while the client has no command
    input  logic [RD-1:0] rd_clear = '0,
    output logic [RD-1:0] rd_clean,

    // first valid cycle of each address per client, for cycle counts
    output logic [RD-1:0] rd_addr_issued,
    output logic [WR-1:0] wr_addr_issued,

    // bus fault, warned from the cycle a timeout count can expire in
    output logic fault_due,
    output logic fault_valid,
    output rf_pkg::rf_axi_ch_e fault_channel,
    output logic [ADDR_W-1:0] fault_addr,
    output logic [1:0] fault_client,

    // AXI4 master
    output logic [ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [DATA_W-1:0] m_axi_wdata,
    output logic [DATA_W/8-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic [DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready
);

  import rf_pkg::*;

  localparam logic [2:0] SIZE_16 = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic alive;
  logic halted;
  logic [RD-1:0] r_owed;
  logic [RD-1:0] r_seen;
  logic r_valid;
  logic [ADDR_W-1:0] r_addr[RD];
  logic [WR-1:0] b_owed;
  logic [WR-1:0] b_seen;
  logic b_valid;
  logic [ADDR_W-1:0] b_addr[WR];
  logic [1:0] w_id;
  logic [ADDR_W-1:0] w_addr;

  // no port takes anything until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alive <= 1'b0;
    else alive <= 1'b1;
  end

  rf_dma_rd #(
      .cmd_t  (cmd_t),
      .rbeat_t(rbeat_t)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .alive(alive),
      .halted(halted),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd(rd_cmd),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat_ready(rd_beat_ready),
      .rd_beat(rd_beat),
      .rd_cancel(rd_cancel),
      .rd_clear(rd_clear),
      .rd_idle(rd_idle),
      .rd_clean(rd_clean),
      .rd_addr_issued(rd_addr_issued),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .pending_valid(r_owed),
      .pending_addr(r_addr),
      .response_seen(r_seen),
      .response_valid(r_valid)
  );

  assign m_axi_arsize  = SIZE_16;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  rf_dma_wr #(
      .cmd_t  (cmd_t),
      .wbeat_t(wbeat_t),
      .wresp_t(wresp_t)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .alive(alive),
      .halted(halted),
      .wr_cmd_valid(wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_cmd(wr_cmd),
      .wr_beat_valid(wr_beat_valid),
      .wr_beat_ready(wr_beat_ready),
      .wr_beat(wr_beat),
      .wr_resp_valid(wr_resp_valid),
      .wr_resp(wr_resp),
      .wr_cancel(wr_cancel),
      .wr_idle(wr_idle),
      .wr_addr_issued(wr_addr_issued),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .w_id(w_id),
      .w_addr(w_addr),
      .response_owed(b_owed),
      .response_seen(b_seen),
      .response_valid(b_valid),
      .pending_addr(b_addr)
  );

  assign m_axi_awsize  = SIZE_16;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wstrb   = '1;

  rf_dma_faults u_faults (
      .clk(clk),
      .rst_n(rst_n),
      .timeout(timeout),
      .ar_stall(m_axi_arvalid && !m_axi_arready),
      .ar_addr(m_axi_araddr),
      .ar_id(2'(m_axi_arid)),
      .aw_stall(m_axi_awvalid && !m_axi_awready),
      .aw_addr(m_axi_awaddr),
      .aw_id(2'(m_axi_awid)),
      .w_stall(m_axi_wvalid && !m_axi_wready),
      .w_addr(w_addr),
      .w_id(w_id),
      .r_owed(r_owed),
      .r_seen(r_seen),
      .r_valid(r_valid),
      .r_addr(r_addr),
      .b_owed(b_owed),
      .b_seen(b_seen),
      .b_valid(b_valid),
      .b_addr(b_addr),
      .halted(halted),
      .fault_due(fault_due),
      .fault_valid(fault_valid),
      .fault_channel(fault_channel),
      .fault_addr(fault_addr),
      .fault_client(fault_client)
  );

`ifndef SYNTHESIS
  for (genvar c = 0; c < RD; c++) begin : g_rd_rules
    a_rd_idle_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) rd_idle[c] |-> !rd_beat_valid[c]);
  end
  for (genvar c = 0; c < WR; c++) begin : g_wr_rules
    a_wr_idle_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) wr_idle[c] |-> !wr_resp_valid[c]);
  end
`endif

endmodule
