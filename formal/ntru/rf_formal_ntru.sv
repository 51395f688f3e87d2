module rf_formal_ntru
  import rf_ntru_pkg::*;
#(
    parameter int unsigned LOGN = 2,
    parameter int unsigned WORDS_LIMIT = 3,
    parameter bit CONV = 1'b0,
    parameter bit APPROX = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic cmd_valid,
    input rf_ntru_cmd_t [1:0] cmd,
    input row_t [1:0][GROUP_ROWS-1:0] rd_data,
    input word_t [1:0][LANES-1:0] lane_out0,
    input word_t [1:0][LANES-1:0] lane_out1,
    input logic [1:0][LANES-1:0] lane_out_valid,
    input logic mont_valid,
    input word_t [1:0] mont_a,
    input word_t [1:0] mont_b,
    input word_t [1:0] mont_p,
    input word_t [1:0] mont_p0i,
    input logic f64_ready
);

  // two copies of one sequencer that share the kind, logn, word count and timing of every
  // command but nothing else: operands, addresses, primes, bounds and the memory and lane data
  // they read are free in each copy. CONV picks rf_ntru_conv, APPROX rf_ntru_approx, whose two
  // copies also share a free stream ready, else rf_ntru_ntt and the multipliers.
  logic [1:0] cmd_ready;
  logic [1:0] done_valid;
  rf_ntru_done_t [1:0] done;
  logic [1:0] busy;
  logic [1:0] conv_ready;
  logic [1:0] conv_done_valid;
  rf_ntru_done_t [1:0] conv_done;
  logic [1:0] conv_busy;
  logic [1:0] approx_ready;
  logic [1:0] approx_done_valid;
  rf_ntru_done_t [1:0] approx_done;
  logic [1:0] approx_busy;
  logic [1:0] f64_valid;
  logic [1:0] f64_last;
  logic ntt_valid;
  logic conv_valid;
  logic approx_valid;

  assign ntt_valid = cmd_valid && !CONV && !APPROX;
  assign conv_valid = cmd_valid && CONV;
  assign approx_valid = cmd_valid && APPROX;

  for (genvar c = 0; c < 2 && !CONV && !APPROX; c++) begin : g_copy
    logic [GROUP_ROWS-1:0] rd_valid;
    row_addr_t [GROUP_ROWS-1:0] rd_row;
    logic [GROUP_ROWS-1:0] wr_valid;
    row_addr_t [GROUP_ROWS-1:0] wr_row;
    row_t [GROUP_ROWS-1:0] wr_data;
    logic [LANES-1:0] lane_valid;
    lane_mode_e lane_mode;
    word_t [LANES-1:0] lane_u;
    word_t [LANES-1:0] lane_v;
    word_t [LANES-1:0] lane_w;
    rf_ntru_prime_t lane_prime;

    rf_ntru_ntt u_ntt (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .cmd_valid(ntt_valid),
        .cmd_ready(cmd_ready[c]),
        .cmd(cmd[c]),
        .done_valid(done_valid[c]),
        .done(done[c]),
        .busy(busy[c]),
        .rd_valid(rd_valid),
        .rd_row(rd_row),
        .rd_data(rd_data[c]),
        .wr_valid(wr_valid),
        .wr_row(wr_row),
        .wr_data(wr_data),
        .lane_valid(lane_valid),
        .lane_mode(lane_mode),
        .lane_u(lane_u),
        .lane_v(lane_v),
        .lane_w(lane_w),
        .lane_prime(lane_prime),
        .lane_out_valid(lane_out_valid[c]),
        .lane_out0(lane_out0[c]),
        .lane_out1(lane_out1[c])
    );
  end

  for (genvar c = 0; c < 2 && CONV; c++) begin : g_conv
    logic [GROUP_ROWS-1:0] rd_valid;
    row_addr_t [GROUP_ROWS-1:0] rd_row;
    logic [GROUP_ROWS-1:0] wr_valid;
    row_addr_t [GROUP_ROWS-1:0] wr_row;
    row_t [GROUP_ROWS-1:0] wr_data;
    logic [LANES-1:0] lane_valid;
    lane_mode_e lane_mode;
    word_t [LANES-1:0] lane_u;
    word_t [LANES-1:0] lane_v;
    word_t [LANES-1:0] lane_w;
    rf_ntru_prime_t lane_prime;

    rf_ntru_conv u_conv (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .cmd_valid(conv_valid),
        .cmd_ready(conv_ready[c]),
        .cmd(cmd[c]),
        .done_valid(conv_done_valid[c]),
        .done(conv_done[c]),
        .busy(conv_busy[c]),
        .rd_valid(rd_valid),
        .rd_row(rd_row),
        .rd_data(rd_data[c]),
        .wr_valid(wr_valid),
        .wr_row(wr_row),
        .wr_data(wr_data),
        .lane_valid(lane_valid),
        .lane_mode(lane_mode),
        .lane_u(lane_u),
        .lane_v(lane_v),
        .lane_w(lane_w),
        .lane_prime(lane_prime),
        .lane_out_valid(lane_out_valid[c]),
        .lane_out0(lane_out0[c]),
        .lane_out1(lane_out1[c])
    );
  end

  for (genvar c = 0; c < 2 && APPROX; c++) begin : g_approx
    logic [GROUP_ROWS-1:0] rd_valid;
    row_addr_t [GROUP_ROWS-1:0] rd_row;
    rf_pkg::rf_f64_beat_t f64;

    rf_ntru_approx u_approx (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .cmd_valid(approx_valid),
        .cmd_ready(approx_ready[c]),
        .cmd(cmd[c]),
        .done_valid(approx_done_valid[c]),
        .done(approx_done[c]),
        .busy(approx_busy[c]),
        .rd_valid(rd_valid),
        .rd_row(rd_row),
        .rd_data(rd_data[c]),
        .f64_valid(f64_valid[c]),
        .f64_ready(f64_ready),
        .f64(f64)
    );

    assign f64_last[c] = f64.last;
  end

  // two multipliers started together on free operands
  logic  [1:0] mont_out_valid;
  word_t [1:0] mont_y;

  for (genvar c = 0; c < 2 && !CONV && !APPROX; c++) begin : g_mont
    rf_ntru_mont u_mont (
        .clk(clk),
        .rst_n(rst_n),
        .clear(1'b0),
        .in_valid(mont_valid),
        .a(mont_a[c]),
        .b(mont_b[c]),
        .p(mont_p[c]),
        .p0i(mont_p0i[c]),
        .out_valid(mont_out_valid[c]),
        .y(mont_y[c])
    );
  end

  if (CONV || APPROX) begin : g_ntt_off
    assign cmd_ready = '0;
    assign done_valid = '0;
    assign done = '0;
    assign busy = '0;
    assign mont_out_valid = '0;
    assign mont_y = '0;
  end
  if (!CONV) begin : g_conv_off
    assign conv_ready = '0;
    assign conv_done_valid = '0;
    assign conv_done = '0;
    assign conv_busy = '0;
  end
  if (!APPROX) begin : g_approx_off
    assign approx_ready = '0;
    assign approx_done_valid = '0;
    assign approx_done = '0;
    assign approx_busy = '0;
    assign f64_valid = '0;
    assign f64_last = '0;
  end

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (cmd_valid) begin
      assume (cmd[0].op == cmd[1].op && 32'(cmd[0].logn) == LOGN && cmd[1].logn == cmd[0].logn);
      assume (cmd[0].words == cmd[1].words);
      if (!APPROX) assume (32'(cmd[0].words) <= WORDS_LIMIT);
      if (CONV)
        assume (conv_op(cmd[0].op));
        else if (APPROX)
          assume (cmd[0].op == NTRU_APPROX && cmd[0].words != '0);
          else assume (ntt_op(cmd[0].op));
      // a residue and a centering take at least one word
      if (cmd[0].op == NTRU_RESIDUE || cmd[0].op == NTRU_CENTER) assume (cmd[0].words != '0);
      // the twiddle build starts at four coefficients
      if (LOGN < 2) assume (cmd[0].op != NTRU_TWIDDLE);
    end
  end

  // reference: cycles since the accepted command, and multiplier starts
  logic [7:0] elapsed;
  logic [7:0] conv_elapsed;
  rf_ntru_op_e op_q;
  rf_ntru_op_e conv_op_q;
  words_t words_q;
  logic [7:0] approx_elapsed;
  words_t approx_words_q;
  logic approx_stalled;
  logic [7:0] beats;
  logic [MONT_LATENCY-1:0] history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed <= '0;
      op_q <= NTRU_FWD;
      conv_elapsed <= '0;
      conv_op_q <= NTRU_TWIDDLE;
      words_q <= '0;
      approx_elapsed <= '0;
      approx_words_q <= '0;
      approx_stalled <= 1'b0;
      beats <= '0;
      history <= '0;
    end else begin
      if (cmd_valid && cmd_ready[0]) begin
        elapsed <= 8'd1;
        op_q <= cmd[0].op;
      end else if (busy[0]) begin
        elapsed <= elapsed + 8'd1;
      end
      if (conv_valid && conv_ready[0]) begin
        conv_elapsed <= 8'd1;
        conv_op_q <= cmd[0].op;
        words_q <= cmd[0].words;
      end else if (conv_busy[0]) begin
        conv_elapsed <= conv_elapsed + 8'd1;
      end
      if (approx_valid && approx_ready[0]) begin
        approx_elapsed <= 8'd1;
        approx_words_q <= cmd[0].words;
        approx_stalled <= 1'b0;
        beats <= '0;
      end else if (approx_busy[0]) begin
        approx_elapsed <= approx_elapsed + 8'd1;
        if (!f64_ready) approx_stalled <= 1'b1;
        if (f64_valid[0] && f64_ready) beats <= beats + 8'd1;
      end
      history <= {history[MONT_LATENCY-2:0], mont_valid};
    end
  end

  // checks
  always_comb begin
    if (started && rst_n) begin
      assert (done_valid[0] == done_valid[1]);
      assert (cmd_ready[0] == cmd_ready[1]);
      assert (busy[0] == busy[1]);
      if (done_valid[0] && !flush) assert (32'(elapsed) == op_cycles(op_q, LOGN));
      assert (conv_done_valid[0] == conv_done_valid[1]);
      assert (conv_ready[0] == conv_ready[1]);
      assert (conv_busy[0] == conv_busy[1]);
      if (conv_done_valid[0] && !flush) begin
        assert (32'(conv_elapsed) == op_cycles(conv_op_q, LOGN, 32'(words_q)));
      end
      assert (approx_done_valid[0] == approx_done_valid[1]);
      assert (approx_ready[0] == approx_ready[1]);
      assert (approx_busy[0] == approx_busy[1]);
      assert (f64_valid[0] == f64_valid[1]);
      if (f64_valid[0]) assert (f64_last[0] == f64_last[1]);
      // n beats, the last one marked, and the latency of the schedule without a stall
      if (f64_valid[0]) assert (f64_last[0] == (32'(beats) == (1 << LOGN) - 1));
      if (approx_done_valid[0]) assert (32'(beats) == (1 << LOGN));
      if (approx_done_valid[0] && !flush && !approx_stalled) begin
        assert (32'(approx_elapsed) == op_cycles(NTRU_APPROX, LOGN, 32'(approx_words_q)));
      end
      assert (mont_out_valid[0] == mont_out_valid[1]);
      if (!CONV && !APPROX) assert (mont_out_valid[0] == history[MONT_LATENCY-1]);
    end
  end

  // every operation can finish
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      for (int o = 0; o < 4; o++) begin
        if (CONV) begin
          if (o != 0 || LOGN >= 2) cover (conv_done_valid[0] && conv_done[0].op == rf_ntru_op_e'(o + 4));
        end else if (!APPROX) cover (done_valid[0] && done[0].op == rf_ntru_op_e'(o));
      end
      if (!CONV && !APPROX) begin
        cover (done_valid[0] && done[0].op == NTRU_NORM);
        cover (done_valid[0] && done[0].op == NTRU_LIFT);
      end
      if (APPROX) begin
        cover (approx_done_valid[0] && approx_words_q == words_t'(1) && !approx_stalled);
        cover (approx_done_valid[0] && approx_words_q > words_t'(APPROX_WORDS) && !approx_stalled);
        cover (approx_done_valid[0] && approx_stalled);
      end
    end
  end

endmodule
