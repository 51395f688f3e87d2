module rf_ntt_mem #(
    parameter int unsigned COEFS = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic [3:0] rd_valid,
    input logic [3:0][$clog2(COEFS)-1:0] rd_addr,
    output logic [3:0][rf_pkg::RF_COEF_W-1:0] rd_data,

    input logic [3:0] wr_valid,
    input logic [3:0][$clog2(COEFS)-1:0] wr_addr,
    input logic [3:0][rf_pkg::RF_COEF_W-1:0] wr_data
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned ADDR_W = $clog2(COEFS);
  localparam int unsigned ROW_W = ADDR_W - 2;
  localparam int unsigned C_W = rf_pkg::RF_COEF_W;

  typedef logic [ADDR_W-1:0] addr_t;

  // bank = parity of the odd address bits and parity of the even ones, so
  // addresses that differ in one even and one odd bit fall in four banks
  function automatic logic [1:0] bank_of(addr_t addr);
    logic odd;
    logic even;
    odd  = 1'b0;
    even = 1'b0;
    for (int unsigned i = 0; i < ADDR_W; i++) begin
      if (i % 2 == 0) even ^= addr[i];
      else odd ^= addr[i];
    end
    return {odd, even};
  endfunction

  logic [3:0][1:0] rd_bank;
  logic [3:0][1:0] wr_bank;
  logic [3:0][1:0] rd_bank_q;
  logic [3:0][1:0] rd_bank_qq;
  logic [BANKS-1:0][C_W-1:0] bank_rdata;
  logic [BANKS-1:0][C_W-1:0] bank_wdata_q;

  always_comb begin
    for (int unsigned p = 0; p < 4; p++) begin
      rd_bank[p] = bank_of(rd_addr[p]);
      wr_bank[p] = bank_of(wr_addr[p]);
    end
  end

  // every request is registered per bank after the bank decode and before the macro, so a
  // macro input pin sees only flops and the wrapper's row and lane decode; reads and writes
  // take the same one cycle, which keeps their order at the macro the order of the requests
  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    logic read;
    logic write;
    logic [ROW_W-1:0] raddr;
    logic [ROW_W-1:0] waddr;
    logic [C_W-1:0] wdata;
    logic read_q;
    logic write_q;
    logic [ROW_W-1:0] raddr_q;
    logic [ROW_W-1:0] waddr_q;

    always_comb begin
      read  = 1'b0;
      write = 1'b0;
      raddr = '0;
      waddr = '0;
      wdata = '0;
      for (int unsigned p = 0; p < 4; p++) begin
        if (rd_valid[p] && rd_bank[p] == 2'(k)) begin
          read  = 1'b1;
          raddr = rd_addr[p][ADDR_W-1:2];
        end
        if (wr_valid[p] && wr_bank[p] == 2'(k)) begin
          write = 1'b1;
          waddr = wr_addr[p][ADDR_W-1:2];
          wdata = wr_data[p];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q  <= 1'b0;
        write_q <= 1'b0;
        raddr_q <= '0;
        waddr_q <= '0;
      end else begin
        read_q  <= read;
        write_q <= write;
        if (read) raddr_q <= raddr;
        if (write) waddr_q <= waddr;
      end
    end

    // the write word is taken only with a write, so the register drains to zero a cycle later
    always_ff @(posedge clk) bank_wdata_q[k] <= write ? wdata : '0;

    rf_ram_1r1w #(
        .WIDTH(C_W),
        .DEPTH(COEFS / BANKS)
    ) u_bank (
        .clk  (clk),
        .write(write_q),
        .waddr(waddr_q),
        .wdata(bank_wdata_q[k]),
        .read (read_q),
        .raddr(raddr_q),
        .rdata(bank_rdata[k])
    );
  end

  // read data two cycles after the request: the input register, then the bank's read register
  always_ff @(posedge clk) begin
    rd_bank_q  <= rd_bank;
    rd_bank_qq <= rd_bank_q;
  end

  always_comb begin
    for (int unsigned p = 0; p < 4; p++) rd_data[p] = bank_rdata[rd_bank_qq[p]];
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < 4; p++) begin : g_check
    for (genvar o = p + 1; o < 4; o++) begin : g_pair
      a_read_banks :
      assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid[p] && rd_valid[o] |-> rd_bank[p] != rd_bank[o]);
      a_write_banks :
      assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[p] && wr_valid[o] |-> wr_bank[p] != wr_bank[o]);
    end
  end

  // the input register delays reads and writes alike, so a read requested in the cycle after
  // a write of its address returns the written word, as without the register
  for (genvar p = 0; p < 4; p++) begin : g_raw
    for (genvar o = 0; o < 4; o++) begin : g_port
      a_read_after_write :
      assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[o] ##1 rd_valid[p] && rd_addr[p] == $past(wr_addr[o]) |->
        ##2 rd_data[p] == $past(wr_data[o], 3));
    end
  end
  for (genvar k = 0; k < BANKS; k++) begin : g_stage
    a_stage_read :
    assert property (@(posedge clk) disable iff (!rst_n) g_bank[k].read |=> g_bank[k].read_q);
    a_stage_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_bank[k].write |=> g_bank[k].write_q && bank_wdata_q[k] == $past(g_bank[k].wdata));
    a_stage_drain :
    assert property (@(posedge clk) disable iff (!rst_n) !g_bank[k].write |=> bank_wdata_q[k] == '0);
  end
`endif

endmodule
