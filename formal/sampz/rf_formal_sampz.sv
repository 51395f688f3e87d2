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

  // induction invariants
  // Every valid bit of the adder, multiplier and Horner pipelines is tied to
  // the start history, so an operation with no started trial cannot sit in
  // the induction state. A trial started k + 1 cycles ago is history[k], and
  // an operation issued o cycles after its start is in pipeline stage s when
  // history[s + o] is set.
  localparam int unsigned ADD_OPS = 4;
  localparam int unsigned MUL_OPS = 7;
  localparam int unsigned ADD_AT[ADD_OPS] = '{0, 4, 18, 33};
  localparam trial_op_e ADD_OP[ADD_OPS] = '{OP_R, OP_D, OP_X, OP_RR};
  localparam int unsigned MUL_AT[MUL_OPS] = '{1, 3, 4, 8, 13, 22, 28};
  localparam trial_op_e MUL_OP[MUL_OPS] = '{OP_CCS, OP_SQR_SIGMA, OP_TAIL, OP_DD, OP_DDS, OP_SCALE, OP_SILN2};
  localparam int unsigned HORNER_BASE = ADD_AT[ADD_OPS-1] + FADD_LATENCY + 1;
  localparam int unsigned SLOT_SPAN = HORNER_BASE;

  // slot of the trial at each history position, counted back from the next slot
  logic [SLOT_W-1:0] slot_of[SLOT_SPAN];
  logic [$clog2(LATENCY+1)-1:0] trials;

  always_comb begin
    logic [SLOT_W-1:0] seen;
    seen = '0;
    for (int k = 0; k < SLOT_SPAN; k++) begin
      seen = seen + SLOT_W'(history[k]);
      slot_of[k] = u_lane.slot_next - seen;
    end
    trials = '0;
    for (int k = 0; k < LATENCY; k++) trials = trials + $bits(trials)'(history[k]);
  end

  // start grid, phase and trial count
  always_comb begin
    if (started && rst_n) begin
      assert (u_lane.start_delay == history[3:0]);
      assert (32'(u_lane.in_flight) == 32'(trials));
      for (int d = 1; d < LATENCY; d++) begin
        if (d % TRIAL_INTERVAL != 0) assert ((history & (history >> d)) == '0);
      end
      for (int k = 0; k < LATENCY; k++) begin
        if (history[k] && (k == 0 || (history & ((LATENCY'(1) << k) - 1'b1)) == '0))
          assert (32'(u_lane.phase) == (k + 1) % TRIAL_INTERVAL);
      end
    end
  end

  // slot of each trial and its call until the Horner loop takes it
  always_comb begin
    if (started && rst_n) begin
      for (int k = 0; k < 4; k++) begin
        if (history[k]) assert (u_lane.start_slot_q == slot_of[k]);
      end
      for (int k = 0; k < SLOT_SPAN; k++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (history[k] && slot_of[k] == SLOT_W'(slot)) assert (u_lane.slot_info[slot].call == call_history[k]);
        end
      end
    end
  end

  // adder and multiplier stages
  for (genvar s = 0; s < FADD_LATENCY; s++) begin : g_add_stage
    logic busy;

    always_comb begin
      busy = 1'b0;
      for (int i = 0; i < ADD_OPS; i++) busy = busy | history[s+ADD_AT[i]];
      if (started && rst_n) begin
        assert (u_lane.u_fadd.valid_q[s] == busy);
        for (int i = 0; i < ADD_OPS; i++) begin
          if (history[s+ADD_AT[i]]) assert (u_lane.u_fadd.tag_q[s] == op_tag_t'{op: ADD_OP[i], slot: slot_of[s+ADD_AT[i]]});
        end
      end
    end
  end

  for (genvar s = 0; s < FMUL_LATENCY; s++) begin : g_mul_stage
    logic busy;

    always_comb begin
      busy = 1'b0;
      for (int i = 0; i < MUL_OPS; i++) busy = busy | history[s+MUL_AT[i]];
      if (started && rst_n) begin
        assert (u_lane.u_fmul.valid_q[s] == busy);
        for (int i = 0; i < MUL_OPS; i++) begin
          if (history[s+MUL_AT[i]]) assert (u_lane.u_fmul.tag_q[s] == op_tag_t'{op: MUL_OP[i], slot: slot_of[s+MUL_AT[i]]});
        end
      end
    end
  end

  // handoffs between the pipelines, after the scale product and the last sum
  localparam int unsigned TRUNC_AT = MUL_AT[5] + FMUL_LATENCY + 1;

  always_comb begin
    if (started && rst_n) begin
      assert (u_lane.trunc_valid == history[TRUNC_AT-1]);
      if (history[TRUNC_AT-1]) assert (u_lane.trunc_slot_q == slot_of[TRUNC_AT-1]);
      assert (u_lane.horner_valid == history[HORNER_BASE-1]);
      if (history[HORNER_BASE-1]) assert (u_lane.horner_slot_q == slot_of[HORNER_BASE-1]);
    end
  end

  // Horner loop, pass p enters at HORNER_BASE + 3 (p - 1) and takes three cycles a pass
  always_comb begin
    logic a_busy;
    logic b_busy;
    logic loop_busy;
    a_busy = 1'b0;
    b_busy = 1'b0;
    loop_busy = 1'b0;
    for (int p = 1; p <= HORNER_STEPS + 1; p++) begin
      a_busy = a_busy | history[HORNER_BASE+3*p-3];
      b_busy = b_busy | history[HORNER_BASE+3*p-2];
      loop_busy = loop_busy | history[HORNER_BASE+3*p-1];
    end
    if (started && rst_n) begin
      assert (u_lane.u_horner.a_valid == a_busy);
      assert (u_lane.u_horner.b_valid == b_busy);
      assert (u_lane.u_horner.loop_valid == loop_busy);
      for (int p = 1; p <= HORNER_STEPS + 1; p++) begin
        if (history[HORNER_BASE+3*p-3]) begin
          assert (u_lane.u_horner.a_ctx.pass == 4'(p));
          assert (u_lane.u_horner.a_ctx.info.call == call_history[HORNER_BASE+3*p-3]);
        end
        if (history[HORNER_BASE+3*p-2]) begin
          assert (u_lane.u_horner.b_ctx.pass == 4'(p));
          assert (u_lane.u_horner.b_ctx.info.call == call_history[HORNER_BASE+3*p-2]);
        end
        if (history[HORNER_BASE+3*p-1]) begin
          assert (u_lane.u_horner.loop_ctx.pass == 4'(p));
          assert (u_lane.u_horner.loop_ctx.info.call == call_history[HORNER_BASE+3*p-1]);
        end
      end
    end
  end

  // The full task starts a trial wherever the grid allows and never kills the
  // lane, which shortens the search for the sixth trial of a full lane.
`ifdef RF_FORMAL_FULL_LANE
  always_comb begin
    if (started && rst_n) begin
      assume (!kill);
      assume (start == can_start);
    end
  end
`endif

  // trials started beside five others, which fill the lane
  logic [LATENCY-1:0] sixth_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sixth_history <= '0;
    else if (kill) sixth_history <= '0;
    else sixth_history <= {sixth_history[LATENCY-2:0], start && trials == 5 && !history[LATENCY-1]};
  end

  // covers
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (result_valid && result_accept);
      cover (result_valid && !result_accept);
      cover (result_valid && $countones(history) >= 5);
`ifdef RF_FORMAL_FULL_LANE
      cover (result_valid && sixth_history[LATENCY-1]);
`endif
    end
  end

endmodule
