module rf_ntru_msub #(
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
    /* verilator lint_off UNUSEDSIGNAL */
    // one request a cycle, on port 0
    input rf_ntru_pkg::row_t [rf_ntru_pkg::GROUP_ROWS-1:0] rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [rf_ntru_pkg::GROUP_ROWS-1:0] wr_valid,
    output rf_ntru_pkg::row_addr_t [rf_ntru_pkg::GROUP_ROWS-1:0] wr_row,
    output rf_ntru_pkg::row_t [rf_ntru_pkg::GROUP_ROWS-1:0] wr_data
);

  import rf_ntru_pkg::*;

  localparam int unsigned MULS = ROW_WORDS;
  localparam int unsigned PHASE_W = $clog2(MSUB_PERIOD);
  localparam int unsigned SLOT_W = WORDS_W + 1;
  localparam int unsigned TERM_W = rf_pkg::RF_LOGN_LIMIT;
  localparam int unsigned INDEX_W = WORDS_W + 3;
  localparam int unsigned QUOTIENT_W = WORDS_W + 1;
  localparam int unsigned REMAINDER_W = $clog2(DIGIT_W);
  localparam int unsigned SIGNS = 1 << CFG.max_logn;
  localparam int unsigned SIGN_ROW_W = CFG.max_logn - 2;
  localparam int unsigned EVENT_DEPTH = MSUB_WRITE_AT;
  localparam int unsigned COUNT_W = 32;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [TERM_W-1:0] term_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [DIGIT_W-1:0] digit_t;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_SETUP,
    SEQ_KLOAD,
    SEQ_RUN,
    SEQ_DRAIN
  } seq_e;

  // tags of the read in flight, by what the returned row is for
  typedef enum logic [2:0] {
    TAG_NONE,
    TAG_SIGN,
    TAG_MAGNITUDE,
    TAG_CURRENT,
    TAG_FACTOR,
    TAG_NEXT,
    TAG_RESULT
  } tag_e;

  typedef struct packed {
    tag_e tag;
    logic [SIGN_ROW_W-1:0] row;
  } read_tag_t;

  // what an issue period does, set at the end of its fetch period
  typedef struct packed {
    logic active;
    logic multiply;
    logic operand;
    logic prologue;
    row_addr_t period;
    row_addr_t group;
    logic top;
    logic group_first;
  } period_t;

  // command and derived sizes

  seq_e state;
  /* verilator lint_off UNUSEDSIGNAL */
  // the command holds fields of other operations
  cmd_t op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  phase_t phase;
  logic is_msub;
  logic [QUOTIENT_W-1:0] quotient;
  logic [REMAINDER_W-1:0] remainder;
  logic [QUOTIENT_W-1:0] quotient_next;
  logic [ROW_ADDR_W-1:0] plane_shift;
  row_addr_t rows;
  logic [2:0] coefs;
  logic wide;
  slot_t slots;
  row_addr_t product_periods;
  row_addr_t load_periods;
  logic [BITS_W+1:0] span_bits;

  // floor(shift / 31) as (shift * 16913) >> 19, exact for every 14-bit shift
  assign quotient_next = QUOTIENT_W'((32'(cmd.shift) * 32'd16913) >> 19);

  assign is_msub = op_q.op == NTRU_MSUB;
  assign plane_shift = (op_q.logn >= 4'd2) ? ROW_ADDR_W'(op_q.logn - 4'd2) : '0;
  assign wide = op_q.logn >= 4'd4;
  assign span_bits = (BITS_W + 2)'(op_q.bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows <= '0;
      coefs <= '0;
      slots <= '0;
      product_periods <= '0;
      load_periods <= '0;
    end else if (state == SEQ_SETUP) begin
      logic signed [SLOT_W+1:0] span;
      slot_t frame;
      rows  <= row_addr_t'(1) << plane_shift;
      coefs <= (op_q.logn >= 4'd2) ? 3'd4 : 3'(1 << op_q.logn);
      span  = $signed({2'b00, slot_t'(op_q.words)}) - $signed({2'b00, slot_t'(quotient)});
      frame = slot_t'(op_q.words2) + (is_msub ? slot_t'(3) : slot_t'(1));
      slots <= (span > $signed({2'b00, frame})) ? slot_t'(span) : frame;
      product_periods <= (row_addr_t'(1) << plane_shift) + row_addr_t'(wide);
      if (!is_msub) load_periods <= '0;
      else if (wide) load_periods <= row_addr_t'(1) << (plane_shift - 1);
      else load_periods <= row_addr_t'(1) << plane_shift;
    end else if (state == SEQ_IDLE) begin
      rows <= '0;
      coefs <= '0;
      slots <= '0;
      product_periods <= '0;
      load_periods <= '0;
    end
  end

  // fetch counters: groups of one row of y, slots of one word, periods of four cycles

  row_addr_t group;
  slot_t slot;
  row_addr_t period;
  row_addr_t load_period;
  logic product_slot;
  logic operand_slot;
  logic period_end;
  logic slot_end;
  logic final_write;
  row_addr_t slot_periods;

  assign product_slot = state == SEQ_RUN && is_msub && slot < slot_t'(op_q.words2);
  assign operand_slot = state == SEQ_RUN && !is_msub && slot < slot_t'(op_q.words2);
  assign slot_periods = product_slot ? product_periods : row_addr_t'(1);
  assign period_end = phase == phase_t'(MSUB_PERIOD - 1);
  assign slot_end = state == SEQ_RUN && period_end && period == slot_periods - row_addr_t'(1);

  assign cmd_ready = state == SEQ_IDLE && !flush;
  assign busy = state != SEQ_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SEQ_IDLE;
      op_q <= '0;
      quotient <= '0;
      remainder <= '0;
      phase <= '0;
      group <= '0;
      slot <= '0;
      period <= '0;
      load_period <= '0;
    end else begin
      if (state != SEQ_IDLE) phase <= phase + phase_t'(1);
      unique case (state)
        SEQ_IDLE: begin
          if (cmd_valid && cmd_ready) begin
            state <= SEQ_SETUP;
            op_q <= cmd;
            quotient <= quotient_next;
            remainder <= REMAINDER_W'(cmd.shift - BITS_W'(quotient_next) * BITS_W'(DIGIT_W));
            phase <= '0;
            group <= '0;
            slot <= '0;
            period <= '0;
            load_period <= '0;
          end
        end
        SEQ_SETUP: begin
          if (period_end) state <= is_msub ? SEQ_KLOAD : SEQ_RUN;
        end
        SEQ_KLOAD: begin
          if (period_end) begin
            load_period <= load_period + row_addr_t'(1);
            if (load_period == load_periods - row_addr_t'(1)) state <= SEQ_RUN;
          end
        end
        SEQ_RUN: begin
          if (period_end) begin
            period <= period + row_addr_t'(1);
            if (slot_end) begin
              period <= '0;
              slot   <= slot + slot_t'(1);
              if (slot == slots - slot_t'(1)) begin
                slot  <= '0;
                group <= group + row_addr_t'(1);
                if (group == rows - row_addr_t'(1)) state <= SEQ_DRAIN;
              end
            end
          end
        end
        SEQ_DRAIN: begin
          if (final_write) state <= SEQ_IDLE;
        end
        default: state <= SEQ_IDLE;
      endcase
      if (flush) begin
        state <= SEQ_IDLE;
        op_q  <= '0;
      end
    end
  end

  // fetch requests in phases 0 and 2, result reads in phase 1 and writes in phase 3

  logic fetch_valid;
  row_addr_t fetch_row;
  read_tag_t fetch_tag;
  row_addr_t product_period;
  row_addr_t load_row;
  logic load_sign;
  row_addr_t plane_base;
  row_addr_t next_group;

  assign product_period = period - row_addr_t'(wide);
  assign load_row = wide ? {load_period[ROW_ADDR_W-2:0], phase[1]} : load_period;
  assign load_sign = wide || !phase[1];
  assign plane_base = (is_msub ? op_q.a : op_q.b) + (row_addr_t'(slot) << plane_shift);
  assign next_group = (group - product_period - row_addr_t'(1)) & (rows - row_addr_t'(1));

  always_comb begin
    fetch_valid = 1'b0;
    fetch_row   = '0;
    fetch_tag   = '{tag: TAG_NONE, row: '0};
    if (state == SEQ_KLOAD && !phase[0]) begin
      fetch_valid = 1'b1;
      fetch_row   = op_q.b + (load_sign ? rows : row_addr_t'(0)) + load_row;
      fetch_tag   = '{tag: load_sign ? TAG_SIGN : TAG_MAGNITUDE, row: SIGN_ROW_W'(load_row)};
    end
    if (state == SEQ_RUN && phase == phase_t'(0)) begin
      if ((product_slot || operand_slot) && period == '0) begin
        fetch_valid = 1'b1;
        fetch_row   = plane_base + group;
        fetch_tag   = '{tag: TAG_CURRENT, row: '0};
      end else if (product_slot && wide) begin
        fetch_valid = 1'b1;
        fetch_row   = op_q.b + product_period;
        fetch_tag   = '{tag: TAG_FACTOR, row: '0};
      end
    end
    if (state == SEQ_RUN && phase == phase_t'(2) && product_slot && (period != '0 || !wide)) begin
      fetch_valid = 1'b1;
      fetch_row   = plane_base + next_group;
      fetch_tag   = '{tag: TAG_NEXT, row: '0};
    end
  end

  // returned rows

  read_tag_t [MSUB_READ_LATENCY-1:0] tag_pipe;
  read_tag_t request_tag;
  read_tag_t arrive;
  logic result_read;
  row_addr_t result_row;

  always_comb begin
    request_tag = '{tag: TAG_NONE, row: '0};
    if (fetch_valid) request_tag = fetch_tag;
    else if (result_read) request_tag = '{tag: TAG_RESULT, row: '0};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_pipe <= '0;
    else if (flush) tag_pipe <= '0;
    else begin
      tag_pipe[0] <= request_tag;
      for (int unsigned s = 1; s < MSUB_READ_LATENCY; s++) tag_pipe[s] <= tag_pipe[s-1];
    end
  end

  assign arrive = tag_pipe[MSUB_READ_LATENCY-1];

  logic [SIGNS-1:0] factor_sign;
  row_t [1:0] factor_buffer;
  row_t factor_stage;
  logic [ROW_WORDS-1:0] sign_stage;
  row_t factor_issue;
  logic [ROW_WORDS-1:0] sign_issue;
  row_t current_stage;
  row_t current;
  row_t next;
  row_t result_data;
  logic issue_first;

  assign issue_first = product_slot ? period == row_addr_t'(wide) : period == '0;

  always_ff @(posedge clk) begin
    unique case (arrive.tag)
      TAG_SIGN: begin
        for (int unsigned u = 0; u < ROW_WORDS; u++) begin
          factor_sign[{arrive.row, 2'(u)}] <= rd_data[0][u][DIGIT_W-1];
        end
      end
      TAG_MAGNITUDE: factor_buffer[arrive.row[0]] <= rd_data[0];
      TAG_CURRENT: current_stage <= rd_data[0];
      TAG_FACTOR: factor_stage <= rd_data[0];
      TAG_NEXT: next <= rd_data[0];
      TAG_RESULT: result_data <= rd_data[0];
      default: ;
    endcase
    if (state == SEQ_RUN && phase == phase_t'(2)) begin
      sign_stage <= factor_sign[{product_period[SIGN_ROW_W-1:0], 2'b00}+:ROW_WORDS];
      if (!wide) factor_stage <= factor_buffer[product_period[0]];
    end
    if (state == SEQ_RUN && period_end) begin
      factor_issue <= factor_stage;
      sign_issue <= sign_stage;
      current <= issue_first ? current_stage : next;
    end
    if (state == SEQ_IDLE) begin
      factor_sign <= '0;
      factor_buffer <= '0;
      factor_stage <= '0;
      sign_stage <= '0;
      factor_issue <= '0;
      sign_issue <= '0;
      current_stage <= '0;
      current <= '0;
      next <= '0;
      result_data <= '0;
    end
  end

  // issue period, one behind the fetch period

  period_t issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue <= '0;
    else if (flush) issue <= '0;
    else if (period_end) begin
      issue <= '0;
      if (state == SEQ_RUN) begin
        issue.active <= 1'b1;
        issue.multiply <= product_slot;
        issue.operand <= operand_slot;
        issue.prologue <= product_slot && wide && period == '0;
        issue.period <= product_period;
        issue.group <= group;
        issue.top <= slot == slot_t'(op_q.words2) - slot_t'(1);
        issue.group_first <= slot == '0;
      end
    end
  end

  // terms: factor i of k against the word of f that lands on each coefficient of the row

  msub_term_t term;
  term_t index;
  logic [1:0] lag;

  always_comb begin
    term  = '0;
    index = '0;
    lag   = 2'(MSUB_PERIOD - (1 << op_q.logn));
    if (issue.active && issue.multiply && !issue.prologue) begin
      if (op_q.logn >= 4'd2) begin
        index = term_t'({issue.period, phase});
        term.valid = 1'b1;
      end else begin
        index = term_t'(phase_t'(phase - lag));
        term.valid = phase >= lag;
      end
      term.first = index == '0;
      term.last  = index == term_t'((1 << op_q.logn) - 1);
    end else if (issue.active && !issue.multiply && !issue.prologue) begin
      term.valid = phase == phase_t'(MSUB_PERIOD - 1);
      term.first = 1'b1;
      term.last  = 1'b1;
    end
    term.group_first = issue.group_first;
  end

  logic shifted_valid;
  digit_t [MULS-1:0] shifted;

  rf_ntru_msub_digits u_digits (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .idle(state == SEQ_IDLE),
      .term(term),
      .index(index),
      .multiply(issue.multiply),
      .operand(issue.operand),
      .top(issue.top),
      .group(issue.group),
      .logn(op_q.logn),
      .coefs(coefs),
      .factor_issue(factor_issue),
      .sign_issue(sign_issue),
      .current(current),
      .next(next),
      .remainder(remainder),
      .shifted_valid(shifted_valid),
      .shifted(shifted)
  );

  // update of y at fixed offsets from the end of each slot: read, subtract, write

  logic [EVENT_DEPTH-1:0] event_pipe;
  logic read_event;
  logic subtract_event;
  logic write_event;
  slot_t update_slot;
  row_addr_t update_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) event_pipe <= '0;
    else if (flush || state == SEQ_IDLE) event_pipe <= '0;
    else event_pipe <= {event_pipe[EVENT_DEPTH-2:0], slot_end};
  end

  assign read_event = event_pipe[MSUB_READ_AT-1];
  assign subtract_event = event_pipe[MSUB_SUBTRACT_AT-1];
  assign write_event = event_pipe[MSUB_WRITE_AT-1];

  index_t word_index;
  logic [INDEX_W+5:0] word_bit;
  logic outside;
  digit_t mask_next;

  assign word_index = index_t'(quotient) + index_t'(update_slot);
  assign word_bit = ((INDEX_W + 6)'(word_index) << 5) - (INDEX_W + 6)'(word_index);
  assign outside = word_index >= index_t'(op_q.words);
  assign result_read = read_event && !outside;
  assign result_row = op_q.y + (row_addr_t'(word_index) << plane_shift) + update_group;

  always_comb begin
    if (word_bit >= (INDEX_W + 6)'(span_bits)) mask_next = '1;
    else if (word_bit + (INDEX_W + 6)'(DIGIT_W) <= (INDEX_W + 6)'(span_bits)) mask_next = '0;
    else mask_next = digit_t'({DIGIT_W{1'b1}} << (span_bits - (BITS_W + 2)'(word_bit)));
  end

  typedef struct packed {
    logic outside;
    logic top;
    logic group_first;
    logic group_last;
    logic final_word;
    row_addr_t row;
    digit_t mask;
  } update_t;

  update_t read_q;
  logic write_outside;
  logic write_final;
  row_addr_t write_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      update_slot <= '0;
      update_group <= '0;
    end else if (flush || state == SEQ_IDLE) begin
      read_q <= '0;
      update_slot <= '0;
      update_group <= '0;
    end else if (read_event) begin
      read_q.outside <= outside;
      read_q.top <= word_index == index_t'(op_q.words) - index_t'(1);
      read_q.group_first <= update_slot == '0;
      read_q.group_last <= update_slot == slots - slot_t'(1);
      read_q.final_word <= update_slot == slots - slot_t'(1) && update_group == rows - row_addr_t'(1);
      read_q.row <= result_row;
      read_q.mask <= mask_next;
      update_slot <= update_slot + slot_t'(1);
      if (update_slot == slots - slot_t'(1)) begin
        update_slot  <= '0;
        update_group <= update_group + row_addr_t'(1);
      end
    end
  end

  logic [MULS-1:0] borrow;
  logic [MULS-1:0] high_zero;
  logic [MULS-1:0] high_ones;
  logic [MULS-1:0] y_negative;
  logic [MULS-1:0] borrow_next;
  logic [MULS-1:0] zero_next;
  logic [MULS-1:0] ones_next;
  logic [MULS-1:0] negative_next;
  digit_t [MULS-1:0] difference;
  row_t write_data;
  logic misfit;
  logic size_q;

  // the value above the last word is sign(k f) - sign(y) - borrow, and the result fits when it
  // is 0 with zero bits from the bound up, or -1 with ones
  always_comb begin
    misfit = 1'b0;
    for (int unsigned u = 0; u < MULS; u++) begin
      digit_t y_digit;
      logic [DIGIT_W:0] full;
      logic signed [2:0] above;
      negative_next[u] = read_q.top ? result_data[u][DIGIT_W-1] : y_negative[u];
      y_digit = read_q.outside ? {DIGIT_W{y_negative[u]}} : digit_t'(result_data[u]);
      full = {1'b0, y_digit} - {1'b0, shifted[u]} -
          (DIGIT_W + 1)'(!read_q.group_first && borrow[u]);
      difference[u] = full[DIGIT_W-1:0];
      borrow_next[u] = full[DIGIT_W];
      zero_next[u] = (read_q.group_first || high_zero[u]) && (difference[u] & read_q.mask) == '0;
      ones_next[u] = (read_q.group_first || high_ones[u]) &&
          (difference[u] & read_q.mask) == read_q.mask;
      above = $signed({2'b00, shifted[u][DIGIT_W-1]}) - $signed({2'b00, negative_next[u]}) -
          $signed({2'b00, borrow_next[u]});
      if (3'(u) < coefs && !((above == 3'sd0 && zero_next[u]) || (above == -3'sd1 && ones_next[u]))) begin
        misfit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (subtract_event) begin
      borrow <= borrow_next;
      high_zero <= zero_next;
      high_ones <= ones_next;
      y_negative <= negative_next;
      for (int unsigned u = 0; u < MULS; u++) begin
        write_data[u] <= (3'(u) < coefs) ?
            {read_q.top && difference[u][DIGIT_W-1], difference[u]} : result_data[u];
      end
    end
    if (state == SEQ_IDLE) begin
      borrow <= '0;
      high_zero <= '0;
      high_ones <= '0;
      y_negative <= '0;
      write_data <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_outside <= 1'b0;
      write_final <= 1'b0;
      write_row <= '0;
      size_q <= 1'b0;
    end else if (flush || state == SEQ_IDLE) begin
      write_outside <= 1'b0;
      write_final <= 1'b0;
      write_row <= '0;
      size_q <= 1'b0;
    end else if (subtract_event) begin
      write_outside <= read_q.outside;
      write_final <= read_q.final_word;
      write_row <= read_q.row;
      if (read_q.group_last && misfit) size_q <= 1'b1;
    end
  end

  assign final_write = write_event && write_final;

  always_comb begin
    rd_valid  = '0;
    rd_row    = '0;
    wr_valid  = '0;
    wr_row    = '0;
    wr_data   = '0;
    rd_valid[0] = fetch_valid || result_read;
    rd_row[0] = fetch_valid ? fetch_row : result_read ? result_row : '0;
    if (write_event && !write_outside) begin
      wr_valid[0] = 1'b1;
      wr_row[0]   = write_row;
      wr_data[0]  = write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= final_write && !flush;
      done.op <= op_q.op;
      done.size <= size_q;
    end
  end

`ifndef SYNTHESIS
  logic [COUNT_W-1:0] elapsed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) elapsed <= '0;
    else if (cmd_valid && cmd_ready) elapsed <= COUNT_W'(1);
    else if (busy || done_valid) elapsed <= elapsed + COUNT_W'(1);
  end

  // the cycle count depends on the operation, logn, both word counts and the shift only
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_valid |-> 32'(elapsed) == op_cycles(
      op_q.op, 32'(op_q.logn), 32'(op_q.words), 32'(op_q.words2), 32'(op_q.shift)
  ));
  a_msub_op :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> msub_op(cmd.op));
  a_logn :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |-> 32'(cmd.logn) <= CFG.max_logn);
  a_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |-> cmd.words != '0 && cmd.words2 != '0);
  // the bound lies inside the words of y and at or above the shift, so that the untouched
  // words below the shift hold no bit of the check
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |-> cmd.shift <= cmd.bits && 32'(cmd.bits) < DIGIT_W * 32'(cmd.words));
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $countones({rd_valid, wr_valid}) <= 1);
  a_fetch_phase :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> !phase[0]);
  a_result_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_read |-> phase == phase_t'(1) && !fetch_valid);
  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid != '0 |-> phase == phase_t'(MSUB_PERIOD - 1));
  a_digits_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) subtract_event |-> shifted_valid);
  a_result_arrival :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    subtract_event && !read_q.outside |-> $past(
      arrive.tag == TAG_RESULT
  ));
  // |k| < 2^31, so a negative factor never has a zero low digit
  a_factor :
  assert property (@(posedge clk) disable iff (!rst_n)
    term.valid && issue.multiply |-> !(sign_issue[index[1:0]] && digit_t'(factor_issue[index[1:0]]) == '0));
  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_IDLE && $past(
      state == SEQ_IDLE
  ) |-> factor_sign == '0 && current == '0 && next == '0 && factor_issue == '0 &&
      result_data == '0 && write_data == '0);
`endif

endmodule
