module rf_ntru_conv_round #(
    parameter type cmd_t = rf_ntru_pkg::rf_ntru_cmd_t
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // the decode reads the kind, logn and word count of the command
    input cmd_t op,
    /* verilator lint_on UNUSEDSIGNAL */
    input rf_ntru_pkg::split_t digit_log,
    input rf_ntru_pkg::split_t word_log,
    input logic run,
    input rf_ntru_pkg::round_pass_t pass,
    input rf_ntru_pkg::round_gap_t gap,
    input rf_ntru_pkg::round_group_t group,
    input rf_ntru_pkg::round_index_t round,

    output rf_ntru_pkg::round_index_t round_last,
    output rf_ntru_pkg::round_group_t group_last,
    output logic pass_last,
    output rf_ntru_pkg::rf_ntru_round_t fetch
);

  import rf_ntru_pkg::*;

  logic [3:0] scale_stage;
  round_index_t words;
  round_index_t segment_rounds;
  round_index_t power_rounds;
  round_index_t digit_total;
  round_index_t word_total;
  round_index_t crt_words;

  assign scale_stage = 4'(pass) + 4'(SEED_LOG - 1);
  assign words = round_index_t'(op.words);
  assign power_rounds = round_index_t'(digit_log);
  assign segment_rounds = (words + (round_index_t'(1) << digit_log) - round_index_t'(1)) >> digit_log;
  assign digit_total = (digit_log == '0) ? words :
      (power_rounds << 1) + segment_rounds + ((op.op == NTRU_CRT) ? round_index_t'(1) : '0);
  assign crt_words = (op.op == NTRU_CRT) ? words + round_index_t'(1) : words;
  assign word_total = (crt_words + (round_index_t'(1) << word_log) - round_index_t'(1)) >> word_log;

  always_comb begin
    round_last = '0;
    group_last = (op.logn >= 4'(GROUP_LOG)) ? round_group_t'((1 << (op.logn - 4'(GROUP_LOG))) - 1) : '0;
    pass_last = 1'b1;
    unique case (op.op)
      NTRU_TWIDDLE: begin
        if (pass == '0) begin
          round_last = round_index_t'(SEED_ROUNDS - 1);
          group_last = '0;
        end else begin
          group_last = round_group_t'((1 << (pass - round_pass_t'(1))) - 1);
        end
        pass_last = 32'(scale_stage) + 1 >= 32'(op.logn);
      end
      NTRU_RESIDUE: round_last = digit_total - round_index_t'(1);
      NTRU_CRT: round_last = digit_total + word_total;
      default: round_last = (word_total << 1) - round_index_t'(1);
    endcase
  end

  // the residue chain: squarings, segment rounds from the top, then one fold round a level

  rf_ntru_round_t digit;
  round_index_t   segment_end;
  round_index_t   fold_level;

  assign segment_end = power_rounds + segment_rounds;
  assign fold_level  = round - segment_end;

  always_comb begin
    digit = '0;
    digit.group = group;
    if (digit_log == '0) begin
      digit.kind  = KIND_DIGIT;
      digit.word  = words_t'(words - round - round_index_t'(1));
      digit.first = round == '0;
      digit.write = round == round_last;
    end else if (round < power_rounds) begin
      digit.kind  = KIND_CHAIN;
      digit.stage = 4'(round);
      digit.first = round == '0;
    end else if (round < segment_end) begin
      digit.kind  = KIND_DIGIT;
      digit.word  = words_t'((segment_end - round - round_index_t'(1)) << digit_log);
      digit.first = round == power_rounds;
    end else if (fold_level < power_rounds) begin
      digit.kind  = KIND_FOLD;
      digit.stage = 4'(fold_level);
      digit.first = fold_level == '0;
      digit.last  = fold_level + round_index_t'(1) == power_rounds;
      digit.write = fold_level + round_index_t'(1) == power_rounds && op.op == NTRU_RESIDUE;
    end
  end

  // word loops: consecutive words of a coefficient from the word of the round up

  round_index_t word_round;

  assign word_round = (op.op == NTRU_CRT) ? round - digit_total - round_index_t'(1) :
      (round < word_total) ? round : round - word_total;

  always_comb begin
    fetch = '0;
    fetch.group = group;
    if (run && gap == '0) begin
      unique case (op.op)
        NTRU_TWIDDLE: begin
          if (pass != '0) begin
            fetch.kind  = KIND_SCALE;
            fetch.stage = scale_stage;
            fetch.write = 1'b1;
          end else if (32'(round) < CHAIN_ROUNDS) begin
            fetch.kind  = KIND_CHAIN;
            fetch.stage = 4'(round);
            fetch.first = round == '0;
          end else begin
            fetch.kind  = KIND_SEED;
            fetch.stage = 4'(round - round_index_t'(CHAIN_ROUNDS));
            fetch.write = round == round_last;
          end
        end
        NTRU_RESIDUE: fetch = digit;
        NTRU_CRT: begin
          if (round < digit_total) begin
            fetch = digit;
          end else if (round == digit_total) begin
            fetch.kind = KIND_DIFF;
            fetch.word = op.words;
          end else begin
            fetch.kind  = KIND_WORD;
            fetch.word  = words_t'(word_round << word_log);
            fetch.first = word_round == '0;
            fetch.write = 1'b1;
          end
        end
        default: begin
          fetch.kind  = (round < word_total) ? KIND_SIGN : KIND_OUT;
          fetch.word  = words_t'(word_round << word_log);
          fetch.first = word_round == '0;
          fetch.write = round >= word_total;
        end
      endcase
    end
  end

endmodule
