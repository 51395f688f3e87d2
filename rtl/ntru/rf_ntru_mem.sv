module rf_ntru_mem #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic [rf_ntru_pkg::GROUP_ROWS-1:0] rd_valid,
    input rf_ntru_pkg::row_addr_t [rf_ntru_pkg::GROUP_ROWS-1:0] rd_row,
    output rf_ntru_pkg::row_t [rf_ntru_pkg::GROUP_ROWS-1:0] rd_data,

    input logic [rf_ntru_pkg::GROUP_ROWS-1:0] wr_valid,
    input rf_ntru_pkg::row_addr_t [rf_ntru_pkg::GROUP_ROWS-1:0] wr_row,
    input rf_ntru_pkg::row_t [rf_ntru_pkg::GROUP_ROWS-1:0] wr_data
);

  import rf_ntru_pkg::*;

  localparam int unsigned PORTS = GROUP_ROWS;
  localparam int unsigned ROWS = 2 << CFG.max_logn;
  localparam int unsigned BANK_ROWS = ROWS / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ROWS);
  localparam int unsigned USED_ROW_W = $clog2(ROWS);
  localparam int unsigned BANK_W = $clog2(BANKS);

  typedef logic [BANK_W-1:0] bank_t;

  // bank = parity of the odd row bits and parity of the even ones, so four rows that differ in
  // one even and one odd bit, or four consecutive rows from a multiple of four, take four banks
  function automatic bank_t bank_of(row_addr_t row);
    logic odd;
    logic even;
    odd  = 1'b0;
    even = 1'b0;
    for (int unsigned i = 0; i < USED_ROW_W; i++) begin
      if (i % 2 == 0) even ^= row[i];
      else odd ^= row[i];
    end
    return {odd, even};
  endfunction

  bank_t [PORTS-1:0] rd_bank;
  bank_t [PORTS-1:0] wr_bank;
  bank_t [PORTS-1:0] rd_bank_q;
  bank_t [PORTS-1:0] rd_bank_qq;
  row_t  [BANKS-1:0] bank_rdata;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      rd_bank[port] = bank_of(rd_row[port]);
      wr_bank[port] = bank_of(wr_row[port]);
    end
  end

  // a bank takes one request a cycle, registered after the bank decode so that the macro pins
  // see flops. The write word is kept only with a write and drains to zero.
  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    logic enable;
    logic write;
    logic [BANK_ADDR_W-1:0] addr;
    row_t wdata;
    logic enable_q;
    logic write_q;
    logic [BANK_ADDR_W-1:0] addr_q;
    row_t wdata_q;

    always_comb begin
      enable = 1'b0;
      write  = 1'b0;
      addr   = '0;
      wdata  = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (rd_valid[port] && rd_bank[port] == bank_t'(k)) begin
          enable = 1'b1;
          addr   = BANK_ADDR_W'(rd_row[port] >> BANK_W);
        end
        if (wr_valid[port] && wr_bank[port] == bank_t'(k)) begin
          enable = 1'b1;
          write  = 1'b1;
          addr   = BANK_ADDR_W'(wr_row[port] >> BANK_W);
          wdata  = wr_data[port];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q <= 1'b0;
        write_q  <= 1'b0;
        addr_q   <= '0;
      end else begin
        enable_q <= enable;
        write_q  <= write;
        // the address loads with no request too, when the bank ignores it, so that the enable
        // stays off the read path from the conversion counters
        addr_q   <= addr;
      end
    end

    always_ff @(posedge clk) wdata_q <= write ? wdata : '0;

    rf_ram_sp #(
        .WIDTH(ROW_W),
        .DEPTH(BANK_ROWS)
    ) u_bank (
        .clk(clk),
        .enable(enable_q),
        .write(write_q),
        .addr(addr_q),
        .wdata(wdata_q),
        .rdata(bank_rdata[k])
    );
  end

  // read data two cycles after the request, in port order
  always_ff @(posedge clk) begin
    rd_bank_q  <= rd_bank;
    rd_bank_qq <= rd_bank_q;
  end

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) rd_data[port] = bank_rdata[rd_bank_qq[port]];
  end

`ifndef SYNTHESIS
  logic  [2*PORTS-1:0] request;
  bank_t [2*PORTS-1:0] request_bank;

  assign request = {wr_valid, rd_valid};
  assign request_bank = {wr_bank, rd_bank};

  for (genvar i = 0; i < 2 * PORTS; i++) begin : g_check
    for (genvar j = i + 1; j < 2 * PORTS; j++) begin : g_pair
      a_one_request_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
        request[i] && request[j] |-> request_bank[i] != request_bank[j]);
    end
    a_row_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      request[i] |-> 32'(i < PORTS ? rd_row[i%PORTS] : wr_row[i%PORTS]) < ROWS);
  end

  // a read requested the cycle after a write of its row returns the written row
  for (genvar port = 0; port < PORTS; port++) begin : g_raw
    for (genvar other = 0; other < PORTS; other++) begin : g_other
      a_read_after_write :
      assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[other] ##1 rd_valid[port] && rd_row[port] == $past(
          wr_row[other]
      ) |-> ##2 rd_data[port] == $past(
          wr_data[other], 3
      ));
    end
  end
`endif

endmodule
