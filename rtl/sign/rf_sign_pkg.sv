package rf_sign_pkg;

  import rf_pkg::*;

  localparam int unsigned AW = RF_WADDR_W;
  localparam int unsigned NW = RF_NADDR_W;
  localparam int unsigned LOGN_W = 4;
  localparam int unsigned SALT_BYTES = 40;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_WAIT,
    ISSUE_DONE
  } issue_e;

  localparam logic [4:0] TARGET_LAST = 5'd4;
  localparam logic [4:0] SAMPLE_TREE = 5'd2;
  localparam logic [4:0] BACK_LAST = 5'd9;
  localparam logic [4:0] VERIFY_LAST = 5'd3;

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

  function automatic rf_pass_cmd_t region_b(rf_pass_cmd_t cmd);
    rf_pass_cmd_t out;
    out = cmd;
    out.src_b = RF_SRC_REGION;
    return out;
  endfunction

  // work memory in entries of H: t0 at 0, t1 at H, walker copies at 2H and 3H, z0 at 4H,
  // z1 at 5H, c and the products at 6H and 7H; the basis rows hold b00, b01, b10, b11 at 0, H, 2H, 3H
  function automatic rf_pass_cmd_t target_pass(logic [4:0] step, logic [LOGN_W-1:0] size,
                                               logic [AW-1:0] hn, rf_f64_t inv_q);
    rf_pass_cmd_t cmd;
    logic [AW-1:0] c_fft;
    c_fft = hn * AW'(6);
    case (step)
      5'd0: cmd = pass_op(RF_PASS_FFT, size, c_fft, '0, '0);
      5'd1: cmd = region_b(pass_op(RF_PASS_CMUL, size, c_fft, hn * AW'(3), '0));
      5'd2: begin
        cmd = pass_op(RF_PASS_SCALE, size, '0, '0, '0);
        cmd.scalar = inv_q;
      end
      5'd3: cmd = region_b(pass_op(RF_PASS_CMUL, size, c_fft, hn, hn));
      default: begin
        cmd = pass_op(RF_PASS_SCALE, size, hn, '0, hn);
        cmd.scalar = {!inv_q[63], inv_q[62:0]};
      end
    endcase
    return cmd;
  endfunction

  // d = t - z, v0 = d0 b00 + d1 b10, v1 = d0 b01 + d1 b11, both transformed back in place of z
  function automatic rf_pass_cmd_t back_pass(logic [4:0] step, logic [LOGN_W-1:0] size,
                                             logic [AW-1:0] hn);
    rf_pass_cmd_t cmd;
    logic [AW-1:0] d0;
    logic [AW-1:0] d1;
    logic [AW-1:0] z0;
    logic [AW-1:0] z1;
    logic [AW-1:0] p0;
    logic [AW-1:0] p1;
    d0 = hn << 1;
    d1 = hn * AW'(3);
    z0 = hn << 2;
    z1 = hn * AW'(5);
    p0 = hn * AW'(6);
    p1 = hn * AW'(7);
    case (step)
      5'd0: cmd = pass_op(RF_PASS_SUB, size, '0, z0, d0);
      5'd1: cmd = pass_op(RF_PASS_SUB, size, hn, z1, d1);
      5'd2: cmd = region_b(pass_op(RF_PASS_CMUL, size, d0, '0, p0));
      5'd3: cmd = region_b(pass_op(RF_PASS_CMUL, size, d1, hn << 1, p1));
      5'd4: cmd = pass_op(RF_PASS_ADD, size, p0, p1, z0);
      5'd5: cmd = region_b(pass_op(RF_PASS_CMUL, size, d0, hn, p0));
      5'd6: cmd = region_b(pass_op(RF_PASS_CMUL, size, d1, hn * AW'(3), p1));
      5'd7: cmd = pass_op(RF_PASS_ADD, size, p0, p1, z1);
      5'd8: cmd = pass_op(RF_PASS_IFFT, size, z0, '0, '0);
      default: cmd = pass_op(RF_PASS_IFFT, size, z1, '0, '0);
    endcase
    return cmd;
  endfunction

  // verify-after-sign with s2 at n, NTT(h) at 2n and the product at 3n, c at 0
  function automatic rf_ntt_cmd_t verify_ntt(logic [4:0] step, logic [LOGN_W-1:0] size,
                                             logic [AW-1:0] count);
    rf_ntt_cmd_t cmd;
    logic [NW-1:0] s2;
    logic [NW-1:0] h;
    logic [NW-1:0] product;
    s2 = NW'(count);
    h = NW'(count) << 1;
    product = NW'(count) * NW'(3);
    cmd = '0;
    cmd.logn = size;
    case (step)
      5'd0: begin
        cmd.op = RF_NTT_FWD;
        cmd.a  = s2;
        cmd.y  = product;
      end
      5'd1: begin
        cmd.op = RF_NTT_PMUL;
        cmd.a  = product;
        cmd.b  = h;
        cmd.y  = product;
      end
      5'd2: begin
        cmd.op = RF_NTT_INV;
        cmd.a  = product;
        cmd.y  = product;
      end
      default: begin
        cmd.op = RF_NTT_VERIFY;
        cmd.a  = product;
        cmd.b  = '0;
        cmd.y  = s2;
      end
    endcase
    return cmd;
  endfunction

endpackage
