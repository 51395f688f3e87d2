module rf_falcon_build #(
    parameter int unsigned LANES = 2,
    parameter int unsigned PIPES = 2,
    parameter int unsigned SLOTS = 2,
    parameter int unsigned MAX_LOGN = 10
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input logic [rf_pkg::RF_LITE_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [rf_pkg::RF_LITE_DATA_W-1:0] s_axil_wdata,
    input logic [rf_pkg::RF_LITE_DATA_W/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [rf_pkg::RF_LITE_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [rf_pkg::RF_LITE_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,

    // AXI4 master
    output logic [rf_pkg::RF_AXI_ID_W-1:0] m_axi_awid,
    output logic [rf_pkg::RF_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [rf_pkg::RF_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [rf_pkg::RF_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [rf_pkg::RF_AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [rf_pkg::RF_AXI_ID_W-1:0] m_axi_arid,
    output logic [rf_pkg::RF_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [rf_pkg::RF_AXI_ID_W-1:0] m_axi_rid,
    input logic [rf_pkg::RF_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    // TRNG
    input logic trng_valid,
    output logic trng_ready,
    input logic [63:0] trng_data,

    output logic irq
);

  rf_falcon #(
      .CFG('{sampler_lanes: LANES, fp_pipes: PIPES, key_slots: SLOTS, max_logn: MAX_LOGN})
  ) u_falcon (
      .*
  );

endmodule
