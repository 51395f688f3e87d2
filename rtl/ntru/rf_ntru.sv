module rf_ntru #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type solve_cmd_t = rf_pkg::rf_solve_cmd_t,
    parameter type solve_done_t = rf_pkg::rf_solve_done_t,
    parameter type beat_t = rf_pkg::rf_small_beat_t,
    parameter type prime_req_t = rf_pkg::rf_prime_req_t,
    parameter type prime_t = rf_pkg::rf_prime_t,
    parameter type sched_req_t = rf_pkg::rf_sched_req_t,
    parameter type sched_t = rf_pkg::rf_sched_t,
    parameter type pass_cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter type pass_done_t = rf_pkg::rf_pass_done_t,
    parameter type f64_beat_t = rf_pkg::rf_f64_beat_t,
    parameter type coef_beat_t = rf_pkg::rf_coef_beat_t,
    parameter type trace_t = rf_ntru_pkg::rf_ntru_trace_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic wipe,
    output logic wipe_done,
    output logic busy,

    input  logic       solve_valid,
    output logic       solve_ready,
    input  solve_cmd_t solve_cmd,

    input  logic  small_in_valid,
    output logic  small_in_ready,
    input  beat_t small_in,

    output logic        solve_done_valid,
    output solve_done_t solve_done,

    input  logic  read_valid,
    output logic  read_ready,
    output logic  small_out_valid,
    input  logic  small_out_ready,
    output beat_t small_out,

    output logic       prime_req_valid,
    output prime_req_t prime_req,
    input  prime_t     prime,

    output logic       sched_req_valid,
    output sched_req_t sched_req,
    input  sched_t     sched,

    output logic       pass_valid,
    input  logic       pass_ready,
    output pass_cmd_t  pass_cmd,
    input  logic       pass_done_valid,
    input  pass_done_t pass_done,

    output logic      f64_valid,
    input  logic      f64_ready,
    output f64_beat_t f64,

    input  logic       k_valid,
    output logic       k_ready,
    input  coef_beat_t k,

    output logic   trace_valid,
    output trace_t trace
);

  import rf_ntru_pkg::*;

  logic core_flush;
  logic core_cmd_valid;
  logic core_cmd_ready;
  rf_ntru_cmd_t core_cmd;
  logic core_done_valid;
  rf_ntru_done_t core_done;
  logic core_row_valid;
  logic core_row_ready;
  logic core_row_write;
  row_addr_t core_row_addr;
  row_t core_row_wdata;
  logic core_row_rvalid;
  row_t core_row_rdata;

  logic gcd_start;
  logic [rf_ntru_gcd_pkg::LOGN_W-1:0] gcd_logn;
  logic gcd_wipe;
  logic gcd_busy;
  logic gcd_done;
  logic gcd_ok;
  logic gcd_req_valid;
  rf_ntru_gcd_pkg::gcd_req_t gcd_req;
  logic gcd_rsp_valid;
  rf_ntru_gcd_pkg::gcd_rsp_t gcd_rsp;

  logic reduce_valid;
  logic reduce_ready;
  rf_ntru_reduce_t reduce;
  logic reduce_done_valid;
  rf_ntru_reduce_done_t reduce_done;
  logic reduce_cmd_valid;
  logic reduce_cmd_ready;
  rf_ntru_cmd_t reduce_cmd;
  logic reduce_cmd_done_valid;
  rf_ntru_done_t reduce_cmd_done;
  logic reduce_row_valid;
  logic reduce_row_ready;
  logic reduce_row_write;
  row_addr_t reduce_row_addr;
  row_t reduce_row_wdata;
  logic reduce_row_rvalid;
  row_t reduce_row_rdata;
  logic reduce_trace_valid;
  trace_t reduce_trace;

  assign core_flush = flush;

