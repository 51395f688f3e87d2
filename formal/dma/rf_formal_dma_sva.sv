module rf_formal_dma_sva #(
  parameter int unsigned ID_W = rf_pkg::RF_AXI_ID_W,
  parameter int unsigned ADDR_W = rf_pkg::RF_AXI_ADDR_W,
  parameter int unsigned DATA_W = rf_pkg::RF_AXI_DATA_W,
  parameter int unsigned MAX_OUTSTANDING = 8
) (
  input logic clk,
  input logic rst_n,
  input logic [ID_W-1:0] m_axi_awid,
  input logic [ADDR_W-1:0] m_axi_awaddr,
  input logic [7:0] m_axi_awlen,
  input logic [2:0] m_axi_awsize,
  input logic [1:0] m_axi_awburst,
  input logic m_axi_awvalid,
  input logic m_axi_awready,
  input logic [DATA_W-1:0] m_axi_wdata,
  input logic m_axi_wlast,
  input logic m_axi_wvalid,
  input logic m_axi_wready,
  input logic m_axi_bvalid,
  input logic m_axi_bready,
  input logic [ID_W-1:0] m_axi_arid,
  input logic [ADDR_W-1:0] m_axi_araddr,
  input logic [7:0] m_axi_arlen,
  input logic [2:0] m_axi_arsize,
  input logic [1:0] m_axi_arburst,
  input logic m_axi_arvalid,
  input logic m_axi_arready,
  input logic m_axi_rlast,
  input logic m_axi_rvalid,
  input logic m_axi_rready
);

  localparam int unsigned OUT_W = $clog2(2 * MAX_OUTSTANDING + 1);

  // bursts on the bus, address handshake to last read beat or write response
  logic alive;
  logic [OUT_W-1:0] rd_outstanding;
  logic [OUT_W-1:0] wr_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
      rd_outstanding <= '0;
      wr_outstanding <= '0;
    end else begin
      alive <= 1'b1;
      rd_outstanding <= rd_outstanding + OUT_W'(m_axi_arvalid && m_axi_arready) -
        OUT_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      wr_outstanding <= wr_outstanding + OUT_W'(m_axi_awvalid && m_axi_awready) -
        OUT_W'(m_axi_bvalid && m_axi_bready);
    end
  end

  function automatic logic in_page(logic [11:0] offset, logic [7:0] len);
    return 13'(offset) + 13'({len, 4'b0000}) + 13'd16 <= 13'd4096;
  endfunction

  a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid) && $stable(m_axi_araddr) &&
      $stable(m_axi_arlen));
  a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid) && $stable(m_axi_awaddr) &&
      $stable(m_axi_awlen));
  a_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast));
  a_ar_shape: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen <= 8'd15 && in_page(m_axi_araddr[11:0], m_axi_arlen) &&
      m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01);
  a_aw_shape: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen <= 8'd15 && in_page(m_axi_awaddr[11:0], m_axi_awlen) &&
      m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01);
  a_rd_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
    32'(rd_outstanding) <= MAX_OUTSTANDING);
  a_wr_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
    32'(wr_outstanding) <= MAX_OUTSTANDING);
  a_rready: assert property (@(posedge clk) disable iff (!rst_n) alive |-> m_axi_rready);
  a_bready: assert property (@(posedge clk) disable iff (!rst_n) alive |-> m_axi_bready);

endmodule
