`timescale 1ns / 1ps
module tb_rf_gls_reset;

  localparam int CONTROLS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // slave side idle, master side ready
  logic [15:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b1;
  logic [15:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b1;
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b1;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b1;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b1;
  logic [3:0] m_axi_rid = '0;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;
  logic trng_valid = 1'b0;
  logic trng_ready;
  logic [63:0] trng_data = '0;
  logic irq;

  rf_falcon_build u_dut (.*);

  // control outputs, in the order of their names below
  wire [CONTROLS-1:0] controls = {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_bresp, s_axil_arready,
                                  s_axil_rvalid, s_axil_rresp, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
                                  m_axi_arvalid, m_axi_rready, trng_ready, irq};
  string names[CONTROLS] = '{"s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_bresp[1]",
                             "s_axil_bresp[0]", "s_axil_arready", "s_axil_rvalid", "s_axil_rresp[1]",
                             "s_axil_rresp[0]", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid",
                             "m_axi_rready", "trng_ready", "irq"};

  int reset_cycles;
  int cycles;
  int errors = 0;
  int checked = 0;

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200;

    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;
    $display("reset released after %0d cycles", reset_cycles);

    // one sample per cycle, half a period after the rising edge
    for (int cycle = 1; cycle <= cycles; cycle++) begin
      @(negedge clk);
      checked++;
      for (int k = 0; k < CONTROLS; k++) begin
        if (controls[CONTROLS-1-k] !== 1'b0 && controls[CONTROLS-1-k] !== 1'b1) begin
          errors++;
          if (errors <= 20) $display("ERROR cycle %0d after release: %s is %b", cycle, names[k],
                                     controls[CONTROLS-1-k]);
        end
      end
      if (cycle % 50 == 0) $display("cycle %0d after release, %0d unknown values so far", cycle, errors);
    end

    if (errors == 0 && checked == cycles) begin
      $display("TEST PASSED %0d control bits known in each of %0d cycles after reset", CONTROLS, checked);
    end else begin
      $display("TEST FAILED %0d unknown values in %0d cycles", errors, checked);
    end
    $finish;
  end

endmodule
