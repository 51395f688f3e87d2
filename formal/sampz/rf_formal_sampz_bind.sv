bind rf_sampz_lane rf_formal_sampz_sva u_formal_sva (
  .clk(clk),
  .rst_n(rst_n),
  .kill(kill),
  .start(start),
  .start_call(start_call),
  .result_valid(result_valid),
  .result_call(result_call)
);
