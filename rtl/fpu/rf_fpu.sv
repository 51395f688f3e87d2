module rf_fpu
  import rf_pkg::*;
  import rf_fp_pkg::*;
#(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type req_t = rf_pkg::rf_fpu_req_t,
    parameter type rsp_t = rf_pkg::rf_fpu_rsp_t,
    parameter type dreq_t = rf_pkg::rf_fdiv_req_t,
    parameter type drsp_t = rf_pkg::rf_fdiv_rsp_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic  [CFG.fp_pipes-1:0] pass_valid,
    output logic  [CFG.fp_pipes-1:0] pass_ready,
    input  req_t                     pass_req     [CFG.fp_pipes],
    input  logic  [CFG.fp_pipes-1:0] leaf_valid,
    output logic  [CFG.fp_pipes-1:0] leaf_ready,
    input  req_t                     leaf_req     [CFG.fp_pipes],
    output logic  [CFG.fp_pipes-1:0] rsp_valid,
    output logic  [CFG.fp_pipes-1:0] rsp_leaf,
    output rsp_t                     rsp          [CFG.fp_pipes],
    input  logic                     div_valid,
    output logic                     div_ready,
    input  dreq_t                    div_req,
    output logic                     div_rsp_valid,
    output drsp_t                    div_rsp
);

  localparam int unsigned PIPES = CFG.fp_pipes;

  logic [PIPES-1:0] issue_valid;

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    // the leaf engine wins the pipe and the pass engine waits a cycle
    assign leaf_ready[p]  = 1'b1;
    assign pass_ready[p]  = !leaf_valid[p];
    assign issue_valid[p] = leaf_valid[p] || pass_valid[p];

    rf_fpu_pipe #(
        .req_t(req_t),
        .rsp_t(rsp_t)
    ) u_pipe (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .issue_valid(issue_valid[p]),
        .issue_leaf (leaf_valid[p]),
        .issue_req  (leaf_valid[p] ? leaf_req[p] : pass_req[p]),
        .rsp_valid  (rsp_valid[p]),
        .rsp_leaf   (rsp_leaf[p]),
        .rsp        (rsp[p])
    );
  end

  rf_fpu_div #(
      .dreq_t(dreq_t),
      .drsp_t(drsp_t)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .req_valid(div_valid),
      .req_ready(div_ready),
      .req      (div_req),
      .rsp_valid(div_rsp_valid),
      .rsp      (div_rsp)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  for (genvar p = 0; p < PIPES; p++) begin : g_check
    logic [RF_FPU_LATENCY-1:0] issued;
    logic [RF_FPU_LATENCY-1:0] issued_leaf;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued <= '0;
        issued_leaf <= '0;
      end else begin
        issued <= {issued[RF_FPU_LATENCY-2:0], issue_valid[p]};
        issued_leaf <= {issued_leaf[RF_FPU_LATENCY-2:0], leaf_valid[p]};
      end
    end

    a_fixed_latency: assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[p] |-> ##RF_FPU_LATENCY rsp_valid[p]);
    a_no_orphan_rsp: assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[p] |-> issued[RF_FPU_LATENCY-1]);
    a_leaf_flag: assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[p] |-> rsp_leaf[p] == issued_leaf[RF_FPU_LATENCY-1]);
    a_leaf_priority: assert property (@(posedge clk) disable iff (!rst_n)
      leaf_valid[p] |-> leaf_ready[p] && !pass_ready[p]);
    a_pass_hold: assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid[p] && !pass_ready[p] |=> pass_valid[p]);

    // NaN only from a NaN operand or an invalid operation. Finite operands reach an invalid
    // operation only through an infinity, and a product overflows only when a factor is at
    // least 2^511, so any such operand word of the request clears the check.
    logic [RF_FPU_LATENCY-1:0] issued_special;
    logic special_in;
    logic nan_out;

    always_comb begin
      logic [4*$bits(rf_cplx_t)-1:0] words;
      words = leaf_valid[p] ? {leaf_req[p].x3, leaf_req[p].x2, leaf_req[p].x1, leaf_req[p].x0} :
          {pass_req[p].x3, pass_req[p].x2, pass_req[p].x1, pass_req[p].x0};
      special_in = 1'b0;
      for (int w = 0; w < 8; w++) begin
        if (words[64*w+52+:11] >= 11'd1534) special_in = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      issued_special <= {issued_special[RF_FPU_LATENCY-2:0], special_in};
    end

    assign nan_out = fp_is_nan(rsp[p].y0.re) || fp_is_nan(rsp[p].y0.im) ||
                     fp_is_nan(rsp[p].y1.re) || fp_is_nan(rsp[p].y1.im);

    a_nan_cause: assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[p] && nan_out |-> issued_special[RF_FPU_LATENCY-1]);
  end

  // divider results in request order, checked against the operation and operands
  logic div_nan_in;
  logic div_nan_ok;
  logic [3:0] div_pending;
  logic [2:0] div_count;

  always_comb begin
    unique case (div_req.op)
      RF_FDIV_DIV: begin
        div_nan_in = fp_is_nan(div_req.a) || fp_is_nan(div_req.b) ||
                     (fp_is_zero(div_req.a) && fp_is_zero(div_req.b)) ||
                     (fp_is_inf(div_req.a) && fp_is_inf(div_req.b));
      end
      RF_FDIV_SQRT: div_nan_in = fp_is_nan(div_req.a) || (div_req.a[63] && !fp_is_zero(div_req.a));
      RF_FDIV_I2F: div_nan_in = 1'b0;
      // integer and compare results carry no NaN encoding
      default: div_nan_in = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_pending <= '0;
      div_count <= '0;
    end else begin
      logic [4:0] queue;
      logic [2:0] count;
      queue = {1'b0, div_pending};
      count = div_count;
      if (div_rsp_valid && count != '0) begin
        queue = queue >> 1;
        count = count - 1'b1;
      end
      if (div_valid && div_ready) begin
        queue[count] = div_nan_in;
        count = count + 1'b1;
      end
      div_pending <= queue[3:0];
      div_count <= count;
    end
  end

  assign div_nan_ok = div_count != '0 && div_pending[0];

  a_div_nan_cause: assert property (@(posedge clk) disable iff (!rst_n)
    div_rsp_valid && fp_is_nan(div_rsp.y) |-> div_nan_ok);
  // verilog_format: on
`endif

endmodule
