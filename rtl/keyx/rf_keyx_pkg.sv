package rf_keyx_pkg;

  import rf_pkg::*;

  localparam int unsigned AW = RF_WADDR_W;
  localparam int unsigned LOGN_W = 4;
  localparam rf_f64_t F64_ONE = 64'h3ff0_0000_0000_0000;
  localparam rf_f64_t F64_MINUS_ONE = 64'hbff0_0000_0000_0000;
  localparam rf_f64_t F64_INF = 64'h7ff0_0000_0000_0000;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_WAIT,
    ISSUE_DONE
  } issue_e;

  // slot of the g0 and g1 pair of a child level, 2^level entries
  function automatic logic [AW-1:0] child_slot(logic [LOGN_W-1:0] level, logic right,
                                               logic [LOGN_W-1:0] key_logn, logic [AW-1:0] hn);
    logic [AW-1:0] base;
    if (level == key_logn - 1'b1) return right ? (hn << 1) : hn;
    base = hn * AW'(5) + (AW'(1) << (level + 1'b1)) - AW'(4);
    return right ? base + (AW'(1) << level) : base;
  endfunction

  function automatic rf_pass_cmd_t pass_op(rf_pass_op_e op, logic [LOGN_W-1:0] size,
                                           logic [AW-1:0] a, logic [AW-1:0] b, logic [AW-1:0] y0);
    rf_pass_cmd_t cmd;
    cmd = '0;
    cmd.op = op;
    cmd.logn = size;
    cmd.a = a;
    cmd.b = b;
    cmd.y0 = y0;
    return cmd;
  endfunction

  // basis, Gram matrix and top LDL node, with f, g, F and G loaded at 0, H, 2H and 3H
  function automatic rf_pass_cmd_t basis_step(logic [4:0] index, logic [LOGN_W-1:0] size,
                                              logic [AW-1:0] hn, logic [AW-1:0] tree);
    rf_pass_cmd_t cmd;
    logic [AW-1:0] w0;
    logic [AW-1:0] w1;
    logic [AW-1:0] w2;
    logic [AW-1:0] w3;
    logic [AW-1:0] t0;
    logic [AW-1:0] t1;
    w0  = '0;
    w1  = hn;
    w2  = hn << 1;
    w3  = hn * AW'(3);
    t0  = hn << 2;
    t1  = hn * AW'(5);
    cmd = '0;
    case (index)
      5'd0:  cmd = pass_op(RF_PASS_FFT, size, w0, '0, '0);
      5'd1:  cmd = pass_op(RF_PASS_FFT, size, w1, '0, '0);
      5'd2:  cmd = pass_op(RF_PASS_FFT, size, w2, '0, '0);
      5'd3:  cmd = pass_op(RF_PASS_FFT, size, w3, '0, '0);
      5'd4: begin
        cmd = pass_op(RF_PASS_SCALE, size, w0, '0, w0);
        cmd.scalar = F64_MINUS_ONE;
      end
      5'd5: begin
        cmd = pass_op(RF_PASS_SCALE, size, w2, '0, w2);
        cmd.scalar = F64_MINUS_ONE;
      end
      5'd6: begin
        cmd = pass_op(RF_PASS_COPY, size, w1, '0, '0);
        cmd.dst_sel = RF_SRC_REGION;
      end
      5'd7: begin
        cmd = pass_op(RF_PASS_COPY, size, w0, '0, hn);
        cmd.dst_sel = RF_SRC_REGION;
      end
      5'd8: begin
        cmd = pass_op(RF_PASS_COPY, size, w3, '0, hn << 1);
        cmd.dst_sel = RF_SRC_REGION;
      end
      5'd9: begin
        cmd = pass_op(RF_PASS_COPY, size, w2, '0, hn * AW'(3));
        cmd.dst_sel = RF_SRC_REGION;
      end
      // g00 = norm2(b00) + norm2(b01), g01 = b00 adj(b10) + b01 adj(b11), g11 likewise
      5'd10: cmd = pass_op(RF_PASS_NORM2, size, w1, w0, hn * AW'(6));
      5'd11: cmd = pass_op(RF_PASS_CMULJ, size, w1, w3, t0);
      5'd12: cmd = pass_op(RF_PASS_CMULJ, size, w0, w2, t1);
      5'd13: cmd = pass_op(RF_PASS_ADD, size, t0, t1, hn * AW'(7));
      5'd14: cmd = pass_op(RF_PASS_NORM2, size, w3, w2, '0);
      // top node
      5'd15: begin
        cmd = pass_op(RF_PASS_LDL, size, hn * AW'(6), hn * AW'(7), hn * AW'(3));
        cmd.c = '0;
        cmd.y1 = hn << 2;
      end
      5'd16: begin
        cmd = pass_op(RF_PASS_COPY, size, hn << 2, '0, tree);
        cmd.dst_sel = RF_SRC_REGION;
      end
      5'd17: begin
        cmd = pass_op(RF_PASS_SPLIT, size, hn * AW'(6), '0, hn);
        cmd.y1 = hn + (hn >> 1);
      end
      default: begin
        cmd = pass_op(RF_PASS_SPLIT, size, hn * AW'(3), '0, hn << 1);
        cmd.y1 = (hn << 1) + (hn >> 1);
      end
    endcase
    return cmd;
  endfunction

  localparam logic [4:0] BASIS_LAST = 5'd18;

  // NTT checks and public key, with f, g, F and G loaded at 0, n, 2n and 3n
  function automatic rf_ntt_cmd_t ntt_step(logic [4:0] index, logic [LOGN_W-1:0] size,
                                           logic [AW-1:0] count);
    rf_ntt_cmd_t cmd;
    logic [RF_NADDR_W-1:0] pf;
    logic [RF_NADDR_W-1:0] pg;
    logic [RF_NADDR_W-1:0] pbig_f;
    logic [RF_NADDR_W-1:0] pbig_g;
    pf = '0;
    pg = RF_NADDR_W'(count);
    pbig_f = RF_NADDR_W'(count) << 1;
    pbig_g = RF_NADDR_W'(count) * RF_NADDR_W'(3);
    cmd = '0;
    cmd.logn = size;
    case (index)
      5'd0: begin
        cmd.op = RF_NTT_FWD;
        cmd.a  = pf;
        cmd.y  = pf;
      end
      5'd1: begin
        cmd.op = RF_NTT_FWD;
        cmd.a  = pg;
        cmd.y  = pg;
      end
      5'd2: begin
        cmd.op = RF_NTT_FWD;
        cmd.a  = pbig_f;
        cmd.y  = pbig_f;
      end
      5'd3: begin
        cmd.op = RF_NTT_FWD;
        cmd.a  = pbig_g;
        cmd.y  = pbig_g;
      end
      5'd4: begin
        cmd.op = RF_NTT_PMUL;
        cmd.a  = pf;
        cmd.b  = pbig_g;
        cmd.y  = pbig_g;
      end
      5'd5: begin
        cmd.op = RF_NTT_PMUL;
        cmd.a  = pg;
        cmd.b  = pbig_f;
        cmd.y  = pbig_f;
      end
      5'd6: begin
        cmd.op = RF_NTT_PSUB;
        cmd.a  = pbig_g;
        cmd.b  = pbig_f;
        cmd.y  = pbig_f;
      end
      5'd7: begin
        cmd.op = RF_NTT_CHECK_ZERO;
        cmd.a  = pbig_f;
      end
      5'd8: begin
        cmd.op = RF_NTT_BATCH_INV;
        cmd.a  = pf;
        cmd.y  = pbig_f;
      end
      5'd9: begin
        cmd.op = RF_NTT_PMUL;
        cmd.a  = pg;
        cmd.b  = pbig_f;
        cmd.y  = pg;
      end
      default: begin
        cmd.op = RF_NTT_STORE;
        cmd.a  = pg;
      end
    endcase
    return cmd;
  endfunction

  localparam logic [4:0] NTT_ZERO_STEP = 5'd7;
  localparam logic [4:0] NTT_INV_STEP = 5'd8;
  localparam logic [4:0] NTT_LAST = 5'd10;

  function automatic logic fp_nan(logic [62:0] magnitude);
    return magnitude[62:52] == '1 && magnitude[51:0] != '0;
  endfunction

  function automatic logic positive_finite(rf_f64_t x);
    return !x[63] && x[62:52] != '1 && x[62:0] != '0;
  endfunction

  // a normalized leaf l must satisfy l * sigma_min <= 1 <= l * sigma_max
  function automatic logic leaf_ok(rf_f64_t leaf, rf_f64_t low, rf_f64_t high);
    return positive_finite(leaf) && !low[63] && low <= F64_ONE && !high[63] && high >= F64_ONE &&
        high <= F64_INF;
  endfunction

endpackage
