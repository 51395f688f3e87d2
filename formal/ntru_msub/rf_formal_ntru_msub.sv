module rf_formal_ntru_msub
  import rf_ntru_pkg::*;
#(
    parameter int unsigned LOGN = 2,
    parameter int unsigned WORDS_LIMIT = 511
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic cmd_valid,
    input rf_ntru_cmd_t [1:0] cmd,
    input row_t [1:0][GROUP_ROWS-1:0] rd_data
);

  // two copies that share the kind, logn, word counts, shift and timing of every command, while
  // addresses, bounds and the memory data they read are free in each copy
  logic [1:0] cmd_ready;
  logic [1:0] done_valid;
  rf_ntru_done_t [1:0] done;
  logic [1:0] busy;
  logic [1:0][GROUP_ROWS-1:0] rd_valid;
  logic [1:0][GROUP_ROWS-1:0] wr_valid;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    row_addr_t [GROUP_ROWS-1:0] rd_row;
    row_addr_t [GROUP_ROWS-1:0] wr_row;
    row_t [GROUP_ROWS-1:0] wr_data;

    rf_ntru_msub u_msub (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .cmd_valid(cmd_valid),
        .cmd_ready(cmd_ready[c]),
        .cmd(cmd[c]),
        .done_valid(done_valid[c]),
        .done(done[c]),
        .busy(busy[c]),
        .rd_valid(rd_valid[c]),
        .rd_row(rd_row),
        .rd_data(rd_data[c]),
        .wr_valid(wr_valid[c]),
        .wr_row(wr_row),
        .wr_data(wr_data)
    );
  end

  localparam int unsigned QUOTIENT_LEMMA_W = WORDS_W + 1;
  localparam int unsigned COUNT_W = 16;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (cmd_valid) begin
      assume (msub_op(cmd[0].op) && cmd[1].op == cmd[0].op);
      assume (32'(cmd[0].logn) == LOGN && cmd[1].logn == cmd[0].logn);
      assume (cmd[0].words == cmd[1].words && cmd[0].words2 == cmd[1].words2);
      assume (cmd[0].words != '0 && 32'(cmd[0].words) <= WORDS_LIMIT);
      assume (cmd[0].words2 != '0 && 32'(cmd[0].words2) <= WORDS_LIMIT);
      assume (cmd[0].shift == cmd[1].shift);
      for (int c = 0; c < 2; c++) begin
        assume (cmd[c].shift <= cmd[c].bits && 32'(cmd[c].bits) < DIGIT_W * 32'(cmd[c].words));
      end
    end
  end

  // reference: cycles since the accepted command
  logic [COUNT_W-1:0] elapsed;
  rf_ntru_op_e op_q;
  words_t words_q;
  words_t words2_q;
  logic [BITS_W-1:0] shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed <= '0;
      op_q <= NTRU_MSUB;
      words_q <= '0;
      words2_q <= '0;
      shift_q <= '0;
    end else begin
      if (cmd_valid && cmd_ready[0]) begin
        elapsed <= COUNT_W'(1);
        op_q <= cmd[0].op;
        words_q <= cmd[0].words;
        words2_q <= cmd[0].words2;
        shift_q <= cmd[0].shift;
      end else if (busy[0]) begin
        elapsed <= elapsed + COUNT_W'(1);
      end
    end
  end

  // checks
  always_comb begin
    if (started && rst_n) begin
      assert (done_valid[0] == done_valid[1]);
      assert (cmd_ready[0] == cmd_ready[1]);
      assert (busy[0] == busy[1]);
      assert (rd_valid[0] == rd_valid[1]);
      assert (wr_valid[0] == wr_valid[1]);
      assert ($countones({rd_valid[0], wr_valid[0]}) <= 1);
      if (done_valid[0] && !flush) begin
        assert (32'(elapsed) == op_cycles(op_q, LOGN, 32'(words_q), 32'(words2_q), 32'(shift_q)));
      end
    end
  end

  // invariants of each copy at logn 2, where a row is the whole polynomial and every slot takes
  // one period: the control state is a function of the cycles since the command, so that
  // induction closes
  localparam int unsigned READ_AT = MSUB_READ_AT;

  // encodings of the sequencer states of rf_ntru_msub
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_SETUP = 3'd1;
  localparam logic [2:0] STATE_KLOAD = 3'd2;
  localparam logic [2:0] STATE_RUN = 3'd3;
  localparam logic [2:0] STATE_DRAIN = 3'd4;
  localparam int unsigned SUBTRACT_AT = MSUB_SUBTRACT_AT;

  logic load;
  logic [COUNT_W-1:0] slots_expected;
  logic [COUNT_W-1:0] run_start;
  logic [COUNT_W-1:0] reads_done;
  logic [COUNT_W-1:0] subtracts_done;
  logic [QUOTIENT_LEMMA_W-1:0] quotient_expected;

  assign load = op_q == NTRU_MSUB;
  assign slots_expected = COUNT_W'(msub_slots(op_q, 32'(words_q), 32'(words2_q), 32'(shift_q)));
  assign run_start = load ? COUNT_W'(9) : COUNT_W'(5);
  assign quotient_expected = QUOTIENT_LEMMA_W'((32'(shift_q) * 32'd16913) >> 19);

  // words of y read and subtracted so far, counted from the last cycle of each slot
  function automatic logic [COUNT_W-1:0] passed(logic [COUNT_W-1:0] cycle,
                                                logic [COUNT_W-1:0] start, int unsigned offset,
                                                logic [COUNT_W-1:0] slots);
    int signed distance;
    distance = int'(cycle) - int'(start) - int'(offset) - 4;
    if (distance < 0) return '0;
    if (distance / 4 + 1 >= int'(slots)) return slots;
    return COUNT_W'(distance / 4 + 1);
  endfunction

  assign reads_done = passed(elapsed, run_start, READ_AT, slots_expected);
  assign subtracts_done = passed(elapsed, run_start, SUBTRACT_AT, slots_expected);

  for (genvar c = 0; c < 2; c++) begin : g_lemma
    always_comb begin
      if (started && rst_n) begin
        if (g_copy[c].u_msub.state != STATE_IDLE) begin
          assert (msub_op(op_q) && words_q != '0 && 32'(words_q) <= WORDS_LIMIT);
          assert (words2_q != '0 && 32'(words2_q) <= WORDS_LIMIT);
          assert (shift_q <= g_copy[c].u_msub.op_q.bits);
          assert (32'(g_copy[c].u_msub.op_q.bits) < DIGIT_W * 32'(words_q));
          assert (g_copy[c].u_msub.op_q.op == op_q && g_copy[c].u_msub.op_q.words == words_q);
          assert (g_copy[c].u_msub.op_q.words2 == words2_q && g_copy[c].u_msub.op_q.shift == shift_q);
          assert (32'(g_copy[c].u_msub.op_q.logn) == LOGN);
          assert (g_copy[c].u_msub.quotient == quotient_expected);
        end
        if (g_copy[c].u_msub.state == STATE_IDLE) begin
          assert (g_copy[c].u_msub.event_pipe == '0);
        end
        if (g_copy[c].u_msub.state == STATE_SETUP || g_copy[c].u_msub.state == STATE_KLOAD) begin
          assert (g_copy[c].u_msub.slot == '0 && g_copy[c].u_msub.period == '0);
          assert (g_copy[c].u_msub.group == '0 && g_copy[c].u_msub.load_period == '0);
        end
        if (g_copy[c].u_msub.state == STATE_SETUP) begin
          assert (elapsed == COUNT_W'(1) + COUNT_W'(g_copy[c].u_msub.phase));
          assert (g_copy[c].u_msub.event_pipe == '0);
          assert (g_copy[c].u_msub.update_slot == '0 && g_copy[c].u_msub.update_group == '0);
          assert (!g_copy[c].u_msub.read_q.final_word && !g_copy[c].u_msub.read_q.outside);
          assert (!g_copy[c].u_msub.write_final && !g_copy[c].u_msub.write_outside);
        end
        if (g_copy[c].u_msub.state >= STATE_KLOAD || (g_copy[c].u_msub.state == STATE_SETUP && g_copy[c].u_msub.phase != '0)) begin
          assert (32'(g_copy[c].u_msub.rows) == 1 && 32'(g_copy[c].u_msub.product_periods) == 1);
          assert (32'(g_copy[c].u_msub.load_periods) == (load ? 1 : 0));
          assert (32'(g_copy[c].u_msub.slots) == 32'(slots_expected));
        end
        if (g_copy[c].u_msub.state == STATE_KLOAD) begin
          assert (load && elapsed == COUNT_W'(5) + COUNT_W'(g_copy[c].u_msub.phase));
          assert (g_copy[c].u_msub.load_period == '0 && g_copy[c].u_msub.event_pipe == '0);
          assert (g_copy[c].u_msub.update_slot == '0 && g_copy[c].u_msub.update_group == '0);
          assert (!g_copy[c].u_msub.read_q.final_word && !g_copy[c].u_msub.read_q.outside);
          assert (!g_copy[c].u_msub.write_final && !g_copy[c].u_msub.write_outside);
        end
        if (g_copy[c].u_msub.state == STATE_RUN) begin
          assert (32'(elapsed) == 32'(run_start) + 4 * 32'(g_copy[c].u_msub.slot) + 32'(g_copy[c].u_msub.phase));
          assert (g_copy[c].u_msub.period == '0 && g_copy[c].u_msub.group == '0);
          assert (32'(g_copy[c].u_msub.slot) < 32'(slots_expected));
        end
        if (g_copy[c].u_msub.state == STATE_DRAIN) begin
          assert (32'(elapsed) >= 32'(run_start) + 4 * 32'(slots_expected));
          assert (32'(elapsed) <= 32'(run_start) + 4 * 32'(slots_expected) + 15);
        end
        if (g_copy[c].u_msub.state >= STATE_RUN) begin
          for (int k = 0; k < MSUB_WRITE_AT; k++) begin
            int signed distance;
            distance = int'(elapsed) - k - int'(run_start) - 4;
            assert (g_copy[c].u_msub.event_pipe[k] ==
                    (distance >= 0 && distance % 4 == 0 && distance / 4 < int'(slots_expected)));
          end
          assert (32'(g_copy[c].u_msub.update_slot) == ((reads_done == slots_expected) ? 0 : 32'(reads_done)));
          assert (32'(g_copy[c].u_msub.update_group) == ((reads_done == slots_expected) ? 1 : 0));
          assert (g_copy[c].u_msub.read_q.final_word == (reads_done == slots_expected));
          assert (g_copy[c].u_msub.read_q.outside ==
                  (reads_done != 0 && 32'(quotient_expected) + 32'(reads_done) - 1 >= 32'(words_q)));
          assert (g_copy[c].u_msub.write_final == (subtracts_done == slots_expected));
          assert (g_copy[c].u_msub.write_outside ==
                  (subtracts_done != 0 && 32'(quotient_expected) + 32'(subtracts_done) - 1 >= 32'(words_q)));
        end
      end
    end
  end

  // both operations can finish
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (done_valid[0] && done[0].op == NTRU_MSUB);
      cover (done_valid[0] && done[0].op == NTRU_SUBSH);
    end
  end

endmodule