`ifndef SYNTHESIS
  logic reduce_running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reduce_running <= 1'b0;
    else if (flush || reduce_done_valid) reduce_running <= 1'b0;
    else if (reduce_valid && reduce_ready) reduce_running <= 1'b1;
  end
`endif

  rf_ntru_ctrl #(
      .CFG(CFG),
      .solve_cmd_t(solve_cmd_t),
      .solve_done_t(solve_done_t),
      .beat_t(beat_t),
      .prime_req_t(prime_req_t),
      .prime_t(prime_t),
      .sched_req_t(sched_req_t),
      .sched_t(sched_t),
      .trace_t(trace_t)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .wipe(wipe),
      .wipe_done(wipe_done),
      .busy(busy),
      .solve_valid(solve_valid),
      .solve_ready(solve_ready),
      .solve_cmd(solve_cmd),
      .small_in_valid(small_in_valid),
      .small_in_ready(small_in_ready),
      .small_in(small_in),
      .solve_done_valid(solve_done_valid),
      .solve_done(solve_done),
      .read_valid(read_valid),
      .read_ready(read_ready),
      .small_out_valid(small_out_valid),
      .small_out_ready(small_out_ready),
      .small_out(small_out),
      .prime_req_valid(prime_req_valid),
      .prime_req(prime_req),
      .prime(prime),
      .sched_req_valid(sched_req_valid),
      .sched_req(sched_req),
      .sched(sched),
      .core_cmd_valid(core_cmd_valid),
      .core_cmd_ready(core_cmd_ready),
      .core_cmd(core_cmd),
      .core_done_valid(core_done_valid),
      .core_done(core_done),
      .core_row_valid(core_row_valid),
      .core_row_ready(core_row_ready),
      .core_row_write(core_row_write),
      .core_row_addr(core_row_addr),
      .core_row_wdata(core_row_wdata),
      .core_row_rvalid(core_row_rvalid),
      .core_row_rdata(core_row_rdata),
      .gcd_start(gcd_start),
      .gcd_logn(gcd_logn),
      .gcd_wipe(gcd_wipe),
      .gcd_busy(gcd_busy),
      .gcd_done(gcd_done),
      .gcd_ok(gcd_ok),
      .gcd_req_valid(gcd_req_valid),
      .gcd_req(gcd_req),
      .gcd_rsp_valid(gcd_rsp_valid),
      .gcd_rsp(gcd_rsp),
      .reduce_valid(reduce_valid),
      .reduce_ready(reduce_ready),
      .reduce(reduce),
      .reduce_done_valid(reduce_done_valid),
      .reduce_done(reduce_done),
      .reduce_cmd_valid(reduce_cmd_valid),
      .reduce_cmd_ready(reduce_cmd_ready),
      .reduce_cmd(reduce_cmd),
      .reduce_cmd_done_valid(reduce_cmd_done_valid),
      .reduce_cmd_done(reduce_cmd_done),
      .reduce_row_valid(reduce_row_valid),
      .reduce_row_ready(reduce_row_ready),
      .reduce_row_write(reduce_row_write),
      .reduce_row_addr(reduce_row_addr),
      .reduce_row_wdata(reduce_row_wdata),
      .reduce_row_rvalid(reduce_row_rvalid),
      .reduce_row_rdata(reduce_row_rdata),
      .reduce_trace_valid(reduce_trace_valid),
      .reduce_trace(reduce_trace),
      .trace_valid(trace_valid),
      .trace(trace)
  );

  rf_ntru_core #(
      .CFG(CFG)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .flush(core_flush),
      .cmd_valid(core_cmd_valid),
      .cmd_ready(core_cmd_ready),
      .cmd(core_cmd),
      .done_valid(core_done_valid),
      .done(core_done),
      .row_valid(core_row_valid),
      .row_ready(core_row_ready),
      .row_write(core_row_write),
      .row_addr(core_row_addr),
      .row_wdata(core_row_wdata),
      .row_rvalid(core_row_rvalid),
      .row_rdata(core_row_rdata),
      .f64_valid(f64_valid),
      .f64_ready(f64_ready),
      .f64(f64)
  );

  rf_ntru_gcd #(
      .CFG(CFG)
  ) u_gcd (
      .clk(clk),
      .rst_n(rst_n),
      .start(gcd_start),
      .logn(gcd_logn),
      .wipe(gcd_wipe),
      .kill(flush),
      .busy(gcd_busy),
      .done(gcd_done),
      .gcd_ok(gcd_ok),
      .mem_req_valid(gcd_req_valid),
      .mem_req(gcd_req),
      .mem_rsp_valid(gcd_rsp_valid),
      .mem_rsp(gcd_rsp)
  );

  rf_ntru_babai #(
      .CFG(CFG)
  ) u_babai (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start_valid(reduce_valid),
      .start_ready(reduce_ready),
      .start(reduce),
      .done_valid(reduce_done_valid),
      .done(reduce_done),
      .core_cmd_valid(reduce_cmd_valid),
      .core_cmd_ready(reduce_cmd_ready),
      .core_cmd(reduce_cmd),
      .core_done_valid(reduce_cmd_done_valid),
      .core_done(reduce_cmd_done),
      .row_valid(reduce_row_valid),
      .row_ready(reduce_row_ready),
      .row_write(reduce_row_write),
      .row_addr(reduce_row_addr),
      .row_wdata(reduce_row_wdata),
      .row_rvalid(reduce_row_rvalid),
      .row_rdata(reduce_row_rdata),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_cmd(pass_cmd),
      .pass_done_valid(pass_done_valid),
      .pass_done(pass_done),
      .k_valid(k_valid),
      .k_ready(k_ready),
      .k(k),
      .trace_valid(reduce_trace_valid),
      .trace(reduce_trace)
  );

`ifndef SYNTHESIS
  // the reduction alone uses rf_fft and its streams
  a_pass_owner :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid || f64_valid |-> reduce_running);
`endif

endmodule
