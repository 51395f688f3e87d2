module tb_rf_ram;

  localparam int unsigned CYCLES = 20000;

  // shapes of the default build, and shapes that pack, stack and split macros
  localparam int unsigned R_COUNT = 6;
  localparam int unsigned R_WIDTH[R_COUNT] = '{16, 129, 137, 20, 8, 100};
  localparam int unsigned R_DEPTH[R_COUNT] = '{1024, 32, 8, 300, 1024, 60};
  localparam int unsigned S_COUNT = 5;
  localparam int unsigned S_WIDTH[S_COUNT] = '{128, 64, 256, 200, 32};
  localparam int unsigned S_DEPTH[S_COUNT] = '{512, 1024, 2048, 300, 256};

  logic clk = 1'b0;
  logic run = 1'b0;
  int unsigned r_errors[R_COUNT];
  int unsigned r_reads[R_COUNT];
  int unsigned s_errors[S_COUNT];
  int unsigned s_reads[S_COUNT];

  always #1 clk = ~clk;

  for (genvar i = 0; i < R_COUNT; i++) begin : g_1r1w
    ram_check_1r1w #(
        .WIDTH(R_WIDTH[i]),
        .DEPTH(R_DEPTH[i])
    ) u_check (
        .clk(clk),
        .run(run),
        .errors(r_errors[i]),
        .reads(r_reads[i])
    );
  end

  for (genvar i = 0; i < S_COUNT; i++) begin : g_sp
    ram_check_sp #(
        .WIDTH(S_WIDTH[i]),
        .DEPTH(S_DEPTH[i])
    ) u_check (
        .clk(clk),
        .run(run),
        .errors(s_errors[i]),
        .reads(s_reads[i])
    );
  end

  initial begin
    int unsigned errors;
    errors = 0;
    repeat (2) @(negedge clk);
    run = 1'b1;
    repeat (CYCLES) @(negedge clk);
    run = 1'b0;
    repeat (2) @(negedge clk);
    for (int i = 0; i < R_COUNT; i++) begin
      $display("rf_ram_1r1w %0d x %0d: %0d reads, %0d errors", R_DEPTH[i], R_WIDTH[i], r_reads[i], r_errors[i]);
      errors += r_errors[i];
      if (r_reads[i] < CYCLES / 4) errors++;
    end
    for (int i = 0; i < S_COUNT; i++) begin
      $display("rf_ram_sp %0d x %0d: %0d reads, %0d errors", S_DEPTH[i], S_WIDTH[i], s_reads[i], s_errors[i]);
      errors += s_errors[i];
      if (s_reads[i] < CYCLES / 4) errors++;
    end
`ifdef RF_ASAP7_MACROS
    $display("wrappers on the macro models");
`else
    $display("wrappers on flops");
`endif
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
