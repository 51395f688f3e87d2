module rf_formal_sampz
  import rf_sampz_pkg::*;
#(
  parameter int unsigned LATENCY = TRIAL_LATENCY
) (
  input logic clk,
  input logic rst_n,
  input logic kill,
  input logic wipe,
  input logic start,
  input logic start_call,
  input logic [63:0] start_center,
  input logic [63:0] start_floor,
  input logic [63:0] start_isigma,
  input rf_pkg::rf_tape_rec_t start_rec,
  input logic [63:0] sigma_min,
  input logic [63:0] inv_2sigma2_max,
  input logic [63:0] inv_ln2,
  input logic [63:0] ln2,
  input logic [63:0] exp_coefs[HORNER_STEPS+1],
  input logic [BASE_W-1:0] cdt[CDT_ENTRIES]
);

  logic can_start;
  logic result_valid;
  logic result_call;
  logic signed [Z_W-1:0] result_z;
  logic result_accept;

  rf_sampz_lane u_lane (
    .clk(clk),
    .rst_n(rst_n),
    .kill(kill),
    .wipe(wipe),
    .sigma_min(sigma_min),
    .inv_2sigma2_max(inv_2sigma2_max),
    .inv_ln2(inv_ln2),
    .ln2(ln2),
    .exp_coefs(exp_coefs),
    .cdt(cdt),
    .can_start(can_start),
    .start(start),
    .start_call(start_call),
    .start_center(start_center),
    .start_floor(start_floor),
    .start_isigma(start_isigma),
    .start_rec(start_rec),
    .result_valid(result_valid),
    .result_call(result_call),
    .result_z(result_z),
    .result_accept(result_accept)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // a wipe comes with a flush, which kills the lane
  always_comb begin
    if (wipe) assume (kill);
  end

  // rf_sampz starts a lane on its grid only, and never while it kills the lane
  always_comb begin
    if (start) assume (can_start && !kill);
  end

  // trials started in the last LATENCY cycles, cleared by a kill
  logic [LATENCY-1:0] history;
  logic [LATENCY-1:0] call_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
      call_history <= '0;
    end else if (kill) begin
      history <= '0;
      call_history <= '0;
    end else begin
      history <= {history[LATENCY-2:0], start};
      call_history <= {call_history[LATENCY-2:0], start_call};
    end
  end

  // checks
  always_comb begin
    if (started && rst_n) begin
      assert (result_valid == history[LATENCY-1]);
      if (result_valid) assert (result_call == call_history[LATENCY-1]);
    end
  end

  // covers
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (result_valid && result_accept);
      cover (result_valid && !result_accept);
      cover (result_valid && $countones(history) >= 5);
    end
  end

endmodule
