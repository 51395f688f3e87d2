module rf_ntru_babai #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type start_t = rf_ntru_pkg::rf_ntru_reduce_t,
    parameter type done_t = rf_ntru_pkg::rf_ntru_reduce_done_t,
    parameter type cmd_t = rf_ntru_pkg::rf_ntru_cmd_t,
    parameter type core_done_t = rf_ntru_pkg::rf_ntru_done_t,
    parameter type pass_t = rf_pkg::rf_pass_cmd_t,
    parameter type pass_done_t = rf_pkg::rf_pass_done_t,
    parameter type coef_t = rf_pkg::rf_coef_beat_t,
    parameter type trace_t = rf_ntru_pkg::rf_ntru_trace_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic   start_valid,
    output logic   start_ready,
    input  start_t start,
    output logic   done_valid,
    output done_t  done,

    output logic core_cmd_valid,
    input logic core_cmd_ready,
    output cmd_t core_cmd,
    input logic core_done_valid,
    input core_done_t core_done,

    output logic row_valid,
    input logic row_ready,
    output logic row_write,
    output rf_ntru_pkg::row_addr_t row_addr,
    output rf_ntru_pkg::row_t row_wdata,
    // the reduction only writes rows
    /* verilator lint_off UNUSEDSIGNAL */
    input logic row_rvalid,
    input rf_ntru_pkg::row_t row_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic pass_valid,
    input logic pass_ready,
    output pass_t pass_cmd,
    input logic pass_done_valid,
    input pass_done_t pass_done,

    input  logic  k_valid,
    output logic  k_ready,
    input  coef_t k,

    output logic   trace_valid,
    output trace_t trace
);

  import rf_ntru_pkg::*;

  localparam int unsigned WINDOW_WORDS = 10;
  localparam int unsigned STEP_BITS = 25;
  localparam int unsigned SLACK_BITS = 10;
  // floor(b / 31) = (b * 33826) >> 20 for every b below 34,952, because 31 * 33826 = 2^20 + 30
  localparam int unsigned RECIP_SHIFT = 20;
  localparam int unsigned PRODUCT_W = BITS_W + RECIP_SHIFT - 4;
  localparam int unsigned EXP_W = BITS_W + 2;
  localparam int unsigned F64_BIAS = 1023;
  localparam rf_pkg::rf_f64_t F64_ONE = 64'h3ff0_0000_0000_0000;
  localparam int unsigned PARAM_CYCLES = 4;
  localparam int unsigned SLOT_LOG = CFG.max_logn - 1;
  localparam int unsigned COEF_W = rf_pkg::RF_LOGN_LIMIT + 1;
  localparam int unsigned OPEN_W = 4;
  localparam logic [7:0] TAG_STORE = 8'h80;
  localparam int unsigned GROUP_W = $clog2(ROW_WORDS);

  typedef logic [BITS_W-1:0] bits_t;
  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic [COEF_W-1:0] coef_index_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PARAM,
    ST_ALIGN,
    ST_FIRST,
    ST_FIRST_WAIT,
    ST_SECOND,
    ST_PASSES,
    ST_DRAIN,
    ST_MSUB_F,
    ST_MSUB_G,
    ST_STEP_END
  } state_e;

  // work-memory slots of 2^(max_logn - 1) complex entries
  typedef enum logic [2:0] {
    SLOT_SMALL_F = 3'd0,
    SLOT_SMALL_G = 3'd1,
    SLOT_INVERSE = 3'd2,
    SLOT_BIG_F   = 3'd3,
    SLOT_BIG_G   = 3'd4
  } slot_e;

  typedef enum logic [1:0] {
    SCALAR_NONE,
    SCALAR_ONE,
    SCALAR_EXP
  } scalar_e;

  typedef struct packed {
    rf_pkg::rf_pass_op_e op;
    slot_e a;
    slot_e b;
    slot_e y;
    scalar_e scalar;
    logic transform;
    logic last;
  } entry_t;

  // pass lists of the depth prologue and of a step
  localparam int unsigned PASS_INDEX_W = 4;
  localparam logic [PASS_INDEX_W-1:0] PASS_FIRST = 4'd0;
  localparam logic [PASS_INDEX_W-1:0] PASS_SECOND = 4'd1;

  // the scalar, the transform bit and the end of a list follow from the operation
  function automatic entry_t pass_entry(rf_pkg::rf_pass_op_e op, slot_e a, slot_e b, slot_e y);
    entry_t e;
    e.op = op;
    e.a = a;
    e.b = b;
    e.y = y;
    e.scalar = (op == rf_pkg::RF_PASS_RDIV) ? SCALAR_ONE :
        (op == rf_pkg::RF_PASS_STORE_K) ? SCALAR_EXP : SCALAR_NONE;
    e.transform = op == rf_pkg::RF_PASS_FFT || op == rf_pkg::RF_PASS_IFFT;
    e.last = op == rf_pkg::RF_PASS_RDIV || op == rf_pkg::RF_PASS_STORE_K;
    return e;
  endfunction

  function automatic entry_t entry_of(logic prologue, logic [PASS_INDEX_W-1:0] index);
    if (prologue) begin
      unique case (index)
        4'd0: return pass_entry(rf_pkg::RF_PASS_LOAD_F64, SLOT_SMALL_F, SLOT_SMALL_F, SLOT_SMALL_F);
        4'd1: return pass_entry(rf_pkg::RF_PASS_LOAD_F64, SLOT_SMALL_G, SLOT_SMALL_G, SLOT_SMALL_G);
        4'd2: return pass_entry(rf_pkg::RF_PASS_FFT, SLOT_SMALL_F, SLOT_SMALL_F, SLOT_SMALL_F);
        4'd3: return pass_entry(rf_pkg::RF_PASS_FFT, SLOT_SMALL_G, SLOT_SMALL_G, SLOT_SMALL_G);
        4'd4: return pass_entry(rf_pkg::RF_PASS_NORM2, SLOT_SMALL_F, SLOT_SMALL_G, SLOT_BIG_F);
        default: return pass_entry(rf_pkg::RF_PASS_RDIV, SLOT_BIG_F, SLOT_BIG_F, SLOT_INVERSE);
      endcase
    end
    unique case (index)
      4'd0: return pass_entry(rf_pkg::RF_PASS_LOAD_F64, SLOT_BIG_F, SLOT_BIG_F, SLOT_BIG_F);
      4'd1: return pass_entry(rf_pkg::RF_PASS_LOAD_F64, SLOT_BIG_G, SLOT_BIG_G, SLOT_BIG_G);
      4'd2: return pass_entry(rf_pkg::RF_PASS_FFT, SLOT_BIG_F, SLOT_BIG_F, SLOT_BIG_F);
      4'd3: return pass_entry(rf_pkg::RF_PASS_FFT, SLOT_BIG_G, SLOT_BIG_G, SLOT_BIG_G);
      4'd4: return pass_entry(rf_pkg::RF_PASS_CMULJ, SLOT_BIG_F, SLOT_SMALL_F, SLOT_BIG_F);
      4'd5: return pass_entry(rf_pkg::RF_PASS_CMULJ, SLOT_BIG_G, SLOT_SMALL_G, SLOT_BIG_G);
      4'd6: return pass_entry(rf_pkg::RF_PASS_ADD, SLOT_BIG_F, SLOT_BIG_G, SLOT_BIG_F);
      4'd7: return pass_entry(rf_pkg::RF_PASS_VSCALE, SLOT_BIG_F, SLOT_INVERSE, SLOT_BIG_F);
      4'd8: return pass_entry(rf_pkg::RF_PASS_IFFT, SLOT_BIG_F, SLOT_BIG_F, SLOT_BIG_F);
      default: return pass_entry(rf_pkg::RF_PASS_STORE_K, SLOT_BIG_F, SLOT_BIG_F, SLOT_BIG_F);
    endcase
  endfunction

  function automatic logic [rf_pkg::RF_WADDR_W-1:0] slot_addr(slot_e slot);
    return rf_pkg::RF_WADDR_W'(slot) << SLOT_LOG;
  endfunction

  // shift-add form of b * 33826, in two halves so that each cycle holds one add
  function automatic logic [PRODUCT_W-1:0] recip_high(bits_t b);
    return (PRODUCT_W'(b) << 15) + (PRODUCT_W'(b) << 10);
  endfunction

  function automatic logic [PRODUCT_W-1:0] recip_low(bits_t b);
    return (PRODUCT_W'(b) << 5) + (PRODUCT_W'(b) << 1);
  endfunction

  function automatic words_t words_of(logic [PRODUCT_W-1:0] high, logic [PRODUCT_W-1:0] low);
    logic [PRODUCT_W-1:0] sum;
    sum = high + low;
    return words_t'(sum >> RECIP_SHIFT) + words_t'(1);
  endfunction

  // 31 (w - min(10, w)), the exponent of the dropped low words
  function automatic bits_t dropped_bits(words_t w);
    words_t above;
    above = (w > words_t'(WINDOW_WORDS)) ? w - words_t'(WINDOW_WORDS) : '0;
    return (bits_t'(above) << 5) - bits_t'(above);
  endfunction

  state_e state;
  logic cycle_odd;
  logic pad;
  logic padding;
  logic prologue;
  // lo and lift_bits are read from the start command only
  /* verilator lint_off UNUSEDSIGNAL */
  start_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] logm;
  bits_t fg_drop;

  // step parameters
  logic [REDUCE_STEP_W-1:0] step;
  bits_t bound;
  bits_t shift;
  bits_t bound_next;
  words_t words_now;
  words_t words_next;
  exp_t exponent;
  bits_t drop_now;
  logic [PRODUCT_W-1:0] recip_now_high;
  logic [PRODUCT_W-1:0] recip_now_low;
  logic [PRODUCT_W-1:0] recip_next_high;
  logic [PRODUCT_W-1:0] recip_next_low;
  logic [$clog2(PARAM_CYCLES)-1:0] param_count;
  logic last_step;

  // pass and core issue
  logic [PASS_INDEX_W-1:0] pass_index;
  // the transform bit of an entry is read through next_index
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pass_fire;
  logic pass_sent;
  logic [OPEN_W-1:0] passes_open;
  logic core_fire;
  logic core_sent;
  logic core_open;
  logic factor_flag;
  logic size_flag;
  logic passes_idle;
  logic core_idle;

  // factor collection
  logic collecting;
  logic [GROUP_W-1:0] group_pos;
  logic [GROUP_W-1:0] group_end;
  coef_index_t k_count;
  coef_index_t degree;
  row_addr_t plane_rows;
  word_t [ROW_WORDS-1:0] k_words;
  row_t row_low;
  row_t row_top;
  row_addr_t row_low_addr;
  logic [1:0] rows_pending;
  logic k_fire;
  logic group_full;
  logic k_done;

  assign logm = job.logn - job.depth;
  assign degree = coef_index_t'(1) << logm;
  assign plane_rows = (logm >= 4'd2) ? row_addr_t'(1) << (logm - 4'd2) : row_addr_t'(1);
  assign group_end = (logm >= 4'd2) ? GROUP_W'(ROW_WORDS - 1) : GROUP_W'(1);
  assign last_step = shift == '0;

  // a depth whose prologue did not wait for its even cycle waits one cycle before its last
  // trace and its completion instead, so the depth takes the same count from any start cycle
  assign padding = pad && ((state == ST_STEP_END && (size_flag || last_step)) ||
                           (state == ST_DRAIN && !prologue && factor_flag && passes_idle &&
                            core_idle && k_done));
  assign passes_idle = passes_open == '0;
  assign core_idle = !core_open;
  assign start_ready = state == ST_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_odd <= 1'b0;
    else cycle_odd <= !cycle_odd;
  end

  // pass issue

  assign entry = entry_of(prologue, pass_index);

  always_comb begin
    pass_valid = 1'b0;
    unique case (state)
      ST_FIRST, ST_SECOND: pass_valid = !pass_sent;
      ST_PASSES: pass_valid = 1'b1;
      default: ;
    endcase
  end

  assign pass_fire = pass_valid && pass_ready;

  always_comb begin
    pass_cmd = '0;
    pass_cmd.op = entry.op;
    pass_cmd.logn = logm;
    pass_cmd.src_a = rf_pkg::RF_SRC_WORK;
    pass_cmd.src_b = rf_pkg::RF_SRC_WORK;
    pass_cmd.src_c = rf_pkg::RF_SRC_WORK;
    pass_cmd.dst_sel = rf_pkg::RF_SRC_WORK;
    pass_cmd.a = slot_addr(entry.a);
    pass_cmd.b = slot_addr(entry.b);
    pass_cmd.y0 = slot_addr(entry.y);
    unique case (entry.scalar)
      SCALAR_ONE: pass_cmd.scalar = F64_ONE;
      SCALAR_EXP: pass_cmd.scalar = {1'b0, 11'(EXP_W'(F64_BIAS) - exponent), 52'b0};
      default: pass_cmd.scalar = '0;
    endcase
    pass_cmd.tag = (entry.op == rf_pkg::RF_PASS_STORE_K) ? TAG_STORE : 8'(pass_index);
  end

  // the transforms of logm 1 leave their single entry unchanged, so they are not issued
  function automatic logic [PASS_INDEX_W-1:0] next_index(logic [PASS_INDEX_W-1:0] index,
                                                         logic prologue_list, logic [3:0] log_m);
    logic [PASS_INDEX_W-1:0] index_next;
    index_next = index + 4'd1;
    if (log_m == 4'd1 && entry_of(prologue_list, index + 4'd1).transform) begin
      index_next = entry_of(prologue_list, index + 4'd2).transform ? index + 4'd3 : index + 4'd2;
    end
    return index_next;
  endfunction

  // core commands

  always_comb begin
    core_cmd_valid = 1'b0;
    unique case (state)
      ST_FIRST, ST_MSUB_F, ST_MSUB_G: core_cmd_valid = !core_sent;
      ST_SECOND: core_cmd_valid = pass_sent && !core_sent;
      default: ;
    endcase
  end

  assign core_fire = core_cmd_valid && core_cmd_ready;

  always_comb begin
    core_cmd = '0;
    core_cmd.logn = logm;
    unique case (state)
      ST_MSUB_F, ST_MSUB_G: begin
        core_cmd.op = NTRU_MSUB;
        core_cmd.y = (state == ST_MSUB_F) ? job.base_F : job.base_G;
        core_cmd.a = (state == ST_MSUB_F) ? job.base_f : job.base_g;
        core_cmd.b = job.base_k;
        core_cmd.words = words_now;
        core_cmd.words2 = job.fg_words;
        core_cmd.shift = shift;
        core_cmd.bits = bound_next;
      end
      default: begin
        core_cmd.op = NTRU_APPROX;
        if (prologue) begin
          core_cmd.a = (state == ST_SECOND) ? job.base_g : job.base_f;
          core_cmd.words = job.fg_words;
        end else begin
          core_cmd.a = (state == ST_SECOND) ? job.base_G : job.base_F;
          core_cmd.words = words_now;
        end
      end
    endcase
  end

  // sequence

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      prologue <= 1'b0;
      job <= '0;
      fg_drop <= '0;
      step <= '0;
      bound <= '0;
      shift <= '0;
      pass_index <= '0;
      pass_sent <= 1'b0;
      core_sent <= 1'b0;
      param_count <= '0;
      pad <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
      trace_valid <= 1'b0;
      trace <= '0;
    end else if (flush) begin
      state <= ST_IDLE;
      prologue <= 1'b0;
      job <= '0;
      fg_drop <= '0;
      step <= '0;
      bound <= '0;
      shift <= '0;
      pass_index <= '0;
      pass_sent <= 1'b0;
      core_sent <= 1'b0;
      param_count <= '0;
      pad <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
      trace_valid <= 1'b0;
      trace <= '0;
    end else begin
      done_valid  <= 1'b0;
      trace_valid <= 1'b0;
      if (pass_fire) pass_sent <= 1'b1;
      if (core_fire) core_sent <= 1'b1;

      unique case (state)
        ST_IDLE: begin
          if (start_valid) begin
            job <= start;
            fg_drop <= dropped_bits(start.fg_words);
            step <= '0;
            bound <= start.lift_bits;
            shift <= start.lift_bits - start.lo;
            prologue <= 1'b1;
            pad <= 1'b1;
            state <= ST_ALIGN;
          end
        end

        ST_PARAM: begin
          param_count <= param_count + 1'b1;
          if (32'(param_count) == PARAM_CYCLES - 1) begin
            param_count <= '0;
            state <= ST_ALIGN;
          end
        end

        // rf_fft issues transform items on the parity of a cycle counter that runs from reset,
        // so every round starts on an even cycle to keep its pass timing the same
        ST_ALIGN: begin
          if (cycle_odd && prologue) pad <= 1'b0;
          if (!cycle_odd) begin
            pass_index <= PASS_FIRST;
            pass_sent <= 1'b0;
            core_sent <= 1'b0;
            state <= ST_FIRST;
          end
        end

        ST_FIRST: begin
          if ((pass_sent || pass_fire) && (core_sent || core_fire)) state <= ST_FIRST_WAIT;
        end

        ST_FIRST_WAIT: begin
          if (passes_idle && core_idle) begin
            pass_index <= PASS_SECOND;
            pass_sent <= 1'b0;
            core_sent <= 1'b0;
            state <= ST_SECOND;
          end
        end

        ST_SECOND: begin
          if (core_fire) begin
            pass_index <= next_index(PASS_SECOND, prologue, logm);
            state <= ST_PASSES;
          end
        end

        ST_PASSES: begin
          if (pass_fire) begin
            pass_index <= next_index(pass_index, prologue, logm);
            if (entry.last) state <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (padding) begin
            pad <= 1'b0;
          end else if (passes_idle && core_idle && (prologue || k_done)) begin
            core_sent <= 1'b0;
            if (prologue) begin
              prologue <= 1'b0;
              state <= ST_PARAM;
            end else if (factor_flag) begin
              done_valid <= 1'b1;
              done.result <= rf_pkg::RF_SOLVE_REDUCTION;
              done.words <= words_now;
              state <= ST_IDLE;
            end else begin
              trace_valid <= 1'b1;
              trace.kind <= TRACE_K;
              trace.depth <= job.depth;
              trace.step <= step;
              trace.base_f <= job.base_k;
              trace.base_g <= job.base_k;
              trace.words <= WORDS_W'(2);
              state <= ST_MSUB_F;
            end
          end
        end

        ST_MSUB_F: begin
          if (core_sent && core_idle) begin
            core_sent <= 1'b0;
            state <= ST_MSUB_G;
          end
        end

        ST_MSUB_G: begin
          if (core_sent && core_idle) begin
            core_sent <= 1'b0;
            state <= ST_STEP_END;
          end
        end

        ST_STEP_END: begin
          if (padding) begin
            pad <= 1'b0;
          end else if (size_flag) begin
            done_valid <= 1'b1;
            done.result <= rf_pkg::RF_SOLVE_SIZE;
            done.words <= words_next;
            state <= ST_IDLE;
          end else begin
            trace_valid  <= 1'b1;
            trace.kind   <= TRACE_STEP;
            trace.depth  <= job.depth;
            trace.step   <= step;
            trace.base_f <= job.base_F;
            trace.base_g <= job.base_G;
            trace.words  <= words_next;
            if (last_step) begin
              done_valid <= 1'b1;
              done.result <= rf_pkg::RF_SOLVE_OK;
              done.words <= words_next;
              state <= ST_IDLE;
            end else begin
              step  <= step + 1'b1;
              bound <= bound_next;
              shift <= (shift > bits_t'(STEP_BITS)) ? shift - bits_t'(STEP_BITS) : '0;
              state <= ST_PARAM;
            end
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // step parameters, formed over PARAM_CYCLES cycles from the bound and the shift

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_now_high <= '0;
      recip_now_low <= '0;
      recip_next_high <= '0;
      recip_next_low <= '0;
      bound_next <= '0;
      words_now <= '0;
      words_next <= '0;
      drop_now <= '0;
      exponent <= '0;
    end else if (flush || state == ST_IDLE) begin
      recip_now_high <= '0;
      recip_now_low <= '0;
      recip_next_high <= '0;
      recip_next_low <= '0;
      bound_next <= '0;
      words_now <= '0;
      words_next <= '0;
      drop_now <= '0;
      exponent <= '0;
    end else if (state == ST_PARAM) begin
      unique case (param_count)
        2'd0: begin
          recip_now_high <= recip_high(bound);
          recip_now_low <= recip_low(bound);
          bound_next <= (shift + bits_t'(SLACK_BITS) + job.hi < bound) ?
              shift + bits_t'(SLACK_BITS) + job.hi : bound;
        end
        2'd1: begin
          words_now <= words_of(recip_now_high, recip_now_low);
          recip_next_high <= recip_high(bound_next);
          recip_next_low <= recip_low(bound_next);
        end
        2'd2: begin
          drop_now   <= dropped_bits(words_now);
          words_next <= words_of(recip_next_high, recip_next_low);
        end
        default: exponent <= exp_t'(shift) - exp_t'(drop_now) + exp_t'(fg_drop);
      endcase
    end
  end

  // outstanding passes and core operations

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_open <= '0;
      core_open   <= 1'b0;
      factor_flag <= 1'b0;
      size_flag   <= 1'b0;
    end else if (flush) begin
      passes_open <= '0;
      core_open   <= 1'b0;
      factor_flag <= 1'b0;
      size_flag   <= 1'b0;
    end else begin
      passes_open <= passes_open + OPEN_W'(pass_fire) - OPEN_W'(pass_done_valid);
      if (core_fire) core_open <= 1'b1;
      else if (core_done_valid) core_open <= 1'b0;
      if (state == ST_PARAM || state == ST_IDLE) begin
        factor_flag <= 1'b0;
        size_flag   <= 1'b0;
      end else begin
        if (pass_done_valid && pass_done.tag == TAG_STORE && pass_done.flag) factor_flag <= 1'b1;
        if (core_done_valid && core_done.op == NTRU_MSUB && core_done.size) size_flag <= 1'b1;
      end
    end
  end

  // factors k into the two planes at base_k: the low 31-bit digit, then the sign word

  assign collecting = !prologue && (state == ST_PASSES || state == ST_DRAIN) && k_count != degree;
  assign group_full = group_pos == group_end;
  assign k_ready = collecting && !(group_full && rows_pending != '0);
  assign k_fire = k_valid && k_ready;
  assign k_done = k_count == degree && rows_pending == '0;

  assign row_valid = rows_pending != '0;
  assign row_write = 1'b1;
  assign row_addr = (rows_pending == 2'd2) ? row_low_addr : row_low_addr + plane_rows;
  assign row_wdata = (rows_pending == 2'd2) ? row_low : row_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_pos <= '0;
      k_count <= '0;
      k_words <= '0;
      row_low <= '0;
      row_top <= '0;
      row_low_addr <= '0;
      rows_pending <= '0;
    end else if (flush || state == ST_IDLE || state == ST_PARAM) begin
      group_pos <= '0;
      k_count <= '0;
      k_words <= '0;
      row_low <= '0;
      row_top <= '0;
      row_low_addr <= '0;
      rows_pending <= '0;
    end else begin
      if (row_valid && row_ready) rows_pending <= rows_pending - 1'b1;
      if (k_fire) begin
        k_count   <= k_count + 1'b1;
        group_pos <= group_full ? '0 : group_pos + 1'b1;
        if (!group_full) begin
          k_words[group_pos] <= k.value;
        end else begin
          k_words <= '0;
          rows_pending <= 2'd2;
          row_low_addr <= job.base_k + row_addr_t'(k_count >> 2);
          for (int w = 0; w < ROW_WORDS; w++) begin
            if (GROUP_W'(w) == group_pos) begin
              row_low[w] <= {1'b0, k.value[DIGIT_W-1:0]};
              row_top[w] <= {WORD_W{k.value[WORD_W-1]}};
            end else begin
              row_low[w] <= {1'b0, k_words[w][DIGIT_W-1:0]};
              row_top[w] <= (GROUP_W'(w) < group_pos) ? {WORD_W{k_words[w][WORD_W-1]}} : '0;
            end
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // cycles of a step and of the prologue: a core operation open, else a pass or a factor row
  // open, else the sequencer's own
  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned STEP_OWN_CYCLES = 13;
  localparam int unsigned PROLOGUE_OWN_CYCLES = 5;
  logic [CYCLE_W-1:0] op_elapsed;
  logic [CYCLE_W-1:0] own_cycles;
  logic round_start;
  logic refused;
  logic held;

  assign refused = (pass_valid && !pass_ready) || (core_cmd_valid && !core_cmd_ready) ||
      (row_valid && !row_ready);
  assign round_start = (state == ST_IDLE && start_valid) || (state == ST_PARAM && param_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_elapsed <= '0;
      own_cycles <= '0;
      held <= 1'b0;
    end else begin
      if (core_fire) op_elapsed <= CYCLE_W'(1);
      else op_elapsed <= op_elapsed + 1'b1;
      if (round_start) begin
        own_cycles <= CYCLE_W'(1);
        held <= 1'b0;
      end else if (!core_open && passes_idle && rows_pending == '0 &&
                   !(state == ST_ALIGN && cycle_odd) && !padding) begin
        if (refused) held <= 1'b1;
        else own_cycles <= own_cycles + 1'b1;
      end
    end
  end

  // the own share is fixed while every port takes a request in the cycle it is offered
  a_step_own :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    state == ST_STEP_END && !held && !padding |-> own_cycles == CYCLE_W'(STEP_OWN_CYCLES));
  a_prologue_own :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    state == ST_DRAIN && prologue && passes_idle && core_idle && !held |->
    own_cycles == CYCLE_W'(PROLOGUE_OWN_CYCLES));
  a_msub_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    core_done_valid && core_open && core_done.op == NTRU_MSUB |->
    op_elapsed == CYCLE_W'(op_cycles(
      NTRU_MSUB, 32'(logm), 32'(words_now), 32'(job.fg_words), 32'(shift)
  )));
  a_step_count :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    state == ST_STEP_END && !size_flag && last_step |-> step + 1'b1 == job.steps);
  a_step_limit :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    state == ST_PARAM |-> step < job.steps);
  a_words_exact :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    state == ST_FIRST && !prologue |->
    32'(words_now) * 31 > 32'(bound) && (32'(words_now) - 1) * 31 <= 32'(bound) &&
    32'(words_next) * 31 > 32'(bound_next) && (32'(words_next) - 1) * 31 <= 32'(bound_next));
  a_exponent :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    state == ST_FIRST && !prologue |-> exponent > -exp_t'(F64_BIAS) && exponent < exp_t'(F64_BIAS));
  a_start_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid && start_ready |->
    start.logn > start.depth && 32'(start.logn) <= CFG.max_logn && start.lo < start.lift_bits &&
    start.lo <= start.hi && start.steps != '0);
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pass_valid && !pass_ready |=> pass_valid && $stable(
      pass_cmd
  ));
  a_core_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    core_cmd_valid && !core_cmd_ready |=> core_cmd_valid && $stable(
      core_cmd
  ));
  a_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    row_valid && !row_ready |=> row_valid && $stable(
      row_addr
  ) && $stable(
      row_wdata
  ));
  a_pass_done_open :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pass_done_valid |-> passes_open != '0 || pass_fire);
  a_core_done_open :
  assert property (@(posedge clk) disable iff (!rst_n || flush) core_done_valid |-> core_open);
  a_one_core_op :
  assert property (@(posedge clk) disable iff (!rst_n || flush) core_cmd_valid |-> !core_open);
  a_k_expected :
  assert property (@(posedge clk) disable iff (!rst_n || flush) k_valid |-> collecting);
  a_k_last :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    k_fire |-> k.last == (k_count == degree - 1'b1));
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> state == ST_IDLE && !done_valid);
`endif

endmodule
