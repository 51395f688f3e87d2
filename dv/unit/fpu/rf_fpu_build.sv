// fixes fp_pipes from an integer parameter, so lint can cover every legal pipe count
module rf_fpu_build #(
  parameter int unsigned FP_PIPES = 2
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                 [FP_PIPES-1:0] pass_valid,
  output logic                 [FP_PIPES-1:0] pass_ready,
  input  rf_pkg::rf_fpu_req_t                 pass_req     [FP_PIPES],
  input  logic                 [FP_PIPES-1:0] leaf_valid,
  output logic                 [FP_PIPES-1:0] leaf_ready,
  input  rf_pkg::rf_fpu_req_t                 leaf_req     [FP_PIPES],
  output logic                 [FP_PIPES-1:0] rsp_valid,
  output logic                 [FP_PIPES-1:0] rsp_leaf,
  output rf_pkg::rf_fpu_rsp_t                 rsp          [FP_PIPES],
  input  logic                                div_valid,
  output logic                                div_ready,
  input  rf_pkg::rf_fdiv_req_t                div_req,
  output logic                                div_rsp_valid,
  output rf_pkg::rf_fdiv_rsp_t                div_rsp
);

  localparam rf_pkg::rf_cfg_t CFG = '{
      sampler_lanes: rf_pkg::RF_CFG_DEFAULT.sampler_lanes,
      fp_pipes: FP_PIPES,
      key_slots: rf_pkg::RF_CFG_DEFAULT.key_slots,
      max_logn: rf_pkg::RF_CFG_DEFAULT.max_logn
  };

  rf_fpu #(
    .CFG(CFG)
  ) u_fpu (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (1'b0),
    .pass_valid   (pass_valid),
    .pass_ready   (pass_ready),
    .pass_req     (pass_req),
    .leaf_valid   (leaf_valid),
    .leaf_ready   (leaf_ready),
    .leaf_req     (leaf_req),
    .rsp_valid    (rsp_valid),
    .rsp_leaf     (rsp_leaf),
    .rsp          (rsp),
    .div_valid    (div_valid),
    .div_ready    (div_ready),
    .div_req      (div_req),
    .div_rsp_valid(div_rsp_valid),
    .div_rsp      (div_rsp)
  );

endmodule
