bind rf_tree rf_formal_tree_sva #(
  .FRAMES(FRAMES),
  .DEPTH_W(DEPTH_W)
) u_formal_sva (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .cmd_valid(cmd_valid),
  .cmd_ready(cmd_ready),
  .cmd_logn(cmd.logn),
  .done_valid(done_valid),
  .depth(depth)
);
