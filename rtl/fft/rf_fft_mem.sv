module rf_fft_mem #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] wr_valid,
    input logic [2:0][rf_fft_pkg::ROW_W-1:0] wr_row,
    input logic [2:0][1:0] wr_bank,
    input logic [2:0][rf_fft_pkg::LANES-1:0] wr_mask,
    input rf_pkg::rf_cplx_t [2:0][rf_fft_pkg::LANES-1:0] wr_data,
    input logic [rf_fft_pkg::SLOTS-1:0] slot_valid,
    input logic slot_write,
    input logic [rf_fft_pkg::SLOTS-1:0][rf_fft_pkg::ROW_W-1:0] slot_row,
    input logic [rf_fft_pkg::SLOTS-1:0][1:0] slot_bank,
    input logic [rf_fft_pkg::LANES-1:0] slot_mask,
    output logic [rf_fft_pkg::SLOTS-1:0] slot_grant,
    output rf_pkg::rf_cplx_t [rf_fft_pkg::SLOTS-1:0][rf_fft_pkg::LANES-1:0] slot_rdata,
    input logic feed_valid,
    input logic [rf_fft_pkg::ROW_W-1:0] feed_row,
    output logic feed_grant,
    output rf_pkg::rf_cplx_t [rf_fft_pkg::LANES-1:0] feed_rdata,
    input logic leaf_valid,
    input logic leaf_urgent,
    input logic leaf_write,
    input logic [rf_fft_pkg::ROW_W-1:0] leaf_row,
    input logic [rf_fft_pkg::LANES-1:0] leaf_mask,
    input rf_pkg::rf_cplx_t leaf_data,
    output logic leaf_grant,
    output rf_pkg::rf_cplx_t [rf_fft_pkg::LANES-1:0] leaf_rdata
);

  import rf_fft_pkg::*;

  localparam int unsigned P = CFG.fp_pipes;
  localparam int unsigned BANK_ROWS = rf_pkg::rf_work_bank_rows(CFG);
  localparam int unsigned ADDR_W = $clog2(BANK_ROWS);
  localparam int unsigned USERS = 3 + SLOTS + 2;
  localparam int unsigned CPLX_W = $bits(rf_pkg::rf_cplx_t);

  // Bank map. Row r (FP_PIPES consecutive entries) lives in bank {^r, r[0]} at
  // address r >> 2. A butterfly pair differs in one row bit, so its two rows
  // always sit in different banks. With k the distance bit, pairs with k > 0
  // use banks {0,1} or {2,3} by r[0], and pairs with k = 0 use {0,3} or {1,2}
  // by parity. Items alternate between the two halves (gray order for k = 0),
  // reads of one half meet writes of the other, and the pass engine times
  // reads and issues by cycle parity so this holds through stalls.

  typedef struct packed {
    logic enable;
    logic write;
    logic [ADDR_W-1:0] addr;
    logic [LANES-1:0] mask;
    rf_pkg::rf_cplx_t [LANES-1:0] data;
  } port_t;

  logic [USERS-1:0][1:0] user_bank;
  logic [USERS-1:0] user_on;
  logic [USERS-1:0][ROW_W-1:0] user_row;
  logic [USERS-1:0] user_write;
  logic [USERS-1:0][LANES-1:0] user_mask;
  rf_pkg::rf_cplx_t [USERS-1:0][LANES-1:0] user_data;
  logic [3:0] taken;
  port_t [3:0] port;
  logic [3:0][LANES-1:0][CPLX_W-1:0] bank_rdata;
  logic [SLOTS-1:0][1:0] slot_bank_q;
  logic [1:0] feed_bank_q;
  logic [1:0] leaf_bank_q;

  function automatic logic [3:0] onehot(logic [1:0] bank);
    return 4'b1 << bank;
  endfunction

  // grants: writes, an urgent leaf, slots in order, feeder, then a waiting leaf
  always_comb begin
    taken = '0;
    slot_grant = '0;
    feed_grant = 1'b0;
    leaf_grant = 1'b0;
    for (int w = 0; w < 3; w++) begin
      if (wr_valid[w]) taken |= onehot(wr_bank[w]);
    end
    if (leaf_valid && leaf_urgent && !taken[rf_fft_bank(leaf_row)]) begin
      leaf_grant = 1'b1;
      taken |= onehot(rf_fft_bank(leaf_row));
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid[s] && !leaf_urgent && !taken[slot_bank[s]]) begin
        slot_grant[s] = 1'b1;
        taken |= onehot(slot_bank[s]);
      end
    end
    if (feed_valid && !leaf_urgent && !taken[rf_fft_bank(feed_row)]) begin
      feed_grant = 1'b1;
      taken |= onehot(rf_fft_bank(feed_row));
    end
    if (leaf_valid && !leaf_urgent && !taken[rf_fft_bank(leaf_row)]) begin
      leaf_grant = 1'b1;
    end
  end

  // every access as one user
  always_comb begin
    for (int w = 0; w < 3; w++) begin
      user_on[w] = wr_valid[w];
      user_row[w] = wr_row[w];
      user_write[w] = 1'b1;
      user_mask[w] = wr_mask[w];
      user_data[w] = wr_data[w];
    end
    for (int s = 0; s < SLOTS; s++) begin
      user_on[3+s] = slot_grant[s];
      user_row[3+s] = slot_row[s];
      user_write[3+s] = slot_write;
      user_mask[3+s] = slot_write ? slot_mask : '1;
      user_data[3+s] = '0;
    end
    user_on[3+SLOTS] = feed_grant;
    user_row[3+SLOTS] = feed_row;
    user_write[3+SLOTS] = 1'b0;
    user_mask[3+SLOTS] = '1;
    user_data[3+SLOTS] = '0;
    user_on[4+SLOTS] = leaf_grant;
    user_row[4+SLOTS] = leaf_row;
    user_write[4+SLOTS] = leaf_write;
    user_mask[4+SLOTS] = leaf_write ? leaf_mask : '1;
    user_data[4+SLOTS] = {LANES{leaf_data}};
    for (int w = 0; w < 3; w++) user_bank[w] = wr_bank[w];
    for (int s = 0; s < SLOTS; s++) user_bank[3+s] = slot_bank[s];
    user_bank[3+SLOTS] = rf_fft_bank(feed_row);
    user_bank[4+SLOTS] = rf_fft_bank(leaf_row);
  end

  // and-or port select, at most one user per bank
  always_comb begin
    port = '0;
    for (int b = 0; b < 4; b++) begin
      for (int u = 0; u < USERS; u++) begin
        if (user_on[u] && user_bank[u] == 2'(b)) begin
          port[b].enable |= 1'b1;
          port[b].write |= user_write[u];
          port[b].addr |= ADDR_W'(user_row[u] >> 2);
          port[b].mask |= user_mask[u];
          port[b].data |= user_data[u];
        end
      end
    end
  end

  for (genvar b = 0; b < 4; b++) begin : g_bank
    for (genvar p = 0; p < LANES; p++) begin : g_lane
      if (p < P) begin : g_ram
        rf_ram_sp #(
            .WIDTH(CPLX_W),
            .DEPTH(BANK_ROWS)
        ) u_ram (
            .clk(clk),
            .enable(port[b].enable && port[b].mask[p]),
            .write(port[b].write),
            .addr(port[b].addr),
            .wdata(port[b].data[p]),
            .rdata(bank_rdata[b][p])
        );
      end else begin : g_none
        assign bank_rdata[b][p] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) slot_bank_q[s] <= slot_bank[s];
    feed_bank_q <= rf_fft_bank(feed_row);
    leaf_bank_q <= rf_fft_bank(leaf_row);
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) slot_rdata[s] = bank_rdata[slot_bank_q[s]];
    feed_rdata = bank_rdata[feed_bank_q];
    leaf_rdata = bank_rdata[leaf_bank_q];
  end

`ifndef SYNTHESIS
  logic [3:0][USERS-1:0] bank_users;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      for (int u = 0; u < USERS; u++) bank_users[b][u] = user_on[u] && user_bank[u] == 2'(b);
    end
  end

  for (genvar b = 0; b < 4; b++) begin : g_check
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_users[b]));
  end
  for (genvar w = 0; w < 3; w++) begin : g_write_bank
    a_write_bank :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[w] |-> wr_bank[w] == rf_fft_bank(
        wr_row[w]
    ));
  end
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_bank
    a_slot_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid[s] |-> slot_bank[s] == rf_fft_bank(
        slot_row[s]
    ));
  end
  a_write_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!wr_valid[0] || 32'(wr_row[0]) < 4 * BANK_ROWS) && (!wr_valid[1] || 32'(wr_row[1]) < 4 * BANK_ROWS));
`endif

endmodule
