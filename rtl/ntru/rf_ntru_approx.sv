module rf_ntru_approx #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type cmd_t = rf_ntru_pkg::rf_ntru_cmd_t,
    parameter type done_t = rf_ntru_pkg::rf_ntru_done_t,
    parameter type f64_beat_t = rf_pkg::rf_f64_beat_t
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
    /* verilator lint_off UNUSEDSIGNAL */
    // one row a cycle, on port 0
    input rf_ntru_pkg::row_t [rf_ntru_pkg::GROUP_ROWS-1:0] rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic f64_valid,
    input logic f64_ready,
    output f64_beat_t f64
);

  import rf_ntru_pkg::*;

  localparam int unsigned READ_DEPTH = 4;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned SPAN = 3;
  localparam int unsigned SPAN_W = SPAN * DIGIT_W;
  localparam int unsigned MANT_W = 53;
  localparam int unsigned FRAC_W = MANT_W - 1;
  localparam int unsigned EXP_W = 11;
  localparam int unsigned EXP_BIAS = 1023;
  localparam int unsigned SIGN_BIT = DIGIT_W - 1;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned ZEROS_W = 5;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned FILL_W = $clog2(READ_DEPTH + 1);

  typedef logic [DIGIT_W-1:0] digit_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [$clog2(ROW_WORDS)-1:0] coef_t;
  typedef logic [ZEROS_W-1:0] zeros_t;
  typedef logic [EXP_W-1:0] exponent_t;

  typedef enum logic {
    SEQ_IDLE,
    SEQ_RUN
  } seq_e;

  // the three words from the highest nonzero one of the magnitude, and whether any word
  // below them is nonzero
  typedef struct packed {
    logic sign;
    logic any;
    step_t top;
    digit_t [SPAN-1:0] span;
    logic sticky;
  } window_t;

  // one coefficient while its words arrive, lowest first
  typedef struct packed {
    logic carry;
    digit_t [1:0] recent;
    logic below;
    window_t window;
  } lane_t;

  typedef struct packed {
    window_t window;
    zeros_t  zeros;
    logic    last;
  } lead_t;

  typedef struct packed {
    logic sign;
    logic any;
    logic [MANT_W-1:0] mant;
    logic round;
    logic sticky;
    exponent_t exponent;
    logic last;
  } round_t;

  function automatic zeros_t leading_zeros(digit_t value);
    zeros_t count;
    count = zeros_t'(DIGIT_W);
    for (int unsigned i = 0; i < DIGIT_W; i++) begin
      if (value[i]) count = zeros_t'(DIGIT_W - 1 - i);
    end
    return count;
  endfunction

  // one word of the magnitude: a negative value is complemented and incremented word by word,
  // the carry running on while the words below are zero
  function automatic lane_t accumulate(lane_t state, word_t x, logic sign_read, logic single,
                                       logic first, step_t plane);
    lane_t  prior;
    lane_t  next;
    digit_t digit;
    digit_t magnitude;
    digit = x[DIGIT_W-1:0];
    prior = state;
    if (sign_read || single || first) begin
      prior = '0;
      prior.window.sign = sign_read || single ? x[SIGN_BIT] : state.window.sign;
      prior.carry = prior.window.sign;
    end
    next = prior;
    if (!sign_read) begin
      magnitude  = prior.window.sign ? ~digit + digit_t'(prior.carry) : digit;
      next.carry = prior.carry && digit == '0;
      if (magnitude != '0) begin
        next.window.any = 1'b1;
        next.window.top = plane;
        next.window.span = {magnitude, prior.recent};
        next.window.sticky = prior.below;
      end
      next.below  = prior.below || prior.recent[0] != '0;
      next.recent = {magnitude, prior.recent[1]};
    end
    return next;
  endfunction

  // command

  seq_e state;
  logic split;
  row_addr_t low_base;
  row_addr_t top_base;
  logic [SHIFT_W-1:0] plane_shift;
  step_t reads_last;
  step_t period_last;
  row_addr_t group_last;
  coef_t coef_last;

  step_t top_words;
  step_t top_plane;
  step_t start_reads_last;
  logic [WORDS_W-1:0] low_plane;
  logic [SHIFT_W-1:0] start_shift;
  row_addr_t start_low;

  always_comb begin
    top_words = (cmd.words >= WORDS_W'(APPROX_WORDS)) ? step_t'(APPROX_WORDS) : step_t'(cmd.words);
    start_reads_last = (top_words == step_t'(1)) ? '0 : top_words;
    top_plane = top_words - step_t'(1);
    low_plane = cmd.words - WORDS_W'(top_words);
    start_shift = (cmd.logn >= 4'd2) ? SHIFT_W'(cmd.logn - 4'd2) : '0;
    start_low = cmd.a + row_addr_t'(row_addr_t'(low_plane) << start_shift);
  end

  assign cmd_ready = (state == SEQ_IDLE) && !flush;
  assign busy = state != SEQ_IDLE;

  // read issue, one row a cycle: the top plane first for the signs, then the planes of the
  // window from the lowest, in periods of at least four cycles a group

  logic issuing;
  row_addr_t issue_group;
  step_t issue_step;
  logic [READ_LATENCY-1:0] pending;
  logic [FILL_W-1:0] fill;
  logic credit;
  logic read_now;
  row_addr_t read_row;
  step_t read_plane;

  assign credit   = 32'(fill) + 32'(pending[0]) + 32'(pending[1]) < READ_DEPTH;
  assign read_now = issuing && credit && issue_step <= reads_last;

  always_comb begin
    read_plane = issue_step - step_t'(split);
    read_row   = low_base + issue_group + row_addr_t'(row_addr_t'(read_plane) << plane_shift);
    if (split && issue_step == '0) read_row = top_base + issue_group;
  end

  always_comb begin
    rd_valid = '0;
    rd_row = '0;
    rd_valid[0] = read_now;
    rd_row[0] = read_row;
  end

  // rows in arrival order, so that a stall of the stream loses no read in flight

  logic row_valid;
  logic row_take;
  row_t row_head;
  logic row_room;

  rf_fifo #(
      .data_t(row_t),
      .DEPTH(READ_DEPTH),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush || !busy),
      .in_valid(pending[READ_LATENCY-1]),
      .in_ready(row_room),
      .in_data(rd_data[0]),
      .out_valid(row_valid),
      .out_ready(row_take),
      .out_data(row_head),
      .count(fill)
  );

  // magnitude windows of the four coefficients of a row

  logic hold;
  row_addr_t take_group;
  step_t take_step;
  logic sign_read;
  logic take_last;
  logic buffer_valid;
  logic buffer_leaves;
  coef_t buffer_index;
  logic buffer_final;
  window_t [ROW_WORDS-1:0] buffer;
  lane_t [ROW_WORDS-1:0] lanes;
  lane_t [ROW_WORDS-1:0] lanes_next;

  assign hold = f64_valid && !f64_ready;
  assign sign_read = split && take_step == '0;
  assign take_last = take_step == reads_last;
  assign buffer_leaves = buffer_valid && !hold && buffer_index == coef_last;
  assign row_take = row_valid && !hold && !(take_last && buffer_valid && !buffer_leaves);

  always_comb begin
    for (int unsigned c = 0; c < ROW_WORDS; c++) begin
      lanes_next[c] = accumulate(
        lanes[c],
        row_head[c],
        sign_read,
        !split,
        take_step == step_t'(split),
        take_step - step_t'(split)
      );
    end
  end

  // coefficients one a cycle into the rounding pipeline

  logic lead_valid;
  lead_t lead;
  logic round_valid;
  round_t round_q;
  logic [SPAN_W-1:0] aligned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SEQ_IDLE;
      split <= 1'b0;
      low_base <= '0;
      top_base <= '0;
      plane_shift <= '0;
      reads_last <= '0;
      period_last <= '0;
      group_last <= '0;
      coef_last <= '0;
      issuing <= 1'b0;
      issue_group <= '0;
      issue_step <= '0;
      pending <= '0;
      take_group <= '0;
      take_step <= '0;
      buffer_valid <= 1'b0;
      buffer_index <= '0;
      buffer_final <= 1'b0;
      lead_valid <= 1'b0;
      round_valid <= 1'b0;
      f64_valid <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= 1'b0;
      pending <= {pending[READ_LATENCY-2:0], read_now};

      if (state == SEQ_IDLE && cmd_valid && cmd_ready) begin
        state <= SEQ_RUN;
        split <= top_words != step_t'(1);
        low_base <= start_low;
        top_base <= start_low + row_addr_t'(row_addr_t'(top_plane) << start_shift);
        plane_shift <= start_shift;
        reads_last <= start_reads_last;
        period_last <= (start_reads_last >= step_t'(ROW_WORDS - 1)) ? start_reads_last :
                       step_t'(ROW_WORDS - 1);
        group_last <= row_addr_t'(row_addr_t'(1) << start_shift) - row_addr_t'(1);
        coef_last <= (cmd.logn >= 4'd2) ? coef_t'(ROW_WORDS - 1) : coef_t'((1 << cmd.logn) - 1);
        issuing <= 1'b1;
        issue_group <= '0;
        issue_step <= '0;
        take_group <= '0;
        take_step <= '0;
      end

      if (issuing && credit) begin
        issue_step <= issue_step + step_t'(1);
        if (issue_step == period_last) begin
          issue_step  <= '0;
          issue_group <= issue_group + row_addr_t'(1);
        end
        if (issue_step == reads_last && issue_group == group_last) issuing <= 1'b0;
      end

      if (row_take) begin
        take_step <= take_step + step_t'(1);
        if (take_last) begin
          take_step  <= '0;
          take_group <= take_group + row_addr_t'(1);
        end
      end

      if (!hold) begin
        lead_valid  <= buffer_valid;
        round_valid <= lead_valid;
        f64_valid   <= round_valid;
        if (buffer_valid) begin
          buffer_index <= buffer_index + coef_t'(1);
          if (buffer_index == coef_last) buffer_valid <= 1'b0;
        end
      end
      if (row_take && take_last) begin
        buffer_valid <= 1'b1;
        buffer_index <= '0;
        buffer_final <= take_group == group_last;
      end

      if (f64_valid && f64_ready && f64.last) begin
        state <= SEQ_IDLE;
        done_valid <= 1'b1;
        done.op <= NTRU_APPROX;
      end

      if (flush) begin
        state <= SEQ_IDLE;
        issuing <= 1'b0;
        pending <= '0;
        buffer_valid <= 1'b0;
        lead_valid <= 1'b0;
        round_valid <= 1'b0;
        f64_valid <= 1'b0;
        done_valid <= 1'b0;
      end
    end
  end

  assign aligned = SPAN_W'(lead.window.span) << lead.zeros;

  // round to nearest, ties to even, with the carry out of the mantissa into the exponent

  logic increment;
  logic [MANT_W:0] rounded;
  logic [63:0] packed_value;

  assign increment = round_q.round && (round_q.sticky || round_q.mant[0]);
  assign rounded = {1'b0, round_q.mant} + (MANT_W + 1)'(increment);
  assign packed_value = {
    round_q.sign,
    round_q.exponent + exponent_t'(rounded[MANT_W]),
    rounded[MANT_W] ? FRAC_W'(0) : rounded[FRAC_W-1:0]
  };

  // values are cleared while no operation runs, so none outlives its operation
  always_ff @(posedge clk) begin
    if (row_take) lanes <= lanes_next;
    if (row_take && take_last) begin
      for (int unsigned c = 0; c < ROW_WORDS; c++) buffer[c] <= lanes_next[c].window;
    end

    if (!hold) begin
      lead.window <= buffer[buffer_index];
      lead.zeros <= leading_zeros(buffer[buffer_index].span[SPAN-1]);
      lead.last <= buffer_final && buffer_index == coef_last;

      round_q.sign <= lead.window.sign;
      round_q.any <= lead.window.any;
      round_q.mant <= aligned[SPAN_W-1-:MANT_W];
      round_q.round <= aligned[SPAN_W-1-MANT_W];
      round_q.sticky <= aligned[SPAN_W-2-MANT_W:0] != '0 || lead.window.sticky;
      round_q.exponent <= exponent_t'(EXP_BIAS + DIGIT_W - 1) +
          exponent_t'(DIGIT_W) * exponent_t'(lead.window.top) - exponent_t'(lead.zeros);
      round_q.last <= lead.last;

      f64 <= '0;
      f64.last <= round_q.last;
      if (round_q.any) f64.value <= packed_value;
    end

    if (!busy) begin
      lanes <= '0;
      buffer <= '0;
      lead <= '0;
      round_q <= '0;
      f64 <= '0;
    end
  end

`ifndef SYNTHESIS
  logic [COUNT_W-1:0] elapsed;
  logic [COUNT_W-1:0] stalls;
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_t op_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed <= '0;
      stalls <= '0;
      op_q <= '0;
    end else if (cmd_valid && cmd_ready) begin
      elapsed <= COUNT_W'(1);
      stalls <= '0;
      op_q <= cmd;
    end else if (busy) begin
      elapsed <= elapsed + COUNT_W'(1);
      if (!f64_ready) stalls <= stalls + COUNT_W'(1);
    end
  end

  // the cycle count depends on logn and the word count only while the stream is taken
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_valid && stalls == '0 |-> 32'(elapsed) == op_cycles(
      NTRU_APPROX, 32'(op_q.logn), 32'(op_q.words)
  ));
  a_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |->
    cmd.op == NTRU_APPROX && cmd.words != '0 && cmd.logn != '0 && 32'(cmd.logn) <= CFG.max_logn);
  // every plane of the value lies inside the memory, so no row address wraps
  a_planes_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |->
    32'(cmd.a) + (32'(cmd.words) << start_shift) <= (2 << CFG.max_logn));
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) pending[READ_LATENCY-1] |-> row_room);
  a_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n) row_take && take_last |-> !buffer_valid || buffer_leaves);
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    f64_valid && !f64_ready |=> f64_valid && $stable(
      f64
  ));
  a_stream_busy :
  assert property (@(posedge clk) disable iff (!rst_n) f64_valid |-> busy);
`endif

endmodule
