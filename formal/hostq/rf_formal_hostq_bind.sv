bind rf_hostq rf_formal_hostq_sva u_formal_sva (
  .clk(clk),
  .rst_n(rst_n),
  .job_valid(job_valid),
  .job_ready(job_ready),
  .job(job),
  .done_valid(done_valid),
  .done_ready(done_ready),
  .done(done),
  .wr_beat_valid(wr_beat_valid),
  .wr_beat_ready(wr_beat_ready),
  .wr_beat(wr_beat),
  .wr_resp_valid(wr_resp_valid),
  .wr_resp(wr_resp)
);
