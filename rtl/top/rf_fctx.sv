module rf_fctx #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type job_t = rf_pkg::rf_f_job_t,
    parameter type done_t = rf_pkg::rf_f_done_t,
    parameter type dma_cmd_t = rf_pkg::rf_dma_cmd_t,
    parameter type dma_rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type dma_wbeat_t = rf_pkg::rf_dma_wbeat_t,
    parameter type dma_wresp_t = rf_pkg::rf_dma_wresp_t,
    parameter type spg_cmd_t = rf_pkg::rf_spg_cmd_t,
    parameter type byte_beat_t = rf_pkg::rf_byte_beat_t,
    parameter type rec_t = rf_pkg::rf_tape_rec_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter type ntt_done_t = rf_pkg::rf_ntt_done_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type region_rsp_t = rf_pkg::rf_region_rsp_t,
    parameter type prime_req_t = rf_pkg::rf_prime_req_t,
    parameter type prime_t = rf_pkg::rf_prime_t,
    parameter type sched_req_t = rf_pkg::rf_sched_req_t,
    parameter type sched_t = rf_pkg::rf_sched_t,
    localparam int unsigned P = CFG.fp_pipes
) (
    input logic clk,
    input logic rst_n,

    // job from rf_seq
    input logic job_valid,
    output logic job_ready,
    input job_t job,
    output logic busy,
    output logic halted,
    input logic job_abort,
    output logic done_valid,
    output done_t done,
    input logic [15:0] restart_limit,
    input logic [15:0] keygen_limit,
    input logic fault,
    input logic wipe_request,

    // rf_const
    output logic [3:0] const_logn,
    input rf_pkg::rf_scalars_t scalars,
    input rf_pkg::rf_exp_coefs_t exp_coefs,
    input rf_pkg::rf_cdt_t cdt,
    output logic [P-1:0] tw_req_valid,
    output logic [P-1:0][10:0] tw_index,
    input rf_pkg::rf_cplx_t [P-1:0] tw_data,
    input rf_pkg::rf_kg_scalars_t kg_scalars,
    input rf_pkg::rf_kg_cdt_t kg_cdt,
    output logic prime_req_valid,
    output prime_req_t prime_req,
    input prime_t prime_data,
    output logic sched_req_valid,
    output sched_req_t sched_req,
    input sched_t sched_data,

    // TRNG, closed while rf_dma warns of a bus fault
    input logic trng_valid,
    output logic trng_ready,
    input logic [63:0] trng_data,
    input logic fault_due,

    // DMA read and write clients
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
    output logic rd_cancel,
    input logic rd_clean,
    output logic wr_cancel,
    input logic rd_idle,
    input logic wr_idle,

    // sponge 0, target, tape and keygen stream
    output logic t_flush,
    output logic t_cmd_valid,
    input logic t_cmd_ready,
    output spg_cmd_t t_cmd,
    input logic t_cmd_done,
    output logic t_absorb_valid,
    input logic t_absorb_ready,
    output byte_beat_t t_absorb,
    input logic t_coef_valid,
    output logic t_coef_ready,
    input logic [15:0] t_coef,
    input logic tape_valid,
    output logic tape_ready,
    input rec_t tape,
    input logic t_out_valid,
    output logic t_out_ready,
    input byte_beat_t t_out,

    // sponge 2, key prefix and seed
    output logic s_flush,
    output logic s_cmd_valid,
    input logic s_cmd_ready,
    output spg_cmd_t s_cmd,
    input logic s_cmd_done,
    output logic s_absorb_valid,
    input logic s_absorb_ready,
    output byte_beat_t s_absorb,
    input logic s_out_valid,
    output logic s_out_ready,
    input byte_beat_t s_out,
    input logic s_state_valid,
    input logic [rf_pkg::RF_KECCAK_W-1:0] s_state_out,
    input logic [7:0] s_state_pos,
    output logic [rf_pkg::RF_KECCAK_W-1:0] s_state_in,

    // F partition of rf_ntt
    output logic ntt_flush,
    output logic ntt_cmd_valid,
    input logic ntt_cmd_ready,
    output ntt_cmd_t ntt_cmd,
    input logic ntt_done_valid,
    input ntt_done_t ntt_done,
    output logic ntt_load_valid,
    input logic ntt_load_ready,
    output logic [15:0] ntt_load,
    input logic ntt_store_valid,
    output logic ntt_store_ready,
    input logic [15:0] ntt_store,

    // key region port
    output logic region_valid,
    output region_req_t region_req,
    input logic region_rsp_valid,
    input region_rsp_t region_rsp
);

  import rf_pkg::*;

  localparam logic [10:0] TW_INVSQRT2 = 11'd2;
  localparam int unsigned MAX_N = rf_max_n(CFG);
  localparam int unsigned PASS_DEPTH = 8;

  // job dispatch, with one read of gm[2] for the leaf engine
  job_t job_q;
  logic keyx_start;
  logic sign_start;
  logic kgen_start;
  logic kgen_keyx_start;
  logic tw_first;
  rf_f64_t invsqrt2;
  logic job_flush;
  logic keyx_busy;
  logic sign_busy;
  logic kgen_busy;
  logic keyx_done_valid;
  logic sign_done_valid;
  logic kgen_done_valid;
  done_t keyx_done;
  done_t sign_done;
  done_t kgen_done;
  logic kgen_wipe;
  logic kgen_wipe_done;
  logic kgen_wiping;
  logic kgen_expands;
  logic kgen_flow;
  logic flow_kill;
  logic kgen_kill;
  logic flows_on;
  logic flow_abort;
  logic halting;
  logic unit_flush;
  logic datapath_clear;
  logic wiping;
  logic wipe_pass_valid;
  logic wipe_ntt_valid;
  logic [1:0] wipe_part;
  logic fft_done_own;
  logic fft_cmd_ready;
  logic sampz_tape_valid;
  logic sampz_tape_ready;
  rec_t sampz_tape;

  // the sampler's tape buffer is overwritten with zero records, since a flush
  // only resets its pointers. The last record offered stays unaccepted and is
  // dropped by the flush that ends the wipe.
  assign sampz_tape_valid = wiping || tape_valid;
  assign sampz_tape = wiping ? '0 : tape;
  assign tape_ready = sampz_tape_ready && !wiping;

  assign const_logn = job_q.logn;
  assign rd_cancel = flow_abort || !flows_on;
  assign wr_cancel = flow_abort || !flows_on;
  assign ntt_flush = unit_flush;
  assign flow_kill = fault || datapath_clear;
  // rf_kgen is killed in the flush cycle ahead of the wipe and released during it, because its
  // own wipe stops under a kill. A fault in the wipe passes through the flush cycle again, so
  // the kill is also held off until a wipe of rf_kgen that has started ends.
  assign kgen_kill = flow_kill && !wiping && !kgen_wiping;

  // rf_keyx runs inside a KEYGEN while it expands, and rf_kgen holds the shared ports otherwise
  assign kgen_expands = kgen_busy && keyx_busy;
  assign kgen_flow = kgen_busy && !keyx_busy;

  rf_fctx_job #(
      .CFG(CFG),
      .job_t(job_t),
      .done_t(done_t)
  ) u_job (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .busy(busy),
      .job_abort(job_abort),
      .fault(fault),
      .done_valid(done_valid),
      .done(done),
      .wipe_request(wipe_request),
      .job_q(job_q),
      .tw_first(tw_first),
      .tw_re(tw_data[0].re),
      .invsqrt2(invsqrt2),
      .keyx_start(keyx_start),
      .sign_start(sign_start),
      .kgen_start(kgen_start),
      .keyx_done_valid(keyx_done_valid && !kgen_busy),
      .keyx_done(keyx_done),
      .sign_done_valid(sign_done_valid),
      .sign_done(sign_done),
      .kgen_done_valid(kgen_done_valid),
      .kgen_done(kgen_done),
      .flows_on(flows_on),
      .flow_abort(flow_abort),
      .halting(halting),
      .halted(halted),
      .job_flush(job_flush),
      .unit_flush(unit_flush),
      .datapath_clear(datapath_clear),
      .wiping(wiping),
      .wipe_pass_valid(wipe_pass_valid),
      .pass_ready(fft_cmd_ready),
      .pass_done(fft_done_own),
      .wipe_ntt_valid(wipe_ntt_valid),
      .wipe_part(wipe_part),
      .ntt_ready(ntt_cmd_ready),
      .ntt_done(ntt_done_valid),
      .tape_full(!sampz_tape_ready),
      .rd_clean(rd_clean),
      .kgen_wipe(kgen_wipe),
      .kgen_wipe_done(kgen_wipe_done),
      .kgen_wiping(kgen_wiping),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle)
  );

  // rf_fft passes, each done returned to its issuer
  logic fft_cmd_valid;
  rf_pass_cmd_t fft_cmd;
  logic fft_done_valid;
  rf_pass_done_t fft_done;
  logic keyx_pass_valid;
  rf_pass_cmd_t keyx_pass_cmd;
  logic sign_pass_valid;
  rf_pass_cmd_t sign_pass_cmd;
  logic tree_pass_valid;
  rf_pass_cmd_t tree_pass_cmd;
  logic kgen_pass_valid;
  rf_pass_cmd_t kgen_pass_cmd;
  logic [4:0] pass_owner;
  logic [4:0] pass_pick;
  logic owner_room;
  logic owner_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the owner count is read by the assertions only
  logic [$clog2(PASS_DEPTH+1)-1:0] owner_count;
  /* verilator lint_on UNUSEDSIGNAL */
  rf_pass_cmd_t wipe_pass_cmd;

  always_comb begin
    wipe_pass_cmd = '0;
    wipe_pass_cmd.op = RF_PASS_CLEAR;
    wipe_pass_cmd.logn = 4'(CFG.max_logn + 2);
  end

  always_comb begin
    pass_pick = '0;
    if (wipe_pass_valid) pass_pick = 5'b01000;
    else if (!flows_on) pass_pick = '0;
    else if (tree_pass_valid) pass_pick = 5'b00100;
    else if (sign_pass_valid) pass_pick = 5'b00010;
    else if (keyx_pass_valid) pass_pick = 5'b00001;
    else if (kgen_pass_valid) pass_pick = 5'b10000;
    fft_cmd_valid = |pass_pick;
    if (!owner_room) begin
      pass_pick = '0;
      fft_cmd_valid = 1'b0;
    end
    fft_cmd = pass_pick[4] ? kgen_pass_cmd : pass_pick[3] ? wipe_pass_cmd :
        pass_pick[2] ? tree_pass_cmd : pass_pick[1] ? sign_pass_cmd : keyx_pass_cmd;
  end

  // passes may overlap in rf_fft and finish in issue order, so their issuers queue here
  rf_fifo #(
      .data_t(logic [4:0]),
      .DEPTH (PASS_DEPTH)
  ) u_pass_owner (
      .clk(clk),
      .rst_n(rst_n),
      .flush(unit_flush),
      .in_valid(fft_cmd_valid && fft_cmd_ready),
      .in_ready(owner_room),
      .in_data(pass_pick),
      .out_valid(owner_valid),
      .out_ready(fft_done_valid),
      .out_data(pass_owner),
      .count(owner_count)
  );

  assign fft_done_own = fft_done_valid && pass_owner[3];

  // rf_fpu
  logic [P-1:0] fpu_pass_valid;
  logic [P-1:0] fpu_pass_ready;
  rf_fpu_req_t fpu_pass_req[P];
  logic [P-1:0] fpu_leaf_valid;
  logic [P-1:0] fpu_leaf_ready;
  rf_fpu_req_t fpu_leaf_req[P];
  logic [P-1:0] fpu_rsp_valid;
  logic [P-1:0] fpu_rsp_leaf;
  rf_fpu_rsp_t fpu_rsp[P];
  logic div_valid;
  logic div_ready;
  rf_fdiv_req_t div_req;
  logic div_rsp_valid;
  rf_fdiv_rsp_t div_rsp;

  rf_fpu #(
      .CFG(CFG)
  ) u_fpu (
      .clk(clk),
      .rst_n(rst_n),
      .clear(datapath_clear),
      .pass_valid(fpu_pass_valid),
      .pass_ready(fpu_pass_ready),
      .pass_req(fpu_pass_req),
      .leaf_valid(fpu_leaf_valid),
      .leaf_ready(fpu_leaf_ready),
      .leaf_req(fpu_leaf_req),
      .rsp_valid(fpu_rsp_valid),
      .rsp_leaf(fpu_rsp_leaf),
      .rsp(fpu_rsp),
      .div_valid(div_valid),
      .div_ready(div_ready),
      .div_req(div_req),
      .div_rsp_valid(div_rsp_valid),
      .div_rsp(div_rsp)
  );

  // twiddle lanes, taken over for one read at the start of a job
  logic [P-1:0] fft_tw_valid;
  logic [10:0] fft_tw_index[P];
  rf_cplx_t fft_tw_data[P];

  for (genvar p = 0; p < P; p++) begin : g_tw
    assign tw_req_valid[p] = fft_tw_valid[p] || (p == 0 && tw_first);
    assign tw_index[p] = (p == 0 && tw_first) ? TW_INVSQRT2 : fft_tw_index[p];
    assign fft_tw_data[p] = tw_data[p];
  end

  // key region, flows before rf_fft, responses in request order
  logic fft_region_valid;
  logic fft_region_ready;
  region_req_t fft_region_req;
  logic fft_region_rsp_valid;
  logic own_region_valid;
  region_req_t own_region_req;
  logic own_region_rsp_valid;
  logic keyx_region_valid;
  region_req_t keyx_region_req;
  logic sign_region_valid;
  region_req_t sign_region_req;
  logic kgen_region_valid;
  region_req_t kgen_region_req;
  logic read_push;
  logic read_owner;
  logic read_owner_valid;
  logic read_owner_head;
  logic [2:0] read_count;
  logic read_room;

  always_comb begin
    own_region_valid = sign_region_valid;
    own_region_req   = sign_region_req;
    if (keyx_busy) begin
      own_region_valid = keyx_region_valid;
      own_region_req   = keyx_region_req;
    end else if (kgen_busy) begin
      own_region_valid = kgen_region_valid;
      own_region_req   = kgen_region_req;
    end
    own_region_valid = own_region_valid && flows_on;
  end

  assign fft_region_ready = !own_region_valid;
  assign region_valid = own_region_valid || fft_region_valid;
  assign region_req = own_region_valid ? own_region_req : fft_region_req;
  assign read_push = region_valid && !region_req.write;
  assign read_owner = own_region_valid;

  rf_fifo #(
      .data_t(logic),
      .DEPTH (4)
  ) u_read_order (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(read_push),
      .in_ready(read_room),
      .in_data(read_owner),
      .out_valid(read_owner_valid),
      .out_ready(region_rsp_valid),
      .out_data(read_owner_head),
      .count(read_count)
  );

  assign own_region_rsp_valid = region_rsp_valid && read_owner_head;
  assign fft_region_rsp_valid = region_rsp_valid && !read_owner_head;

  // leaf memory port, rf_keyx during a LOAD_KEY and the walker otherwise
  logic leaf_mem_valid;
  logic leaf_mem_ready;
  rf_leaf_mem_req_t leaf_mem_req;
  logic leaf_mem_rsp_valid;
  rf_cplx_t leaf_mem_rsp;
  logic keyx_leaf_valid;
  rf_leaf_mem_req_t keyx_leaf_req;
  logic tree_leaf_valid;
  rf_leaf_mem_req_t tree_leaf_req;

  assign leaf_mem_valid = keyx_busy ? keyx_leaf_valid : tree_leaf_valid;
  assign leaf_mem_req   = keyx_busy ? keyx_leaf_req : tree_leaf_req;

  // coefficient streams
  logic fft_coef_in_valid;
  logic fft_coef_in_ready;
  rf_coef_beat_t fft_coef_in;
  logic fft_coef_out_valid;
  logic fft_coef_out_ready;
  rf_coef_beat_t fft_coef_out;
  logic fft_f64_valid;
  logic fft_f64_ready;
  rf_f64_beat_t fft_f64;
  logic keyx_coef_valid;
  rf_coef_beat_t keyx_coef;
  logic sign_coef_valid;
  rf_coef_beat_t sign_coef;
  logic kgen_coef_valid;
  rf_coef_beat_t kgen_coef;
  logic sign_coef_out_ready;
  logic kgen_k_ready;

  always_comb begin
    fft_coef_in_valid = sign_coef_valid;
    fft_coef_in = sign_coef;
    if (keyx_busy) begin
      fft_coef_in_valid = keyx_coef_valid;
      fft_coef_in = keyx_coef;
    end else if (kgen_busy) begin
      fft_coef_in_valid = kgen_coef_valid;
      fft_coef_in = kgen_coef;
    end
    fft_coef_in_valid = fft_coef_in_valid && flows_on;
  end

  assign fft_coef_out_ready = kgen_busy ? kgen_k_ready : sign_coef_out_ready;

  rf_fft #(
      .CFG(CFG)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .flush(unit_flush),
      .cmd_valid(fft_cmd_valid),
      .cmd_ready(fft_cmd_ready),
      .cmd(fft_cmd),
      .done_valid(fft_done_valid),
      .done(fft_done),
      .pass_valid(fpu_pass_valid),
      .pass_ready(fpu_pass_ready),
      .pass_req(fpu_pass_req),
      .rsp_valid(fpu_rsp_valid),
      .rsp_leaf(fpu_rsp_leaf),
      .rsp(fpu_rsp),
      .div_valid(div_valid),
      .div_ready(div_ready),
      .div_req(div_req),
      .div_rsp_valid(div_rsp_valid),
      .div_rsp(div_rsp),
      .tw_req_valid(fft_tw_valid),
      .tw_index(fft_tw_index),
      .tw_data(fft_tw_data),
      .region_req_valid(fft_region_valid),
      .region_req_ready(fft_region_ready),
      .region_req(fft_region_req),
      .region_rsp_valid(fft_region_rsp_valid),
      .region_rsp(region_rsp),
      .leaf_mem_valid(leaf_mem_valid),
      .leaf_mem_ready(leaf_mem_ready),
      .leaf_mem_req(leaf_mem_req),
      .leaf_mem_rsp_valid(leaf_mem_rsp_valid),
      .leaf_mem_rsp(leaf_mem_rsp),
      .coef_in_valid(fft_coef_in_valid),
      .coef_in_ready(fft_coef_in_ready),
      .coef_in(fft_coef_in),
      .coef_out_valid(fft_coef_out_valid),
      .coef_out_ready(fft_coef_out_ready),
      .coef_out(fft_coef_out),
      .f64_in_valid(fft_f64_valid && kgen_flow && flows_on),
      .f64_in_ready(fft_f64_ready),
      .f64_in(fft_f64)
  );

  // ffSampling walker and the samplers
  logic tree_cmd_valid;
  logic tree_cmd_ready;
  rf_tree_cmd_t tree_cmd;
  logic tree_done_valid;
  rf_tree_done_t tree_done;
  logic pair_valid;
  logic pair_ready;
  rf_pair_req_t pair_req;
  logic pair_rsp_valid;
  rf_pair_rsp_t pair_rsp;

  rf_tree #(
      .CFG(CFG)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job_flush || unit_flush),
      .invsqrt2(invsqrt2),
      .cmd_valid(tree_cmd_valid && flows_on),
      .cmd_ready(tree_cmd_ready),
      .cmd(tree_cmd),
      .done_valid(tree_done_valid),
      .done(tree_done),
      .pass_valid(tree_pass_valid),
      .pass_ready(fft_cmd_ready && pass_pick[2]),
      .pass_cmd(tree_pass_cmd),
      .pass_done_valid(fft_done_valid && pass_owner[2]),
      .pass_done(fft_done),
      .leaf_mem_valid(tree_leaf_valid),
      .leaf_mem_ready(leaf_mem_ready && !keyx_busy),
      .leaf_mem_req(tree_leaf_req),
      .leaf_mem_rsp_valid(leaf_mem_rsp_valid && !keyx_busy),
      .leaf_mem_rsp(leaf_mem_rsp),
      .leaf_valid(fpu_leaf_valid),
      .leaf_ready(fpu_leaf_ready),
      .leaf_req(fpu_leaf_req),
      .rsp_valid(fpu_rsp_valid),
      .rsp_leaf(fpu_rsp_leaf),
      .rsp(fpu_rsp),
      .pair_valid(pair_valid),
      .pair_ready(pair_ready),
      .pair_req(pair_req),
      .pair_rsp_valid(pair_rsp_valid),
      .pair_rsp(pair_rsp)
  );

  rf_sampz #(
      .CFG(CFG)
  ) u_sampz (
      .clk(clk),
      .rst_n(rst_n),
      .clear(datapath_clear),
      .flush(job_flush || t_flush),
      .pair_valid(pair_valid),
      .pair_ready(pair_ready),
      .pair_req(pair_req),
      .pair_rsp_valid(pair_rsp_valid),
      .pair_rsp(pair_rsp),
      .tape_valid(sampz_tape_valid),
      .tape_ready(sampz_tape_ready),
      .tape(sampz_tape),
      .sigma_min(scalars.sigma_min),
      .inv_2sigma2_max(scalars.inv_2sigma2_max),
      .inv_ln2(scalars.inv_ln2),
      .ln2(scalars.ln2),
      .exp_coefs(exp_coefs),
      .cdt(cdt)
  );

  // key expansion, signing and key generation
  logic keyx_rd_cmd_valid;
  dma_cmd_t keyx_rd_cmd;
  logic keyx_rd_beat_ready;
  logic sign_rd_cmd_valid;
  dma_cmd_t sign_rd_cmd;
  logic sign_rd_beat_ready;
  dma_cmd_t sign_wr_cmd;
  dma_wbeat_t sign_wr_beat;
  spg_cmd_t sign_t_cmd;
  byte_beat_t sign_t_absorb;
  logic keyx_store_ready;
  logic keyx_spg_flush;
  logic keyx_spg_cmd_valid;
  spg_cmd_t keyx_spg_cmd;
  logic keyx_absorb_valid;
  byte_beat_t keyx_absorb;
  logic sign_s_flush;
  logic trng_open;
  logic sign_trng_ready;
  logic sign_wr_cmd_valid;
  logic sign_wr_beat_valid;
  logic sign_t_flush;
  logic sign_t_cmd_valid;
  logic sign_t_absorb_valid;
  logic sign_s_cmd_valid;
  spg_cmd_t sign_s_cmd;
  logic sign_s_absorb_valid;
  byte_beat_t sign_s_absorb;
  logic keyx_ntt_valid;
  ntt_cmd_t keyx_ntt_cmd;
  logic keyx_load_valid;
  logic [15:0] keyx_load;
  logic sign_ntt_valid;
  ntt_cmd_t sign_ntt_cmd;
  logic sign_load_valid;
  logic [15:0] sign_load;

  logic kgen_trng_ready;
  logic kgen_rd_cmd_valid;
  dma_cmd_t kgen_rd_cmd;
  logic kgen_rd_beat_ready;
  logic kgen_wr_cmd_valid;
  dma_cmd_t kgen_wr_cmd;
  logic kgen_wr_beat_valid;
  dma_wbeat_t kgen_wr_beat;
  logic kgen_t_flush;
  logic kgen_t_cmd_valid;
  spg_cmd_t kgen_t_cmd;
  logic kgen_t_absorb_valid;
  byte_beat_t kgen_t_absorb;
  logic kgen_t_out_ready;
  logic kgen_ntt_valid;
  ntt_cmd_t kgen_ntt_cmd;
  logic kgen_load_valid;
  logic [15:0] kgen_load;
  logic kgen_store_ready;
  logic kgen_image_valid;
  rf_kg_key_beat_t kgen_image;
  /* verilator lint_off UNUSEDSIGNAL */
  // the phase is watched by the testbench and the assertions only
  rf_kgen_pkg::rf_kgen_phase_e kgen_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  rf_keyx #(
      .CFG(CFG),
      .job_t(job_t),
      .done_t(done_t),
      .dma_cmd_t(dma_cmd_t),
      .dma_rbeat_t(dma_rbeat_t),
      .spg_cmd_t(spg_cmd_t),
      .byte_beat_t(byte_beat_t),
      .region_req_t(region_req_t),
      .ntt_cmd_t(ntt_cmd_t),
      .ntt_done_t(ntt_done_t)
  ) u_keyx (
      .clk(clk),
      .rst_n(rst_n),
      .start(keyx_start || kgen_keyx_start),
      .job(job_q),
      .job_abort(flow_abort),
      .kill(flow_kill),
      .busy(keyx_busy),
      .done_valid(keyx_done_valid),
      .done(keyx_done),
      .scalars(scalars),
      .dma_cmd_valid(keyx_rd_cmd_valid),
      .dma_cmd_ready(rd_cmd_ready || kgen_busy),
      .dma_cmd(keyx_rd_cmd),
      .dma_beat_valid((kgen_busy ? kgen_image_valid : rd_beat_valid) && keyx_busy),
      .dma_beat_ready(keyx_rd_beat_ready),
      .dma_beat(kgen_busy ? kgen_image : rd_beat),
      .dma_idle(rd_idle),
      .spg_flush(keyx_spg_flush),
      .spg_cmd_valid(keyx_spg_cmd_valid),
      .spg_cmd_ready(s_cmd_ready),
      .spg_cmd(keyx_spg_cmd),
      .spg_cmd_done(s_cmd_done && keyx_busy),
      .spg_absorb_valid(keyx_absorb_valid),
      .spg_absorb_ready(s_absorb_ready),
      .spg_absorb(keyx_absorb),
      .spg_state_valid(s_state_valid && keyx_busy),
      .spg_state(s_state_out),
      .spg_state_pos(s_state_pos),
      .pass_valid(keyx_pass_valid),
      .pass_ready(fft_cmd_ready && pass_pick[0]),
      .pass_cmd(keyx_pass_cmd),
      .pass_done(fft_done_valid && pass_owner[0]),
      .pass_done_tag(fft_done.tag),
      .coef_valid(keyx_coef_valid),
      .coef_ready(fft_coef_in_ready && keyx_busy),
      .coef(keyx_coef),
      .leaf_valid(keyx_leaf_valid),
      .leaf_ready(leaf_mem_ready && keyx_busy),
      .leaf_req(keyx_leaf_req),
      .leaf_rsp_valid(leaf_mem_rsp_valid && keyx_busy),
      .leaf_rsp(leaf_mem_rsp),
      .region_valid(keyx_region_valid),
      .region_req(keyx_region_req),
      .ntt_cmd_valid(keyx_ntt_valid),
      .ntt_cmd_ready(ntt_cmd_ready && keyx_busy && flows_on),
      .ntt_cmd(keyx_ntt_cmd),
      .ntt_done_valid(ntt_done_valid && keyx_busy),
      .ntt_done(ntt_done),
      .ntt_load_valid(keyx_load_valid),
      .ntt_load_ready(ntt_load_ready && keyx_busy && flows_on),
      .ntt_load(keyx_load),
      .ntt_store_valid(ntt_store_valid && keyx_busy),
      .ntt_store_ready(keyx_store_ready),
      .ntt_store(ntt_store)
  );

  rf_sign #(
      .CFG(CFG),
      .job_t(job_t),
      .done_t(done_t),
      .dma_cmd_t(dma_cmd_t),
      .dma_rbeat_t(dma_rbeat_t),
      .dma_wbeat_t(dma_wbeat_t),
      .dma_wresp_t(dma_wresp_t),
      .spg_cmd_t(spg_cmd_t),
      .byte_beat_t(byte_beat_t),
      .region_req_t(region_req_t),
      .region_rsp_t(region_rsp_t),
      .ntt_cmd_t(ntt_cmd_t),
      .ntt_done_t(ntt_done_t)
  ) u_sign (
      .clk(clk),
      .rst_n(rst_n),
      .start(sign_start),
      .job(job_q),
      .job_abort(flow_abort),
      .kill(flow_kill),
      .busy(sign_busy),
      .done_valid(sign_done_valid),
      .done(sign_done),
      .scalars(scalars),
      .restart_limit(restart_limit),
      .trng_valid(trng_valid && trng_open),
      .trng_ready(sign_trng_ready),
      .trng_data(trng_data),
      .rd_cmd_valid(sign_rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd(sign_rd_cmd),
      .rd_beat_valid(rd_beat_valid && sign_busy),
      .rd_beat_ready(sign_rd_beat_ready),
      .rd_beat(rd_beat),
      .wr_cmd_valid(sign_wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready && !kgen_busy),
      .wr_cmd(sign_wr_cmd),
      .wr_beat_valid(sign_wr_beat_valid),
      .wr_beat_ready(wr_beat_ready && !kgen_busy),
      .wr_beat(sign_wr_beat),
      .wr_resp_valid(wr_resp_valid && !kgen_busy),
      .wr_resp(wr_resp),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle),
      .t_flush(sign_t_flush),
      .t_cmd_valid(sign_t_cmd_valid),
      .t_cmd_ready(t_cmd_ready && !kgen_busy),
      .t_cmd(sign_t_cmd),
      .t_cmd_done(t_cmd_done && !kgen_busy),
      .t_absorb_valid(sign_t_absorb_valid),
      .t_absorb_ready(t_absorb_ready && !kgen_busy),
      .t_absorb(sign_t_absorb),
      .t_coef_valid(t_coef_valid),
      .t_coef_ready(t_coef_ready),
      .t_coef(t_coef),
      .s_flush(sign_s_flush),
      .s_cmd_valid(sign_s_cmd_valid),
      .s_cmd_ready(s_cmd_ready),
      .s_cmd(sign_s_cmd),
      .s_cmd_done(s_cmd_done && sign_busy),
      .s_absorb_valid(sign_s_absorb_valid),
      .s_absorb_ready(s_absorb_ready),
      .s_absorb(sign_s_absorb),
      .s_out_valid(s_out_valid),
      .s_out_ready(s_out_ready),
      .s_out(s_out),
      .s_state(s_state_in),
      .pass_valid(sign_pass_valid),
      .pass_ready(fft_cmd_ready && pass_pick[1]),
      .pass_cmd(sign_pass_cmd),
      .pass_done(fft_done_valid && pass_owner[1]),
      .pass_done_tag(fft_done.tag),
      .coef_in_valid(sign_coef_valid),
      .coef_in_ready(fft_coef_in_ready && !keyx_busy && !kgen_busy),
      .coef_in(sign_coef),
      .coef_out_valid(fft_coef_out_valid && !kgen_busy),
      .coef_out_ready(sign_coef_out_ready),
      .coef_out(fft_coef_out),
      .region_valid(sign_region_valid),
      .region_req(sign_region_req),
      .region_rsp_valid(own_region_rsp_valid && !keyx_busy && !kgen_busy),
      .region_rsp(region_rsp),
      .tree_valid(tree_cmd_valid),
      .tree_ready(tree_cmd_ready),
      .tree_cmd(tree_cmd),
      .tree_done_valid(tree_done_valid),
      .tree_done(tree_done),
      .ntt_cmd_valid(sign_ntt_valid),
      .ntt_cmd_ready(ntt_cmd_ready && !keyx_busy && !kgen_busy && flows_on),
      .ntt_cmd(sign_ntt_cmd),
      .ntt_done_valid(ntt_done_valid && !keyx_busy && !kgen_busy),
      .ntt_done(ntt_done),
      .ntt_load_valid(sign_load_valid),
      .ntt_load_ready(ntt_load_ready && !keyx_busy && !kgen_busy && flows_on),
      .ntt_load(sign_load)
  );

  // key generation
  rf_kgen #(
      .CFG(CFG),
      .job_t(job_t),
      .done_t(done_t),
      .dma_cmd_t(dma_cmd_t),
      .dma_rbeat_t(dma_rbeat_t),
      .dma_wbeat_t(dma_wbeat_t),
      .dma_wresp_t(dma_wresp_t),
      .spg_cmd_t(spg_cmd_t),
      .byte_beat_t(byte_beat_t),
      .ntt_cmd_t(ntt_cmd_t),
      .ntt_done_t(ntt_done_t),
      .region_req_t(region_req_t),
      .region_rsp_t(region_rsp_t),
      .prime_req_t(prime_req_t),
      .prime_t(prime_t),
      .sched_req_t(sched_req_t),
      .sched_t(sched_t)
  ) u_kgen (
      .clk(clk),
      .rst_n(rst_n),
      .start(kgen_start),
      .job(job_q),
      .job_abort(flow_abort),
      .kill(kgen_kill),
      .busy(kgen_busy),
      .done_valid(kgen_done_valid),
      .done(kgen_done),
      .keygen_limit(keygen_limit),
      .phase(kgen_phase),
      .wipe(kgen_wipe),
      .wipe_done(kgen_wipe_done),
      .kg_scalars(kg_scalars),
      .kg_cdt(kg_cdt),
      .prime_req_valid(prime_req_valid),
      .prime_req(prime_req),
      .prime(prime_data),
      .sched_req_valid(sched_req_valid),
      .sched_req(sched_req),
      .sched(sched_data),
      .trng_valid(trng_valid && trng_open),
      .trng_ready(kgen_trng_ready),
      .trng_data(trng_data),
      .rd_cmd_valid(kgen_rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready && kgen_flow),
      .rd_cmd(kgen_rd_cmd),
      .rd_beat_valid(rd_beat_valid && kgen_busy),
      .rd_beat_ready(kgen_rd_beat_ready),
      .rd_beat(rd_beat),
      .wr_cmd_valid(kgen_wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready && kgen_busy),
      .wr_cmd(kgen_wr_cmd),
      .wr_beat_valid(kgen_wr_beat_valid),
      .wr_beat_ready(wr_beat_ready && kgen_busy),
      .wr_beat(kgen_wr_beat),
      .wr_resp_valid(wr_resp_valid && kgen_busy),
      .wr_resp(wr_resp),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle),
      .t_flush(kgen_t_flush),
      .t_cmd_valid(kgen_t_cmd_valid),
      .t_cmd_ready(t_cmd_ready && kgen_busy),
      .t_cmd(kgen_t_cmd),
      .t_cmd_done(t_cmd_done && kgen_busy),
      .t_absorb_valid(kgen_t_absorb_valid),
      .t_absorb_ready(t_absorb_ready && kgen_busy),
      .t_absorb(kgen_t_absorb),
      .t_out_valid(t_out_valid && kgen_busy),
      .t_out_ready(kgen_t_out_ready),
      .t_out(t_out),
      .pass_valid(kgen_pass_valid),
      .pass_ready(fft_cmd_ready && pass_pick[4]),
      .pass_cmd(kgen_pass_cmd),
      .pass_done_valid(fft_done_valid && pass_owner[4]),
      .pass_done(fft_done),
      .coef_valid(kgen_coef_valid),
      .coef_ready(fft_coef_in_ready && kgen_flow),
      .coef(kgen_coef),
      .f64_valid(fft_f64_valid),
      .f64_ready(fft_f64_ready && kgen_flow && flows_on),
      .f64(fft_f64),
      .k_valid(fft_coef_out_valid && kgen_busy),
      .k_ready(kgen_k_ready),
      .k(fft_coef_out),
      .ntt_cmd_valid(kgen_ntt_valid),
      .ntt_cmd_ready(ntt_cmd_ready && kgen_flow && flows_on),
      .ntt_cmd(kgen_ntt_cmd),
      .ntt_done_valid(ntt_done_valid && kgen_flow),
      .ntt_done(ntt_done),
      .ntt_load_valid(kgen_load_valid),
      .ntt_load_ready(ntt_load_ready && kgen_flow && flows_on),
      .ntt_load(kgen_load),
      .ntt_store_valid(ntt_store_valid && kgen_flow),
      .ntt_store_ready(kgen_store_ready),
      .ntt_store(ntt_store),
      .keyx_start(kgen_keyx_start),
      .image_valid(kgen_image_valid),
      .image_ready(keyx_rd_beat_ready && kgen_expands),
      .image(kgen_image),
      .keyx_done_valid(keyx_done_valid && kgen_busy),
      .keyx_done(keyx_done),
      .region_valid(kgen_region_valid),
      .region_req(kgen_region_req),
      .region_rsp_valid(own_region_rsp_valid && kgen_flow),
      .region_rsp(region_rsp)
  );

  // shared ports, steered by the flow that holds the job and closed outside it
  ntt_cmd_t wipe_ntt_cmd;

  always_comb begin
    wipe_ntt_cmd = '0;
    wipe_ntt_cmd.op = RF_NTT_CLEAR;
    wipe_ntt_cmd.logn = 4'(CFG.max_logn);
    wipe_ntt_cmd.a = RF_NADDR_W'(wipe_part) << $clog2(MAX_N);
  end

  // a warning that passes without a fault closes the TRNG for one cycle, and rf_sign
  // sees no word in that cycle
  assign trng_open = flows_on && !flow_abort && !fault_due;

  // DMA read and write clients
  always_comb begin
    rd_cmd_valid = sign_rd_cmd_valid;
    rd_cmd = sign_rd_cmd;
    rd_beat_ready = sign_rd_beat_ready;
    if (kgen_busy) begin
      rd_cmd_valid = kgen_rd_cmd_valid && !keyx_busy;
      rd_cmd = kgen_rd_cmd;
      rd_beat_ready = kgen_rd_beat_ready;
    end else if (keyx_busy) begin
      rd_cmd_valid = keyx_rd_cmd_valid;
      rd_cmd = keyx_rd_cmd;
      rd_beat_ready = keyx_rd_beat_ready;
    end
    rd_cmd_valid  = rd_cmd_valid && flows_on;
    rd_beat_ready = rd_beat_ready || !flows_on;
  end

  assign wr_cmd_valid = (kgen_busy ? kgen_wr_cmd_valid : sign_wr_cmd_valid) && flows_on;
  assign wr_cmd = kgen_busy ? kgen_wr_cmd : sign_wr_cmd;
  assign wr_beat_valid = (kgen_busy ? kgen_wr_beat_valid : sign_wr_beat_valid) && flows_on;
  assign wr_beat = kgen_busy ? kgen_wr_beat : sign_wr_beat;
  assign trng_ready = (sign_trng_ready || kgen_trng_ready) && trng_open;

  // sponges
  assign t_flush = sign_t_flush || kgen_t_flush || unit_flush;
  assign t_cmd_valid = (kgen_busy ? kgen_t_cmd_valid : sign_t_cmd_valid) && flows_on;
  assign t_cmd = kgen_busy ? kgen_t_cmd : sign_t_cmd;
  assign t_absorb_valid = (kgen_busy ? kgen_t_absorb_valid : sign_t_absorb_valid) && flows_on;
  assign t_absorb = kgen_busy ? kgen_t_absorb : sign_t_absorb;
  // only a KEYGEN squeezes bytes from sponge 0, so the port drains outside one
  assign t_out_ready = kgen_busy ? kgen_t_out_ready : 1'b1;
  assign s_flush = keyx_spg_flush || sign_s_flush || unit_flush;
  assign s_cmd_valid = (keyx_busy ? keyx_spg_cmd_valid : sign_s_cmd_valid) && flows_on;
  assign s_cmd = keyx_busy ? keyx_spg_cmd : sign_s_cmd;
  assign s_absorb_valid = (keyx_busy ? keyx_absorb_valid : sign_s_absorb_valid) && flows_on;
  assign s_absorb = keyx_busy ? keyx_absorb : sign_s_absorb;

  // F partition of rf_ntt
  logic flow_ntt_valid;
  ntt_cmd_t flow_ntt_cmd;

  always_comb begin
    flow_ntt_valid = sign_ntt_valid;
    flow_ntt_cmd = sign_ntt_cmd;
    ntt_load_valid = sign_load_valid;
    ntt_load = sign_load;
    if (keyx_busy) begin
      flow_ntt_valid = keyx_ntt_valid;
      flow_ntt_cmd = keyx_ntt_cmd;
      ntt_load_valid = keyx_load_valid;
      ntt_load = keyx_load;
    end else if (kgen_busy) begin
      flow_ntt_valid = kgen_ntt_valid;
      flow_ntt_cmd = kgen_ntt_cmd;
      ntt_load_valid = kgen_load_valid;
      ntt_load = kgen_load;
    end
    ntt_load_valid = ntt_load_valid && flows_on;
  end

  assign ntt_cmd_valid = wipe_ntt_valid || (flow_ntt_valid && flows_on);
  assign ntt_cmd = wipe_ntt_valid ? wipe_ntt_cmd : flow_ntt_cmd;
  assign ntt_store_ready = kgen_flow ? kgen_store_ready : keyx_store_ready;

