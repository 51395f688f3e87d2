module rf_ntt_core #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter int unsigned ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] flush,

    input logic [1:0] start,
    input cmd_t [1:0] cmd,
    output logic [1:0] finish,
    output logic [1:0] finish_flag,
    output logic [1:0][31:0] norm,
    output logic [1:0][31:0] running_norm,

    input rf_pkg::rf_scalars_t [1:0] scalars,

    input logic [1:0] norm_clear,
    input logic [1:0] norm_add_valid,
    input logic [1:0][31:0] norm_add_value,

    output logic [1:0] tw_req_valid,
    output logic [1:0] tw_inverse,
    output logic [1:0][9:0] tw_index,
    input logic [1:0][15:0] tw_data,

    output logic owner,
    output logic [3:0] rd_valid,
    output logic [3:0][ADDR_W-1:0] rd_addr,
    input logic [3:0][rf_pkg::RF_COEF_W-1:0] rd_data,
    output logic [3:0] wr_valid,
    output logic [3:0][ADDR_W-1:0] wr_addr,
    output logic [3:0][rf_pkg::RF_COEF_W-1:0] wr_data
);

  import rf_pkg::*;
  import rf_ntt_pkg::*;

  localparam int unsigned CTX = 2;
  localparam int unsigned CTX_F = 0;
  localparam int unsigned CTX_V = 1;
  localparam int unsigned Q_W = RF_Q_W;
  localparam int unsigned C_W = RF_COEF_W;
  localparam int unsigned SLICE = rf_max_n(CFG) / 4;
  localparam int unsigned CHAIN_COST = 6;
  localparam int unsigned POWER_STEPS = 2 * RF_Q_W;
  localparam int unsigned DEPTH = READ_LATENCY + LANE_LATENCY;
  localparam int unsigned STEP_W = RF_LOGN_LIMIT + 1;
  localparam int unsigned SLICE_W = $clog2(SLICE + CHAIN_COST + 1);
  localparam int unsigned V_WAIT_LIMIT = SLICE + DEPTH + CHAIN_COST + 4;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [Q_W-1:0] value_t;

  typedef struct packed {
    logic valid;
    pass_e kind;
    logic [3:0] write;
    logic [3:0][ADDR_W-1:0] addr;
    logic first;
    logic square;
    logic power_bit;
  } token_t;

  typedef enum logic [1:0] {
    EX_IDLE,
    EX_RUN,
    EX_DRAIN
  } ex_e;

  // per-context operation state

  logic [CTX-1:0] active;
  rf_ntt_op_e [CTX-1:0] op;
  logic [CTX-1:0][3:0] logn;
  addr_t [CTX-1:0] base_a;
  addr_t [CTX-1:0] base_b;
  addr_t [CTX-1:0] base_y;
  logic [CTX-1:0][3:0] pass;
  logic [CTX-1:0][STEP_W-1:0] step;
  logic [CTX-1:0] flag;
  logic [CTX-1:0][31:0] acc;
  logic [CTX-1:0] saturated;
  value_t [CTX-1:0] chain;
  value_t [CTX-1:0] power;

  // executor

  ex_e ex;
  logic grant;
  logic [SLICE_W-1:0] slice_used;
  logic [2:0] wait_cycles;
  logic second_pending;
  logic [1:0][ADDR_W-1:0] second_addr;
  logic second_two;
  token_t tokens[DEPTH];
  logic in_flight;

  // the granted context's view

  rf_ntt_op_e g_op;
  logic [3:0] g_logn;
  logic [3:0] g_pass;
  logic [STEP_W-1:0] g_step;
  addr_t g_a;
  addr_t g_b;
  addr_t g_y;
  value_t q;
  logic [31:0] barrett;

  assign g_op = op[grant];
  assign g_logn = logn[grant];
  assign g_pass = pass[grant];
  assign g_step = step[grant];
  assign g_a = base_a[grant];
  assign g_b = base_b[grant];
  assign g_y = base_y[grant];
  assign q = scalars[grant].q;
  assign barrett = scalars[grant].barrett;
  assign owner = grant;
  assign running_norm = acc;

  function automatic pass_e kind_of(rf_ntt_op_e operation, logic [3:0] index, logic [3:0] size);
    unique case (operation)
      RF_NTT_FWD: return PASS_FWD;
      RF_NTT_INV: return (index == size) ? PASS_SCALE : PASS_INV;
      RF_NTT_PMUL: return PASS_MUL;
      RF_NTT_PSUB: return PASS_SUB;
      RF_NTT_VERIFY: return PASS_VER;
      RF_NTT_NORM_ADD: return PASS_NORM;
      RF_NTT_CHECK_ZERO: return PASS_CHECK;
      RF_NTT_BATCH_INV: return (index == 0) ? PASS_PREFIX : (index == 1) ? PASS_POWER : PASS_BACK;
      default: return PASS_CHECK;
    endcase
  endfunction

  function automatic logic [3:0] passes_of(rf_ntt_op_e operation, logic [3:0] size);
    unique case (operation)
      RF_NTT_FWD: return size;
      RF_NTT_INV: return size + 4'd1;
      RF_NTT_BATCH_INV: return 4'd3;
      default: return 4'd1;
    endcase
  endfunction

  pass_e kind;
  logic [STEP_W-1:0] steps;
  logic [2:0] cost;
  logic last_pass;

  assign kind = kind_of(g_op, g_pass, g_logn);
  assign last_pass = (g_pass + 4'd1 == passes_of(g_op, g_logn));

  always_comb begin
    unique case (kind)
      PASS_FWD, PASS_INV: steps = STEP_W'(1) << (g_logn - 4'd2);
      PASS_PREFIX, PASS_BACK: steps = STEP_W'(1) << g_logn;
      PASS_POWER: steps = STEP_W'(POWER_STEPS);
      default: steps = STEP_W'(1) << (g_logn - 4'd1);
    endcase
    unique case (kind)
      PASS_MUL, PASS_SUB, PASS_VER: cost = 3'd2;
      PASS_PREFIX, PASS_POWER, PASS_BACK: cost = 3'(CHAIN_COST);
      default: cost = 3'd1;
    endcase
  end

  // butterfly addresses: the step count with zeros put in at the stage bit and
  // at a partner bit of the other parity, so the four values sit in four banks

  function automatic logic [9:0] open_bit(logic [9:0] value, logic [3:0] position);
    logic [9:0] low_mask;
    low_mask = (10'd1 << position) - 10'd1;
    return ((value & ~low_mask) << 1) | (value & low_mask);
  endfunction

  logic [3:0] stage_bit;
  logic [3:0] partner_bit;
  logic [9:0] spread;
  logic [9:0] span_stage;
  logic [9:0] span_partner;
  logic [9:0] offset_stage;
  logic [9:0] offset_partner;
  logic [9:0] offset_both;
  logic [9:0] twiddle_base;
  logic [9:0] first_index;
  logic [9:0] second_index;

  always_comb begin
    stage_bit   = (kind == PASS_FWD) ? g_logn - 4'd1 - g_pass : g_pass;
    partner_bit = stage_bit[0] ? 4'd0 : 4'd1;
    if (stage_bit < partner_bit) spread = open_bit(open_bit(g_step[9:0], stage_bit), partner_bit);
    else spread = open_bit(open_bit(g_step[9:0], partner_bit), stage_bit);
    span_stage = 10'd1 << stage_bit;
    span_partner = 10'd1 << partner_bit;
    offset_stage = spread | span_stage;
    offset_partner = spread | span_partner;
    offset_both = offset_partner | span_stage;
    twiddle_base = (kind == PASS_FWD) ? (10'd1 << g_pass) : (10'd1 << (g_logn - 4'd1 - g_pass));
    first_index = twiddle_base + (spread >> (stage_bit + 4'd1));
    second_index = twiddle_base + (offset_partner >> (stage_bit + 4'd1));
  end

  // step issue

  logic issue;
  logic slice_room;
  logic [STEP_W-1:0] element;
  addr_t pair_offset;
  addr_t source;
  token_t fresh;
  logic [3:0] first_read;
  logic [3:0][ADDR_W-1:0] first_addr;
  logic needs_second;
  logic [1:0][ADDR_W-1:0] next_second;
  logic next_two;

  assign slice_room = 32'(slice_used) + 32'(cost) <= SLICE;
  assign issue = (ex == EX_RUN) && (wait_cycles == '0) && !second_pending && (g_step != steps) &&
    slice_room;
  assign element = (kind == PASS_BACK) ? (STEP_W'(1) << g_logn) - STEP_W'(1) - g_step : g_step;
  assign pair_offset = addr_t'({g_step, 1'b0});
  assign source = (g_pass == '0) ? g_a : g_y;

  always_comb begin
    fresh = '0;
    fresh.valid = issue;
    fresh.kind = kind;
    first_read = '0;
    first_addr = '0;
    needs_second = 1'b0;
    next_second = '0;
    next_two = 1'b0;
    tw_req_valid = '0;
    tw_inverse = '0;
    tw_index = '0;
    unique case (kind)
      PASS_FWD, PASS_INV: begin
        first_read = 4'b1111;
        first_addr[0] = source + addr_t'(spread);
        first_addr[1] = source + addr_t'(offset_stage);
        first_addr[2] = source + addr_t'(offset_partner);
        first_addr[3] = source + addr_t'(offset_both);
        fresh.write = 4'b1111;
        for (int unsigned p = 0; p < 4; p++) fresh.addr[p] = first_addr[p] - source + g_y;
        tw_req_valid = {2{issue}};
        tw_inverse   = {2{kind == PASS_INV}};
        tw_index[0]  = first_index;
        tw_index[1]  = second_index;
      end
      PASS_SCALE, PASS_NORM, PASS_CHECK: begin
        first_read = 4'b0011;
        first_addr[0] = ((kind == PASS_SCALE) ? g_y : g_a) + pair_offset;
        first_addr[1] = ((kind == PASS_SCALE) ? g_y : g_a) + pair_offset + addr_t'(1);
        if (kind == PASS_SCALE) begin
          fresh.write   = 4'b0011;
          fresh.addr[0] = g_y + pair_offset;
          fresh.addr[1] = g_y + pair_offset + addr_t'(1);
        end
      end
      PASS_MUL, PASS_SUB, PASS_VER: begin
        first_read = 4'b0011;
        first_addr[0] = g_a + pair_offset;
        first_addr[1] = g_a + pair_offset + addr_t'(1);
        needs_second = 1'b1;
        next_two = 1'b1;
        next_second[0] = g_b + pair_offset;
        next_second[1] = g_b + pair_offset + addr_t'(1);
        fresh.write = 4'b0011;
        fresh.addr[0] = g_y + pair_offset;
        fresh.addr[1] = g_y + pair_offset + addr_t'(1);
      end
      PASS_PREFIX: begin
        first_read = 4'b0001;
        first_addr[0] = g_a + addr_t'(element);
        fresh.write = 4'b0001;
        fresh.addr[0] = g_y + addr_t'(element);
      end
      PASS_POWER: begin
        fresh.square = !g_step[0];
        fresh.power_bit = 1'((q - value_t'(2)) >> (Q_W - 1 - 32'(g_step[STEP_W-1:1])));
      end
      PASS_BACK: begin
        fresh.first = (element == '0);
        first_read = {3'b000, element != '0};
        first_addr[0] = g_y + addr_t'(element) - addr_t'(1);
        needs_second = 1'b1;
        next_second[0] = g_a + addr_t'(element);
        fresh.write = 4'b0001;
        fresh.addr[0] = g_y + addr_t'(element);
      end
      default: ;
    endcase
    if (!issue) begin
      first_read   = '0;
      tw_req_valid = '0;
    end
  end

  // memory reads: a step's own addresses, then the b operands one cycle later
  always_comb begin
    rd_valid = first_read;
    rd_addr  = first_addr;
    if (second_pending) begin
      rd_valid   = second_two ? 4'b0011 : 4'b0001;
      rd_addr[0] = second_addr[0];
      rd_addr[1] = second_addr[1];
    end
  end

  // operand registers

  logic [3:0] read_sent;
  logic [3:0] read_issued;
  logic [3:0][C_W-1:0] read_q;
  logic [3:0][C_W-1:0] held;
  logic [1:0][15:0] twiddle_q;
  logic [1:0][15:0] twiddle_held;

  // the memory answers two cycles after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_sent   <= '0;
      read_issued <= '0;
    end else begin
      read_sent   <= rd_valid;
      read_issued <= read_sent;
    end
  end

  // a word is taken only from a read this core issued, so an idle core holds no coefficient;
  // the twiddles come two cycles after the request and wait one more for the operands
  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < 4; p++) read_q[p] <= read_issued[p] ? rd_data[p] : '0;
    held <= read_q;
    twiddle_q <= tw_data;
    twiddle_held <= twiddle_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned d = 0; d < DEPTH; d++) tokens[d] <= '0;
    end else begin
      tokens[0] <= fresh;
      for (int unsigned d = 1; d < DEPTH; d++) tokens[d] <= tokens[d-1];
      if (flush[grant]) begin
        for (int unsigned d = 0; d < DEPTH; d++) tokens[d].valid <= 1'b0;
      end
    end
  end

  always_comb begin
    in_flight = 1'b0;
    for (int unsigned d = 0; d < DEPTH; d++) in_flight |= tokens[d].valid;
  end

  // lanes

  logic lane_valid;
  pass_e lane_kind;
  logic lane_first;
  logic lane_square;
  logic lane_bit;
  lane_mode_e mode;
  value_t [1:0] lane_u;
  value_t [1:0] lane_v;
  value_t [1:0] lane_w;
  logic [1:0][C_W-1:0] out0;
  logic [1:0][C_W-1:0] out1;
  logic [1:0][2*Q_W-1:0] square;
  value_t ninv;

  assign lane_valid = tokens[READ_LATENCY-1].valid;
  assign lane_kind = tokens[READ_LATENCY-1].kind;
  assign lane_first = tokens[READ_LATENCY-1].first;
  assign lane_square = tokens[READ_LATENCY-1].square;
  assign lane_bit = tokens[READ_LATENCY-1].power_bit;
  assign ninv = scalars[grant].ninv;

  // the lanes see zero operands without a valid token, so their registers drain to zero
  always_comb begin
    mode   = LANE_MUL;
    lane_u = '0;
    lane_v = '0;
    lane_w = '0;
    if (lane_valid)
      unique case (lane_kind)
        PASS_FWD, PASS_INV: begin
          mode = (lane_kind == PASS_FWD) ? LANE_CT : LANE_GS;
          lane_u[0] = value_t'(held[0]);
          lane_v[0] = value_t'(held[1]);
          lane_w[0] = value_t'(twiddle_held[0]);
          lane_u[1] = value_t'(held[2]);
          lane_v[1] = value_t'(held[3]);
          lane_w[1] = value_t'(twiddle_held[1]);
        end
        PASS_SCALE: begin
          lane_u[0] = value_t'(held[0]);
          lane_u[1] = value_t'(held[1]);
          lane_v = {2{ninv}};
        end
        PASS_MUL, PASS_SUB, PASS_VER: begin
          mode = (lane_kind == PASS_MUL) ? LANE_MUL : (lane_kind == PASS_SUB) ? LANE_SUB : LANE_VER;
          lane_u[0] = value_t'(held[0]);
          lane_u[1] = value_t'(held[1]);
          lane_v[0] = value_t'(read_q[0]);
          lane_v[1] = value_t'(read_q[1]);
        end
        PASS_NORM, PASS_CHECK: begin
          mode = (lane_kind == PASS_NORM) ? LANE_NORM : LANE_PASS;
          lane_u[0] = value_t'(held[0]);
          lane_u[1] = value_t'(held[1]);
        end
        PASS_PREFIX: begin
          lane_u[0] = value_t'(held[0]);
          lane_v[0] = chain[grant];
        end
        PASS_POWER: begin
          lane_u[0] = power[grant];
          lane_v[0] = lane_square ? power[grant] : lane_bit ? chain[grant] : value_t'(1);
        end
        PASS_BACK: begin
          lane_u[0] = power[grant];
          lane_v[0] = lane_first ? value_t'(1) : value_t'(held[0]);
          lane_u[1] = power[grant];
          lane_v[1] = value_t'(read_q[0]);
        end
        default: ;
      endcase
  end

  for (genvar l = 0; l < 2; l++) begin : g_lane
    rf_ntt_lane u_lane (
        .clk(clk),
        .q(q),
        .barrett(barrett),
        .mode(mode),
        .u(lane_u[l]),
        .v(lane_v[l]),
        .w(lane_w[l]),
        .out0(out0[l]),
        .out1(out1[l]),
        .square(square[l])
    );
  end

  // write-back

  logic  write_valid;
  pass_e write_kind;

  assign write_valid = tokens[DEPTH-1].valid;
  assign write_kind  = tokens[DEPTH-1].kind;

  always_comb begin
    wr_valid = write_valid ? tokens[DEPTH-1].write : 4'b0000;
    wr_addr  = tokens[DEPTH-1].addr;
    wr_data  = '0;
    unique case (write_kind)
      PASS_FWD, PASS_INV: wr_data = {out1[1], out0[1], out1[0], out0[0]};
      default: begin
        wr_data[0] = out0[0];
        wr_data[1] = out0[1];
      end
    endcase
  end

  logic [2*Q_W:0] square_sum;
  logic [32:0] acc_sum;

  assign square_sum = (2 * Q_W + 1)'(square[0]) + (2 * Q_W + 1)'(square[1]);
  assign acc_sum = {1'b0, acc[grant]} + 33'(square_sum);

  // executor and per-context state

  logic drained;
  logic [3:0] next_pass;
  logic verify_fail;

  assign drained = (ex == EX_DRAIN) && !in_flight && !second_pending && (wait_cycles == '0);
  assign next_pass = g_pass + 4'd1;
  assign verify_fail = (acc[grant] > scalars[grant].bound) || saturated[grant];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex <= EX_IDLE;
      grant <= 1'b0;
      slice_used <= '0;
      wait_cycles <= '0;
      second_pending <= 1'b0;
      second_addr <= '0;
      second_two <= 1'b0;
      active <= '0;
      for (int unsigned c = 0; c < CTX; c++) op[c] <= RF_NTT_CLEAR;
      logn <= '0;
      base_a <= '0;
      base_b <= '0;
      base_y <= '0;
      pass <= '0;
      step <= '0;
      flag <= '0;
      acc <= '0;
      saturated <= '0;
      chain <= '0;
      power <= '0;
      finish <= '0;
      finish_flag <= '0;
      norm <= '0;
    end else begin
      finish <= '0;

      // arbitration, v first, at slice boundaries only
      unique case (ex)
        EX_IDLE: begin
          if (active[CTX_V] && !flush[CTX_V]) begin
            grant <= 1'(CTX_V);
            ex <= EX_RUN;
          end else if (active[CTX_F] && !flush[CTX_F]) begin
            grant <= 1'(CTX_F);
            ex <= EX_RUN;
          end
          slice_used <= '0;
        end
        EX_RUN: begin
          if (!issue && wait_cycles == '0 && !second_pending) ex <= EX_DRAIN;
        end
        EX_DRAIN: begin
          if (drained) ex <= EX_IDLE;
        end
        default: ex <= EX_IDLE;
      endcase

      if (wait_cycles != '0) wait_cycles <= wait_cycles - 3'd1;
      second_pending <= 1'b0;
      if (issue) begin
        step[grant] <= g_step + STEP_W'(1);
        slice_used <= slice_used + SLICE_W'(cost);
        wait_cycles <= cost - 3'd1;
        second_pending <= needs_second;
        second_addr <= next_second;
        second_two <= next_two;
      end

      // pass and operation end
      if (drained && g_step == steps) begin
        step[grant] <= '0;
        if (last_pass) begin
          active[grant] <= 1'b0;
          finish[grant] <= 1'b1;
          norm[grant]   <= acc[grant];
          unique case (g_op)
            RF_NTT_VERIFY: begin
              finish_flag[grant] <= verify_fail;
              acc[grant] <= '0;
              saturated[grant] <= 1'b0;
            end
            RF_NTT_NORM_ADD: finish_flag[grant] <= saturated[grant];
            RF_NTT_CHECK_ZERO, RF_NTT_BATCH_INV: finish_flag[grant] <= flag[grant];
            default: finish_flag[grant] <= 1'b0;
          endcase
        end else begin
          pass[grant] <= next_pass;
        end
      end

      // results that feed back into the context
      if (write_valid) begin
        unique case (write_kind)
          PASS_VER, PASS_NORM: begin
            if (acc_sum[32]) begin
              acc[grant] <= '1;
              saturated[grant] <= 1'b1;
            end else begin
              acc[grant] <= acc_sum[31:0];
            end
          end
          PASS_CHECK: if (out0[0] != '0 || out0[1] != '0) flag[grant] <= 1'b1;
          PASS_PREFIX: begin
            chain[grant] <= value_t'(out0[0]);
            if (out0[0] == '0) flag[grant] <= 1'b1;
          end
          PASS_POWER: power[grant] <= value_t'(out0[0]);
          PASS_BACK: power[grant] <= value_t'(out0[1]);
          default: ;
        endcase
      end

      // squared norm of signed loads, each of which starts a new sum
      for (int unsigned c = 0; c < CTX; c++) begin
        if (norm_clear[c]) begin
          acc[c] <= '0;
          saturated[c] <= 1'b0;
        end else if (norm_add_valid[c]) begin
          if (33'(acc[c]) + 33'(norm_add_value[c]) > 33'(32'hFFFF_FFFF)) begin
            acc[c] <= '1;
            saturated[c] <= 1'b1;
          end else begin
            acc[c] <= acc[c] + norm_add_value[c];
          end
        end
      end

      // new operations and flushes
      for (int unsigned c = 0; c < CTX; c++) begin
        if (start[c]) begin
          active[c] <= 1'b1;
          op[c] <= cmd[c].op;
          logn[c] <= cmd[c].logn;
          base_a[c] <= addr_t'(cmd[c].a);
          base_b[c] <= addr_t'(cmd[c].b);
          base_y[c] <= addr_t'(cmd[c].y);
          pass[c] <= '0;
          step[c] <= '0;
          flag[c] <= 1'b0;
          chain[c] <= value_t'(1);
          power[c] <= value_t'(1);
        end
        if (flush[c]) begin
          active[c] <= 1'b0;
          pass[c] <= '0;
          step[c] <= '0;
          flag[c] <= 1'b0;
          acc[c] <= '0;
          saturated[c] <= 1'b0;
          finish[c] <= 1'b0;
          norm[c] <= '0;
          chain[c] <= '0;
          power[c] <= '0;
        end
      end
      if (flush[grant] && ex != EX_IDLE) begin
        ex <= EX_IDLE;
        wait_cycles <= '0;
        second_pending <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [15:0] v_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_wait <= '0;
    else if (active[CTX_V] && !(ex == EX_RUN && grant == 1'(CTX_V))) v_wait <= v_wait + 16'd1;
    else v_wait <= '0;
  end

  // a v operation waits for at most one slice of f work, the length of one ntt stage
  a_v_wait :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(v_wait) <= V_WAIT_LIMIT);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (start & active) == '0);
  a_slice :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slice_used) <= SLICE);
  a_write_in_grant :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> ex != EX_IDLE);
  a_stage_logn :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && (kind == PASS_FWD || kind == PASS_INV) |-> g_logn >= 4'(RF_MIN_LOGN));
  for (genvar c = 0; c < CTX; c++) begin : g_check
    // operands start on a multiple of n, which keeps every step inside four banks
    a_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
      start[c] |-> ((cmd[c].a | cmd[c].y) & ((RF_NADDR_W'(1) << cmd[c].logn) - 1'b1)) == '0);
    a_aligned_b :
    assert property (@(posedge clk) disable iff (!rst_n)
      start[c] && cmd[c].op inside {RF_NTT_PMUL, RF_NTT_PSUB, RF_NTT_VERIFY} |->
      (cmd[c].b & ((RF_NADDR_W'(1) << cmd[c].logn) - 1'b1)) == '0);
    a_batch_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
      start[c] && cmd[c].op == RF_NTT_BATCH_INV |-> cmd[c].a != cmd[c].y);
  end
`endif

endmodule
