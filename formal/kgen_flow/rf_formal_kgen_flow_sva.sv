module rf_formal_kgen_flow_sva (
  input logic clk,
  input logic rst_n,
  input logic start,
  input logic kill,
  input logic job_abort,
  input logic abort_start,
  input logic done_valid,
  input rf_pkg::rf_status_e done_status,
  input logic rd_cmd_valid,
  input logic wr_cmd_valid
);

  import rf_pkg::*;

  // the job from its start to its done, and whether an abort met it
  logic job_open;
  logic abort_seen;
  logic stopped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      abort_seen <= 1'b0;
      stopped <= 1'b0;
    end else if (kill || start || done_valid) begin
      job_open <= start && !kill;
      abort_seen <= 1'b0;
      stopped <= 1'b0;
    end else if (job_open) begin
      if (job_abort) abort_seen <= 1'b1;
      if (abort_start) stopped <= 1'b1;
    end
  end

  a_no_command_after_abort: assert property (@(posedge clk) disable iff (!rst_n || kill)
    job_open && (abort_seen || job_abort) |-> !rd_cmd_valid && !wr_cmd_valid);
  a_stopped_aborted: assert property (@(posedge clk) disable iff (!rst_n || kill)
    done_valid && (stopped || abort_start) |-> done_status == RF_ST_ABORTED);

endmodule