`ifndef SYNTHESIS
  a_one_flow :
  assert property (@(posedge clk) disable iff (!rst_n) !(keyx_busy && sign_busy));
  a_one_pass_issuer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tree_pass_valid, sign_pass_valid, keyx_pass_valid, kgen_pass_valid}
  ));
  a_read_order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_push |-> read_room && read_count < 3'd4);
  a_pass_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fft_done_valid && !unit_flush |-> owner_valid);
  a_read_order_known :
  assert property (@(posedge clk) disable iff (!rst_n) region_rsp_valid |-> read_owner_valid);
  a_job_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |=> busy);
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {keyx_done_valid, sign_done_valid, kgen_done_valid}
  ));

  // key generation beside the other flows
  a_kgen_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(kgen_busy && sign_busy));
  a_kgen_quiet_in_expand :
  assert property (@(posedge clk) disable iff (!rst_n)
    kgen_expands |-> !kgen_pass_valid && !kgen_coef_valid && !fft_f64_valid && !kgen_ntt_valid &&
      !kgen_load_valid && !kgen_rd_cmd_valid && !kgen_region_valid);
  a_kgen_starts_keyx_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    kgen_keyx_start |-> kgen_busy && !keyx_busy && !keyx_start);
  a_keyx_command_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    kgen_busy && rd_cmd_valid |-> !keyx_busy && rd_cmd == kgen_rd_cmd);
  a_one_trng_taker :
  assert property (@(posedge clk) disable iff (!rst_n) !(sign_trng_ready && kgen_trng_ready));
  a_kgen_wipe_idle :
  assert property (@(posedge clk) disable iff (!rst_n) kgen_wipe |-> !kgen_busy && wiping);
  a_kgen_wipe_unkilled :
  assert property (@(posedge clk) disable iff (!rst_n) kgen_wiping |-> !kgen_kill);

  a_wipe_owns_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
    wiping |-> !(fft_cmd_valid && !pass_pick[3]) && !t_cmd_valid && !s_cmd_valid);
  a_no_trng_when_warned :
  assert property (@(posedge clk) disable iff (!rst_n) fault_due |-> !trng_ready);
  a_no_trng_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) flow_abort |-> !trng_ready);
  a_quiet_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    halting |-> !done_valid && !rd_cmd_valid && !wr_cmd_valid && !trng_ready);
`endif

endmodule
