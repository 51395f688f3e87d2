module rf_keccak #(
    // verilator lint_off UNUSEDPARAM
    // the sponge count and sizes do not depend on the build, the parameter keeps the unit interface uniform
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter type cmd_t = rf_pkg::rf_spg_cmd_t,
    parameter type beat_t = rf_pkg::rf_byte_beat_t,
    parameter type rec_t = rf_pkg::rf_tape_rec_t
) (
    input logic clk,
    input logic rst_n,
    input logic [rf_pkg::RF_SPONGES-1:0] flush,

    input  logic [rf_pkg::RF_SPONGES-1:0] cmd_valid,
    output logic [rf_pkg::RF_SPONGES-1:0] cmd_ready,
    input  cmd_t [rf_pkg::RF_SPONGES-1:0] cmd,
    output logic [rf_pkg::RF_SPONGES-1:0] cmd_done,

    input  logic  [rf_pkg::RF_SPONGES-1:0] absorb_valid,
    output logic  [rf_pkg::RF_SPONGES-1:0] absorb_ready,
    input  beat_t [rf_pkg::RF_SPONGES-1:0] absorb,

    output logic  [rf_pkg::RF_SPONGES-1:0] out_valid,
    input  logic  [rf_pkg::RF_SPONGES-1:0] out_ready,
    output beat_t [rf_pkg::RF_SPONGES-1:0] out,

    output logic [rf_pkg::RF_SPONGES-1:0] coef_valid,
    input logic [rf_pkg::RF_SPONGES-1:0] coef_ready,
    output logic [rf_pkg::RF_SPONGES-1:0][15:0] coef,

    output logic tape_valid,
    input  logic tape_ready,
    output rec_t tape,

    output logic [rf_pkg::RF_SPONGES-1:0] state_out_valid,
    output logic [rf_pkg::RF_SPONGES-1:0][rf_pkg::RF_KECCAK_W-1:0] state_out,
    output logic [rf_pkg::RF_SPONGES-1:0][7:0] state_pos,
    input logic [rf_pkg::RF_SPONGES-1:0][rf_pkg::RF_KECCAK_W-1:0] state_in
);

  import rf_pkg::*;

  localparam int unsigned TAPE_SPONGE = 0;

  logic [RF_SPONGES-1:0] round_request;
  logic [RF_SPONGES-1:0] round_grant;
  logic [RF_SPONGES-1:0][4:0] round_index;
  logic [RF_KECCAK_W-1:0] round_input;
  logic [RF_KECCAK_W-1:0] round_result;
  logic [4:0] round_number;

  // round-robin grant, one round per cycle
  rf_rr_arb #(
      .N(RF_SPONGES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(round_request),
      .advance(1'b1),
      .grant(round_grant)
  );

  always_comb begin
    round_input  = '0;
    round_number = '0;
    for (int unsigned s = 0; s < RF_SPONGES; s++) begin
      if (round_grant[s]) begin
        round_input  = round_input | state_out[s];
        round_number = round_number | round_index[s];
      end
    end
  end

  rf_keccak_round u_round (
      .state_in(round_input),
      .round(round_number),
      .state_out(round_result)
  );

  // sponges
  for (genvar s = 0; s < RF_SPONGES; s++) begin : g_sponge
    logic sponge_tape_valid;
    rec_t sponge_tape;

    rf_keccak_sponge #(
        .cmd_t(cmd_t),
        .beat_t(beat_t),
        .rec_t(rec_t),
        .HAS_TAPE(s == TAPE_SPONGE)
    ) u_sponge (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush[s]),
        .cmd_valid(cmd_valid[s]),
        .cmd_ready(cmd_ready[s]),
        .cmd(cmd[s]),
        .cmd_done(cmd_done[s]),
        .absorb_valid(absorb_valid[s]),
        .absorb_ready(absorb_ready[s]),
        .absorb(absorb[s]),
        .out_valid(out_valid[s]),
        .out_ready(out_ready[s]),
        .out(out[s]),
        .coef_valid(coef_valid[s]),
        .coef_ready(coef_ready[s]),
        .coef(coef[s]),
        .tape_valid(sponge_tape_valid),
        .tape_ready((s == TAPE_SPONGE) ? tape_ready : 1'b0),
        .tape(sponge_tape),
        .state_out_valid(state_out_valid[s]),
        .state_out(state_out[s]),
        .state_pos(state_pos[s]),
        .state_in(state_in[s]),
        .round_request(round_request[s]),
        .round_index(round_index[s]),
        .round_grant(round_grant[s]),
        .round_result(round_result)
    );

    if (s == TAPE_SPONGE) begin : g_tape
      assign tape_valid = sponge_tape_valid;
      assign tape = sponge_tape;
    end else begin : g_no_tape
      logic unused_tape;

      assign unused_tape = sponge_tape_valid ^ (^sponge_tape);
    end
  end

`ifndef SYNTHESIS
  // a lone requester is served every cycle
  a_round_served :
  assert property (@(posedge clk) disable iff (!rst_n) round_request != '0 |-> round_grant != '0);
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(round_grant));
`endif

endmodule
