module rf_pass_track #(
    parameter int unsigned TAG_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic issue,
    input logic done_valid,
    input logic [TAG_W-1:0] done_tag,
    output logic [TAG_W-1:0] issue_tag,
    output logic idle
);

  logic [TAG_W-1:0] done_count;

  // tags count up from the start of the job, so the oldest pass carries done_count
  assign idle = issue_tag == done_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_tag  <= '0;
      done_count <= '0;
    end else if (clear) begin
      issue_tag  <= '0;
      done_count <= '0;
    end else begin
      if (issue) issue_tag <= issue_tag + 1'b1;
      if (done_valid) done_count <= done_count + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    done_valid |-> !idle && done_tag == done_count);
  a_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    issue |-> issue_tag + 1'b1 != done_count);
`endif

endmodule
