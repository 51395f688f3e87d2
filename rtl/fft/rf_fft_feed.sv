module rf_fft_feed #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type dreq_t = rf_pkg::rf_fdiv_req_t,
    parameter type drsp_t = rf_pkg::rf_fdiv_rsp_t,
    parameter type coef_t = rf_pkg::rf_coef_beat_t,
    parameter type f64_t = rf_pkg::rf_f64_beat_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    // the feeder reads the feed fields of the phase
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_fft_pkg::rf_fft_phase_t phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic busy,
    output logic dropping,
    output logic flag,
    // work memory reads
    output logic mem_valid,
    output logic [rf_fft_pkg::ROW_W-1:0] mem_row,
    input logic mem_grant,
    input rf_pkg::rf_cplx_t [rf_fft_pkg::LANES-1:0] mem_rdata,
    // iterative unit
    output logic div_valid,
    input logic div_ready,
    output dreq_t div_req,
    input logic div_rsp_valid,
    input drsp_t div_rsp,
    // coefficient streams
    input logic coef_in_valid,
    output logic coef_in_ready,
    input coef_t coef_in,
    output logic coef_out_valid,
    input logic coef_out_ready,
    output coef_t coef_out,
    input logic f64_in_valid,
    output logic f64_in_ready,
    input f64_t f64_in,
    // rows of results for the pipe issue
    output logic row_valid,
    input logic row_ready,
    output rf_pkg::rf_cplx_t [rf_fft_pkg::LANES-1:0] row_data
);

  import rf_fft_pkg::*;

  localparam int unsigned LP = (CFG.fp_pipes == 2) ? 1 : 0;
  localparam int unsigned ROW_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned FILL_DEPTH = 2;
  localparam int unsigned WORD_W = 3;

  typedef rf_pkg::rf_cplx_t [LANES-1:0] row_t;

  rf_fft_feed_e mode;
  logic from_stream;
  logic from_f64;
  logic from_acc;
  logic direct;
  logic from_mem;
  logic to_stream;
  logic to_sum;
  logic to_flag;
  logic to_rows;
  logic range_check;
  logic two_words;
  logic [COUNT_W-1:0] rows_total;
  logic [COUNT_W-1:0] rows_read;
  logic [COUNT_W+1:0] words_total;
  logic [COUNT_W+1:0] words_sent;
  logic [COUNT_W+1:0] words_back;
  logic [WORD_W-1:0] words_per_row;
  logic [1:0] words_log;
  logic [WORD_W-1:0] word;
  logic [1:0] fill_pending;
  logic [$clog2(ROW_DEPTH*4+1)-1:0] words_held;
  logic [$clog2(OUT_DEPTH+1)-1:0] outs_held;
  logic active;

  logic fill_in_valid;
  logic fill_out_valid;
  logic fill_pop;
  row_t fill_row;
  logic [$clog2(FILL_DEPTH+1)-1:0] fill_count;
  logic fill_read_q;
  logic fill_room;

  logic [0:0] lane;
  logic part;
  rf_pkg::rf_f64_t word_value;
  logic out_of_range;
  logic source_valid;
  logic credit;
  logic send;
  logic rsp_take;
  logic take;
  rf_pkg::rf_f64_t result;
  logic feed_valid;
  dreq_t feed_req;
  logic accept;
  logic hold_valid;
  dreq_t hold_req;
  logic [2:0] div_inflight;
  logic [2:0] div_drop;
  row_t build;
  row_t build_next;
  logic [WORD_W-1:0] build_word;
  logic build_push;
  logic out_push;
  logic out_in_ready;
  logic row_in_ready;
  logic [$clog2(ROW_DEPTH+1)-1:0] row_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  coef_t out_beat;

  // gram-schmidt sum
  rf_pkg::rf_f64_t acc;
  logic sum_in;
  rf_pkg::rf_f64_t sum_y;
  logic [rf_fp_pkg::RF_FP_ADD_STAGES-1:0] sum_valid;

  assign mode = phase.feed;
  assign from_stream = mode inside {FFT_FEED_I2F_RE, FFT_FEED_I2F_IM};
  assign from_f64 = mode inside {FFT_FEED_F64_RE, FFT_FEED_F64_IM};
  assign from_acc = mode == FFT_FEED_ACC;
  assign direct = from_f64 || from_acc;
  assign from_mem = !from_stream && !direct;
  assign range_check = mode inside {FFT_FEED_K_RE, FFT_FEED_K_IM};
  assign to_stream = range_check || (mode inside {FFT_FEED_F2I_RE, FFT_FEED_F2I_IM});
  assign to_sum = mode == FFT_FEED_SUM;
  assign to_flag = mode == FFT_FEED_CMP;
  assign to_rows = !to_stream && !to_sum && !to_flag;
  assign two_words = mode == FFT_FEED_SQRT;
  assign rows_total = phase.count;
  assign words_log = 2'(phase.one_lane ? 0 : LP) + 2'(two_words);
  assign words_per_row = WORD_W'(1) << words_log;
  assign busy = active || fill_out_valid || fill_pending != '0 || (words_back != words_sent) ||
                coef_out_valid || sum_valid != '0;

  // row reads into a small buffer, counted against its free places
  assign mem_valid = active && from_mem && rows_read != rows_total &&
                     (32'(fill_count) + 32'(fill_pending) < FILL_DEPTH);
  assign mem_row = (phase.feed_base >> LP) + ROW_W'(rows_read);
  assign fill_in_valid = fill_read_q;

  rf_fifo #(
      .data_t(row_t),
      .DEPTH(FILL_DEPTH),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(fill_in_valid),
      .in_ready(fill_room),
      .in_data(mem_rdata),
      .out_valid(fill_out_valid),
      .out_ready(fill_pop),
      .out_data(fill_row),
      .count(fill_count)
  );

  // word order in a row: lane, then re before im
  assign lane = two_words ? 1'(word >> 1) : 1'(word);
  assign part = two_words ? word[0] : (mode inside {FFT_FEED_F2I_IM, FFT_FEED_K_IM});
  always_comb begin
    rf_pkg::rf_cplx_t entry;
    entry = fill_row[lane^phase.feed_swap];
    word_value = part ? entry.im : entry.re;
  end

  // NaN and infinities compare above the limit
  assign out_of_range = word_value[62:0] >= FFT_K_LIMIT[62:0];

  // a sum takes one division at a time, and the divider latency covers the adder
  assign credit = to_stream ? (32'(outs_held) < OUT_DEPTH) :
                  !to_rows || (32'(words_held) + 32'(words_per_row) <= (ROW_DEPTH << words_log));
  always_comb begin
    if (from_stream) source_valid = coef_in_valid;
    else if (from_f64) source_valid = f64_in_valid;
    else if (from_acc) source_valid = 1'b1;
    else source_valid = fill_out_valid;
  end
  assign feed_valid = active && credit && words_sent != words_total && source_valid;
  assign send = feed_valid && (direct || (div_ready && !hold_valid));
  assign coef_in_ready = from_stream && active && credit && words_sent != words_total && div_ready &&
                         !hold_valid;
  assign f64_in_ready = from_f64 && active && credit && words_sent != words_total;
  assign div_valid = hold_valid || (feed_valid && !direct);
  assign div_req = hold_valid ? hold_req : feed_req;
  assign accept = div_valid && div_ready;

  // a request waiting at a flush stays up until taken, and its result is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_valid <= 1'b0;
    else if (flush) hold_valid <= div_valid && !div_ready;
    else if (div_ready) hold_valid <= 1'b0;
  end

  // the held request is zeroed once the divider takes it, so no operand stays behind
  always_ff @(posedge clk) begin
    if (flush) hold_req <= (div_valid && !div_ready) ? div_req : '0;
    else if (div_ready) hold_req <= '0;
  end

  assign fill_pop = send && from_mem && (word == words_per_row - 1'b1);

  always_comb begin
    feed_req = '0;
    feed_req.tag = words_sent[7:0];
    case (mode)
      FFT_FEED_RECIP: begin
        feed_req.op = rf_pkg::RF_FDIV_DIV;
        feed_req.a  = FFT_ONE;
        feed_req.b  = word_value;
      end
      FFT_FEED_DIV, FFT_FEED_SUM: begin
        feed_req.op = rf_pkg::RF_FDIV_DIV;
        feed_req.a  = phase.scalar;
        feed_req.b  = word_value;
      end
      // an out-of-range factor is sent as zero, which gives its zero beat
      FFT_FEED_K_RE, FFT_FEED_K_IM: begin
        feed_req.op = rf_pkg::RF_FDIV_F2I_RNE;
        feed_req.a  = out_of_range ? FFT_ZERO : word_value;
      end
      FFT_FEED_CMP: begin
        feed_req.op = rf_pkg::RF_FDIV_CMP_LE;
        feed_req.a  = word_value;
        feed_req.b  = phase.scalar;
      end
      FFT_FEED_SQRT: begin
        feed_req.op = rf_pkg::RF_FDIV_SQRT;
        feed_req.a  = word_value;
      end
      FFT_FEED_F2I_RE, FFT_FEED_F2I_IM: begin
        feed_req.op = rf_pkg::RF_FDIV_F2I_RNE;
        feed_req.a  = word_value;
      end
      default: begin
        feed_req.op = rf_pkg::RF_FDIV_I2F;
        feed_req.a  = {{32{coef_in.value[31]}}, coef_in.value};
      end
    endcase
  end

  // results: rows for the pipe, beats for the coefficient stream, the sum or the flag
  assign rsp_take = div_rsp_valid && div_drop == '0;
  assign take = rsp_take || (send && direct);

  always_comb begin
    if (from_acc) result = acc;
    else if (from_f64) result = f64_in.value;
    else result = div_rsp.y;
  end
  assign dropping = div_drop != '0 || hold_valid;

  // results of operations issued before a flush are dropped by count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_inflight <= '0;
      div_drop <= '0;
    end else begin
      div_inflight <= div_inflight + 3'(accept) - 3'(div_rsp_valid);
      if (flush) begin
        div_drop <= div_inflight + 3'(accept) - 3'(div_rsp_valid) + 3'(div_valid && !div_ready);
      end else if (div_rsp_valid && div_drop != '0) begin
        div_drop <= div_drop - 1'b1;
      end
    end
  end

  assign build_push = take && to_rows && (build_word == words_per_row - 1'b1);
  assign out_push   = take && to_stream;

  always_comb begin
    out_beat = '0;
    out_beat.value = div_rsp.y[31:0];
    out_beat.last = (mode inside {FFT_FEED_F2I_IM, FFT_FEED_K_IM}) &&
                    (words_back + 1'b1 == words_total);
  end

  rf_fifo #(
      .data_t(coef_t),
      .DEPTH(OUT_DEPTH),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(out_push),
      .in_ready(out_in_ready),
      .in_data(out_beat),
      .out_valid(coef_out_valid),
      .out_ready(coef_out_ready),
      .out_data(coef_out),
      .count(out_count)
  );

  always_comb begin
    build_next = build;
    if (two_words) begin
      if (build_word[0]) build_next[1'(build_word>>1)].im = result;
      else build_next[1'(build_word>>1)].re = result;
    end else if (mode inside {FFT_FEED_I2F_IM, FFT_FEED_F64_IM}) begin
      build_next[1'(build_word)] = '{re: '0, im: result};
    end else begin
      build_next[1'(build_word)] = '{re: result, im: '0};
    end
  end

  rf_fifo #(
      .data_t(row_t),
      .DEPTH(ROW_DEPTH),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(build_push),
      .in_ready(row_in_ready),
      .in_data(build_next),
      .out_valid(row_valid),
      .out_ready(row_ready),
      .out_data(row_data),
      .count(row_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      rows_read <= '0;
      words_total <= '0;
      words_sent <= '0;
      words_back <= '0;
      word <= '0;
      build_word <= '0;
      fill_pending <= '0;
      fill_read_q <= 1'b0;
      words_held <= '0;
      outs_held <= '0;
    end else if (flush) begin
      active <= 1'b0;
      rows_read <= '0;
      words_total <= '0;
      words_sent <= '0;
      words_back <= '0;
      word <= '0;
      build_word <= '0;
      fill_pending <= '0;
      fill_read_q <= 1'b0;
      words_held <= '0;
      outs_held <= '0;
    end else if (start) begin
      active <= mode != FFT_FEED_NONE;
      rows_read <= '0;
      words_total <= (COUNT_W + 2)'(rows_total) << words_log;
      words_sent <= '0;
      words_back <= '0;
      word <= '0;
      build_word <= '0;
    end else begin
      fill_read_q <= mem_valid && mem_grant;
      if (mem_valid && mem_grant) rows_read <= rows_read + 1'b1;
      fill_pending <= fill_pending + 2'(mem_valid && mem_grant) - 2'(fill_read_q);
      if (send) begin
        words_sent <= words_sent + 1'b1;
        word <= (word == words_per_row - 1'b1) ? '0 : word + 1'b1;
      end
      if (take) begin
        words_back <= words_back + 1'b1;
        build_word <= (build_word == words_per_row - 1'b1) ? '0 : build_word + 1'b1;
      end
      if (active && words_sent == words_total && !send) active <= 1'b0;
      words_held <= words_held + $bits(
          words_held
      )'(send && to_rows) - ((row_valid && row_ready) ? $bits(
          words_held
      )'(words_per_row) : '0);
      outs_held <= outs_held + $bits(
          outs_held
      )'(send && to_stream) - $bits(
          outs_held
      )'(coef_out_valid && coef_out_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (flush) build <= '0;
    else if (take && to_rows) build <= build_next;
  end

  // sum in the order of the entries, one addition at a time
  assign sum_in = rsp_take && to_sum;

  // the adder is held clear while idle, so no operand stays in its stages
  rf_fp_add u_sum (
      .clk(clk),
      .clear(flush || (!sum_in && sum_valid == '0)),
      .a(sum_in ? acc : '0),
      .b(sum_in ? div_rsp.y : '0),
      .sub(1'b0),
      .y(sum_y)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= '0;
      acc <= '0;
    end else if (flush) begin
      sum_valid <= '0;
      acc <= '0;
    end else begin
      sum_valid <= {sum_valid[rf_fp_pkg::RF_FP_ADD_STAGES-2:0], sum_in};
      if (start && to_sum) acc <= FFT_ZERO;
      else if (sum_valid[rf_fp_pkg::RF_FP_ADD_STAGES-1]) acc <= sum_y;
    end
  end

  // flag of a factor range check or a comparison, kept over the two halves of a rounding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flag <= 1'b0;
    else if (flush) flag <= 1'b0;
    else if (start) flag <= (mode == FFT_FEED_K_IM) && flag;
    else if (send && range_check && out_of_range) flag <= 1'b1;
    else if (rsp_take && to_flag) flag <= div_rsp.y[0];
  end

`ifndef SYNTHESIS
  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_in_valid |-> fill_room);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready);
  a_row_room :
  assert property (@(posedge clk) disable iff (!rst_n) build_push |-> row_in_ready);
  a_rows_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(row_count) <= ROW_DEPTH);
  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_count) <= OUT_DEPTH);
  a_last_coef :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_in_valid && coef_in_ready && coef_in.last |->
      mode == FFT_FEED_I2F_IM && words_sent + 1'b1 == words_total);
  a_last_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_in_valid && coef_in_ready && mode == FFT_FEED_I2F_IM && words_sent + 1'b1 == words_total |->
      coef_in.last);
  a_f64_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    f64_in_valid && f64_in_ready && f64_in.last |->
      mode == FFT_FEED_F64_IM && words_sent + 1'b1 == words_total);
  a_f64_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
    f64_in_valid && f64_in_ready && mode == FFT_FEED_F64_IM && words_sent + 1'b1 == words_total |->
      f64_in.last);
  a_div_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_take |-> words_back != words_sent && div_rsp.tag == words_back[7:0]);
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_take && send && direct));
  a_sum_free :
  assert property (@(posedge clk) disable iff (!rst_n) sum_in |-> sum_valid == '0);
  a_sum_mode :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid != '0 |-> mode == FFT_FEED_SUM);
  a_div_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) div_inflight != '1);
  a_div_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    div_valid && !div_ready |=> div_valid && $stable(
      div_req
  ));
`endif

endmodule
