module rf_fpu_div
  import rf_pkg::*;
  import rf_fp_pkg::*;
#(
    parameter type dreq_t = rf_pkg::rf_fdiv_req_t,
    parameter type drsp_t = rf_pkg::rf_fdiv_rsp_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  clear,
    input  logic  req_valid,
    output logic  req_ready,
    input  dreq_t req,
    output logic  rsp_valid,
    output drsp_t rsp
);

  localparam int unsigned DIV_LATENCY = RF_FP_DIV_STEPS + 3;
  localparam int unsigned SQRT_LATENCY = RF_FP_SQRT_STEPS + 3;

  logic accept;
  logic iterative;
  logic iter_busy;
  logic iter_done;
  logic [63:0] iter_result;
  logic [7:0] iter_tag;
  logic [63:0] cvt_result;
  logic [RF_FP_CVT_STAGES-1:0] cvt_valid;
  logic [7:0] cvt_tag[RF_FP_CVT_STAGES];

  // conversions stream through while no division or square root is in flight,
  // and their shorter latency keeps every response in request order
  assign req_ready = !iter_busy;
  assign accept = req_valid && req_ready;
  assign iterative = (req.op == RF_FDIV_DIV) || (req.op == RF_FDIV_SQRT);

  rf_fpu_divsqrt u_divsqrt (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (accept && iterative),
      .start_sqrt(req.op == RF_FDIV_SQRT),
      .start_a   (req.a),
      .start_b   (req.b),
      .busy      (iter_busy),
      .done      (iter_done),
      .result    (iter_result)
  );

  always_ff @(posedge clk) begin
    if (accept && iterative) iter_tag <= req.tag;
  end

  rf_fpu_cvt u_cvt (
      .clk  (clk),
      .clear(clear),
      .op   (req.op),
      .a  (req.a),
      .b  (req.b),
      .y  (cvt_result)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cvt_valid <= '0;
    end else begin
      cvt_valid <= {cvt_valid[RF_FP_CVT_STAGES-2:0], accept && !iterative};
    end
  end

  always_ff @(posedge clk) begin
    cvt_tag[0] <= req.tag;
    for (int i = 1; i < RF_FP_CVT_STAGES; i++) cvt_tag[i] <= cvt_tag[i-1];
  end

  assign rsp_valid = iter_done || cvt_valid[RF_FP_CVT_STAGES-1];
  assign rsp = iter_done ?
      '{y: iter_result, tag: iter_tag} :
      '{y: cvt_result, tag: cvt_tag[RF_FP_CVT_STAGES-1]};

`ifndef SYNTHESIS
  // verilog_format: off
  logic [2:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + 3'(accept) - 3'(rsp_valid);
  end

  a_req_hold: assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(req));
  a_no_orphan_rsp: assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid |-> outstanding != '0);
  a_one_source: assert property (@(posedge clk) disable iff (!rst_n)
    !(iter_done && cvt_valid[RF_FP_CVT_STAGES-1]));
  a_div_latency: assert property (@(posedge clk) disable iff (!rst_n)
    accept && req.op == RF_FDIV_DIV |-> ##DIV_LATENCY iter_done);
  a_sqrt_latency: assert property (@(posedge clk) disable iff (!rst_n)
    accept && req.op == RF_FDIV_SQRT |-> ##SQRT_LATENCY iter_done);
  a_cvt_latency: assert property (@(posedge clk) disable iff (!rst_n)
    accept && !iterative |-> ##RF_FP_CVT_STAGES cvt_valid[RF_FP_CVT_STAGES-1]);
  // verilog_format: on
`endif

endmodule
