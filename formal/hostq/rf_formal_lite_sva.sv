module rf_formal_lite_sva #(
  parameter int unsigned DATA_W = rf_pkg::RF_LITE_DATA_W
) (
  input logic clk,
  input logic rst_n,
  input logic s_axil_awvalid,
  input logic s_axil_awready,
  input logic s_axil_wvalid,
  input logic s_axil_wready,
  input logic [1:0] s_axil_bresp,
  input logic s_axil_bvalid,
  input logic s_axil_bready,
  input logic s_axil_arvalid,
  input logic s_axil_arready,
  input logic [DATA_W-1:0] s_axil_rdata,
  input logic [1:0] s_axil_rresp,
  input logic s_axil_rvalid,
  input logic s_axil_rready
);

  localparam int unsigned COUNT_W = 3;

  // accepted requests still owed a response
  logic [COUNT_W-1:0] aw_owed;
  logic [COUNT_W-1:0] w_owed;
  logic [COUNT_W-1:0] ar_owed;
  logic b_fire;
  logic r_fire;

  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign r_fire = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_owed <= '0;
      w_owed <= '0;
      ar_owed <= '0;
    end else begin
      aw_owed <= aw_owed + COUNT_W'(s_axil_awvalid && s_axil_awready) - COUNT_W'(b_fire);
      w_owed <= w_owed + COUNT_W'(s_axil_wvalid && s_axil_wready) - COUNT_W'(b_fire);
      ar_owed <= ar_owed + COUNT_W'(s_axil_arvalid && s_axil_arready) - COUNT_W'(r_fire);
    end
  end

  a_b_hold: assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold: assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rresp) && $stable(s_axil_rdata));
  a_b_owed: assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> aw_owed != '0 && w_owed != '0);
  a_r_owed: assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> ar_owed != '0);
  a_one_owed: assert property (@(posedge clk) disable iff (!rst_n)
    aw_owed <= COUNT_W'(1) && w_owed <= COUNT_W'(1) && ar_owed <= COUNT_W'(1));
  a_resp_legal: assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_bvalid |-> !s_axil_bresp[0]) and (s_axil_rvalid |-> !s_axil_rresp[0]));

endmodule
