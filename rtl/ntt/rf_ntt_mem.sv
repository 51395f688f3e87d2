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
  logic [BANKS-1:0][C_W-1:0] bank_rdata;

  always_comb begin
    for (int unsigned p = 0; p < 4; p++) begin
      rd_bank[p] = bank_of(rd_addr[p]);
      wr_bank[p] = bank_of(wr_addr[p]);
    end
  end

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    logic read;
    logic write;
    logic [ROW_W-1:0] raddr;
    logic [ROW_W-1:0] waddr;
    logic [C_W-1:0] wdata;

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

    rf_ram_1r1w #(
        .WIDTH(C_W),
        .DEPTH(COEFS / BANKS)
    ) u_bank (
        .clk  (clk),
        .write(write),
        .waddr(waddr),
        .wdata(wdata),
        .read (read),
        .raddr(raddr),
        .rdata(bank_rdata[k])
    );
  end

  always_ff @(posedge clk) rd_bank_q <= rd_bank;

  always_comb begin
    for (int unsigned p = 0; p < 4; p++) rd_data[p] = bank_rdata[rd_bank_q[p]];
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
`endif

endmodule
