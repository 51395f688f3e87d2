module rf_fpu_pipe
  import rf_pkg::*;
  import rf_fp_pkg::*;
#(
    parameter type req_t = rf_pkg::rf_fpu_req_t,
    parameter type rsp_t = rf_pkg::rf_fpu_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    input  logic issue_valid,
    input  logic issue_leaf,
    input  req_t issue_req,
    output logic rsp_valid,
    output logic rsp_leaf,
    output rsp_t rsp
);

  localparam int unsigned PRE_END = RF_FP_ADD_STAGES;
  localparam int unsigned MUL_END = PRE_END + RF_FP_MUL_STAGES;
  localparam int unsigned COMBINE_END = MUL_END + RF_FP_ADD_STAGES;
  localparam int unsigned POST_END = COMBINE_END + RF_FP_ADD_STAGES;

  typedef struct packed {
    logic valid;
    logic leaf;
    rf_fpu_op_e op;
    logic [15:0] tag;
  } ctrl_t;

  typedef rf_cplx_t [3:0] quad_t;
  typedef rf_cplx_t [2:0] triple_t;
  typedef rf_f64_t [3:0] word4_t;

  function automatic logic uses_pre_sum(rf_fpu_op_e op);
    return op inside {RF_FPU_IBFLY, RF_FPU_SPLIT, RF_FPU_ADDSUB, RF_FPU_LSPLIT};
  endfunction

  function automatic logic uses_pre_diff(rf_fpu_op_e op);
    return op inside {RF_FPU_IBFLY, RF_FPU_SPLIT, RF_FPU_ADDSUB, RF_FPU_TB0, RF_FPU_LMERGE};
  endfunction

  function automatic logic uses_cmul(rf_fpu_op_e op);
    return op inside {RF_FPU_BFLY, RF_FPU_IBFLY, RF_FPU_SPLIT, RF_FPU_TB0, RF_FPU_CMUL,
                      RF_FPU_CMULJ};
  endfunction

  function automatic logic uses_mul_low(rf_fpu_op_e op);
    return uses_cmul(op) || (op inside {RF_FPU_SCALE, RF_FPU_SCALEJ, RF_FPU_NORM2, RF_FPU_LMERGE});
  endfunction

  function automatic logic uses_mul_high(rf_fpu_op_e op);
    return uses_cmul(op) || (op inside {RF_FPU_SCALE, RF_FPU_SCALEJ, RF_FPU_NORM2, RF_FPU_LSPLIT});
  endfunction

  function automatic logic uses_half(rf_fpu_op_e op);
    return op inside {RF_FPU_SPLIT, RF_FPU_HALF, RF_FPU_LSPLIT};
  endfunction

  function automatic rf_f64_t neg(rf_f64_t x);
    return {~x[63], x[62:0]};
  endfunction

  // control shift register, entry k belongs to the operation issued k cycles ago
  ctrl_t ctrl[1:POST_END];
  ctrl_t issue_ctrl;

  assign issue_ctrl = '{
          valid: issue_valid,
          leaf: issue_leaf,
          op: issue_req.op,
          tag: issue_req.tag
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= POST_END; k++) ctrl[k] <= '0;
    end else begin
      ctrl[1] <= issue_ctrl;
      for (int k = 2; k <= POST_END; k++) ctrl[k] <= ctrl[k-1];
    end
  end

  // pre-add stage
  rf_cplx_t op_a;
  rf_cplx_t op_b;
  word4_t pre_x;
  word4_t pre_y;
  logic [3:0] pre_sub;
  word4_t pre_sum;
  quad_t pre_pass;
  quad_t stage_u;

  assign op_a = issue_req.x0;
  assign op_b = issue_req.x1;

  always_comb begin
    pre_x   = {op_a.im, op_a.re, op_a.im, op_a.re};
    pre_y   = {op_b.im, op_b.re, op_b.im, op_b.re};
    pre_sub = 4'b1100;
    if (issue_req.op == RF_FPU_LSPLIT) begin
      pre_x[1]   = op_a.im;
      pre_y[0]   = op_a.im;
      pre_y[1]   = op_a.re;
      pre_sub[1] = 1'b1;
    end
    if (issue_req.op == RF_FPU_LMERGE) begin
      pre_x[2]   = op_b.re;
      pre_x[3]   = op_b.re;
      pre_y[2]   = op_b.im;
      pre_y[3]   = op_b.im;
      pre_sub[3] = 1'b0;
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_pre
    rf_fp_add u_add (
        .clk(clk),
        .clear(clear),
        .a(pre_x[i]),
        .b(pre_y[i]),
        .sub(pre_sub[i]),
        .y(pre_sum[i])
    );
  end

  rf_fpu_delay #(
      .data_t(quad_t),
      .DEPTH (RF_FP_ADD_STAGES)
  ) u_pre_pass (
      .clk     (clk),
      .clear   (clear),
      .in_data ({issue_req.x3, issue_req.x2, issue_req.x1, issue_req.x0}),
      .out_data(pre_pass)
  );

  always_comb begin
    stage_u = pre_pass;
    if (uses_pre_sum(ctrl[PRE_END].op)) stage_u[0] = '{re: pre_sum[0], im: pre_sum[1]};
    if (uses_pre_diff(ctrl[PRE_END].op)) stage_u[1] = '{re: pre_sum[2], im: pre_sum[3]};
  end

  // multiply stage
  rf_fpu_op_e mul_op;
  rf_cplx_t cmul_left;
  rf_cplx_t cmul_right;
  rf_f64_t right_im;
  word4_t mul_x;
  word4_t mul_y;
  word4_t mul_product;
  quad_t mul_pass;
  quad_t stage_v;

  assign mul_op = ctrl[PRE_END].op;

  always_comb begin
    if (mul_op inside {RF_FPU_CMUL, RF_FPU_CMULJ}) begin
      cmul_left  = stage_u[0];
      cmul_right = stage_u[1];
    end else begin
      cmul_left  = stage_u[1];
      cmul_right = stage_u[2];
    end
    right_im = (mul_op inside {RF_FPU_IBFLY, RF_FPU_SPLIT, RF_FPU_CMULJ}) ? neg(cmul_right.im) :
        cmul_right.im;

    mul_x = {stage_u[1].im, stage_u[1].re, stage_u[0].im, stage_u[0].re};
    mul_y = mul_x;
    case (mul_op)
      RF_FPU_SCALE, RF_FPU_SCALEJ: mul_y = {4{stage_u[2].re}};
      RF_FPU_LSPLIT: begin
        mul_x[2] = stage_u[0].re;
        mul_x[3] = stage_u[0].im;
        mul_y = {4{stage_u[2].re}};
      end
      RF_FPU_LMERGE: begin
        mul_x[0] = stage_u[1].re;
        mul_x[1] = stage_u[1].im;
        mul_y = {4{stage_u[2].re}};
      end
      default: begin
        if (uses_cmul(mul_op)) begin
          mul_x = {cmul_left.im, cmul_left.re, cmul_left.im, cmul_left.re};
          mul_y = {cmul_right.re, right_im, right_im, cmul_right.re};
        end
      end
    endcase
  end

  for (genvar i = 0; i < 4; i++) begin : g_mul
    rf_fp_mul u_mul (
        .clk(clk),
        .clear(clear),
        .a(mul_x[i]),
        .b(mul_y[i]),
        .y(mul_product[i])
    );
  end

  rf_fpu_delay #(
      .data_t(quad_t),
      .DEPTH (RF_FP_MUL_STAGES)
  ) u_mul_pass (
      .clk     (clk),
      .clear   (clear),
      .in_data (stage_u),
      .out_data(mul_pass)
  );

  always_comb begin
    stage_v = mul_pass;
    if (uses_mul_low(ctrl[MUL_END].op)) stage_v[1] = '{re: mul_product[0], im: mul_product[1]};
    if (uses_mul_high(ctrl[MUL_END].op)) stage_v[2] = '{re: mul_product[2], im: mul_product[3]};
  end

  // combine stage
  rf_f64_t combine_re;
  rf_f64_t combine_im;
  quad_t   combine_pass;
  quad_t   stage_w;

  rf_fp_add u_combine_re (
      .clk(clk),
      .clear(clear),
      .a(stage_v[1].re),
      .b(stage_v[1].im),
      .sub(ctrl[MUL_END].op != RF_FPU_NORM2),
      .y(combine_re)
  );

  rf_fp_add u_combine_im (
      .clk(clk),
      .clear(clear),
      .a(stage_v[2].re),
      .b(stage_v[2].im),
      .sub(1'b0),
      .y(combine_im)
  );

  rf_fpu_delay #(
      .data_t(quad_t),
      .DEPTH (RF_FP_ADD_STAGES)
  ) u_combine_pass (
      .clk     (clk),
      .clear   (clear),
      .in_data (stage_v),
      .out_data(combine_pass)
  );

  always_comb begin
    stage_w = combine_pass;
    if (uses_cmul(ctrl[COMBINE_END].op) || (ctrl[COMBINE_END].op == RF_FPU_NORM2)) begin
      stage_w[1] = '{re: combine_re, im: combine_im};
    end
  end

  // post stage, halving happens on entry and travels with the delayed values
  rf_fpu_op_e post_op;
  word4_t post_x;
  word4_t post_y;
  word4_t post_sum;
  triple_t post_in;
  triple_t post_pass;

  assign post_op = ctrl[COMBINE_END].op;

  always_comb begin
    post_x = {stage_w[0].im, stage_w[0].re, stage_w[0].im, stage_w[0].re};
    post_y = {stage_w[1].im, stage_w[1].re, stage_w[1].im, stage_w[1].re};
    if (post_op == RF_FPU_TB0) begin
      post_x[0] = stage_w[3].re;
      post_x[1] = stage_w[3].im;
    end
    if (post_op == RF_FPU_NORM2) begin
      post_x[0] = stage_w[1].re;
      post_y[0] = stage_w[1].im;
    end

    post_in = stage_w[2:0];
    if (uses_half(post_op)) begin
      post_in[0] = '{re: fp_half(stage_w[0].re), im: fp_half(stage_w[0].im)};
      post_in[1] = '{re: fp_half(stage_w[1].re), im: fp_half(stage_w[1].im)};
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_post
    rf_fp_add u_add (
        .clk(clk),
        .clear(clear),
        .a(post_x[i]),
        .b(post_y[i]),
        .sub(i >= 2),
        .y(post_sum[i])
    );
  end

  rf_fpu_delay #(
      .data_t(triple_t),
      .DEPTH (RF_FP_ADD_STAGES)
  ) u_post_pass (
      .clk     (clk),
      .clear   (clear),
      .in_data (post_in),
      .out_data(post_pass)
  );

  // result selection
  rf_fpu_op_e out_op;
  rf_cplx_t   out_y0;
  rf_cplx_t   out_y1;
  rf_cplx_t   post_low;
  rf_cplx_t   post_high;

  assign out_op = ctrl[POST_END].op;
  assign post_low = '{re: post_sum[0], im: post_sum[1]};
  assign post_high = '{re: post_sum[2], im: post_sum[3]};

  always_comb begin
    out_y0 = post_pass[0];
    out_y1 = post_pass[1];
    case (out_op)
      RF_FPU_BFLY, RF_FPU_LMERGE: begin
        out_y0 = post_low;
        out_y1 = post_high;
      end
      RF_FPU_TB0: begin
        out_y0 = post_low;
        out_y1 = '0;
      end
      RF_FPU_NORM2: begin
        out_y0 = '{re: post_sum[0], im: '0};
        out_y1 = '0;
      end
      RF_FPU_CMUL, RF_FPU_CMULJ: begin
        out_y0 = post_pass[1];
        out_y1 = '0;
      end
      RF_FPU_SCALE: begin
        out_y0 = post_pass[1];
        out_y1 = post_pass[2];
      end
      RF_FPU_SCALEJ: begin
        out_y0 = '{re: post_pass[1].re, im: neg(post_pass[1].im)};
        out_y1 = '{re: post_pass[2].re, im: neg(post_pass[2].im)};
      end
      RF_FPU_LSPLIT: out_y0 = post_pass[2];
      default: ;
    endcase
  end

  assign rsp_valid = ctrl[POST_END].valid;
  assign rsp_leaf = ctrl[POST_END].leaf;
  assign rsp = '{y0: out_y0, y1: out_y1, tag: ctrl[POST_END].tag};

endmodule
