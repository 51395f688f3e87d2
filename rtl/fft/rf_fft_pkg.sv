package rf_fft_pkg;

  localparam int unsigned LANES = rf_pkg::RF_PIPE_LIMIT;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned ROW_W = rf_pkg::RF_WADDR_W;
  localparam int unsigned COUNT_W = rf_pkg::RF_WADDR_W + 1;
  localparam int unsigned TW_W = 11;
  localparam int unsigned STEP_W = 4;

  typedef enum logic [1:0] {
    FFT_KIND_SKIP  = 2'd0,
    FFT_KIND_PIPE  = 2'd1,
    FFT_KIND_CLEAR = 2'd2,
    FFT_KIND_FEED  = 2'd3
  } rf_fft_kind_e;

  typedef enum logic [1:0] {
    FFT_SLOT_OFF = 2'd0,
    FFT_SLOT_WORK = 2'd1,
    FFT_SLOT_REGION = 2'd2,
    FFT_SLOT_CONST = 2'd3
  } rf_fft_slot_src_e;

  // row offset of an item: i, insert0(i, k), insert0(i, k) + 2^k
  typedef enum logic [1:0] {
    FFT_PAT_LINEAR = 2'd0,
    FFT_PAT_LOW = 2'd1,
    FFT_PAT_HIGH = 2'd2
  } rf_fft_pat_e;

  typedef enum logic [2:0] {
    FFT_X_ZERO = 3'd0,
    FFT_X_SLOT = 3'd1,
    FFT_X_FEED = 3'd2,
    FFT_X_TWIDDLE = 3'd3,
    FFT_X_SCALAR = 3'd4,
    FFT_X_MERGE = 3'd5
  } rf_fft_xsel_e;

  typedef enum logic [3:0] {
    FFT_FEED_NONE   = 4'd0,
    FFT_FEED_I2F_RE = 4'd1,
    FFT_FEED_I2F_IM = 4'd2,
    FFT_FEED_RECIP  = 4'd3,
    FFT_FEED_SQRT   = 4'd4,
    FFT_FEED_F2I_RE = 4'd5,
    FFT_FEED_F2I_IM = 4'd6,
    FFT_FEED_DIV    = 4'd7,
    FFT_FEED_F64_RE = 4'd8,
    FFT_FEED_F64_IM = 4'd9,
    FFT_FEED_K_RE   = 4'd10,
    FFT_FEED_K_IM   = 4'd11,
    FFT_FEED_SUM    = 4'd12,
    FFT_FEED_ACC    = 4'd13,
    FFT_FEED_CMP    = 4'd14
  } rf_fft_feed_e;

  typedef struct packed {
    rf_fft_slot_src_e src;
    rf_fft_pat_e pat;
    logic swap;
    logic [ROW_W-1:0] base;
  } rf_fft_slot_t;

  typedef struct packed {
    logic enable;
    logic region;
    rf_fft_pat_e pat;
    logic swap;
    logic take_y1;
    logic [ROW_W-1:0] base;
  } rf_fft_dest_t;

  // one phase of a pass: every item runs the same operation
  typedef struct packed {
    rf_fft_kind_e kind;
    rf_pkg::rf_fpu_op_e op;
    logic pair_in;
    logic pair_out;
    logic gray;
    logic parity;
    logic [3:0] k;
    logic tw_enable;
    logic [3:0] tw_shift;
    logic [TW_W-1:0] tw_base;
    logic one_lane;
    logic [COUNT_W-1:0] count;
    rf_fft_slot_t [SLOTS-1:0] slot;
    rf_fft_xsel_e [SLOTS-1:0] xsel;
    rf_fft_dest_t [1:0] dest;
    rf_pkg::rf_f64_t scalar;
    rf_fft_feed_e feed;
    logic feed_swap;
    logic [ROW_W-1:0] feed_base;
    logic last;
  } rf_fft_phase_t;

  typedef struct packed {
    logic [SLOTS-1:0] slot_on;
    logic [SLOTS-1:0][ROW_W-1:0] row;
    logic [SLOTS-1:0][1:0] bank;
    logic [1:0][ROW_W-1:0] dest_row;
    logic [1:0][1:0] dest_bank;
    logic [LANES-1:0][TW_W-1:0] tw;
    logic set;
    logic last;
  } rf_fft_item_t;

  // write-back fields of an item waiting in the operand buffer
  typedef struct packed {
    logic [1:0][ROW_W-1:0] dest_row;
    logic [1:0][1:0] dest_bank;
    logic set;
    logic last;
  } rf_fft_meta_t;

  // one issued item on its way to the write port, its rows count as pending writes
  typedef struct packed {
    logic [1:0] enable;
    logic [1:0][ROW_W-1:0] row;
    logic [1:0][1:0] bank;
    logic delay;
    logic region;
    logic pair_out;
    logic one_lane;
    logic [1:0] take_y1;
    logic [1:0] swap;
    logic mark;
    logic [7:0] tag;
  } rf_fft_desc_t;

  localparam rf_pkg::rf_f64_t FFT_ONE = 64'h3ff0_0000_0000_0000;
  localparam rf_pkg::rf_f64_t FFT_ZERO = 64'h0000_0000_0000_0000;
  // 2^31 - 1, a scaled factor of this magnitude or more does not fit its word
  localparam rf_pkg::rf_f64_t FFT_K_LIMIT = 64'h41df_ffff_ffc0_0000;

  // A phase that only moves work-memory rows through the pipes may start while
  // the phase before it still writes. Feeder, clear and region-result phases
  // start and end on an empty engine.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rf_fft_chainable(rf_fft_phase_t ph);
    return ph.kind == FFT_KIND_PIPE && ph.feed == FFT_FEED_NONE && !ph.dest[0].region;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the last phase of a pass that reports the feeder flag with its completion
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rf_fft_flagged(rf_fft_phase_t ph);
    return ph.feed inside {FFT_FEED_K_IM, FFT_FEED_CMP};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // bank of a row: parity of the row index and its low bit
  function automatic logic [1:0] rf_fft_bank(logic [ROW_W-1:0] row);
    return {^row, row[0]};
  endfunction

  function automatic rf_fft_slot_src_e slot_src(rf_pkg::rf_src_e src);
    case (src)
      rf_pkg::RF_SRC_REGION: return FFT_SLOT_REGION;
      rf_pkg::RF_SRC_CONST: return FFT_SLOT_CONST;
      default: return FFT_SLOT_WORK;
    endcase
  endfunction

  function automatic rf_fft_slot_t slot_linear(rf_fft_slot_src_e src, logic [ROW_W-1:0] base,
                                               logic single);
    rf_fft_slot_t slot;
    slot.src  = src;
    slot.pat  = FFT_PAT_LINEAR;
    slot.swap = single && base[0];
    slot.base = base;
    return slot;
  endfunction

  function automatic rf_fft_dest_t dest_linear(logic region, logic [ROW_W-1:0] base, logic single,
                                               logic take_y1);
    rf_fft_dest_t dest;
    dest.enable = 1'b1;
    dest.region = region;
    dest.pat = FFT_PAT_LINEAR;
    dest.swap = single && base[0];
    dest.take_y1 = take_y1;
    dest.base = base;
    return dest;
  endfunction

  function automatic logic [COUNT_W-1:0] items_for(int unsigned size_log, int unsigned lp);
    return (size_log >= lp) ? COUNT_W'(1) << (size_log - lp) : COUNT_W'(1);
  endfunction

  // 2^(1-logn) as binary64
  function automatic rf_pkg::rf_f64_t ifft_scale(logic [3:0] logn);
    return {1'b0, 11'(11'd1024 - 11'(logn)), 52'b0};
  endfunction

  // phase `step` of a pass command, the pass ends after the phase marked last
  // (the command tag is not part of the plan)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rf_fft_phase_t rf_fft_plan(rf_pkg::rf_pass_cmd_t cmd, logic [STEP_W-1:0] step,
                                                int unsigned lp);
    rf_fft_phase_t ph;
    int unsigned logn;
    int unsigned hn_log;
    int unsigned bf_log;
    int unsigned distance;
    int unsigned stage;
    logic single;
    logic single_half;
    logic single_row;
    logic region_out;

    logn = 32'(cmd.logn);
    hn_log = (logn > 0) ? logn - 1 : 0;
    bf_log = (hn_log > 0) ? hn_log - 1 : 0;
    single = (lp == 1) && (hn_log == 0);
    single_half = (lp == 1) && (bf_log == 0);
    single_row = hn_log <= lp;
    region_out = cmd.dst_sel == rf_pkg::RF_SRC_REGION;

    ph = '0;
    ph.kind = FFT_KIND_PIPE;
    ph.op = rf_pkg::RF_FPU_PASS;
    ph.last = 1'b1;
    ph.count = items_for(hn_log, lp);
    ph.one_lane = single;
    ph.scalar = cmd.scalar;
    ph.slot[0] = slot_linear(slot_src(cmd.src_a), cmd.a, single);
    ph.slot[1] = slot_linear(slot_src(cmd.src_b), cmd.b, single);
    ph.slot[2] = slot_linear(slot_src(cmd.src_c), cmd.c, single);
    ph.slot[3] = slot_linear(FFT_SLOT_WORK, cmd.d, single);
    for (int s = 0; s < SLOTS; s++) begin
      ph.slot[s].src = FFT_SLOT_OFF;
      ph.xsel[s] = FFT_X_ZERO;
    end
    ph.dest[0] = dest_linear(region_out, cmd.y0, single, 1'b0);
    ph.dest[1] = dest_linear(1'b0, cmd.y1, single, 1'b1);
    ph.dest[1].enable = 1'b0;

    case (cmd.op)
      rf_pkg::RF_PASS_FFT, rf_pkg::RF_PASS_IFFT: begin
        if (cmd.op == rf_pkg::RF_PASS_IFFT && 32'(step) == hn_log) begin
          ph.op = rf_pkg::RF_FPU_SCALE;
          ph.slot[0].src = FFT_SLOT_WORK;
          ph.xsel[0] = FFT_X_SLOT;
          ph.xsel[2] = FFT_X_SCALAR;
          ph.scalar = ifft_scale(cmd.logn);
          ph.dest[0] = dest_linear(1'b0, cmd.a, single, 1'b0);
        end else if (logn < 2) begin
          ph.kind = FFT_KIND_SKIP;
        end else begin
          if (cmd.op == rf_pkg::RF_PASS_FFT) begin
            stage = 32'(step) + 1;
            distance = hn_log - stage;
            ph.op = rf_pkg::RF_FPU_BFLY;
            ph.tw_base = TW_W'(1 << stage);
            ph.last = stage == hn_log;
          end else begin
            stage = logn - 32'(step);
            distance = 32'(step);
            ph.op = rf_pkg::RF_FPU_IBFLY;
            ph.tw_base = TW_W'(1 << (stage - 1));
            ph.last = 1'b0;
          end
          ph.count = items_for(bf_log, lp);
          ph.one_lane = single_half;
          ph.pair_in = distance < lp;
          ph.pair_out = distance < lp;
          ph.k = (distance >= lp) ? 4'(distance - lp) : 4'd0;
          ph.gray = ph.k == 4'd0;
          ph.parity = 1'b1;
          ph.tw_enable = 1'b1;
          ph.tw_shift = 4'(distance);
          ph.slot[0] = '{FFT_SLOT_WORK, FFT_PAT_LOW, 1'b0, cmd.a};
          ph.slot[1] = '{single_row ? FFT_SLOT_OFF : FFT_SLOT_WORK, FFT_PAT_HIGH, 1'b0, cmd.a};
          ph.xsel[0] = FFT_X_SLOT;
          ph.xsel[1] = FFT_X_SLOT;
          ph.xsel[2] = FFT_X_TWIDDLE;
          ph.dest[0] = '{1'b1, 1'b0, FFT_PAT_LOW, 1'b0, 1'b0, cmd.a};
          ph.dest[1] = '{!single_row, 1'b0, FFT_PAT_HIGH, 1'b0, 1'b1, cmd.a};
        end
      end

      rf_pkg::RF_PASS_SPLIT: begin
        ph.op = rf_pkg::RF_FPU_SPLIT;
        ph.count = items_for(bf_log, lp);
        ph.one_lane = single_half;
        ph.pair_in = lp == 1;
        ph.tw_enable = 1'b1;
        ph.tw_base = TW_W'(1 << hn_log);
        ph.slot[0] = '{FFT_SLOT_WORK, FFT_PAT_LOW, 1'b0, cmd.a};
        ph.slot[1] = '{single_row ? FFT_SLOT_OFF : FFT_SLOT_WORK, FFT_PAT_HIGH, 1'b0, cmd.a};
        ph.xsel[0] = FFT_X_SLOT;
        ph.xsel[1] = FFT_X_SLOT;
        ph.xsel[2] = FFT_X_TWIDDLE;
        ph.dest[0] = dest_linear(1'b0, cmd.y0, single_half, 1'b0);
        ph.dest[1] = dest_linear(1'b0, cmd.y1, single_half, 1'b1);
      end

      rf_pkg::RF_PASS_MERGE: begin
        ph.op = rf_pkg::RF_FPU_BFLY;
        ph.count = items_for(bf_log, lp);
        ph.one_lane = single_half;
        ph.pair_out = lp == 1;
        ph.tw_enable = 1'b1;
        ph.tw_base = TW_W'(1 << hn_log);
        ph.slot[0] = slot_linear(FFT_SLOT_WORK, cmd.a, single_half);
        ph.slot[1] = slot_linear(FFT_SLOT_WORK, cmd.b, single_half);
        ph.xsel[0] = FFT_X_SLOT;
        ph.xsel[1] = FFT_X_SLOT;
        ph.xsel[2] = FFT_X_TWIDDLE;
        ph.dest[0] = '{1'b1, 1'b0, FFT_PAT_LOW, 1'b0, 1'b0, cmd.y0};
        ph.dest[1] = '{!(lp == 1 && single_row), 1'b0, FFT_PAT_HIGH, 1'b0, 1'b1, cmd.y0};
      end

      rf_pkg::RF_PASS_ADD, rf_pkg::RF_PASS_SUB, rf_pkg::RF_PASS_CMUL, rf_pkg::RF_PASS_CMULJ,
      rf_pkg::RF_PASS_NORM2: begin
        case (cmd.op)
          rf_pkg::RF_PASS_CMUL: ph.op = rf_pkg::RF_FPU_CMUL;
          rf_pkg::RF_PASS_CMULJ: ph.op = rf_pkg::RF_FPU_CMULJ;
          rf_pkg::RF_PASS_NORM2: ph.op = rf_pkg::RF_FPU_NORM2;
          default: ph.op = rf_pkg::RF_FPU_ADDSUB;
        endcase
        ph.slot[0].src = slot_src(cmd.src_a);
        ph.slot[1].src = slot_src(cmd.src_b);
        ph.xsel[0] = FFT_X_SLOT;
        ph.xsel[1] = FFT_X_SLOT;
        ph.dest[0].take_y1 = cmd.op == rf_pkg::RF_PASS_SUB;
      end

      rf_pkg::RF_PASS_SCALE, rf_pkg::RF_PASS_HALF, rf_pkg::RF_PASS_COPY: begin
        case (cmd.op)
          rf_pkg::RF_PASS_SCALE: ph.op = rf_pkg::RF_FPU_SCALE;
          rf_pkg::RF_PASS_HALF: ph.op = rf_pkg::RF_FPU_HALF;
          default: ph.op = rf_pkg::RF_FPU_PASS;
        endcase
        ph.slot[0].src = slot_src(cmd.src_a);
        ph.xsel[0] = FFT_X_SLOT;
        ph.xsel[2] = (cmd.op == rf_pkg::RF_PASS_SCALE) ? FFT_X_SCALAR : FFT_X_ZERO;
      end

      rf_pkg::RF_PASS_TB0: begin
        ph.op = rf_pkg::RF_FPU_TB0;
        ph.slot[0].src = slot_src(cmd.src_a);
        ph.slot[1].src = slot_src(cmd.src_b);
        ph.slot[2].src = slot_src(cmd.src_c);
        ph.slot[3].src = FFT_SLOT_WORK;
        for (int s = 0; s < SLOTS; s++) ph.xsel[s] = FFT_X_SLOT;
      end

      rf_pkg::RF_PASS_LDL: begin
        ph.last = 1'b0;
        ph.dest[0].region = 1'b0;
        ph.xsel[0] = FFT_X_SLOT;
        case (step)
          4'd0: begin
            ph.op = rf_pkg::RF_FPU_NORM2;
            ph.slot[0].src = slot_src(cmd.src_a);
          end
          4'd1: begin
            ph.op = rf_pkg::RF_FPU_SCALEJ;
            ph.slot[0].src = slot_src(cmd.src_a);
            ph.xsel[2] = FFT_X_FEED;
            ph.feed = FFT_FEED_RECIP;
            ph.feed_base = cmd.y0;
            ph.feed_swap = single && cmd.y0[0];
            ph.dest[0] = dest_linear(1'b0, cmd.y1, single, 1'b0);
          end
          4'd2: begin
            ph.op = rf_pkg::RF_FPU_CMUL;
            ph.slot[0] = slot_linear(slot_src(cmd.src_b), cmd.b, single);
            ph.slot[1] = slot_linear(FFT_SLOT_WORK, cmd.y1, single);
            ph.xsel[1] = FFT_X_SLOT;
            ph.dest[0] = dest_linear(1'b0, cmd.y1, single, 1'b0);
          end
          4'd3: begin
            ph.op = rf_pkg::RF_FPU_CMULJ;
            ph.slot[0] = slot_linear(FFT_SLOT_WORK, cmd.y1, single);
            ph.slot[1] = slot_linear(slot_src(cmd.src_b), cmd.b, single);
            ph.xsel[1] = FFT_X_SLOT;
          end
          4'd4: begin
            ph.op = rf_pkg::RF_FPU_ADDSUB;
            ph.slot[0] = slot_linear(slot_src(cmd.src_c), cmd.c, single);
            ph.slot[1] = slot_linear(FFT_SLOT_WORK, cmd.y0, single);
            ph.xsel[1] = FFT_X_SLOT;
            ph.dest[0].take_y1 = 1'b1;
          end
          default: begin
            ph.op = rf_pkg::RF_FPU_SCALEJ;
            ph.slot[0] = slot_linear(FFT_SLOT_WORK, cmd.y1, single);
            ph.xsel[2] = FFT_X_SCALAR;
            ph.scalar = FFT_ONE;
            ph.dest[0] = dest_linear(1'b0, cmd.y1, single, 1'b0);
            ph.last = 1'b1;
          end
        endcase
      end

      rf_pkg::RF_PASS_LEAF_NORM: begin
        ph.op = rf_pkg::RF_FPU_SCALE;
        ph.xsel[0] = FFT_X_FEED;
        ph.xsel[2] = FFT_X_SCALAR;
        ph.feed = FFT_FEED_SQRT;
        ph.feed_base = cmd.a;
        ph.feed_swap = single && cmd.a[0];
      end

      rf_pkg::RF_PASS_LOAD_INT: begin
        ph.dest[0].region = 1'b0;
        ph.feed_base = cmd.y0;
        if (step == '0) begin
          ph.op = rf_pkg::RF_FPU_PASS;
          ph.xsel[0] = FFT_X_FEED;
          ph.feed = FFT_FEED_I2F_RE;
          ph.last = 1'b0;
        end else begin
          ph.op = rf_pkg::RF_FPU_ADDSUB;
          ph.slot[0] = slot_linear(FFT_SLOT_WORK, cmd.y0, single);
          ph.xsel[0] = FFT_X_SLOT;
          ph.xsel[1] = FFT_X_FEED;
          ph.feed = FFT_FEED_I2F_IM;
        end
      end

      rf_pkg::RF_PASS_STORE_RND: begin
        ph.kind = FFT_KIND_FEED;
        ph.dest[0].enable = 1'b0;
        ph.feed_base = cmd.a;
        ph.feed_swap = single && cmd.a[0];
        ph.feed = (step == '0) ? FFT_FEED_F2I_RE : FFT_FEED_F2I_IM;
        ph.last = step != '0;
      end

      rf_pkg::RF_PASS_CLEAR: begin
        ph.kind = FFT_KIND_CLEAR;
        ph.count = items_for(logn, lp);
        ph.one_lane = (lp == 1) && (logn == 0);
        ph.slot[0] = slot_linear(FFT_SLOT_WORK, cmd.a, ph.one_lane);
        ph.dest[0].enable = 1'b0;
      end

      rf_pkg::RF_PASS_LOAD_F64: begin
        ph.dest[0] = dest_linear(1'b0, cmd.a, single, 1'b0);
        if (step == '0) begin
          ph.xsel[0] = FFT_X_FEED;
          ph.feed = FFT_FEED_F64_RE;
          ph.last = 1'b0;
        end else begin
          ph.slot[0] = slot_linear(FFT_SLOT_WORK, cmd.a, single);
          ph.xsel[0] = FFT_X_MERGE;
          ph.feed = FFT_FEED_F64_IM;
        end
      end

      rf_pkg::RF_PASS_RDIV: begin
        ph.xsel[0] = FFT_X_FEED;
        ph.feed = FFT_FEED_DIV;
        ph.feed_base = cmd.a;
        ph.feed_swap = single && cmd.a[0];
      end

      rf_pkg::RF_PASS_VSCALE: begin
        ph.op = rf_pkg::RF_FPU_SCALE;
        ph.slot[0].src = slot_src(cmd.src_a);
        ph.slot[2] = slot_linear(slot_src(cmd.src_b), cmd.b, single);
        ph.xsel[0] = FFT_X_SLOT;
        ph.xsel[2] = FFT_X_SLOT;
      end

      rf_pkg::RF_PASS_STORE_K: begin
        // the scaled values stay at a, the rounding reads them back
        if (step == '0) begin
          ph.op = rf_pkg::RF_FPU_SCALE;
          ph.slot[0] = slot_linear(FFT_SLOT_WORK, cmd.a, single);
          ph.xsel[0] = FFT_X_SLOT;
          ph.xsel[2] = FFT_X_SCALAR;
          ph.dest[0] = dest_linear(1'b0, cmd.a, single, 1'b0);
          ph.last = 1'b0;
        end else begin
          ph.kind = FFT_KIND_FEED;
          ph.dest[0].enable = 1'b0;
          ph.feed_base = cmd.a;
          ph.feed_swap = single && cmd.a[0];
          ph.feed = (step == 4'd1) ? FFT_FEED_K_RE : FFT_FEED_K_IM;
          ph.last = step != 4'd1;
        end
      end

      rf_pkg::RF_PASS_GS_SUM: begin
        if (step == '0) begin
          ph.kind = FFT_KIND_FEED;
          ph.dest[0].enable = 1'b0;
          ph.feed = FFT_FEED_SUM;
          ph.feed_base = cmd.a;
          ph.feed_swap = single && cmd.a[0];
          ph.last = 1'b0;
        end else begin
          ph.op = rf_pkg::RF_FPU_SCALE;
          ph.count = COUNT_W'(1);
          ph.one_lane = lp == 1;
          ph.xsel[0] = FFT_X_FEED;
          ph.xsel[2] = FFT_X_SCALAR;
          ph.feed = FFT_FEED_ACC;
          ph.scalar = ifft_scale(cmd.logn);
          ph.dest[0] = dest_linear(1'b0, cmd.y0, lp == 1, 1'b0);
        end
      end

      rf_pkg::RF_PASS_CMP_LE: begin
        ph.kind = FFT_KIND_FEED;
        ph.count = COUNT_W'(1);
        ph.one_lane = lp == 1;
        ph.dest[0].enable = 1'b0;
        ph.feed = FFT_FEED_CMP;
        ph.feed_base = cmd.a;
        ph.feed_swap = (lp == 1) && cmd.a[0];
      end

      default: ph.kind = FFT_KIND_SKIP;
    endcase

    // a constant operand takes the twiddle port, entry k of the operand is gm[base + k]
    for (int s = 0; s < SLOTS; s++) begin
      if (ph.kind == FFT_KIND_PIPE && ph.slot[s].src == FFT_SLOT_CONST) begin
        ph.tw_enable = 1'b1;
        ph.tw_base   = ph.slot[s].base[TW_W-1:0];
        ph.tw_shift  = '0;
      end
    end
    return ph;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
