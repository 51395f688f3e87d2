module tb_rf_tree;

  // one pipe count per binary keeps a single build of rf_fft and rf_fpu
  parameter int unsigned PIPES = 2;
  localparam int unsigned BENCHES = 3;
  localparam int unsigned LANES[BENCHES] = '{1, 2, 4};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic finished[BENCHES];
  int unsigned errors[BENCHES];

  always #5 clk = !clk;

  for (genvar i = 0; i < BENCHES; i++) begin : g_bench
    tb_rf_tree_bench #(
      .PIPES(PIPES),
      .LANES(LANES[i])
    ) u_bench (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[i]),
      .errors(errors[i])
    );
  end

  initial begin
    int unsigned total;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < BENCHES; i++) wait (finished[i]);
    total = 0;
    for (int i = 0; i < BENCHES; i++) total += errors[i];
    if (total != 0) $fatal(1, "rf_tree: %0d errors", total);
    $display("TEST PASSED rf_tree: bit-exact z and tape use at pipes %0d and lanes 1, 2 and 4", PIPES);
    $finish;
  end

endmodule
