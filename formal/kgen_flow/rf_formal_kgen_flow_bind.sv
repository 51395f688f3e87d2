bind rf_kgen rf_formal_kgen_flow_sva u_formal_sva (
  .clk(clk),
  .rst_n(rst_n),
  .start(start),
  .kill(kill),
  .job_abort(job_abort),
  .abort_start(abort_start),
  .done_valid(done_valid),
  .done_status(done.status),
  .rd_cmd_valid(rd_cmd_valid),
  .wr_cmd_valid(wr_cmd_valid)
);
