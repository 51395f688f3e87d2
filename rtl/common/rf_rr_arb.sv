module rf_rr_arb #(
    parameter int unsigned N = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] request,
    input logic advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] last;
  logic [N-1:0] above;
  logic [N-1:0] masked;
  logic [N-1:0] pick;

  // requesters above the last winner go first
  always_comb begin
    above  = ~((last << 1) - 1'b1);
    masked = request & above;
    pick   = (masked != '0) ? masked : request;
    grant  = pick & (~pick + 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last <= N'(1) << (N - 1);
    else if (advance && |grant) last <= grant;
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
`endif

endmodule
