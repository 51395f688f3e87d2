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
  localparam int unsigned COUNT_W = 24;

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

  // invariants of each copy: the counters, the slot events in flight and the position of the
  // result stage are functions of the cycles since the command, so that induction closes
  localparam int unsigned READ_AT = MSUB_READ_AT;
  localparam int unsigned SUBTRACT_AT = MSUB_SUBTRACT_AT;
  localparam int unsigned EVENTS = MSUB_WRITE_AT;
  localparam int ROWS = (LOGN >= 2) ? (1 << (LOGN - 2)) : 1;
  localparam int PRODUCT_PERIODS = ROWS + ((LOGN >= 4) ? 1 : 0);
  localparam int LOAD_PERIODS = (LOGN >= 4) ? ROWS / 2 : ROWS;
  localparam int EARLIER = 4;

  // encodings of the sequencer states of rf_ntru_msub
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_SETUP = 3'd1;
  localparam logic [2:0] STATE_KLOAD = 3'd2;
  localparam logic [2:0] STATE_RUN = 3'd3;
  localparam logic [2:0] STATE_DRAIN = 3'd4;

  logic load;
  int slots_expected;
  int loads_expected;
  int run_start;
  int group_length;
  logic [QUOTIENT_LEMMA_W-1:0] quotient_expected;

  function automatic int slot_length(logic multiply, int slot, int words2);
    return (multiply && slot < words2) ? 4 * PRODUCT_PERIODS : 4;
  endfunction

  // cycles of the slots below a slot of a row
  function automatic int slot_start(logic multiply, int slot, int words2);
    if (!multiply) return 4 * slot;
    if (slot <= words2) return 4 * PRODUCT_PERIODS * slot;
    return 4 * (PRODUCT_PERIODS * words2 + slot - words2);
  endfunction

  assign load = op_q == NTRU_MSUB;
  assign slots_expected = int'(msub_slots(op_q, 32'(words_q), 32'(words2_q), 32'(shift_q)));
  assign loads_expected = load ? LOAD_PERIODS : 0;
  assign run_start = 5 + 4 * loads_expected;
  assign group_length = slot_start(load, slots_expected, int'(words2_q));
  assign quotient_expected = QUOTIENT_LEMMA_W'((32'(shift_q) * 32'd16913) >> 19);

  for (genvar c = 0; c < 2; c++) begin : g_lemma
    int cursor_group;
    int cursor_slot;
    int cursor_offset;
    logic [EVENTS-1:0] events_expected;
    int read_group;
    int read_slot;
    int subtract_group;
    int subtract_slot;

    // the last slot ends before the cursor, which stands in the current slot while the rows
    // run and after the last slot in the drain
    always_comb begin
      int group;
      int slot;
      int distance;
      int unread;
      int unsubtracted;
      cursor_group  = ROWS;
      cursor_slot   = 0;
      cursor_offset = int'(elapsed) - run_start - ROWS * group_length;
      if (g_copy[c].u_msub.state == STATE_RUN) begin
        cursor_group  = int'(g_copy[c].u_msub.group);
        cursor_slot   = int'(g_copy[c].u_msub.slot);
        cursor_offset = 4 * int'(g_copy[c].u_msub.period) + int'(g_copy[c].u_msub.phase);
      end
      events_expected = '0;
      unread = 0;
      unsubtracted = 0;
      group = cursor_group;
      slot = cursor_slot;
      distance = cursor_offset;
      for (int j = 0; j < EARLIER; j++) begin
        if (slot > 0) begin
          slot = slot - 1;
        end else begin
          group = group - 1;
          slot  = slots_expected - 1;
        end
        if (group >= 0) begin
          if (distance < int'(EVENTS)) events_expected[distance] = 1'b1;
          if (distance < int'(READ_AT)) unread++;
          if (distance < int'(SUBTRACT_AT)) unsubtracted++;
          distance = distance + slot_length(load, slot, int'(words2_q));
        end
      end
      read_group = cursor_group;
      read_slot = cursor_slot;
      subtract_group = cursor_group;
      subtract_slot = cursor_slot;
      for (int j = 0; j < EARLIER; j++) begin
        if (j < unread) begin
          if (read_slot > 0) read_slot = read_slot - 1;
          else begin
            read_group = read_group - 1;
            read_slot  = slots_expected - 1;
          end
        end
        if (j < unsubtracted) begin
          if (subtract_slot > 0) subtract_slot = subtract_slot - 1;
          else begin
            subtract_group = subtract_group - 1;
            subtract_slot  = slots_expected - 1;
          end
        end
      end
    end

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
          assert (g_copy[c].u_msub.group == '0 && g_copy[c].u_msub.event_pipe == '0);
          assert (g_copy[c].u_msub.update_slot == '0 && g_copy[c].u_msub.update_group == '0);
          assert (!g_copy[c].u_msub.read_q.final_word && !g_copy[c].u_msub.read_q.outside);
          assert (!g_copy[c].u_msub.write_final && !g_copy[c].u_msub.write_outside);
        end
        if (g_copy[c].u_msub.state == STATE_SETUP) begin
          assert (int'(elapsed) == 1 + int'(g_copy[c].u_msub.phase));
          assert (g_copy[c].u_msub.load_period == '0);
        end
        if (g_copy[c].u_msub.state >= STATE_KLOAD ||
            (g_copy[c].u_msub.state == STATE_SETUP && g_copy[c].u_msub.phase != '0)) begin
          assert (int'(g_copy[c].u_msub.rows) == ROWS);
          assert (int'(g_copy[c].u_msub.product_periods) == PRODUCT_PERIODS);
          assert (int'(g_copy[c].u_msub.load_periods) == loads_expected);
          assert (int'(g_copy[c].u_msub.slots) == slots_expected);
        end
        if (g_copy[c].u_msub.state == STATE_KLOAD) begin
          assert (load && int'(g_copy[c].u_msub.load_period) < loads_expected);
          assert (int'(elapsed) ==
                  5 + 4 * int'(g_copy[c].u_msub.load_period) + int'(g_copy[c].u_msub.phase));
        end
        if (g_copy[c].u_msub.state == STATE_RUN) begin
          assert (int'(g_copy[c].u_msub.group) < ROWS);
          assert (int'(g_copy[c].u_msub.slot) < slots_expected);
          assert (4 * int'(g_copy[c].u_msub.period) < slot_length(
              load, int'(g_copy[c].u_msub.slot), int'(words2_q)
          ));
          assert (int'(elapsed) == run_start + int'(g_copy[c].u_msub.group) * group_length +
                  slot_start(
              load, int'(g_copy[c].u_msub.slot), int'(words2_q)
          ) + 4 * int'(g_copy[c].u_msub.period) + int'(g_copy[c].u_msub.phase));
        end
        if (g_copy[c].u_msub.state == STATE_DRAIN) begin
          assert (cursor_offset >= 0 && cursor_offset < int'(EVENTS));
        end
        if (g_copy[c].u_msub.state >= STATE_RUN) begin
          assert (g_copy[c].u_msub.event_pipe == events_expected);
          assert (int'(g_copy[c].u_msub.update_group) == read_group);
          assert (int'(g_copy[c].u_msub.update_slot) == read_slot);
          assert (g_copy[c].u_msub.read_q.final_word == (read_group == ROWS && read_slot == 0));
          assert (g_copy[c].u_msub.read_q.outside == ((read_group > 0 || read_slot > 0) &&
                  int'(quotient_expected) + ((read_slot > 0) ? read_slot : slots_expected) - 1 >=
                  int'(words_q)));
          assert (g_copy[c].u_msub.write_final == (subtract_group == ROWS && subtract_slot == 0));
          assert (g_copy[c].u_msub.write_outside == ((subtract_group > 0 || subtract_slot > 0) &&
                  int'(quotient_expected) + ((subtract_slot > 0) ? subtract_slot : slots_expected) - 1 >=
                  int'(words_q)));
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
