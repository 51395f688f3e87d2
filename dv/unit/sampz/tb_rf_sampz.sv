module tb_rf_sampz;

  localparam real PAIR_TARGET = 105.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic done[3];
  int unsigned errors[3];
  real mean[3];

  always #1 clk = ~clk;

  tb_rf_sampz_bench #(
    .LANES(1)
  ) u_lanes1 (
    .clk(clk),
    .rst_n(rst_n),
    .done(done[0]),
    .errors(errors[0]),
    .mean_random(mean[0])
  );

  tb_rf_sampz_bench #(
    .LANES(2)
  ) u_lanes2 (
    .clk(clk),
    .rst_n(rst_n),
    .done(done[1]),
    .errors(errors[1]),
    .mean_random(mean[1])
  );

  tb_rf_sampz_bench #(
    .LANES(4)
  ) u_lanes4 (
    .clk(clk),
    .rst_n(rst_n),
    .done(done[2]),
    .errors(errors[2]),
    .mean_random(mean[2])
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (done[0] && done[1] && done[2]);
    if (errors[0] + errors[1] + errors[2] != 0) begin
      $fatal(1, "rf_sampz: %0d, %0d and %0d errors at 1, 2 and 4 lanes", errors[0], errors[1],
             errors[2]);
    end
    if (mean[1] > PAIR_TARGET) $fatal(1, "mean pair %0.1f cycles at two lanes, over %0.0f", mean[1],
                                      PAIR_TARGET);
    $display("TEST PASSED rf_sampz: identical pairs and consumption at 1, 2 and 4 lanes, mean pair %0.1f cycles at two lanes",
             mean[1]);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "rf_sampz: time-out");
  end

endmodule
