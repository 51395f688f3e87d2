module rf_kgen_sample
  import rf_kgen_pkg::*;
  import rf_kgen_sample_pkg::*;
#(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type beat_t = rf_pkg::rf_byte_beat_t,
    parameter type cmd_t = rf_kgen_pkg::rf_kgen_sample_cmd_t,
    parameter type done_t = rf_kgen_pkg::rf_kgen_sample_done_t,
    parameter type read_req_t = rf_kgen_pkg::rf_kgen_read_req_t,
    parameter type read_rsp_t = rf_kgen_pkg::rf_kgen_read_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic flush,
    input  logic wipe,
    output logic wipe_done,
    output logic busy,

    input rf_pkg::rf_kg_cdt_t cdt,
    // the sampler uses the encoding width and the norm bound only
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_pkg::rf_kg_scalars_t scalars,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic start_valid,
    output logic start_ready,
    input  cmd_t start,

    input  logic  stream_valid,
    output logic  stream_ready,
    input  beat_t stream,

    output logic  done_valid,
    output done_t done,

    input  logic      read_valid,
    output logic      read_ready,
    input  read_req_t read_req,
    output logic      read_rvalid,
    output read_rsp_t read_rsp
);

  import rf_pkg::*;

  localparam int unsigned MAX_N = 1 << CFG.max_logn;
  localparam int unsigned INDEX_W = CFG.max_logn;
  localparam int unsigned TAKEN_W = $clog2(KGEN_WORDS + 1);
  localparam int unsigned POS_W = $clog2(KGEN_HALF_WORDS);
  localparam int unsigned COUNT_W = $clog2(RF_CW_KG_CDT_ENTRIES + 1);
  localparam int unsigned MAG_LIMIT = RF_CW_KG_CDT_ENTRIES << (RF_LOGN_LIMIT - RF_MIN_LOGN);
  localparam int unsigned ROW_W = 2 * RF_COEF_W;
  localparam logic [POS_W-1:0] HALF_END = '1;

  typedef enum logic [2:0] {
    SAMPLE_IDLE,
    SAMPLE_RUN,
    SAMPLE_WIPE,
    SAMPLE_WIPE_READ,
    SAMPLE_WIPE_WAIT
  } state_e;

  // word position carried down the pipeline
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic g;
    logic last_word;
    logic [INDEX_W-1:0] index;
  } ctl_t;

  // a finished coefficient and its place
  typedef struct packed {
    logic valid;
    logic g;
    logic last_word;
    logic [INDEX_W-1:0] index;
  } coef_ctl_t;

  typedef logic signed [KGEN_SAMPLE_W-1:0] sample_t;
  typedef logic signed [RF_COEF_W-1:0] coef_t;

  state_e state;
  logic [POS_W-1:0] sub_mask;
  logic [RF_COEF_W-1:0] range_limit;
  logic [31:0] norm_bound;
  logic [TAKEN_W-1:0] taken;
  logic [INDEX_W-1:0] coef_count;
  logic [INDEX_W-1:0] wipe_count;

  logic start_take;
  logic wipe_take;
  logic read_take;
  logic clear;
  logic take;
  logic [POS_W-1:0] take_pos;
  logic [POS_W-1:0] take_sub;
  logic take_last;

  assign start_ready = (state == SAMPLE_IDLE) && !flush && !wipe;
  assign start_take = start_valid && start_ready;
  assign wipe_take = wipe && (state == SAMPLE_IDLE) && !flush;
  assign clear = flush || wipe_take;

  // per-candidate settings
  function automatic logic [RF_COEF_W-1:0] limit_of(logic [3:0] bits);
    if (bits == '0) return '0;
    return (RF_COEF_W'(1) << (bits - 1'b1)) - 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_mask <= '0;
      range_limit <= '0;
      norm_bound <= '0;
    end else if (start_take) begin
      sub_mask <= POS_W'((1 << (RF_LOGN_LIMIT - 32'(start.logn))) - 1);
      range_limit <= limit_of(scalars.fg_bits);
      norm_bound <= scalars.norm_bound;
    end
  end

  // control state
  logic done_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SAMPLE_IDLE;
      wipe_count <= '0;
      wipe_done <= 1'b0;
    end else begin
      wipe_done <= 1'b0;
      if (flush) begin
        state <= SAMPLE_IDLE;
        wipe_count <= '0;
      end else begin
        unique case (state)
          SAMPLE_IDLE: begin
            if (wipe_take) begin
              state <= SAMPLE_WIPE;
              wipe_count <= '0;
            end else if (start_take) begin
              state <= SAMPLE_RUN;
            end
          end
          SAMPLE_RUN: begin
            if (done_now) state <= SAMPLE_IDLE;
          end
          SAMPLE_WIPE: begin
            wipe_count <= wipe_count + 1'b1;
            if (wipe_count == INDEX_W'(MAX_N - 1)) state <= SAMPLE_WIPE_READ;
          end
          SAMPLE_WIPE_READ: begin
            wipe_count <= '0;
            state <= SAMPLE_WIPE_WAIT;
          end
          SAMPLE_WIPE_WAIT: begin
            state <= SAMPLE_IDLE;
            wipe_done <= 1'b1;
          end
          default: state <= SAMPLE_IDLE;
        endcase
      end
    end
  end

  // word buffer
  // a beat is taken only while the candidate needs a word of it, so when a candidate ends
  // inside a beat, one word of the next candidate waits here
  logic [1:0] held;
  logic [KGEN_WORD_W-1:0] held_word[2];
  logic stream_take;
  logic stream_pair;
  logic [KGEN_WORD_W-1:0] stream_low;
  logic [KGEN_WORD_W-1:0] stream_high;
  logic [KGEN_WORD_W-1:0] take_word;

  assign stream_pair = stream.bytes == 5'd16;
  assign stream_low = stream.data[KGEN_WORD_W-1:0];
  assign stream_high = stream_pair ? stream.data[2*KGEN_WORD_W-1:KGEN_WORD_W] : '0;

  assign take = (state == SAMPLE_RUN) && !flush && (taken != TAKEN_W'(KGEN_WORDS)) &&
    ((held != 2'd0) || stream_valid);
  assign stream_ready = !flush && (state == SAMPLE_RUN) &&
    (((held == 2'd0) && (taken != TAKEN_W'(KGEN_WORDS))) ||
     ((held == 2'd1) && take && (taken != TAKEN_W'(KGEN_WORDS - 1))));
  assign stream_take = stream_valid && stream_ready;
  assign take_word = (held != 2'd0) ? held_word[0] : stream_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      held_word[0] <= '0;
      held_word[1] <= '0;
    end else if (clear) begin
      held <= '0;
      held_word[0] <= '0;
      held_word[1] <= '0;
    end else begin
      unique case (held)
        2'd0: begin
          if (stream_take) begin
            held <= {1'b0, stream_pair};
            held_word[0] <= stream_high;
          end
        end
        2'd1: begin
          if (stream_take) begin
            held <= stream_pair ? 2'd2 : 2'd1;
            held_word[0] <= stream_low;
            held_word[1] <= stream_high;
          end else if (take) begin
            held <= 2'd0;
            held_word[0] <= '0;
          end
        end
        default: begin
          if (take) begin
            held <= 2'd1;
            held_word[0] <= held_word[1];
            held_word[1] <= '0;
          end
        end
      endcase
    end
  end

  // word position
  assign take_pos  = taken[POS_W-1:0];
  assign take_sub  = take_pos & sub_mask;
  assign take_last = take_sub == sub_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= '0;
      coef_count <= '0;
    end else if (clear || start_take) begin
      taken <= '0;
      coef_count <= '0;
    end else if (take) begin
      taken <= taken + 1'b1;
      if (take_last) coef_count <= (take_pos == HALF_END) ? '0 : coef_count + 1'b1;
    end
  end

  // word register
  ctl_t ctl_word;
  logic [KGEN_WORD_W-1:0] word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_word <= '0;
      word <= '0;
    end else if (clear || !take) begin
      ctl_word <= '0;
      word <= '0;
    end else begin
      ctl_word.valid <= 1'b1;
      ctl_word.first <= take_sub == '0;
      ctl_word.last <= take_last;
      ctl_word.g <= taken[POS_W];
      ctl_word.last_word <= taken == TAKEN_W'(KGEN_WORDS - 1);
      ctl_word.index <= coef_count;
      word <= take_word;
    end
  end

  // comparison with every table entry
  ctl_t ctl_compare;
  logic [RF_CW_KG_CDT_ENTRIES-1:0] below;
  logic negative;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_compare <= '0;
      below <= '0;
      negative <= 1'b0;
    end else if (clear || !ctl_word.valid) begin
      ctl_compare <= '0;
      below <= '0;
      negative <= 1'b0;
    end else begin
      ctl_compare <= ctl_word;
      for (int unsigned i = 0; i < RF_CW_KG_CDT_ENTRIES; i++) begin
        below[i] <= word[KGEN_WORD_W-2:0] < cdt[i];
      end
      negative <= word[KGEN_WORD_W-1];
    end
  end

  // signed sample
  ctl_t ctl_sample;
  sample_t sample;
  logic [COUNT_W-1:0] magnitude;

  always_comb begin
    magnitude = '0;
    for (int unsigned i = 0; i < RF_CW_KG_CDT_ENTRIES; i++) begin
      magnitude = magnitude + COUNT_W'(below[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_sample <= '0;
      sample <= '0;
    end else if (clear || !ctl_compare.valid) begin
      ctl_sample <= '0;
      sample <= '0;
    end else begin
      ctl_sample <= ctl_compare;
      sample <= negative ? -sample_t'(magnitude) : sample_t'(magnitude);
    end
  end

  // coefficient sum
  // the sum holds through stream stalls and is cleared once its coefficient has moved on
  coef_ctl_t ctl_coef;
  coef_t coef;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_coef <= '0;
      coef <= '0;
    end else if (clear) begin
      ctl_coef <= '0;
      coef <= '0;
    end else if (ctl_sample.valid) begin
      ctl_coef.valid <= ctl_sample.last;
      ctl_coef.g <= ctl_sample.g;
      ctl_coef.last_word <= ctl_sample.last_word;
      ctl_coef.index <= ctl_sample.index;
      coef <= (ctl_sample.first ? coef_t'(0) : coef) + coef_t'(sample);
    end else begin
      ctl_coef <= '0;
      if (ctl_coef.valid) coef <= '0;
    end
  end

  // magnitude and low bit
  logic check_valid;
  logic check_last;
  logic [RF_COEF_W-1:0] coef_mag;
  logic coef_odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_last <= 1'b0;
      coef_mag <= '0;
      coef_odd <= 1'b0;
    end else if (clear || !ctl_coef.valid) begin
      check_valid <= 1'b0;
      check_last <= 1'b0;
      coef_mag <= '0;
      coef_odd <= 1'b0;
    end else begin
      check_valid <= 1'b1;
      check_last <= ctl_coef.last_word;
      coef_mag <= coef[RF_COEF_W-1] ? RF_COEF_W'(-coef) : RF_COEF_W'(coef);
      coef_odd <= coef[0];
    end
  end

  // range, parity and square
  logic square_valid;
  logic square_last;
  logic [KGEN_SQUARE_W-1:0] square;
  logic out_of_range;
  // f and g have sums of unequal parity exactly when the sum of all 2n coefficients is odd
  logic odd_total;
  logic [KGEN_MAG_W-1:0] square_in;

  // a coefficient sums at most 256 samples of magnitude 26 or less (asserted)
  assign square_in = coef_mag[KGEN_MAG_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
      square_last <= 1'b0;
      square <= '0;
    end else if (clear || !check_valid) begin
      square_valid <= 1'b0;
      square_last <= 1'b0;
      square <= '0;
    end else begin
      square_valid <= 1'b1;
      square_last <= check_last;
      square <= square_in * square_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_range <= 1'b0;
      odd_total <= 1'b0;
    end else if (clear || done_now) begin
      out_of_range <= 1'b0;
      odd_total <= 1'b0;
    end else if (check_valid) begin
      if ((coef_mag & ~range_limit) != '0) out_of_range <= 1'b1;
      odd_total <= odd_total ^ coef_odd;
    end
  end

  // squared norm
  logic norm_last;
  logic [KGEN_NORM_W-1:0] norm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_last <= 1'b0;
      norm <= '0;
    end else if (clear || done_now) begin
      norm_last <= 1'b0;
      norm <= '0;
    end else begin
      norm_last <= square_valid && square_last;
      if (square_valid) norm <= norm + KGEN_NORM_W'(square);
    end
  end

  // first failing check
  rf_kgen_reason_e reason;

  assign done_now = norm_last && !flush;

  always_comb begin
    if (out_of_range) reason = KGEN_RANGE;
    else if (!odd_total) reason = KGEN_PARITY;
    else if (norm > KGEN_NORM_W'(norm_bound)) reason = KGEN_NORM;
    else reason = KGEN_PASS;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= done_now;
      done <= '0;
      if (done_now) done.reason <= reason;
    end
  end

  // store rows, f pairs then g pairs, requests registered ahead of the RAM
  // an even coefficient waits in pair_low for its odd neighbour, so that each row is written once
  logic [RF_COEF_W-1:0] pair_low;
  logic ram_enable;
  logic ram_write;
  logic [INDEX_W-1:0] ram_addr;
  logic [ROW_W-1:0] ram_wdata;
  logic [ROW_W-1:0] ram_rdata;

  assign read_ready = (state == SAMPLE_IDLE) && !flush && !wipe;
  assign read_take  = read_valid && read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_low <= '0;
    end else if (clear || (ctl_coef.valid && ctl_coef.index[0])) begin
      pair_low <= '0;
    end else if (ctl_coef.valid) begin
      pair_low <= coef;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_enable <= 1'b0;
      ram_write  <= 1'b0;
      ram_addr   <= '0;
      ram_wdata  <= '0;
    end else begin
      ram_enable <= 1'b0;
      ram_write  <= 1'b0;
      ram_addr   <= '0;
      ram_wdata  <= '0;
      if (flush) begin
        ram_enable <= 1'b0;
      end else if (ctl_coef.valid && ctl_coef.index[0]) begin
        ram_enable <= 1'b1;
        ram_write  <= 1'b1;
        ram_addr   <= {ctl_coef.g, ctl_coef.index[INDEX_W-1:1]};
        ram_wdata  <= {coef, pair_low};
      end else if (state == SAMPLE_WIPE) begin
        ram_enable <= 1'b1;
        ram_write  <= 1'b1;
        ram_addr   <= wipe_count;
      end else if (state == SAMPLE_WIPE_READ) begin
        ram_enable <= 1'b1;
      end else if (read_take) begin
        ram_enable <= 1'b1;
        ram_addr   <= {read_req.g, read_req.index[INDEX_W-1:1]};
      end
    end
  end

  rf_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(MAX_N)
  ) u_store (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read responses
  logic [1:0] read_pending;
  logic [1:0] read_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= '0;
      read_high <= '0;
      read_rvalid <= 1'b0;
      read_rsp <= '0;
    end else if (clear) begin
      read_pending <= '0;
      read_high <= '0;
      read_rvalid <= 1'b0;
      read_rsp <= '0;
    end else begin
      read_pending <= {read_pending[0], read_take};
      read_high <= {read_high[0], read_take && read_req.index[0]};
      read_rvalid <= read_pending[1];
      read_rsp <= '0;
      if (read_pending[1]) read_rsp.value <= ram_rdata[RF_COEF_W*read_high[1]+:RF_COEF_W];
    end
  end

  assign busy = (state != SAMPLE_IDLE) || (read_pending != '0) || read_rvalid;

`ifndef SYNTHESIS
  // candidate timing: fixed from the first word plus the cycles the stream stalled
  int unsigned run_cycles;
  int unsigned stall_cycles;
  logic first_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycles   <= 0;
      stall_cycles <= 0;
      first_taken  <= 1'b0;
    end else if (clear || start_take) begin
      run_cycles   <= 0;
      stall_cycles <= 0;
      first_taken  <= 1'b0;
    end else if (state == SAMPLE_RUN) begin
      if (take) first_taken <= 1'b1;
      if (take || first_taken) run_cycles <= run_cycles + 1;
      if (first_taken && !take && taken != TAKEN_W'(KGEN_WORDS)) stall_cycles <= stall_cycles + 1;
    end
  end

  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_now |-> run_cycles == KGEN_SAMPLE_LATENCY - 1 + stall_cycles);
  a_done_after_last_word :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    take && taken == TAKEN_W'(KGEN_WORDS - 1) |-> ##KGEN_DONE_DELAY done_valid);

  // every candidate takes exactly its words
  a_word_count :
  assert property (@(posedge clk) disable iff (!rst_n) done_now |-> taken == TAKEN_W'(KGEN_WORDS));
  a_take_bound :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> taken < TAKEN_W'(KGEN_WORDS));
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);

  // handshakes
  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    start_valid && !start_ready |=> start_valid && $stable(
      start
  ));
  a_start_logn :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_take |-> start.logn >= KGEN_LOGN_W'(RF_MIN_LOGN) && start.logn <= KGEN_LOGN_W'(CFG.max_logn));
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    stream_valid && !stream_ready |=> stream_valid && $stable(
      stream
  ));
  a_stream_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid |-> stream.bytes == 5'd8 || stream.bytes == 5'd16);
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2'd2);
  a_held_between :
  assert property (@(posedge clk) disable iff (!rst_n) state != SAMPLE_RUN |-> held <= 2'd1);
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    read_valid && !read_ready |=> read_valid && $stable(
      read_req
  ));
  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> 32'(read_req.index) < MAX_N);
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    read_take |-> ##KGEN_READ_LATENCY read_rvalid);
  a_read_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> state == SAMPLE_IDLE);

  // wipe
  a_wipe_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |-> !busy && !flush);
  a_wipe_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush) wipe_take |-> ##(kgen_wipe_latency(
      CFG.max_logn
  )) wipe_done);

  // datapath bounds and the store port
  a_coef_bound :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> 32'(coef_mag) <= MAG_LIMIT);
  a_empty_take :
  assert property (@(posedge clk) disable iff (!rst_n) held == 2'd0 && stream_take |-> take);
  a_check_follows_coef :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid |-> $past(ctl_coef.valid && !clear));
  a_check_stage_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    !check_valid |-> coef_mag == '0 && !coef_odd && !check_last);
  a_index_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_coef.valid |-> 32'(ctl_coef.index) * (32'(sub_mask) + 1) < KGEN_HALF_WORDS);
  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_coef.valid |-> state == SAMPLE_RUN && !read_take);
`endif

endmodule
