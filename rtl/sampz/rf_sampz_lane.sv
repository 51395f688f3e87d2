module rf_sampz_lane
  import rf_sampz_pkg::*;
#(
    parameter type rec_t = rf_pkg::rf_tape_rec_t
) (
    input logic clk,
    input logic rst_n,
    input logic kill,
    input logic wipe,
    input logic [63:0] sigma_min,
    input logic [63:0] inv_2sigma2_max,
    input logic [63:0] inv_ln2,
    input logic [63:0] ln2,
    input logic [63:0] exp_coefs[HORNER_STEPS+1],
    input logic [BASE_W-1:0] cdt[CDT_ENTRIES],
    output logic can_start,
    input logic start,
    input logic start_call,
    input logic [63:0] start_center,
    input logic [63:0] start_floor,
    input logic [63:0] start_isigma,
    input rec_t start_rec,
    output logic result_valid,
    output logic result_call,
    output logic signed [Z_W-1:0] result_z,
    output logic result_accept
);

  localparam int unsigned PHASE_W = $clog2(TRIAL_INTERVAL);
  localparam int unsigned COUNT_W = $clog2(TRIAL_LATENCY / TRIAL_INTERVAL + 2);

  // a busy lane starts only on its own 13-cycle grid
  logic [PHASE_W-1:0] phase;
  logic [COUNT_W-1:0] in_flight;
  logic [SLOT_W-1:0] slot_next;
  logic [4:1] start_delay;

  assign can_start = (in_flight == '0) || (phase == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      in_flight <= '0;
      slot_next <= '0;
      start_delay <= '0;
    end else if (kill) begin
      phase <= '0;
      in_flight <= '0;
      slot_next <= '0;
      start_delay <= '0;
    end else begin
      if (start) phase <= PHASE_W'(1);
      else if (phase == PHASE_W'(TRIAL_INTERVAL - 1)) phase <= '0;
      else if ((phase != '0) || (in_flight != '0)) phase <= phase + 1'b1;
      if (start && !result_valid) in_flight <= in_flight + 1'b1;
      else if (!start && result_valid) in_flight <= in_flight - 1'b1;
      if (start) slot_next <= slot_next + 1'b1;
      start_delay <= {start_delay[3:1], start};
    end
  end

  // base sampler against the whole table
  logic [4:0] base_count;
  logic signed [Z_W-1:0] z_value;

  always_comb begin
    base_count = '0;
    for (int i = 0; i < CDT_ENTRIES; i++) base_count = base_count + 5'(start_rec.base < cdt[i]);
    z_value = start_rec.sign ? Z_W'(base_count) + Z_W'(1) : -Z_W'(base_count);
  end

  logic [4:0] base_count_q;
  logic signed [Z_W-1:0] z_q;
  logic [63:0] z_float_q;
  logic [63:0] base_square_q;
  logic [63:0] isigma_q;
  logic [SLOT_W-1:0] start_slot_q;
  trial_info_t slot_info[SLOTS];

  // a wipe zeroes the trial data in the cycle after it
  always_ff @(posedge clk) begin
    if (wipe) begin
      base_count_q <= '0;
      z_q <= '0;
      isigma_q <= '0;
      start_slot_q <= '0;
      for (int s = 0; s < SLOTS; s++) slot_info[s] <= '0;
      z_float_q <= '0;
      base_square_q <= '0;
    end else begin
      if (start) begin
        base_count_q <= base_count;
        z_q <= z_value;
        isigma_q <= start_isigma;
        start_slot_q <= slot_next;
        slot_info[slot_next].accept <= start_rec.accept;
        slot_info[slot_next].call <= start_call;
        slot_info[slot_next].z <= z_value;
      end
      if (start_delay[1]) begin
        z_float_q <= int_to_f64(32'(z_q));
        base_square_q <= int_to_f64(32'(base_count_q) * 32'(base_count_q));
      end
    end
  end

  // binary64 adder and multiplier of the lane
  logic add_valid;
  logic [63:0] add_a;
  logic [63:0] add_b;
  op_tag_t add_tag;
  logic add_out_valid;
  logic [63:0] add_y;
  op_tag_t add_out_tag;
  logic mul_valid;
  logic [63:0] mul_a;
  logic [63:0] mul_b;
  op_tag_t mul_tag;
  logic mul_out_valid;
  logic [63:0] mul_y;
  op_tag_t mul_out_tag;

  rf_sampz_fadd #(
      .tag_t(op_tag_t)
  ) u_fadd (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .in_valid(add_valid),
      .in_a(add_a),
      .in_b(add_b),
      .in_sub(1'b1),
      .in_tag(add_tag),
      .out_valid(add_out_valid),
      .out_y(add_y),
      .out_tag(add_out_tag)
  );

  rf_sampz_fmul #(
      .tag_t(op_tag_t)
  ) u_fmul (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .in_valid(mul_valid),
      .in_a(mul_a),
      .in_b(mul_b),
      .in_tag(mul_tag),
      .out_valid(mul_out_valid),
      .out_y(mul_y),
      .out_tag(mul_out_tag)
  );

  logic add_done_r;
  logic add_done_d;
  logic add_done_x;
  logic add_done_rr;
  logic mul_done_ccs;
  logic mul_done_sqr;
  logic mul_done_tail;
  logic mul_done_dd;
  logic mul_done_dds;
  logic mul_done_scale;
  logic mul_done_siln2;

  assign add_done_r = add_out_valid && (add_out_tag.op == OP_R);
  assign add_done_d = add_out_valid && (add_out_tag.op == OP_D);
  assign add_done_x = add_out_valid && (add_out_tag.op == OP_X);
  assign add_done_rr = add_out_valid && (add_out_tag.op == OP_RR);
  assign mul_done_ccs = mul_out_valid && (mul_out_tag.op == OP_CCS);
  assign mul_done_sqr = mul_out_valid && (mul_out_tag.op == OP_SQR_SIGMA);
  assign mul_done_tail = mul_out_valid && (mul_out_tag.op == OP_TAIL);
  assign mul_done_dd = mul_out_valid && (mul_out_tag.op == OP_DD);
  assign mul_done_dds = mul_out_valid && (mul_out_tag.op == OP_DDS);
  assign mul_done_scale = mul_out_valid && (mul_out_tag.op == OP_SCALE);
  assign mul_done_siln2 = mul_out_valid && (mul_out_tag.op == OP_SILN2);

  // values that live less than one trial interval are shared by the lane
  logic [63:0] dss_q;
  logic [63:0] tail_q;
  logic [63:0] x_q;
  logic [63:0] ccs_fixed_q;
  logic trunc_valid;
  logic [63:0] si_float_q;
  logic [5:0] si_shift_q;
  logic [SLOT_W-1:0] trunc_slot_q;
  logic horner_valid;
  logic [63:0] zz_q;
  logic [SLOT_W-1:0] horner_slot_q;

  always_ff @(posedge clk) begin
    if (wipe) begin
      ccs_fixed_q <= '0;
      dss_q <= '0;
      tail_q <= '0;
      x_q <= '0;
      si_float_q <= '0;
      si_shift_q <= '0;
      trunc_slot_q <= '0;
      zz_q <= '0;
      horner_slot_q <= '0;
    end else begin
      if (mul_done_ccs) ccs_fixed_q <= f64_fix63(mul_y);
      if (mul_done_sqr) dss_q <= f64_half(mul_y);
      if (mul_done_tail) tail_q <= mul_y;
      if (add_done_x) x_q <= add_y;
      if (mul_done_scale) begin
        si_float_q   <= f64_trunc_value(mul_y);
        si_shift_q   <= f64_trunc_shift(mul_y);
        trunc_slot_q <= mul_out_tag.slot;
      end
      if (add_done_rr) begin
        zz_q <= f64_fix63(add_y);
        horner_slot_q <= add_out_tag.slot;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_valid  <= 1'b0;
      horner_valid <= 1'b0;
    end else if (kill) begin
      trunc_valid  <= 1'b0;
      horner_valid <= 1'b0;
    end else begin
      trunc_valid  <= mul_done_scale;
      horner_valid <= add_done_rr;
    end
  end

  // adder issue, one source per cycle by the schedule
  always_comb begin
    add_valid = 1'b1;
    add_a = start_center;
    add_b = start_floor;
    add_tag = '{op: OP_R, slot: slot_next};
    if (add_done_r) begin
      add_a   = z_float_q;
      add_b   = add_y;
      add_tag = '{op: OP_D, slot: add_out_tag.slot};
    end else if (mul_done_dds) begin
      add_a   = mul_y;
      add_b   = tail_q;
      add_tag = '{op: OP_X, slot: mul_out_tag.slot};
    end else if (mul_done_siln2) begin
      add_a   = x_q;
      add_b   = mul_y;
      add_tag = '{op: OP_RR, slot: mul_out_tag.slot};
    end else if (!start) begin
      add_valid = 1'b0;
    end
  end

  // multiplier issue
  always_comb begin
    mul_valid = 1'b1;
    mul_a = isigma_q;
    mul_b = sigma_min;
    mul_tag = '{op: OP_CCS, slot: start_slot_q};
    if (start_delay[3]) begin
      mul_b = isigma_q;
      mul_tag.op = OP_SQR_SIGMA;
    end else if (start_delay[4]) begin
      mul_a = base_square_q;
      mul_b = inv_2sigma2_max;
      mul_tag.op = OP_TAIL;
    end else if (add_done_d) begin
      mul_a   = add_y;
      mul_b   = add_y;
      mul_tag = '{op: OP_DD, slot: add_out_tag.slot};
    end else if (mul_done_dd) begin
      mul_a   = mul_y;
      mul_b   = dss_q;
      mul_tag = '{op: OP_DDS, slot: mul_out_tag.slot};
    end else if (add_done_x) begin
      mul_a   = add_y;
      mul_b   = inv_ln2;
      mul_tag = '{op: OP_SCALE, slot: add_out_tag.slot};
    end else if (trunc_valid) begin
      mul_a   = si_float_q;
      mul_b   = ln2;
      mul_tag = '{op: OP_SILN2, slot: trunc_slot_q};
    end else if (!start_delay[1]) begin
      mul_valid = 1'b0;
    end
  end

  // berexp fixed-point loop and acceptance
  rf_sampz_horner u_horner (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .wipe(wipe),
      .exp_coefs(exp_coefs),
      .ccs_fixed(ccs_fixed_q),
      .in_valid(horner_valid),
      .in_zz(zz_q),
      .in_shift(si_shift_q),
      .in_info(slot_info[horner_slot_q]),
      .out_valid(result_valid),
      .out_accept(result_accept),
      .out_call(result_call),
      .out_z(result_z)
  );

`ifndef SYNTHESIS
  logic [3:0] add_sources;
  logic [6:0] mul_sources;

  assign add_sources = {start, add_done_r, mul_done_dds, mul_done_siln2};
  assign mul_sources = {
    start_delay[1], start_delay[3], start_delay[4], add_done_d, mul_done_dd, add_done_x, trunc_valid
  };

  a_add_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(add_sources));
  a_mul_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mul_sources));
  a_start_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> can_start);
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || kill)
    start |-> ##TRIAL_LATENCY result_valid);
  a_result_has_trial :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> in_flight != '0);
`endif

endmodule
