module rf_ntru_conv_write #(
    parameter type cmd_t = rf_ntru_pkg::rf_ntru_cmd_t
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // the write reads the bases, logn, word count and bound of the command
    input cmd_t op,
    input rf_ntru_pkg::rf_ntru_round_t store,
    input rf_ntru_pkg::rf_ntru_round_t result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [$clog2(rf_ntru_pkg::ROUND_PERIOD)-1:0] phase,
    input rf_ntru_pkg::split_t word_log,
    input rf_ntru_pkg::word_t [rf_ntru_pkg::ROUND_ITEMS-1:0] write_q,
    input rf_ntru_pkg::row_t product_row,

    output logic product_write,
    output logic [rf_ntru_pkg::GROUP_ROWS-1:0] wr_valid,
    output rf_ntru_pkg::row_addr_t [rf_ntru_pkg::GROUP_ROWS-1:0] wr_row,
    output rf_ntru_pkg::row_t [rf_ntru_pkg::GROUP_ROWS-1:0] wr_data
);

  import rf_ntru_pkg::*;

  localparam int unsigned SLOT_W = $clog2(ROUND_PERIOD);

  // the product row is written after the last word unit result of its round
  localparam int unsigned PRODUCT_PHASE = 6;

  typedef logic [SLOT_W-1:0] slot_t;

  logic [2:0] group_log;
  logic [1:0] run_shift;
  row_addr_t plane_shift;
  row_addr_t group_offset;
  words_t last_word;

  assign group_log = group_log_of(op.logn);
  assign run_shift = run_shift_of(op.logn);
  assign plane_shift = (op.logn >= 4'd2) ? row_addr_t'(4'(op.logn - 4'd2)) : '0;
  assign group_offset = row_addr_t'({store.group, 2'b00});

  // the running product: the last word of the round, written with its row

  assign last_word = (result.word + words_t'((1 << word_log) - 1) < op.words) ?
      result.word + words_t'((1 << word_log) - 1) : op.words;
  assign product_write = result.kind == KIND_WORD && result.group == '0 &&
      phase == slot_t'(PRODUCT_PHASE) && (last_word[ROW_WORD_W-1:0] == '1 || last_word == op.words);

  // rows of the stored round: its planes that exist, and below four coefficients only the n
  // words of a row, the others written as zero

  logic [1:0] write_block;
  row_addr_t write_run;
  logic [GROUP_ROWS-1:0] write_rows;
  logic [ROW_WORDS-1:0] write_words;

  assign write_block = {store.write && phase == slot_t'(1), store.write && phase == '0};

  always_comb begin
    write_run = op.y + (row_addr_t'(store.word) << plane_shift) + group_offset;
    unique case (store.kind)
      KIND_SEED: write_run = op.tw;
      KIND_SCALE: write_run = op.tw + (row_addr_t'(1) << (store.stage - 4'd2)) + group_offset;
      KIND_DIGIT, KIND_FOLD: write_run = op.y + group_offset;
      default: ;
    endcase
    for (int unsigned o = 0; o < GROUP_ROWS; o++) begin
      words_t plane;
      plane = store.word + ((group_log == 3'(GROUP_LOG)) ? '0 : words_t'(o >> run_shift));
      unique case (store.kind)
        KIND_SCALE: write_rows[o] = 1'b1;
        KIND_WORD: write_rows[o] = plane <= op.words;
        KIND_OUT: write_rows[o] = plane < op.words && bound_offset(op.bits, plane) >= 0;
        default: write_rows[o] = o < (1 << run_shift) || group_log == 3'(GROUP_LOG);
      endcase
    end
    for (int unsigned w = 0; w < ROW_WORDS; w++) write_words[w] = w < (1 << group_log);
  end

  // an aligned block in phase 0 and the rest of the run in phase 1, then product rows

  always_comb begin
    wr_valid = '0;
    wr_row   = '0;
    wr_data  = '0;
    for (int unsigned q = 0; q < GROUP_ROWS; q++) begin
      int unsigned o;
      logic second;
      second = q < 32'(write_run[1:0]);
      o = 32'(2'(q - 32'(write_run[1:0])));
      wr_row[q] = row_addr_t'({write_run[ROW_ADDR_W-1:2], 2'b00}) + row_addr_t'(q) +
          (second ? row_addr_t'(GROUP_ROWS) : '0);
      for (int unsigned w = 0; w < ROW_WORDS; w++) begin
        wr_data[q][w] = write_words[w] ? write_q[o*ROW_WORDS+w] : '0;
      end
      wr_valid[q] = write_rows[o] && write_block[second];
    end
    if (product_write) begin
      wr_valid[0] = 1'b1;
      wr_row[0]   = op.tw + (row_addr_t'(last_word) >> ROW_WORD_W);
      wr_data[0]  = product_row;
    end
  end

`ifndef SYNTHESIS
  // the product row is written in a phase without a run write
  always_comb begin
    a_product_alone : assert (!(product_write && write_block != '0));
  end
`endif

endmodule
