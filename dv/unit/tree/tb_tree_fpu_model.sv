module tb_tree_fpu_model #(
  parameter int unsigned PIPES = 2
) (
  input  logic clk,
  input  logic rst_n,
  input  logic [PIPES-1:0] leaf_valid,
  output logic [PIPES-1:0] leaf_ready,
  input  rf_pkg::rf_fpu_req_t leaf_req[PIPES],
  output logic [PIPES-1:0] rsp_valid,
  output logic [PIPES-1:0] rsp_leaf,
  output rf_pkg::rf_fpu_rsp_t rsp[PIPES]
);

  import rf_pkg::*;
  import tb_tree_fp::*;

  localparam int unsigned LATENCY = RF_FPU_LATENCY;

  logic [PIPES-1:0] valid_pipe[LATENCY];
  rf_fpu_rsp_t rsp_pipe[LATENCY][PIPES];

  assign leaf_ready = '1;

  function automatic rf_fpu_rsp_t compute(rf_fpu_req_t req);
    rf_fpu_rsp_t out;
    real k;
    real c_re;
    real c_im;
    out = '0;
    out.tag = req.tag;
    case (req.op)
      RF_FPU_ADDSUB: begin
        out.y0 = cadd(req.x0, req.x1);
        out.y1 = csub(req.x0, req.x1);
      end
      RF_FPU_TB0: out.y0 = cadd(cmul(csub(req.x0, req.x1), req.x2), req.x3);
      RF_FPU_LSPLIT: begin
        k = f(req.x2.re);
        out.y0.re = b((f(req.x0.re) + f(req.x0.im)) * k);
        out.y0.im = b((f(req.x0.im) - f(req.x0.re)) * k);
        out.y1.re = b(f(req.x1.re) * 0.5);
        out.y1.im = b(f(req.x1.im) * 0.5);
      end
      RF_FPU_LMERGE: begin
        k = f(req.x2.re);
        c_re = (f(req.x1.re) - f(req.x1.im)) * k;
        c_im = (f(req.x1.re) + f(req.x1.im)) * k;
        out.y0.re = b(f(req.x0.re) + c_re);
        out.y0.im = b(f(req.x0.im) + c_im);
        out.y1.re = b(f(req.x0.re) - c_re);
        out.y1.im = b(f(req.x0.im) - c_im);
      end
      RF_FPU_CMUL: out.y0 = cmul(req.x0, req.x1);
      RF_FPU_PASS: begin
        out.y0 = req.x0;
        out.y1 = req.x1;
      end
      default: $fatal(1, "fpu model: leaf opcode %0d not modelled", req.op);
    endcase
    return out;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < LATENCY; s++) valid_pipe[s] <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        valid_pipe[0][p] <= leaf_valid[p];
        if (leaf_valid[p]) rsp_pipe[0][p] <= compute(leaf_req[p]);
      end
      for (int s = 1; s < LATENCY; s++) begin
        valid_pipe[s] <= valid_pipe[s-1];
        rsp_pipe[s] <= rsp_pipe[s-1];
      end
    end
  end

  always_comb begin
    rsp_valid = valid_pipe[LATENCY-1];
    rsp_leaf = valid_pipe[LATENCY-1];
    for (int p = 0; p < PIPES; p++) rsp[p] = rsp_pipe[LATENCY-1][p];
  end

endmodule
