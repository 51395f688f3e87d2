module rf_tb_axil_master #(
  parameter int unsigned ADDR_W = 16,
  parameter int unsigned DATA_W = 32
) (
  input  logic clk,
  input  logic rst_n,
  output logic [ADDR_W-1:0] m_axil_awaddr,
  output logic [2:0] m_axil_awprot,
  output logic m_axil_awvalid,
  input  logic m_axil_awready,
  output logic [DATA_W-1:0] m_axil_wdata,
  output logic [DATA_W/8-1:0] m_axil_wstrb,
  output logic m_axil_wvalid,
  input  logic m_axil_wready,
  input  logic [1:0] m_axil_bresp,
  input  logic m_axil_bvalid,
  output logic m_axil_bready,
  output logic [ADDR_W-1:0] m_axil_araddr,
  output logic [2:0] m_axil_arprot,
  output logic m_axil_arvalid,
  input  logic m_axil_arready,
  input  logic [DATA_W-1:0] m_axil_rdata,
  input  logic [1:0] m_axil_rresp,
  input  logic m_axil_rvalid,
  output logic m_axil_rready
);

  // knobs: idle cycles drawn before each valid and each ready, and a hang limit
  int unsigned delay_max;
  int unsigned hang_limit;
  bit busy;

  // in Verilator 5.052 the branches of a fork inside an automatic task see the arguments of
  // the last concurrent caller, so the write is copied here once the port is held
  logic [ADDR_W-1:0] write_addr;
  logic [DATA_W-1:0] write_data;

  initial begin
    delay_max = 3;
    hang_limit = 10000;
    busy = 1'b0;
    m_axil_awaddr = '0;
    m_axil_awprot = '0;
    m_axil_awvalid = 1'b0;
    m_axil_wdata = '0;
    m_axil_wstrb = '0;
    m_axil_wvalid = 1'b0;
    m_axil_bready = 1'b0;
    m_axil_araddr = '0;
    m_axil_arprot = '0;
    m_axil_arvalid = 1'b0;
    m_axil_rready = 1'b0;
  end

  // signals change at the falling edge, so the slave never races the driver
  task automatic pause();
    repeat ($urandom_range(delay_max, 0)) @(negedge clk);
  endtask

  task automatic acquire();
    while (busy) @(negedge clk);
    busy = 1'b1;
    @(negedge clk);
  endtask

  function automatic logic flag_of(string what);
    case (what)
      "aw": return m_axil_awready;
      "w": return m_axil_wready;
      "b": return m_axil_bvalid;
      "ar": return m_axil_arready;
      default: return m_axil_rvalid;
    endcase
  endfunction

  task automatic wait_for(input string what);
    int unsigned cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > hang_limit) $fatal(1, "rf_tb_axil_master: no %s handshake in %0d cycles", what, hang_limit);
    end while (!flag_of(what));
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       output logic [1:0] resp);
    acquire();
    write_addr = addr;
    write_data = data;
    fork
      begin
        pause();
        m_axil_awaddr = write_addr;
        m_axil_awvalid = 1'b1;
        wait_for("aw");
        @(negedge clk);
        m_axil_awvalid = 1'b0;
      end
      begin
        pause();
        m_axil_wdata = write_data;
        m_axil_wstrb = '1;
        m_axil_wvalid = 1'b1;
        wait_for("w");
        @(negedge clk);
        m_axil_wvalid = 1'b0;
      end
    join
    pause();
    m_axil_bready = 1'b1;
    wait_for("b");
    resp = m_axil_bresp;
    @(negedge clk);
    m_axil_bready = 1'b0;
    busy = 1'b0;
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output logic [1:0] resp);
    acquire();
    pause();
    m_axil_araddr = addr;
    m_axil_arvalid = 1'b1;
    wait_for("ar");
    @(negedge clk);
    m_axil_arvalid = 1'b0;
    pause();
    m_axil_rready = 1'b1;
    wait_for("r");
    data = m_axil_rdata;
    resp = m_axil_rresp;
    @(negedge clk);
    m_axil_rready = 1'b0;
    busy = 1'b0;
  endtask

  // a write and a read presented in the same cycle, each completing on its own channels
  logic [ADDR_W-1:0] pair_read_addr;
  logic [1:0] pair_write_resp;
  logic [DATA_W-1:0] pair_read_data;
  logic [1:0] pair_read_resp;

  task automatic write_and_read(input logic [ADDR_W-1:0] waddr, input logic [DATA_W-1:0] wdata,
                                input logic [ADDR_W-1:0] raddr, output logic [1:0] wresp,
                                output logic [DATA_W-1:0] rdata, output logic [1:0] rresp);
    acquire();
    write_addr = waddr;
    write_data = wdata;
    pair_read_addr = raddr;
    m_axil_awaddr = write_addr;
    m_axil_awvalid = 1'b1;
    m_axil_wdata = write_data;
    m_axil_wstrb = '1;
    m_axil_wvalid = 1'b1;
    m_axil_araddr = pair_read_addr;
    m_axil_arvalid = 1'b1;
    fork
      begin
        fork
          begin
            wait_for("aw");
            @(negedge clk);
            m_axil_awvalid = 1'b0;
          end
          begin
            wait_for("w");
            @(negedge clk);
            m_axil_wvalid = 1'b0;
          end
        join
        m_axil_bready = 1'b1;
        wait_for("b");
        pair_write_resp = m_axil_bresp;
        @(negedge clk);
        m_axil_bready = 1'b0;
      end
      begin
        wait_for("ar");
        @(negedge clk);
        m_axil_arvalid = 1'b0;
        m_axil_rready = 1'b1;
        wait_for("r");
        pair_read_data = m_axil_rdata;
        pair_read_resp = m_axil_rresp;
        @(negedge clk);
        m_axil_rready = 1'b0;
      end
    join
    wresp = pair_write_resp;
    rdata = pair_read_data;
    rresp = pair_read_resp;
    busy = 1'b0;
  endtask

  // a write and a read of one address, each valid raised after its own delay and each ready
  // raised as soon as its valid is taken
  task automatic write_and_read_skewed(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] wdata,
                                       input int unsigned aw_delay, input int unsigned w_delay,
                                       input int unsigned ar_delay, output logic [1:0] wresp,
                                       output logic [DATA_W-1:0] rdata, output logic [1:0] rresp);
    acquire();
    write_addr = addr;
    write_data = wdata;
    pair_read_addr = addr;
    fork
      begin
        fork
          begin
            repeat (aw_delay) @(negedge clk);
            m_axil_awaddr = write_addr;
            m_axil_awvalid = 1'b1;
            wait_for("aw");
            @(negedge clk);
            m_axil_awvalid = 1'b0;
          end
          begin
            repeat (w_delay) @(negedge clk);
            m_axil_wdata = write_data;
            m_axil_wstrb = '1;
            m_axil_wvalid = 1'b1;
            wait_for("w");
            @(negedge clk);
            m_axil_wvalid = 1'b0;
          end
        join
        m_axil_bready = 1'b1;
        wait_for("b");
        pair_write_resp = m_axil_bresp;
        @(negedge clk);
        m_axil_bready = 1'b0;
      end
      begin
        repeat (ar_delay) @(negedge clk);
        m_axil_araddr = pair_read_addr;
        m_axil_arvalid = 1'b1;
        wait_for("ar");
        @(negedge clk);
        m_axil_arvalid = 1'b0;
        m_axil_rready = 1'b1;
        wait_for("r");
        pair_read_data = m_axil_rdata;
        pair_read_resp = m_axil_rresp;
        @(negedge clk);
        m_axil_rready = 1'b0;
      end
    join
    wresp = pair_write_resp;
    rdata = pair_read_data;
    rresp = pair_read_resp;
    busy = 1'b0;
  endtask

  // checked forms for register tests
  task automatic write_ok(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    if (resp != 2'b00) $fatal(1, "rf_tb_axil_master: write %h got response %0d", addr, resp);
  endtask

  task automatic read_ok(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp != 2'b00) $fatal(1, "rf_tb_axil_master: read %h got response %0d", addr, resp);
  endtask

`ifndef SYNTHESIS
  a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axil_awvalid && !m_axil_awready |=> m_axil_awvalid && $stable(m_axil_awaddr));
  a_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axil_wvalid && !m_axil_wready |=> m_axil_wvalid && $stable(m_axil_wdata));
  a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axil_arvalid && !m_axil_arready |=> m_axil_arvalid && $stable(m_axil_araddr));
  a_b_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axil_bvalid && !m_axil_bready |=> m_axil_bvalid && $stable(m_axil_bresp));
  a_r_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axil_rvalid && !m_axil_rready |=> m_axil_rvalid && $stable(m_axil_rdata));
`endif

endmodule
