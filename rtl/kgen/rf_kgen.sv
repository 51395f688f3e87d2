module rf_kgen
  import rf_kgen_pkg::*;
#(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type job_t = rf_pkg::rf_f_job_t,
    parameter type done_t = rf_pkg::rf_f_done_t,
    parameter type dma_cmd_t = rf_pkg::rf_dma_cmd_t,
    parameter type dma_rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type dma_wbeat_t = rf_pkg::rf_dma_wbeat_t,
    parameter type dma_wresp_t = rf_pkg::rf_dma_wresp_t,
    parameter type spg_cmd_t = rf_pkg::rf_spg_cmd_t,
    parameter type byte_beat_t = rf_pkg::rf_byte_beat_t,
    parameter type pass_cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter type pass_done_t = rf_pkg::rf_pass_done_t,
    parameter type coef_t = rf_pkg::rf_coef_beat_t,
    parameter type f64_beat_t = rf_pkg::rf_f64_beat_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter type ntt_done_t = rf_pkg::rf_ntt_done_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type region_rsp_t = rf_pkg::rf_region_rsp_t,
    parameter type key_beat_t = rf_pkg::rf_kg_key_beat_t,
    parameter type prime_req_t = rf_pkg::rf_prime_req_t,
    parameter type prime_t = rf_pkg::rf_prime_t,
    parameter type sched_req_t = rf_pkg::rf_sched_req_t,
    parameter type sched_t = rf_pkg::rf_sched_t
) (
    input logic clk,
    input logic rst_n,

    // job
    input logic start,
    input job_t job,
    input logic job_abort,
    input logic kill,
    output logic busy,
    output logic done_valid,
    output done_t done,
    input logic [15:0] keygen_limit,
    output rf_kgen_phase_e phase,

    // wipe of the candidate store and the solver
    input  logic wipe,
    output logic wipe_done,

    // rf_const
    input rf_pkg::rf_kg_scalars_t kg_scalars,
    input rf_pkg::rf_kg_cdt_t kg_cdt,
    output logic prime_req_valid,
    output prime_req_t prime_req,
    input prime_t prime,
    output logic sched_req_valid,
    output sched_req_t sched_req,
    input sched_t sched,

    // TRNG
    input logic trng_valid,
    output logic trng_ready,
    input logic [63:0] trng_data,

    // DMA read client (seed) and write client (h, image)
    output logic rd_cmd_valid,
    input logic rd_cmd_ready,
    output dma_cmd_t rd_cmd,
    input logic rd_beat_valid,
    output logic rd_beat_ready,
    input dma_rbeat_t rd_beat,
    output logic wr_cmd_valid,
    input logic wr_cmd_ready,
    output dma_cmd_t wr_cmd,
    output logic wr_beat_valid,
    input logic wr_beat_ready,
    output dma_wbeat_t wr_beat,
    input logic wr_resp_valid,
    input dma_wresp_t wr_resp,
    input logic rd_idle,
    input logic wr_idle,

    // sponge 0, keygen stream
    output logic t_flush,
    output logic t_cmd_valid,
    input logic t_cmd_ready,
    output spg_cmd_t t_cmd,
    input logic t_cmd_done,
    output logic t_absorb_valid,
    input logic t_absorb_ready,
    output byte_beat_t t_absorb,
    input logic t_out_valid,
    output logic t_out_ready,
    input byte_beat_t t_out,

    // rf_fft passes and streams
    output logic pass_valid,
    input logic pass_ready,
    output pass_cmd_t pass_cmd,
    input logic pass_done_valid,
    input pass_done_t pass_done,
    output logic coef_valid,
    input logic coef_ready,
    output coef_t coef,
    output logic f64_valid,
    input logic f64_ready,
    output f64_beat_t f64,
    input logic k_valid,
    output logic k_ready,
    input coef_t k,

    // F partition of rf_ntt
    output logic ntt_cmd_valid,
    input logic ntt_cmd_ready,
    output ntt_cmd_t ntt_cmd,
    input logic ntt_done_valid,
    input ntt_done_t ntt_done,
    output logic ntt_load_valid,
    input logic ntt_load_ready,
    output logic [rf_pkg::RF_COEF_W-1:0] ntt_load,
    input logic ntt_store_valid,
    output logic ntt_store_ready,
    input logic [rf_pkg::RF_COEF_W-1:0] ntt_store,

    // rf_keyx, which expands the image as a LOAD_KEY source
    output logic keyx_start,
    output logic image_valid,
    input logic image_ready,
    output key_beat_t image,
    input logic keyx_done_valid,
    input done_t keyx_done,

    // key region rows of NTT(h)
    output logic region_valid,
    output region_req_t region_req,
    input logic region_rsp_valid,
    input region_rsp_t region_rsp
);

  // port skeleton, the flow is not built yet
  assign busy = 1'b0;
  assign done_valid = 1'b0;
  assign done = '0;
  assign phase = KG_PH_IDLE;
  assign wipe_done = 1'b1;
  assign prime_req_valid = 1'b0;
  assign prime_req = '0;
  assign sched_req_valid = 1'b0;
  assign sched_req = '0;
  assign trng_ready = 1'b0;
  assign rd_cmd_valid = 1'b0;
  assign rd_cmd = '0;
  assign rd_beat_ready = 1'b0;
  assign wr_cmd_valid = 1'b0;
  assign wr_cmd = '0;
  assign wr_beat_valid = 1'b0;
  assign wr_beat = '0;
  assign t_flush = 1'b0;
  assign t_cmd_valid = 1'b0;
  assign t_cmd = '0;
  assign t_absorb_valid = 1'b0;
  assign t_absorb = '0;
  assign t_out_ready = 1'b0;
  assign pass_valid = 1'b0;
  assign pass_cmd = '0;
  assign coef_valid = 1'b0;
  assign coef = '0;
  assign f64_valid = 1'b0;
  assign f64 = '0;
  assign k_ready = 1'b0;
  assign ntt_cmd_valid = 1'b0;
  assign ntt_cmd = '0;
  assign ntt_load_valid = 1'b0;
  assign ntt_load = '0;
  assign ntt_store_ready = 1'b0;
  assign keyx_start = 1'b0;
  assign image_valid = 1'b0;
  assign image = '0;
  assign region_valid = 1'b0;
  assign region_req = '0;

endmodule
