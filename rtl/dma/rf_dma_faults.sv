module rf_dma_faults #(
    localparam int unsigned RD = rf_pkg::RF_DMA_RD_CLIENTS,
    localparam int unsigned WR = rf_pkg::RF_DMA_WR_CLIENTS,
    localparam int unsigned ADDR_W = rf_pkg::RF_AXI_ADDR_W
) (
    input logic clk,
    input logic rst_n,
    input logic [31:0] timeout,

    // channel activity
    input logic ar_stall,
    input logic [ADDR_W-1:0] ar_addr,
    input logic [1:0] ar_id,
    input logic aw_stall,
    input logic [ADDR_W-1:0] aw_addr,
    input logic [1:0] aw_id,
    input logic w_stall,
    input logic [ADDR_W-1:0] w_addr,
    input logic [1:0] w_id,
    input logic [RD-1:0] r_owed,
    input logic [RD-1:0] r_seen,
    input logic r_valid,
    input logic [ADDR_W-1:0] r_addr[RD],
    input logic [WR-1:0] b_owed,
    input logic [WR-1:0] b_seen,
    input logic b_valid,
    input logic [ADDR_W-1:0] b_addr[WR],

    // first fault, and a warning from the cycle a count can expire in
    output logic halted,
    output logic fault_due,
    output logic fault_valid,
    output rf_pkg::rf_axi_ch_e fault_channel,
    output logic [ADDR_W-1:0] fault_addr,
    output logic [1:0] fault_client
);

  import rf_pkg::*;

  logic ar_expired;
  logic aw_expired;
  logic w_expired;
  logic [RD-1:0] r_expired;
  logic [WR-1:0] b_expired;
  logic r_all_expired;
  logic b_all_expired;
  logic ar_due;
  logic aw_due;
  logic w_due;
  logic [RD-1:0] r_due;
  logic [WR-1:0] b_due;
  logic r_all_due;
  logic b_all_due;

  rf_dma_timer u_ar_timer (
      .clk(clk),
      .rst_n(rst_n),
      .stall(ar_stall),
      .limit(timeout),
      .due(ar_due),
      .expired(ar_expired)
  );

  rf_dma_timer u_aw_timer (
      .clk(clk),
      .rst_n(rst_n),
      .stall(aw_stall),
      .limit(timeout),
      .due(aw_due),
      .expired(aw_expired)
  );

  rf_dma_timer u_w_timer (
      .clk(clk),
      .rst_n(rst_n),
      .stall(w_stall),
      .limit(timeout),
      .due(w_due),
      .expired(w_expired)
  );

  // a response fault needs silence on the whole channel, the client timers then name the burst
  rf_dma_timer u_r_timer (
      .clk(clk),
      .rst_n(rst_n),
      .stall((r_owed != '0) && !r_valid),
      .limit(timeout),
      .due(r_all_due),
      .expired(r_all_expired)
  );

  rf_dma_timer u_b_timer (
      .clk(clk),
      .rst_n(rst_n),
      .stall((b_owed != '0) && !b_valid),
      .limit(timeout),
      .due(b_all_due),
      .expired(b_all_expired)
  );

  for (genvar c = 0; c < RD; c++) begin : g_r_timer
    rf_dma_timer u_timer (
        .clk(clk),
        .rst_n(rst_n),
        .stall(r_owed[c] && !r_seen[c]),
        .limit(timeout),
        .due(r_due[c]),
        .expired(r_expired[c])
    );
  end

  for (genvar c = 0; c < WR; c++) begin : g_b_timer
    rf_dma_timer u_timer (
        .clk(clk),
        .rst_n(rst_n),
        .stall(b_owed[c] && !b_seen[c]),
        .limit(timeout),
        .due(b_due[c]),
        .expired(b_expired[c])
    );
  end

  // every term is a register, so the TRNG port of rf_fctx sees no timer compare
  assign fault_due = halted || ar_due || aw_due || w_due || (r_all_due && (r_due != '0)) ||
    (b_all_due && (b_due != '0));

  // first fault wins and stops issue
  logic fault_found;
  rf_axi_ch_e found_channel;
  logic [ADDR_W-1:0] found_addr;
  logic [1:0] found_client;

  always_comb begin
    fault_found = 1'b1;
    found_channel = RF_CH_AR;
    found_addr = ar_addr;
    found_client = ar_id;
    if (ar_expired) begin
      found_channel = RF_CH_AR;
    end else if (aw_expired) begin
      found_channel = RF_CH_AW;
      found_addr = aw_addr;
      found_client = aw_id;
    end else if (w_expired) begin
      found_channel = RF_CH_W;
      found_addr = w_addr;
      found_client = w_id;
    end else begin
      fault_found = 1'b0;
      for (int c = RD - 1; c >= 0; c--) begin
        if (r_all_expired && r_expired[c]) begin
          fault_found = 1'b1;
          found_channel = RF_CH_R;
          found_addr = r_addr[c];
          found_client = 2'(c);
        end
      end
      if (!fault_found) begin
        for (int c = WR - 1; c >= 0; c--) begin
          if (b_all_expired && b_expired[c]) begin
            fault_found = 1'b1;
            found_channel = RF_CH_B;
            found_addr = b_addr[c];
            found_client = 2'(c);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted <= 1'b0;
      fault_valid <= 1'b0;
      fault_channel <= RF_CH_AR;
      fault_addr <= '0;
      fault_client <= '0;
    end else begin
      fault_valid <= fault_found && !halted;
      if (fault_found && !halted) begin
        halted <= 1'b1;
        fault_channel <= found_channel;
        fault_addr <= found_addr;
        fault_client <= found_client;
      end
    end
  end

`ifndef SYNTHESIS
  a_r_fault_named :
  assert property (@(posedge clk) disable iff (!rst_n) r_all_expired |-> r_expired != '0);
  a_b_fault_named :
  assert property (@(posedge clk) disable iff (!rst_n) b_all_expired |-> b_expired != '0);
  a_fault_warned :
  assert property (@(posedge clk) disable iff (!rst_n) fault_found |-> fault_due);
  a_fault_once :
  assert property (@(posedge clk) disable iff (!rst_n) fault_valid |=> !fault_valid);
`endif

endmodule
