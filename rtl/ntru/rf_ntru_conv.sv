module rf_ntru_conv #(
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

  localparam int unsigned ITEMS = GROUP_ROWS * ROW_WORDS;
  localparam int unsigned ITEM_W = $clog2(ITEMS);
  localparam int unsigned SLOT_W = $clog2(ROUND_PERIOD);
  localparam int unsigned TAIL_W = 5;
  localparam int unsigned ROW_SEL_W = $clog2(ROW_WORDS);
  localparam int unsigned POWER_WORDS = ROOT_LOG - 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [DIGIT_W-1:0] digit_t;
  typedef logic signed [BITS_W+1:0] offset_t;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_RUN,
    SEQ_DRAIN
  } seq_e;

  // command and round counters of the fetch stage

  seq_e state;
  cmd_t op_q;
  round_pass_t pass;
  round_gap_t gap;
  round_group_t group;
  round_index_t round;
  slot_t phase;
  logic [TAIL_W-1:0] tail;
  round_index_t round_last;
  round_group_t group_last;
  logic pass_last;
  logic [2:0] group_log;
  split_t digit_log;
  split_t word_log;
  logic signed_top;
  rf_ntru_round_t fetch;

  // coefficients of a group, as a power of two
  assign group_log  = group_log_of(op_q.logn);
  assign signed_top = op_q.op == NTRU_RESIDUE;

  // the splits follow the held command, one cycle late, which the first fetch cycle of a
  // round never reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      digit_log <= '0;
      word_log  <= '0;
    end else begin
      digit_log <= digit_split(32'(op_q.logn), 32'(op_q.words), op_q.op == NTRU_CRT);
      word_log  <= word_split(32'(op_q.logn));
    end
  end

  rf_ntru_conv_round #(
      .cmd_t(cmd_t)
  ) u_round (
      .op(op_q),
      .digit_log(digit_log),
      .word_log(word_log),
      .run(state == SEQ_RUN),
      .pass(pass),
      .gap(gap),
      .group(group),
      .round(round),
      .round_last(round_last),
      .group_last(group_last),
      .pass_last(pass_last),
      .fetch(fetch)
  );

  assign cmd_ready = (state == SEQ_IDLE) && !flush;
  assign busy = state != SEQ_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SEQ_IDLE;
      op_q  <= '0;
      pass  <= '0;
      gap   <= '0;
      group <= '0;
      round <= '0;
      phase <= '0;
      tail  <= '0;
    end else begin
      if (state != SEQ_IDLE) phase <= phase + slot_t'(1);
      unique case (state)
        SEQ_IDLE: begin
          if (cmd_valid && cmd_ready) begin
            state <= SEQ_RUN;
            op_q  <= cmd;
            pass  <= '0;
            gap   <= '0;
            group <= '0;
            round <= '0;
            phase <= '0;
          end
        end
        SEQ_RUN: begin
          if (phase == slot_t'(ROUND_PERIOD - 1)) begin
            if (gap != '0) begin
              gap <= gap - round_gap_t'(1);
            end else begin
              round <= round + round_index_t'(1);
              if (round == round_last) begin
                round <= '0;
                group <= group + round_group_t'(1);
                if (group == group_last) begin
                  group <= '0;
                  if (pass_last) begin
                    state <= SEQ_DRAIN;
                    tail  <= TAIL_W'(conv_tail(op_q.op, 32'(op_q.logn)) - 2);
                  end else begin
                    pass <= pass + round_pass_t'(1);
                    gap  <= round_gap_t'(SCALE_GAP);
                  end
                end
              end
            end
          end
        end
        SEQ_DRAIN: begin
          tail <= tail - TAIL_W'(1);
          if (tail == '0) state <= SEQ_IDLE;
        end
        default: state <= SEQ_IDLE;
      endcase
      if (flush) begin
        state <= SEQ_IDLE;
        op_q  <= '0;
      end
    end
  end

  // done with the size flag of a centering

  logic size_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= state == SEQ_DRAIN && tail == '0 && !flush;
      done.op <= op_q.op;
      done.size <= size_q;
    end
  end

  // round stages, advanced at the end of every period

  rf_ntru_round_t issue;
  rf_ntru_round_t result;
  /* verilator lint_off UNUSEDSIGNAL */
  // the write stage reads the fields that place rows
  rf_ntru_round_t store;
  /* verilator lint_on UNUSEDSIGNAL */
  logic period_end;

  assign period_end = phase == slot_t'(ROUND_PERIOD - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue  <= '0;
      result <= '0;
      store  <= '0;
    end else begin
      if (period_end) begin
        issue  <= fetch;
        result <= issue;
        store  <= result;
      end
      if (flush || !busy) begin
        issue  <= '0;
        result <= '0;
        store  <= '0;
      end
    end
  end

  // fetch: the rows of the round and the word of each item

  word_t [ITEMS-1:0] hold_group;
  row_t hold_single;

  rf_ntru_conv_read #(
      .cmd_t(cmd_t)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .clear(!busy),
      .op(op_q),
      .fetch(fetch),
      .digit_log(digit_log),
      .word_log(word_log),
      .phase(phase),
      .rd_valid(rd_valid),
      .rd_row(rd_row),
      .rd_data(rd_data),
      .hold_group(hold_group),
      .hold_single(hold_single)
  );

  // lane operands of issue item 2 phase + lane

  // TW[2^s] = psi^(2^(9 - s)), from the squaring chain
  word_t [POWER_WORDS-1:0] powers;
  // 2^(31 2^(k + 1)) R mod p: the fold weights, and the last one the stride of the segments
  word_t [GROUP_LOG-1:0] fold_weights;
  word_t one;
  word_t [ITEMS-1:0] out_buf;
  word_t [ITEMS-1:0] mixed;
  logic [LANES-1:0] word_valid;
  word_op_e word_op;
  word_t [LANES-1:0] word_s;
  word_t [LANES-1:0] word_m;
  word_t [LANES-1:0] word_x;
  logic [LANES-1:0] word_out_valid;
  word_t [LANES-1:0] word_out;
  logic [LANES-1:0] word_misfit;
  words_t issue_segment;
  slot_t issue_chain;
  words_t issue_word;
  logic word_first;
  logic word_last;
  logic word_top;
  digit_t word_mask;

  function automatic word_t digit_mod(word_t value, logic top, word_t p);
    word_t low;
    word_t less;
    low  = {1'b0, value[DIGIT_W-1:0]};
    less = low - p;
    if (top && value[DIGIT_W-1]) return low + p - 32'h8000_0000;
    if (top) return low;
    return (low >= p) ? less : low;
  endfunction

  // a fold level takes the top segment of every block of 2^(level + 1) segments
  function automatic logic fold_top(logic active, logic [ITEM_W-1:0] segment, logic [3:0] level);
    return active && 32'(segment) < (1 << digit_log) && ((32'(segment) + 1) & ((2 << level) - 1)) == 0;
  endfunction

  function automatic logic seed_item(logic [3:0] stage, int unsigned item);
    return item >= (1 << stage) && item < (2 << stage);
  endfunction

  // digit bits at or above the bound, which must all equal the sign
  function automatic digit_t fit_mask(offset_t low);
    if (low <= 0) return '1;
    if (low >= offset_t'(DIGIT_W)) return '0;
    return ~((digit_t'(1) << low[4:0]) - digit_t'(1));
  endfunction

  // the running product takes word j of P_j as 0, and P_0 = 1
  function automatic word_t product_word(words_t word, words_t words, row_t single);
    if (words == '0) return 32'd1;
    return (word < words) ? single[word[ROW_SEL_W-1:0]] : '0;
  endfunction

  // the two word units of a phase run the same word of two coefficients
  always_comb begin
    offset_t low;
    issue_segment = words_t'(32'(phase) & ((1 << word_log) - 1));
    issue_chain = slot_t'(32'(phase) >> word_log);
    issue_word = issue.word + issue_segment;
    low = bound_offset(op_q.bits, issue_word);
    word_first = issue_word == '0;
    word_last = issue_word + words_t'(1) == op_q.words;
    word_top = issue.kind == KIND_OUT && low >= 0 && low < offset_t'(DIGIT_W);
    word_mask = (issue.kind == KIND_OUT) ? fit_mask(low) : '0;
  end

  always_comb begin
    lane_mode = LANE_MUL;
    unique case (issue.kind)
      KIND_DIGIT, KIND_FOLD: lane_mode = LANE_MAC;
      KIND_DIFF: lane_mode = LANE_GS;
      default: ;
    endcase
    for (int unsigned l = 0; l < LANES; l++) begin
      int unsigned item;
      /* verilator lint_off UNUSEDSIGNAL */
      rf_ntru_place_t place;
      /* verilator lint_on UNUSEDSIGNAL */
      words_t limit;
      item = LANES * 32'(phase) + l;
      place = place_of(item, issue.kind, op_q.logn, word_loop(issue.kind) ? word_log : digit_log);
      limit = (issue.kind == KIND_WORD) ? op_q.words + words_t'(1) : op_q.words;
      lane_valid[l] = 1'b0;
      lane_u[l] = '0;
      lane_v[l] = '0;
      lane_w[l] = '0;
      word_valid[l] = 1'b0;
      word_s[l] = mixed[place.coef];
      word_m[l] = (issue.kind == KIND_WORD) ? product_word(issue_word, op_q.words, hold_single) :
          hold_single[issue_word[ROW_SEL_W-1:0]];
      word_x[l] = (issue_word < op_q.words) ? hold_group[item] : '0;
      // the first word round takes its digit from the lane in the cycle it is formed
      if (issue.kind == KIND_WORD && issue.first && 32'(phase) == 32'(place.coef) >> 1) begin
        word_s[l] = lane_out1[l];
      end
      unique case (issue.kind)
        KIND_CHAIN: begin
          lane_valid[l] = item == 0;
          if (!issue.first) lane_u[l] = lane_out0[0];
          else lane_u[l] = (op_q.op == NTRU_TWIDDLE) ? op_q.scale : op_q.radix;
          lane_w[l] = lane_u[l];
        end
        KIND_SEED: begin
          lane_valid[l] = seed_item(issue.stage, item);
          lane_u[l] = (item == (1 << issue.stage)) ? one : out_buf[ITEM_W'(item-(1<<issue.stage))];
          // TW[1] leaves the chain in the slot where the first seed round needs it
          lane_w[l] = (issue.stage == '0) ? lane_out0[0] : powers[issue.stage];
        end
        KIND_SCALE: begin
          lane_valid[l] = 1'b1;
          lane_u[l] = hold_group[item];
          lane_w[l] = powers[issue.stage];
        end
        KIND_DIGIT: begin
          lane_valid[l] = place.active && 32'(place.segment) < (1 << digit_log);
          lane_u[l] = issue.first ? '0 : lane_out0[l];
          lane_v[l] = digit_mod(
            hold_group[item],
            signed_top && issue.word + words_t'(place.segment) + words_t'(1) == op_q.words,
            op_q.prime.p
          );
          lane_w[l] = (digit_log == '0) ? op_q.radix : fold_weights[digit_log-split_t'(1)];
        end
        KIND_FOLD: begin
          // the top segment of each pair of blocks takes the block below it, which is one
          // phase earlier or, at one coefficient and the first level, on lane 0 of this cycle
          lane_valid[l] = fold_top(place.active, place.segment, issue.stage);
          lane_u[l] = lane_out0[l];
          lane_v[l] = out_buf[ITEM_W'(item-(1<<(32'(issue.stage)+32'(group_log))))];
          if (group_log == '0 && issue.stage == '0) lane_v[l] = lane_out0[0];
          lane_w[l] = (issue.stage == '0) ? op_q.radix : fold_weights[issue.stage-4'd1];
        end
        KIND_DIFF: begin
          lane_valid[l] = place.active && place.segment == '0;
          lane_u[l] = hold_group[item];
          lane_v[l] = (op_q.words == '0) ? '0 : lane_out0[l];
          if (digit_log != '0) lane_v[l] = out_buf[ITEM_W'((((1<<digit_log)-1)<<group_log)+item)];
          lane_w[l] = op_q.scale;
        end
        KIND_WORD, KIND_SIGN, KIND_OUT: word_valid[l] = place.active && issue_word < limit;
        default: ;
      endcase
      if (!lane_valid[l]) begin
        lane_u[l] = '0;
        lane_v[l] = '0;
        lane_w[l] = '0;
      end
      if (!word_valid[l]) begin
        word_s[l] = '0;
        word_m[l] = '0;
        word_x[l] = '0;
      end
    end
  end

  assign lane_prime = op_q.prime;

  always_comb begin
    unique case (issue.kind)
      KIND_SIGN: word_op = WORD_SIGN;
      KIND_OUT:  word_op = WORD_OUT;
      default:   word_op = WORD_MAC;
    endcase
  end

  for (genvar l = 0; l < LANES; l++) begin : g_word
    rf_ntru_word u_word (
        .clk(clk),
        .rst_n(rst_n),
        .clear(!busy),
        .in_valid(word_valid[l]),
        .op(word_op),
        .first(word_first),
        .last(word_last),
        .top(word_top),
        .slot(issue_chain),
        .s(word_s[l]),
        .m(word_m[l]),
        .x(word_x[l]),
        .mask(word_mask),
        .out_valid(word_out_valid[l]),
        .out(word_out[l]),
        .misfit(word_misfit[l])
    );
  end

  // the running product p_0 .. p_j in the first group, the words of a round on consecutive
  // phases

  logic  product_valid;
  logic  product_out_valid;
  word_t product_out;
  logic  product_misfit;

  assign product_valid = issue.kind == KIND_WORD && issue.group == '0 && issue_chain == '0 &&
      issue_word <= op_q.words;

  rf_ntru_word u_product (
      .clk(clk),
      .rst_n(rst_n),
      .clear(!busy),
      .in_valid(product_valid),
      .op(WORD_MAC),
      .first(word_first),
      .last(1'b0),
      .top(1'b0),
      .slot('0),
      .s(product_valid ? op_q.prime.p : '0),
      .m(product_valid ? product_word(issue_word, op_q.words, hold_single) : '0),
      .x('0),
      .mask('0),
      .out_valid(product_out_valid),
      .out(product_out),
      .misfit(product_misfit)
  );

  // results of output item 2 phase + lane. Word loop results go to their row and word of the
  // run, lane chains stay at their item.

  word_t [ITEMS-1:0] out_next;
  word_t [ITEMS-1:0] write_q;
  row_t product_row;
  logic product_take;
  logic product_write;
  words_t result_segment;
  words_t result_word;

  assign result_segment = words_t'(32'(phase) & ((1 << word_log) - 1));
  assign result_word = result.word + result_segment;
  assign product_take = result.kind == KIND_WORD && result.group == '0 &&
      32'(phase) < (1 << word_log) && result_word <= op_q.words;

  always_comb begin
    out_next = out_buf;
    for (int unsigned l = 0; l < LANES; l++) begin
      int unsigned item;
      /* verilator lint_off UNUSEDSIGNAL */
      rf_ntru_place_t place;
      /* verilator lint_on UNUSEDSIGNAL */
      item  = LANES * 32'(phase) + l;
      place = place_of(item, result.kind, op_q.logn, word_log);
      unique case (result.kind)
        KIND_SEED: if (seed_item(result.stage, item)) out_next[item] = lane_out0[l];
        KIND_SCALE, KIND_DIGIT: out_next[item] = lane_out0[l];
        KIND_FOLD:
        if (fold_top(place.active, place.segment, result.stage)) out_next[item] = lane_out0[l];
        KIND_WORD, KIND_OUT: if (place.active) out_next[{place.row[1:0], place.word}] = word_out[l];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    out_buf <= out_next;
    if (period_end && result.write) write_q <= out_next;
    // the folded residue of coefficient c sits in the top segment
    if (period_end && result.write && result.kind == KIND_FOLD) begin
      for (int unsigned c = 0; c < ITEMS; c++) begin
        write_q[c] <= out_next[ITEM_W'((((1<<digit_log)-1)<<group_log)+c)];
      end
    end
    if (result.kind == KIND_SEED && result.write) write_q[0] <= one;
    if (result.kind == KIND_CHAIN && phase == '0) begin
      if (op_q.op == NTRU_TWIDDLE) powers[CHAIN_ROUNDS-1-32'(result.stage)] <= lane_out0[0];
      else fold_weights[result.stage] <= lane_out0[0];
    end
    if (result.kind == KIND_DIFF) begin
      for (int unsigned l = 0; l < LANES; l++) mixed[LANES*32'(phase)+l] <= lane_out1[l];
    end
    if (product_take) product_row[result_word[ROW_SEL_W-1:0]] <= product_out;
    if (product_write) product_row <= '0;
    // R mod p for p between 2^30 and 2^31, where 2 <= 2^32 / p < 4, formed from the held
    // command because the chain reads it only after nine rounds
    if (busy) begin
      one <= (32'h0 - (op_q.prime.p << 1) >= op_q.prime.p) ?
          32'h0 - (op_q.prime.p << 1) - op_q.prime.p : 32'h0 - (op_q.prime.p << 1);
    end
    if (state == SEQ_IDLE && cmd_valid && cmd_ready) begin
      powers[CHAIN_ROUNDS] <= cmd.scale;
    end
    if (!busy && !(cmd_valid && cmd_ready)) begin
      out_buf <= '0;
      write_q <= '0;
      powers <= '0;
      fold_weights <= '0;
      one <= '0;
      mixed <= '0;
      product_row <= '0;
    end
  end

  // size flag over the centered words

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) size_q <= 1'b0;
    else if (state == SEQ_IDLE) size_q <= 1'b0;
    else if (result.kind == KIND_OUT && word_misfit != '0) size_q <= 1'b1;
  end

  // write: the run of the stored round and the product rows

  rf_ntru_conv_write #(
      .cmd_t(cmd_t)
  ) u_write (
      .op(op_q),
      .store(store),
      .result(result),
      .phase(phase),
      .word_log(word_log),
      .write_q(write_q),
      .product_row(product_row),
      .product_write(product_write),
      .wr_valid(wr_valid),
      .wr_row(wr_row),
      .wr_data(wr_data)
  );

`ifndef SYNTHESIS
  logic [15:0] elapsed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) elapsed <= '0;
    else if (cmd_valid && cmd_ready) elapsed <= 16'd1;
    else if (busy || done_valid) elapsed <= elapsed + 16'd1;
  end

  // the cycle count depends on the operation, logn and the word count only
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_valid |-> 32'(elapsed) == op_cycles(
      op_q.op, 32'(op_q.logn), 32'(op_q.words)
  ));
  a_conv_op :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> conv_op(cmd.op));
  // the residue, the crt steps and the centering run from one coefficient, the twiddle build
  // from the smallest transform
  a_logn :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |-> 32'(cmd.logn) <= CFG.max_logn &&
    (cmd.op != NTRU_TWIDDLE || cmd.logn >= 4'(rf_pkg::RF_MIN_LOGN)));
  // the digit reduction and the seed one take primes above 2^30
  a_prime :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready && cmd.op != NTRU_CENTER |->
    cmd.prime.p > 32'h4000_0000 && cmd.prime.p < 32'h8000_0000);
  // group rows start on a multiple of four rows, or of the plane below 16 words, so that
  // every group read and write takes four banks
  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |->
    ((cmd.a | cmd.y | cmd.tw) & ((cmd.logn >= 4'd4) ? row_addr_t'(3) :
                                 (cmd.logn == 4'd3) ? row_addr_t'(1) : row_addr_t'(0))) == '0);
  a_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready && cmd.op != NTRU_TWIDDLE && cmd.op != NTRU_CRT |-> cmd.words != '0);
  a_product_result :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    product_take |-> product_out_valid && !product_misfit);
  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid != '0 |-> rd_valid == '0);
  a_split_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == SEQ_RUN && phase != '0 |->
    digit_log == digit_split(
      32'(op_q.logn), 32'(op_q.words), op_q.op == NTRU_CRT
  ) && word_log == word_split(
      32'(op_q.logn)
  ));
  a_lane_results :
  assert property (@(posedge clk) disable iff (!rst_n || flush) busy && $past(
      busy, LANE_LATENCY
  ) |-> (lane_out_valid & $past(
      lane_valid, LANE_LATENCY
  )) == $past(
      lane_valid, LANE_LATENCY
  ));
  a_word_results :
  assert property (@(posedge clk) disable iff (!rst_n || flush) busy && $past(
      busy, LANE_LATENCY
  ) |-> word_out_valid == $past(
      word_valid, LANE_LATENCY
  ));
`endif

endmodule
