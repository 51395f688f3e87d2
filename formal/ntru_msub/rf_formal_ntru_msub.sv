module rf_formal_ntru_msub
  import rf_ntru_pkg::*;
#(
    parameter int unsigned LOGN = 2,
    parameter int unsigned WORDS_LIMIT = 3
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
  logic [7:0] elapsed;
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
        elapsed <= 8'd1;
        op_q <= cmd[0].op;
        words_q <= cmd[0].words;
        words2_q <= cmd[0].words2;
        shift_q <= cmd[0].shift;
      end else if (busy[0]) begin
        elapsed <= elapsed + 8'd1;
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

  // both operations can finish
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (done_valid[0] && done[0].op == NTRU_MSUB);
      cover (done_valid[0] && done[0].op == NTRU_SUBSH);
    end
  end

endmodule
