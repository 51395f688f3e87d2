bind rf_fifo rf_formal_fifo_sva #(
  .DATA_W($bits(data_t)),
  .DEPTH(DEPTH)
) u_formal_sva (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .in_valid(in_valid),
  .in_ready(in_ready),
  .in_data(in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data(out_data),
  .count(count)
);

bind rf_skid rf_formal_skid_sva #(
  .DATA_W($bits(data_t))
) u_formal_sva (
  .clk(clk),
  .rst_n(rst_n),
  .in_valid(in_valid),
  .in_ready(in_ready),
  .in_data(in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data(out_data)
);
