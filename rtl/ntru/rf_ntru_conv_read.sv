module rf_ntru_conv_read #(
    parameter type cmd_t = rf_ntru_pkg::rf_ntru_cmd_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    /* verilator lint_off UNUSEDSIGNAL */
    // the fetch reads the bases, logn and word count of the command
    input cmd_t op,
    input rf_ntru_pkg::rf_ntru_round_t fetch,
    /* verilator lint_on UNUSEDSIGNAL */
    input rf_ntru_pkg::split_t digit_log,
    input rf_ntru_pkg::split_t word_log,
    input logic [$clog2(rf_ntru_pkg::ROUND_PERIOD)-1:0] phase,

    output logic [rf_ntru_pkg::GROUP_ROWS-1:0] rd_valid,
    output rf_ntru_pkg::row_addr_t [rf_ntru_pkg::GROUP_ROWS-1:0] rd_row,
    input rf_ntru_pkg::row_t [rf_ntru_pkg::GROUP_ROWS-1:0] rd_data,

    output rf_ntru_pkg::word_t [rf_ntru_pkg::ROUND_ITEMS-1:0] hold_group,
    output rf_ntru_pkg::row_t hold_single
);

  import rf_ntru_pkg::*;

  localparam int unsigned ITEMS = ROUND_ITEMS;
  localparam int unsigned SLOT_W = $clog2(ROUND_PERIOD);
  localparam int unsigned BLOCK_W = 3;
  localparam int unsigned SINGLE_PHASE = 4;
  localparam int unsigned READ_LATENCY = 2;

  // digit rounds read no single row and no write is in flight, so their blocks take phases
  // 5 down to 1. Other rounds read two blocks at most, in phases 5 and 3, around the single
  // row in phase 4. Every read returns by phase 7 of its round.
  localparam int unsigned LAST_READ_PHASE = 5;
  localparam int unsigned SECOND_READ_PHASE = 3;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BLOCK_W-1:0] block_t;

  // planes a round reads from its word on, at most its segments or word run
  function automatic round_index_t run_planes(round_index_t limit, words_t word, split_t run_log);
    round_index_t left;
    left = limit - round_index_t'(word);
    return (left < (round_index_t'(1) << run_log)) ? left : (round_index_t'(1) << run_log);
  endfunction

  // the run of rows of the fetched round and the row and word of each item in it

  logic digit_round;
  logic run_valid;
  row_addr_t run_row;
  round_index_t planes;
  logic [GROUP_LOG:0] run_rows;
  logic [ITEMS-1:0][ROUND_ITEM_W-1:0] item_row;
  logic [ITEMS-1:0][ROW_WORD_W-1:0] item_word;
  logic [ITEMS-1:0] item_load;
  logic single_valid;
  row_addr_t single_row;
  row_addr_t plane_shift;

  assign digit_round = fetch.kind == KIND_DIGIT;
  assign plane_shift = (op.logn >= 4'd2) ? row_addr_t'(4'(op.logn - 4'd2)) : '0;
  assign single_row  = op.b + (row_addr_t'(fetch.word) >> ROW_WORD_W);

  always_comb begin
    run_valid = 1'b0;
    run_row = row_addr_t'({fetch.group, 2'b00});
    planes = round_index_t'(1);
    single_valid = 1'b0;
    unique case (fetch.kind)
      KIND_SCALE: begin
        run_valid = 1'b1;
        run_row += op.tw;
      end
      KIND_DIGIT: begin
        run_valid = 1'b1;
        run_row += (op.op == NTRU_RESIDUE) ? op.a : op.y;
        run_row += row_addr_t'(fetch.word) << plane_shift;
        planes = run_planes(round_index_t'(op.words), fetch.word, digit_log);
      end
      KIND_DIFF: begin
        run_valid = 1'b1;
        run_row += op.a + (row_addr_t'(fetch.word) << plane_shift);
      end
      KIND_WORD: begin
        run_valid = fetch.word < op.words;
        single_valid = fetch.word < op.words;
        run_row += op.y + (row_addr_t'(fetch.word) << plane_shift);
        planes = run_planes(round_index_t'(op.words), fetch.word, word_log);
      end
      KIND_SIGN, KIND_OUT: begin
        run_valid = 1'b1;
        single_valid = 1'b1;
        run_row += op.a + (row_addr_t'(fetch.word) << plane_shift);
        planes = run_planes(round_index_t'(op.words), fetch.word, word_log);
      end
      default: ;
    endcase
    run_rows = (group_log_of(op.logn) == 3'(GROUP_LOG)) ?
        (GROUP_LOG + 1)'(GROUP_ROWS) : (GROUP_LOG + 1)'(planes << run_shift_of(op.logn));
  end

  always_comb begin
    for (int unsigned e = 0; e < ITEMS; e++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      rf_ntru_place_t place;
      /* verilator lint_on UNUSEDSIGNAL */
      round_index_t   plane;
      place = place_of(e, fetch.kind, op.logn, word_loop(fetch.kind) ? word_log : digit_log);
      plane = round_index_t'(fetch.word) + round_index_t'(place.segment);
      item_row[e] = place.row;
      item_word[e] = place.word;
      unique case (fetch.kind)
        KIND_SCALE: item_load[e] = 1'b1;
        KIND_DIGIT: begin
          item_load[e] = place.active && 32'(place.segment) < (1 << digit_log) &&
              plane < round_index_t'(op.words);
        end
        KIND_DIFF: item_load[e] = place.active && place.segment == '0;
        KIND_WORD, KIND_SIGN, KIND_OUT:
        item_load[e] = place.active && plane < round_index_t'(op.words);
        default: item_load[e] = 1'b0;
      endcase
    end
  end

  // blocks of four rows from a multiple of four take the four banks, so a run of rows is
  // read one aligned block a cycle

  logic block_read;
  block_t block;
  row_addr_t block_base;
  logic [1:0] run_offset;

  assign run_offset = run_row[1:0];
  assign block_base = row_addr_t'({run_row[ROW_ADDR_W-1:2], 2'b00}) + row_addr_t'({block, 2'b00});

  always_comb begin
    block_read = 1'b0;
    block = '0;
    if (run_valid) begin
      if (digit_round && 32'(phase) >= 1 && 32'(phase) <= LAST_READ_PHASE) begin
        block_read = 1'b1;
        block = block_t'(LAST_READ_PHASE - 32'(phase));
      end else if (!digit_round && 32'(phase) == LAST_READ_PHASE) begin
        block_read = 1'b1;
      end else if (!digit_round && 32'(phase) == SECOND_READ_PHASE) begin
        block_read = 1'b1;
        block = block_t'(1);
      end
    end
  end

  always_comb begin
    rd_valid = '0;
    rd_row   = '0;
    for (int unsigned q = 0; q < GROUP_ROWS; q++) begin
      logic [BLOCK_W+2:0] offset;
      offset = {1'b0, block, 2'(q)} - (BLOCK_W + 3)'(run_offset);
      rd_row[q] = block_base + row_addr_t'(q);
      rd_valid[q] = block_read && {1'b0, block, 2'(q)} >= (BLOCK_W + 3)'(run_offset) &&
          offset < (BLOCK_W + 3)'(run_rows);
    end
    if (single_valid && phase == slot_t'(SINGLE_PHASE)) begin
      rd_valid[0] = 1'b1;
      rd_row[0]   = single_row;
    end
  end

  // arrivals, two cycles after the request. A read issued in the flush cycle is dropped in the
  // idle cycle after it, so its row cannot land in a command taken in that cycle.

  logic   [READ_LATENCY-1:0] block_pipe;
  block_t [READ_LATENCY-1:0] block_index;
  logic   [READ_LATENCY-1:0] single_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_pipe  <= '0;
      block_index <= '0;
      single_pipe <= '0;
    end else if (clear) begin
      block_pipe  <= '0;
      single_pipe <= '0;
    end else begin
      block_pipe  <= {block_pipe[0], block_read};
      block_index <= {block_index[0], block};
      single_pipe <= {single_pipe[0], single_valid && phase == slot_t'(SINGLE_PHASE)};
    end
  end

  // each item takes its word from the block that holds its row; the words collect over the
  // round and move to the issue stage at its end

  word_t [ITEMS-1:0] stage;
  word_t [ITEMS-1:0] stage_next;
  row_t single_q;
  logic period_end;

  assign period_end = phase == slot_t'(ROUND_PERIOD - 1);

  always_comb begin
    stage_next = stage;
    for (int unsigned e = 0; e < ITEMS; e++) begin
      logic [BLOCK_W+1:0] place;
      place = (BLOCK_W + 2)'(run_offset) + (BLOCK_W + 2)'(item_row[e]);
      if (block_pipe[READ_LATENCY-1] && item_load[e] &&
          block_t'(place >> 2) == block_index[READ_LATENCY-1]) begin
        stage_next[e] = rd_data[place[1:0]][item_word[e]];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage <= period_end ? '0 : stage_next;
    if (period_end) hold_group <= stage_next;
    if (single_pipe[READ_LATENCY-1]) single_q <= rd_data[0];
    if (period_end) hold_single <= single_q;
    if (clear) begin
      stage <= '0;
      hold_group <= '0;
      single_q <= '0;
      hold_single <= '0;
    end
  end

`ifndef SYNTHESIS
  // a run of sixteen rows spans five aligned blocks at most, and other rounds four rows
  a_run_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_valid |-> run_rows != '0 && 32'(run_offset) + 32'(run_rows) <=
    (digit_round ? 4 * (LAST_READ_PHASE) : 8));
  a_single_alone :
  assert property (@(posedge clk) disable iff (!rst_n) single_valid |-> !digit_round);
`endif

endmodule
