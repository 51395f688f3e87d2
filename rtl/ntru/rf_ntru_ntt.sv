module rf_ntru_ntt #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type cmd_t = rf_ntru_pkg::rf_ntru_cmd_t,
    parameter type done_t = rf_ntru_pkg::rf_ntru_done_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic  cmd_valid,
    output logic  cmd_ready,
    input  cmd_t  cmd,
    output logic  done_valid,
    output done_t done,
    output logic  busy,

    output logic [rf_ntru_pkg::GROUP_ROWS-1:0] rd_valid,
    output rf_ntru_pkg::row_addr_t [rf_ntru_pkg::GROUP_ROWS-1:0] rd_row,
    input rf_ntru_pkg::row_t [rf_ntru_pkg::GROUP_ROWS-1:0] rd_data,

    output logic [rf_ntru_pkg::GROUP_ROWS-1:0] wr_valid,
    output rf_ntru_pkg::row_addr_t [rf_ntru_pkg::GROUP_ROWS-1:0] wr_row,
    output rf_ntru_pkg::row_t [rf_ntru_pkg::GROUP_ROWS-1:0] wr_data,

    output logic [rf_ntru_pkg::LANES-1:0] lane_valid,
    output rf_ntru_pkg::lane_mode_e lane_mode,
    output rf_ntru_pkg::word_t [rf_ntru_pkg::LANES-1:0] lane_u,
    output rf_ntru_pkg::word_t [rf_ntru_pkg::LANES-1:0] lane_v,
    output rf_ntru_pkg::word_t [rf_ntru_pkg::LANES-1:0] lane_w,
    output rf_ntru_pkg::rf_ntru_prime_t lane_prime,
    input logic [rf_ntru_pkg::LANES-1:0] lane_out_valid,
    input rf_ntru_pkg::word_t [rf_ntru_pkg::LANES-1:0] lane_out0,
    input rf_ntru_pkg::word_t [rf_ntru_pkg::LANES-1:0] lane_out1
);

  import rf_ntru_pkg::*;

  localparam int unsigned ROWS_PER_GROUP = GROUP_ROWS;
  localparam int unsigned GROUP_WORDS = ROWS_PER_GROUP * ROW_WORDS;
  localparam int unsigned GROUP_W = CFG.max_logn - 3;
  localparam int unsigned PASS_W = 4;
  localparam int unsigned SLOT_W = $clog2(POINT_PERIOD);
  localparam int unsigned INDEX_W = $clog2(GROUP_WORDS);
  localparam int unsigned TOKEN_DEPTH = write_offset(POINT_PERIOD);
  localparam int unsigned BFLY_WRITE_INDEX = write_offset(BFLY_PERIOD) - 1;
  localparam int unsigned POINT_WRITE_INDEX = write_offset(POINT_PERIOD) - 1;
  localparam int unsigned BFLY_DRAIN_LAST = drain_cycles(BFLY_PERIOD) - 1;
  localparam int unsigned POINT_DRAIN_LAST = drain_cycles(POINT_PERIOD) - 1;
  localparam int unsigned DRAIN_W = 5;
  localparam int unsigned COUNT_W = 16;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_RUN,
    SEQ_DRAIN
  } seq_e;

  typedef enum logic [2:0] {
    SHAPE_ROWPAIR,
    SHAPE_T2,
    SHAPE_T1,
    SHAPE_POINT,
    SHAPE_NORM,
    SHAPE_LIFT
  } shape_e;

  typedef enum logic [1:0] {
    ROWS_FIRST,
    ROWS_SECOND,
    ROWS_RESULT
  } rows_e;

  // one pass of an operation, fixed while the pass and its drain run
  typedef struct packed {
    shape_e shape;
    logic inverse;
    logic with_b;
    logic [3:0] blocks_log;
    logic [3:0] logn;
    row_addr_t dest;
  } pass_t;

  typedef struct packed {
    row_addr_t [ROWS_PER_GROUP-1:0] row;
    logic [ROWS_PER_GROUP-1:0] mask;
  } layout_t;

  typedef struct packed {
    logic   valid;
    group_t group;
  } token_t;

  function automatic row_addr_t open_bit(row_addr_t value, logic [3:0] position);
    row_addr_t low_mask;
    low_mask = (row_addr_t'(1) << position) - row_addr_t'(1);
    return ((value & ~low_mask) << 1) | (value & low_mask);
  endfunction

  function automatic logic [3:0] stage_bit(logic [3:0] logn, logic [3:0] blocks_log);
    return logn - 4'd3 - blocks_log;
  endfunction

  function automatic logic [3:0] partner_bit(logic [3:0] logn, logic [3:0] blocks_log);
    return stage_bit(logn, blocks_log) [0] ? 4'd0 : 4'd1;
  endfunction

  // first row of a butterfly group whose row pairs lie a stage bit apart, with its partner
  // pair a bit of the other parity away
  function automatic row_addr_t spread_of(logic [3:0] logn, logic [3:0] blocks_log, group_t group);
    logic [3:0] stage;
    logic [3:0] partner;
    stage   = stage_bit(logn, blocks_log);
    partner = partner_bit(logn, blocks_log);
    if (stage < partner) return open_bit(open_bit(row_addr_t'(group), stage), partner);
    return open_bit(open_bit(row_addr_t'(group), partner), stage);
  endfunction

  function automatic row_addr_t plane_rows(logic [3:0] logn);
    return (logn >= 4'd2) ? row_addr_t'(1) << (logn - 4'd2) : row_addr_t'(1);
  endfunction

  // rows of a group relative to the polynomial, and those inside it
  function automatic layout_t layout_of(shape_e shape, logic [3:0] logn, logic [3:0] blocks_log,
                                        group_t group);
    layout_t   result;
    row_addr_t spread;
    row_addr_t stage_span;
    row_addr_t partner_span;
    row_addr_t poly_rows;
    spread = spread_of(logn, blocks_log, group);
    stage_span = row_addr_t'(1) << stage_bit(logn, blocks_log);
    partner_span = row_addr_t'(1) << partner_bit(logn, blocks_log);
    poly_rows = plane_rows(logn);
    if (shape == SHAPE_ROWPAIR) begin
      result.row[0] = spread;
      result.row[1] = spread | stage_span;
      result.row[2] = spread | partner_span;
      result.row[3] = spread | stage_span | partner_span;
    end else begin
      for (int unsigned q = 0; q < ROWS_PER_GROUP; q++) begin
        result.row[q] = row_addr_t'({group, 2'(q)});
      end
    end
    for (int unsigned q = 0; q < ROWS_PER_GROUP; q++) result.mask[q] = result.row[q] < poly_rows;
    return result;
  endfunction

  function automatic logic pointwise(shape_e shape);
    return shape inside {SHAPE_POINT, SHAPE_NORM, SHAPE_LIFT};
  endfunction

  // rows of a pointwise group: the pairings read two input rows for each result row of the
  // norm, and half a row of the lower degree for each result row of the lift
  function automatic layout_t point_rows(shape_e shape, logic [3:0] logn, group_t group,
                                         rows_e which);
    layout_t   result;
    row_addr_t limit;
    limit = plane_rows(logn);
    for (int unsigned q = 0; q < ROWS_PER_GROUP; q++) result.row[q] = row_addr_t'({group, 2'(q)});
    if (shape == SHAPE_NORM && which != ROWS_RESULT) begin
      for (int unsigned q = 0; q < ROWS_PER_GROUP; q++) begin
        result.row[q] = row_addr_t'({group, which == ROWS_SECOND, 2'(q)});
      end
    end else if (shape == SHAPE_NORM || (shape == SHAPE_LIFT && which == ROWS_FIRST)) begin
      limit = plane_rows(logn - 4'd1);
    end
    if (shape == SHAPE_LIFT && which == ROWS_FIRST) begin
      for (int unsigned q = 0; q < ROWS_PER_GROUP; q++) result.row[q] = row_addr_t'({group, 1'(q)});
    end
    for (int unsigned q = 0; q < ROWS_PER_GROUP; q++) begin
      result.mask[q] = result.row[q] < limit;
      if (shape == SHAPE_LIFT && which == ROWS_FIRST && q >= 2) result.mask[q] = 1'b0;
    end
    return result;
  endfunction

  // twiddle index of butterfly b of a group, NTT_TW order with the inverse taking the
  // mirrored forward entry: ITW[2^s + i] = -TW[2^(s+1) - 1 - i]
  function automatic row_addr_t twiddle_index(shape_e shape, logic inverse, logic [3:0] logn,
                                              logic [3:0] blocks_log, group_t group,
                                              int unsigned b);
    row_addr_t pair_row;
    row_addr_t block;
    row_addr_t first;
    pair_row = spread_of(logn, blocks_log, group);
    if (b >= 4) pair_row |= row_addr_t'(1) << partner_bit(logn, blocks_log);
    unique case (shape)
      SHAPE_ROWPAIR: block = pair_row >> (stage_bit(logn, blocks_log) + 4'd1);
      SHAPE_T2: block = row_addr_t'({group, 2'(b >> 1)});
      default: block = row_addr_t'({group, 3'(b)});
    endcase
    first = row_addr_t'(1) << blocks_log;
    return inverse ? (first << 1) - row_addr_t'(1) - block : first + block;
  endfunction

  function automatic index_t low_index(shape_e shape, int unsigned b);
    unique case (shape)
      SHAPE_ROWPAIR: return index_t'((b < 4) ? b : b + 4);
      SHAPE_T2: return index_t'(4 * (b >> 1) + (b & 1));
      SHAPE_T1: return index_t'(2 * b);
      default: return index_t'(b);
    endcase
  endfunction

  function automatic index_t high_index(shape_e shape, int unsigned b);
    unique case (shape)
      SHAPE_ROWPAIR: return index_t'((b < 4) ? b + 4 : b + 8);
      SHAPE_T2: return index_t'(4 * (b >> 1) + (b & 1) + 2);
      SHAPE_T1: return index_t'(2 * b + 1);
      default: return index_t'(b);
    endcase
  endfunction

  // command and pass state

  seq_e state;
  /* verilator lint_off UNUSEDSIGNAL */
  // the conversion fields of the command are not read here
  cmd_t op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PASS_W-1:0] pass_index;
  group_t group;
  slot_t phase;
  logic [DRAIN_W-1:0] drain;
  pass_t pass;
  slot_t period_last;
  group_t group_last;
  logic last_pass;
  logic [DRAIN_W-1:0] drain_last;
  logic [3:0] result_logn;
  logic [COUNT_W-1:0] result_count;

  always_comb begin
    pass = '0;
    pass.logn = op_q.logn;
    pass.dest = op_q.a;
    unique case (op_q.op)
      NTRU_FWD: begin
        pass.blocks_log = 4'(pass_index);
      end
      NTRU_INV: begin
        pass.inverse = 1'b1;
        pass.blocks_log = op_q.logn - 4'd1 - 4'(pass_index);
      end
      default: ;
    endcase
    if (op_q.op == NTRU_PMUL || op_q.op == NTRU_PSCALE ||
        (op_q.op == NTRU_INV && 4'(pass_index) == op_q.logn)) begin
      pass.shape  = SHAPE_POINT;
      pass.with_b = op_q.op == NTRU_PMUL;
      if (op_q.op != NTRU_INV) pass.dest = op_q.y;
    end else if (op_q.op == NTRU_NORM) begin
      pass.shape = SHAPE_NORM;
      pass.dest  = op_q.y;
    end else if (op_q.op == NTRU_LIFT) begin
      pass.shape  = SHAPE_LIFT;
      pass.with_b = 1'b1;
      pass.dest   = op_q.y;
    end else if (pass.blocks_log + 4'd1 == op_q.logn) begin
      pass.shape = SHAPE_T1;
    end else if (pass.blocks_log + 4'd2 == op_q.logn) begin
      pass.shape = SHAPE_T2;
    end else begin
      pass.shape = SHAPE_ROWPAIR;
    end
  end

  assign period_last = slot_t'(pointwise(pass.shape) ? POINT_PERIOD - 1 : BFLY_PERIOD - 1);
  assign drain_last = DRAIN_W'(pointwise(pass.shape) ? POINT_DRAIN_LAST : BFLY_DRAIN_LAST);
  assign result_logn = (op_q.op == NTRU_NORM) ? op_q.logn - 4'd1 : op_q.logn;
  assign result_count = COUNT_W'(1) << result_logn;
  assign group_last = (result_logn >= 4'd4) ? group_t'((1 << (result_logn - 4'd4)) - 1) : '0;
  assign last_pass = (op_q.op == NTRU_FWD) ? 4'(pass_index) + 4'd1 == op_q.logn :
                     (op_q.op == NTRU_INV) ? 4'(pass_index) == op_q.logn : 1'b1;
  assign cmd_ready = (state == SEQ_IDLE) && !flush;
  assign busy = state != SEQ_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SEQ_IDLE;
      op_q <= '0;
      pass_index <= '0;
      group <= '0;
      phase <= '0;
      drain <= '0;
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= 1'b0;
      unique case (state)
        SEQ_IDLE: begin
          if (cmd_valid && cmd_ready) begin
            state <= SEQ_RUN;
            op_q <= cmd;
            pass_index <= '0;
            group <= '0;
            phase <= '0;
          end
        end
        SEQ_RUN: begin
          phase <= phase + slot_t'(1);
          if (phase == period_last) begin
            phase <= '0;
            group <= group + group_t'(1);
            if (group == group_last) begin
              state <= SEQ_DRAIN;
              drain <= drain_last;
            end
          end
        end
        SEQ_DRAIN: begin
          drain <= drain - DRAIN_W'(1);
          if (drain == '0) begin
            group <= '0;
            if (last_pass) begin
              state <= SEQ_IDLE;
              done_valid <= 1'b1;
              done.op <= op_q.op;
            end else begin
              state <= SEQ_RUN;
              pass_index <= pass_index + PASS_W'(1);
            end
          end
        end
        default: state <= SEQ_IDLE;
      endcase
      if (flush) begin
        state <= SEQ_IDLE;
        done_valid <= 1'b0;
        op_q <= '0;
      end
    end
  end

  // group issue: data rows in phase 0, twiddle or b rows in phase 1

  logic issue;
  logic second;
  layout_t first_rows;
  layout_t second_rows;
  row_addr_t first_twiddle;
  row_addr_t twiddle_row;

  assign issue  = (state == SEQ_RUN) && (phase == '0);
  assign second = (state == SEQ_RUN) && (phase == slot_t'(1));
  always_comb begin
    first_rows = layout_of(pass.shape, pass.logn, pass.blocks_log, group);
    if (pointwise(pass.shape)) first_rows = point_rows(pass.shape, pass.logn, group, ROWS_FIRST);
  end

  assign second_rows = point_rows(pass.shape, pass.logn, group, ROWS_SECOND);
  assign first_twiddle = twiddle_index(
      pass.shape, pass.inverse, pass.logn, pass.blocks_log, group, 0
  );
  assign twiddle_row = op_q.tw + ((first_twiddle >> 3) << 1);

  always_comb begin
    rd_valid = '0;
    rd_row   = '0;
    if (issue) begin
      rd_valid = first_rows.mask;
      for (int unsigned q = 0; q < ROWS_PER_GROUP; q++) rd_row[q] = op_q.a + first_rows.row[q];
    end else if (second && !pointwise(pass.shape)) begin
      rd_valid  = 4'b0011;
      rd_row[0] = twiddle_row;
      rd_row[1] = twiddle_row + row_addr_t'(1);
    end else if (second && pass.shape == SHAPE_NORM) begin
      rd_valid = second_rows.mask;
      for (int unsigned q = 0; q < ROWS_PER_GROUP; q++) rd_row[q] = op_q.a + second_rows.row[q];
    end else if (second && pass.with_b) begin
      rd_valid = second_rows.mask;
      for (int unsigned q = 0; q < ROWS_PER_GROUP; q++) rd_row[q] = op_q.b + second_rows.row[q];
    end
  end

  // groups in flight, from issue to write request, each dropped once written

  token_t tokens[TOKEN_DEPTH];
  int unsigned write_index;

  assign write_index = pointwise(pass.shape) ? POINT_WRITE_INDEX : BFLY_WRITE_INDEX;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned d = 0; d < TOKEN_DEPTH; d++) tokens[d] <= '0;
    end else begin
      tokens[0] <= '{valid: issue, group: group};
      for (int unsigned d = 1; d < TOKEN_DEPTH; d++) begin
        tokens[d] <= tokens[d-1];
        if (d - 1 == write_index) tokens[d].valid <= 1'b0;
      end
      if (flush) begin
        for (int unsigned d = 0; d < TOKEN_DEPTH; d++) tokens[d].valid <= 1'b0;
      end
    end
  end

  // operands: data rows two cycles after issue, held with the second rows for a period

  word_t [GROUP_WORDS-1:0] data_q;
  word_t [GROUP_WORDS-1:0] hold_data;
  word_t [GROUP_WORDS-1:0] hold_second;
  group_t hold_group;
  logic hold_load;

  assign hold_load = tokens[2].valid;

  // residues are cleared while no operation runs, so none outlives its operation
  always_ff @(posedge clk) begin
    if (tokens[1].valid) data_q <= rd_data;
    if (hold_load) begin
      hold_data   <= data_q;
      hold_second <= rd_data;
      hold_group  <= tokens[2].group;
    end
    if (!busy) begin
      data_q <= '0;
      hold_data <= '0;
      hold_second <= '0;
    end
  end

  // lane issue, two butterflies or products a cycle

  logic  slot_active;
  slot_t slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_active <= 1'b0;
      slot <= '0;
    end else begin
      if (slot_active) slot <= slot + slot_t'(1);
      if (slot_active && slot == period_last) slot_active <= 1'b0;
      if (hold_load) begin
        slot_active <= 1'b1;
        slot <= '0;
      end
      if (flush) slot_active <= 1'b0;
    end
  end

  logic  [ROWS_PER_GROUP-1:0] hold_mask;
  word_t [ 2*GROUP_WORDS-1:0] norm_words;

  assign norm_words = {hold_second, hold_data};

  assign hold_mask  = layout_of(pass.shape, pass.logn, pass.blocks_log, hold_group).mask;
  assign lane_mode  = pointwise(pass.shape) ? LANE_MUL : pass.inverse ? LANE_GS : LANE_CT;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      int unsigned b;
      index_t low;
      index_t high;
      b = LANES * 32'(slot) + l;
      low = low_index(pass.shape, b);
      high = high_index(pass.shape, b);
      lane_valid[l] = slot_active && hold_mask[low[INDEX_W-1:2]];
      // a butterfly of degree 2 takes words 0 and 1 of its row only
      if (pass.logn < 4'd2) lane_valid[l] = lane_valid[l] && 32'(high) < (1 << pass.logn);
      if (pointwise(pass.shape)) begin
        lane_valid[l] = slot_active && COUNT_W'({hold_group, low}) < result_count;
      end
      lane_u[l] = '0;
      lane_v[l] = '0;
      lane_w[l] = '0;
      if (lane_valid[l]) begin
        if (pass.shape == SHAPE_NORM) begin
          lane_u[l] = norm_words[2*b];
          lane_w[l] = norm_words[2*b+1];
        end else if (pass.shape == SHAPE_LIFT) begin
          lane_u[l] = hold_data[b>>1];
          lane_w[l] = hold_second[b^1];
        end else if (pass.shape == SHAPE_POINT) begin
          lane_u[l] = hold_data[low];
          lane_w[l] = pass.with_b ? hold_second[low] : op_q.scale;
        end else begin
          lane_u[l] = pass.inverse ? hold_data[high] : hold_data[low];
          lane_v[l] = pass.inverse ? hold_data[low] : hold_data[high];
          lane_w[l] = hold_second[3'(twiddle_index(pass.shape, pass.inverse, pass.logn,
                                                   pass.blocks_log, hold_group, b))];
        end
      end
    end
  end

  assign lane_prime = op_q.prime;

  // results back in group order

  logic [LANE_LATENCY-1:0] slot_active_q;
  slot_t slot_q[LANE_LATENCY];
  logic out_active;
  slot_t out_slot;
  word_t [GROUP_WORDS-1:0] out_buf;
  word_t [GROUP_WORDS-1:0] out_next;
  word_t [GROUP_WORDS-1:0] write_q;

  assign out_active = slot_active_q[LANE_LATENCY-1];
  assign out_slot   = slot_q[LANE_LATENCY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_active_q <= '0;
    else if (flush) slot_active_q <= '0;
    else slot_active_q <= {slot_active_q[LANE_LATENCY-2:0], slot_active};
  end

  always_ff @(posedge clk) begin
    slot_q[0] <= slot;
    for (int unsigned s = 1; s < LANE_LATENCY; s++) slot_q[s] <= slot_q[s-1];
  end

  always_comb begin
    out_next = out_buf;
    if (out_active) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        out_next[low_index(pass.shape, LANES*32'(out_slot)+l)] = lane_out0[l];
        if (!pointwise(pass.shape)) begin
          out_next[high_index(pass.shape, LANES*32'(out_slot)+l)] = lane_out1[l];
        end
        // an operation that was not issued leaves zero, which fills a result row below four words
        if (!lane_out_valid[l]) begin
          out_next[low_index(pass.shape, LANES*32'(out_slot)+l)] = '0;
          if (!pointwise(pass.shape)) out_next[high_index(pass.shape, LANES*32'(out_slot)+l)] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    out_buf <= out_next;
    if (out_active && out_slot == period_last) write_q <= out_next;
    if (!busy) begin
      out_buf <= '0;
      write_q <= '0;
    end
  end

  // write request, at a phase in which the group period reads nothing

  token_t  write_token;
  layout_t write_rows;

  always_comb begin
    write_token = tokens[write_offset(BFLY_PERIOD)-1];
    write_rows  = layout_of(pass.shape, pass.logn, pass.blocks_log, write_token.group);
    if (pointwise(pass.shape)) begin
      write_token = tokens[write_offset(POINT_PERIOD)-1];
      write_rows  = point_rows(pass.shape, pass.logn, write_token.group, ROWS_RESULT);
    end
  end

  always_comb begin
    wr_valid = write_token.valid ? write_rows.mask : '0;
    for (int unsigned q = 0; q < ROWS_PER_GROUP; q++) begin
      wr_row[q]  = pass.dest + write_rows.row[q];
      wr_data[q] = write_q[q*ROW_WORDS+:ROW_WORDS];
    end
  end

`ifndef SYNTHESIS
  logic [COUNT_W-1:0] elapsed;
  logic [COUNT_W-1:0] rows_n;
  logic [COUNT_W-1:0] half_rows_n;
  logic [COUNT_W-1:0] a_rows_n;
  logic [COUNT_W-1:0] y_rows_n;
  logic pairing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) elapsed <= '0;
    else if (cmd_valid && cmd_ready) elapsed <= COUNT_W'(1);
    else if (busy) elapsed <= elapsed + COUNT_W'(1);
  end

  assign rows_n = COUNT_W'(plane_rows(cmd.logn));
  assign half_rows_n = COUNT_W'(plane_rows(cmd.logn - 4'd1));
  assign a_rows_n = (cmd.op == NTRU_LIFT) ? half_rows_n : rows_n;
  assign y_rows_n = (cmd.op == NTRU_NORM) ? half_rows_n : rows_n;
  assign pairing = cmd.op == NTRU_NORM || cmd.op == NTRU_LIFT;

  // the cycle count of an operation depends on its kind and logn only
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_valid |-> 32'(elapsed) == op_cycles(
      op_q.op, 32'(op_q.logn)
  ));
  a_logn :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |->
    cmd.logn >= ((cmd.op == NTRU_FWD || pairing) ? 4'd1 : 4'd0) && 32'(cmd.logn) <= CFG.max_logn);
  // operands start on a multiple of their plane, which keeps every group inside four banks
  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |->
    (COUNT_W'(cmd.a) & (a_rows_n - 1'b1)) == '0 && (COUNT_W'(cmd.y) & (y_rows_n - 1'b1)) == '0 &&
    (COUNT_W'(cmd.b) & (rows_n - 1'b1)) == '0 && !cmd.tw[0]);
  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid != '0 |-> rd_valid == '0);
  // a flush drops the results of the lanes, which run on without it
  logic [LANE_LATENCY-1:0] flushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flushed <= '0;
    else flushed <= {flushed[LANE_LATENCY-2:0], flush};
  end

  a_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush || flushed != '0)
    lane_out_valid != '0 |-> out_active);
`endif

endmodule
