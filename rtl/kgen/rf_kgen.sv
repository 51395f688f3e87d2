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

  import rf_pkg::*;

  localparam int unsigned TIMER_W = 16;
  localparam int unsigned BEATS_W = CFG.max_logn + 1;
  // cycles from an abort seen with the DMA clients and rf_keyx idle to the completion
  localparam int unsigned ABORT_CYCLES = 3;

  // Cycles of a SAMPLE phase from the sampler start. Sponge 0 alone squeezes a 136-byte block
  // about every 36 cycles, as it extracts a block only between permutations, so the 2,048 words
  // of a candidate take about 4,340 cycles by where the candidate starts in a block. The phase is
  // held to this count so that its length depends on neither.
  localparam int unsigned KGEN_SAMPLE_CYCLES = 4500;

  // candidate words of the keygen stream, squeezed as bytes
  localparam int unsigned KGEN_CANDIDATE_BYTES = 2048 * 8;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SEED,
    ST_SAMPLE,
    ST_CHECK,
    ST_SOLVE,
    ST_EXPAND,
    ST_OUT_H,
    ST_OUT_IMAGE,
    ST_FINISH,
    ST_DRAIN,
    ST_DONE
  } state_e;

  state_e state;
  rf_status_e status;
  logic [KGEN_LOGN_W-1:0] logn;
  logic [RF_AXI_ADDR_W-1:0] msg_addr;
  logic [RF_AXI_ADDR_W-1:0] key_addr;
  logic [RF_AXI_ADDR_W-1:0] export_addr;
  logic export_image;
  logic [15:0] limit;
  logic [15:0] restarts;
  logic [TIMER_W-1:0] elapsed;
  logic [TIMER_W-1:0] check_cycles;
  logic aborted;
  logic write_error;
  logic keyx_running;
  logic started;
  logic unit_done;
  logic unit_done_seen;
  logic [1:0] unit_reason;
  logic abort_start;
  logic error_stop;
  logic stop;
  logic side_clear;
  logic image_drop;

  // an abort drops every request at once, as rf_fctx flushes rf_fft and rf_ntt in that cycle
  assign abort_start = job_abort && !(state inside {ST_IDLE, ST_DRAIN, ST_DONE});
  // a write error during the image export stops it, other write errors wait for the outputs
  assign error_stop = wr_resp_valid && wr_resp.err && state == ST_OUT_IMAGE;
  assign stop = abort_start || error_stop;
  assign side_clear = kill || stop;

  // seed intake and the keygen stream
  logic seed_start;
  logic seed_done;
  logic seed_error;
  logic seed_rd_cmd_valid;
  logic seed_beat_ready;
  logic [31:0] squeeze_bytes;

  assign seed_start = state == ST_IDLE && start;
  assign squeeze_bytes = 32'(limit) * 32'(KGEN_CANDIDATE_BYTES);

  rf_kgen_seed #(
      .dma_cmd_t  (dma_cmd_t),
      .dma_rbeat_t(dma_rbeat_t),
      .spg_cmd_t  (spg_cmd_t),
      .byte_beat_t(byte_beat_t)
  ) u_seed (
      .clk(clk),
      .rst_n(rst_n),
      .start(seed_start),
      .clear(side_clear),
      .wipe(wipe && state == ST_IDLE),
      .from_memory(job.desc.flags[RF_KG_FLAG_SEED_MEMORY]),
      .logn(logn),
      .msg_addr(msg_addr),
      .squeeze_bytes(squeeze_bytes),
      .done(seed_done),
      .read_error(seed_error),
      .trng_valid(trng_valid),
      .trng_ready(trng_ready),
      .trng_data(trng_data),
      .rd_cmd_valid(seed_rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd(rd_cmd),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat_ready(seed_beat_ready),
      .rd_beat(rd_beat),
      .t_cmd_valid(t_cmd_valid),
      .t_cmd_ready(t_cmd_ready),
      .t_cmd(t_cmd),
      .t_cmd_done(t_cmd_done),
      .t_absorb_valid(t_absorb_valid),
      .t_absorb_ready(t_absorb_ready),
      .t_absorb(t_absorb)
  );

  assign rd_cmd_valid  = seed_rd_cmd_valid && !stop;
  // after a stop the rest of the seed is dropped, so the client drains
  assign rd_beat_ready = seed_beat_ready || state == ST_DRAIN;

  // candidate sampler and its store
  logic sample_flush;
  logic sample_wipe_done;
  logic sample_busy;
  logic sample_start_valid;
  logic sample_start_ready;
  rf_kgen_sample_cmd_t sample_cmd;
  logic sample_done_valid;
  rf_kgen_sample_done_t sample_done;
  logic store_read_valid;
  logic store_read_ready;
  rf_kgen_read_req_t store_read_req;
  logic store_read_rvalid;
  rf_kgen_read_rsp_t store_read_rsp;

  // the sampler may hold a word of the stream, so it is flushed with sponge 0
  assign sample_flush = side_clear || t_flush;
  assign sample_start_valid = state == ST_SAMPLE && !started && !stop;
  assign sample_cmd = '{logn: logn};

  rf_kgen_sample #(
      .CFG(CFG),
      .beat_t(byte_beat_t)
  ) u_sample (
      .clk(clk),
      .rst_n(rst_n),
      .flush(sample_flush),
      .wipe(wipe && state == ST_IDLE),
      .wipe_done(sample_wipe_done),
      .busy(sample_busy),
      .cdt(kg_cdt),
      .scalars(kg_scalars),
      .start_valid(sample_start_valid),
      .start_ready(sample_start_ready),
      .start(sample_cmd),
      .stream_valid(t_out_valid),
      .stream_ready(t_out_ready),
      .stream(t_out),
      .done_valid(sample_done_valid),
      .done(sample_done),
      .read_valid(store_read_valid),
      .read_ready(store_read_ready),
      .read_req(store_read_req),
      .read_rvalid(store_read_rvalid),
      .read_rsp(store_read_rsp)
  );

  // Gram-Schmidt and invertibility checks
  logic check_wipe_done;
  logic check_busy;
  logic check_start_valid;
  logic check_start_ready;
  rf_kgen_check_cmd_t check_cmd;
  logic check_done_valid;
  rf_kgen_check_done_t check_done;
  logic check_read_valid;
  rf_kgen_read_req_t check_read_req;
  logic check_pass_valid;
  pass_cmd_t check_pass_cmd;
  logic check_ntt_valid;
  ntt_cmd_t check_ntt_cmd;
  logic check_load_valid;
  logic [RF_COEF_W-1:0] check_load;
  logic check_store_ready;

  assign check_start_valid = state == ST_CHECK && !started && !stop;
  assign check_cmd = '{logn: logn};

  rf_kgen_check #(
      .CFG(CFG),
      .pass_cmd_t(pass_cmd_t),
      .pass_done_t(pass_done_t),
      .coef_t(coef_t),
      .ntt_cmd_t(ntt_cmd_t),
      .ntt_done_t(ntt_done_t)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .flush(side_clear),
      .wipe(wipe && state == ST_IDLE),
      .wipe_done(check_wipe_done),
      .busy(check_busy),
      .scalars(kg_scalars),
      .start_valid(check_start_valid),
      .start_ready(check_start_ready),
      .start(check_cmd),
      .done_valid(check_done_valid),
      .done(check_done),
      .read_valid(check_read_valid),
      .read_ready(store_read_ready),
      .read_req(check_read_req),
      .read_rvalid(store_read_rvalid),
      .read_rsp(store_read_rsp),
      .pass_valid(check_pass_valid),
      .pass_ready(pass_ready),
      .pass_cmd(check_pass_cmd),
      .pass_done_valid(pass_done_valid && state == ST_CHECK),
      .pass_done(pass_done),
      .coef_valid(coef_valid),
      .coef_ready(coef_ready),
      .coef(coef),
      .ntt_cmd_valid(check_ntt_valid),
      .ntt_cmd_ready(ntt_cmd_ready),
      .ntt_cmd(check_ntt_cmd),
      .ntt_done_valid(ntt_done_valid && state == ST_CHECK),
      .ntt_done(ntt_done),
      .ntt_load_valid(check_load_valid),
      .ntt_load_ready(ntt_load_ready),
      .ntt_load(check_load),
      .ntt_store_valid(ntt_store_valid && state == ST_CHECK),
      .ntt_store_ready(check_store_ready),
      .ntt_store(ntt_store)
  );

  // f and g into the solver
  logic feed_start;
  logic feed_busy;
  logic feed_read_valid;
  rf_kgen_read_req_t feed_read_req;
  logic small_in_valid;
  logic small_in_ready;
  rf_pkg::rf_small_beat_t small_in;


  rf_kgen_feed #(
      .CFG(CFG)
  ) u_feed (
      .clk(clk),
      .rst_n(rst_n),
      .start(feed_start),
      .clear(side_clear),
      .logn(logn),
      .busy(feed_busy),
      .read_valid(feed_read_valid),
      .read_ready(store_read_ready),
      .read_req(feed_read_req),
      .read_rsp(store_read_rsp),
      .beat_valid(small_in_valid),
      .beat_ready(small_in_ready),
      .beat(small_in)
  );

  // NTRU solver
  logic ntru_flush;
  logic ntru_wipe_done;
  logic ntru_busy;
  logic solve_valid;
  logic solve_ready;
  rf_pkg::rf_solve_cmd_t solve_cmd;
  logic solve_done_valid;
  rf_pkg::rf_solve_done_t solve_done;
  logic solve_read_valid;
  logic solve_read_ready;
  logic small_out_valid;
  logic small_out_ready;
  rf_pkg::rf_small_beat_t small_out;
  logic ntru_pass_valid;
  pass_cmd_t ntru_pass_cmd;
  logic trace_valid;
  rf_ntru_pkg::rf_ntru_trace_t trace;

  // the image unit does not cancel its read of F and G, so the solver is flushed with it
  assign ntru_flush  = side_clear || image_drop;
  assign solve_valid = state == ST_SOLVE && !started && !stop;
  assign solve_cmd   = '{logn: logn, tag: 8'(restarts)};
  assign feed_start  = solve_valid && solve_ready;

  // rf_ntru_ctrl starts its descent on an even cycle of a toggle that runs from reset, so a solve
  // issued on an odd cycle ends one cycle early and the phase holds for that cycle after the done
  logic cycle_odd;
  logic solve_odd;
  logic solve_hold;
  logic solve_reject;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_odd <= 1'b0;
    else cycle_odd <= !cycle_odd;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_odd <= 1'b0;
      solve_hold <= 1'b0;
      solve_reject <= 1'b0;
    end else if (kill || stop) begin
      solve_odd <= 1'b0;
      solve_hold <= 1'b0;
      solve_reject <= 1'b0;
    end else begin
      solve_hold <= 1'b0;
      if (feed_start) solve_odd <= cycle_odd;
      if (state == ST_SOLVE && solve_done_valid && solve_odd) begin
        solve_hold   <= 1'b1;
        solve_reject <= solve_done.result != RF_SOLVE_OK;
      end
    end
  end

  rf_ntru #(
      .CFG(CFG),
      .prime_req_t(prime_req_t),
      .prime_t(prime_t),
      .sched_req_t(sched_req_t),
      .sched_t(sched_t),
      .pass_cmd_t(pass_cmd_t),
      .pass_done_t(pass_done_t),
      .f64_beat_t(f64_beat_t),
      .coef_beat_t(coef_t)
  ) u_ntru (
      .clk(clk),
      .rst_n(rst_n),
      .flush(ntru_flush),
      .wipe(wipe && state == ST_IDLE),
      .wipe_done(ntru_wipe_done),
      .busy(ntru_busy),
      .solve_valid(solve_valid),
      .solve_ready(solve_ready),
      .solve_cmd(solve_cmd),
      .small_in_valid(small_in_valid),
      .small_in_ready(small_in_ready),
      .small_in(small_in),
      .solve_done_valid(solve_done_valid),
      .solve_done(solve_done),
      .read_valid(solve_read_valid),
      .read_ready(solve_read_ready),
      .small_out_valid(small_out_valid),
      .small_out_ready(small_out_ready),
      .small_out(small_out),
      .prime_req_valid(prime_req_valid),
      .prime_req(prime_req),
      .prime(prime),
      .sched_req_valid(sched_req_valid),
      .sched_req(sched_req),
      .sched(sched),
      .pass_valid(ntru_pass_valid),
      .pass_ready(pass_ready),
      .pass_cmd(ntru_pass_cmd),
      .pass_done_valid(pass_done_valid && state == ST_SOLVE),
      .pass_done(pass_done),
      .f64_valid(f64_valid),
      .f64_ready(f64_ready),
      .f64(f64),
      .k_valid(k_valid),
      .k_ready(k_ready),
      .k(k),
      .trace_valid(trace_valid),
      .trace(trace)
  );

  // key source image, to rf_keyx and to the export
  logic image_wipe_done;
  logic image_busy;
  logic image_start_valid;
  logic image_start_ready;
  rf_kgen_image_cmd_t image_cmd;
  logic image_read_valid;
  rf_kgen_read_req_t image_read_req;
  logic image_out_valid;
  logic image_out_ready;
  key_beat_t image_out;

  assign image_start_valid = (state == ST_EXPAND || state == ST_OUT_IMAGE) && !started && !stop;
  assign image_cmd = '{logn: logn};

  rf_kgen_image #(
      .CFG(CFG),
      .beat_t(key_beat_t)
  ) u_image (
      .clk(clk),
      .rst_n(rst_n),
      .flush(ntru_flush),
      .wipe(wipe && state == ST_IDLE),
      .wipe_done(image_wipe_done),
      .busy(image_busy),
      .start_valid(image_start_valid),
      .start_ready(image_start_ready),
      .start(image_cmd),
      .read_valid(image_read_valid),
      .read_ready(store_read_ready),
      .read_req(image_read_req),
      .read_rvalid(store_read_rvalid),
      .read_rsp(store_read_rsp),
      .solve_read_valid(solve_read_valid),
      .solve_read_ready(solve_read_ready),
      .small_out_valid(small_out_valid),
      .small_out_ready(small_out_ready),
      .small_out(small_out),
      .image_valid(image_out_valid),
      .image_ready(image_out_ready),
      .image(image_out)
  );

  assign image_valid = state == ST_EXPAND && image_out_valid;
  assign image = image_valid ? image_out : '0;

  // public key out of the region rows
  logic out_start;
  logic out_busy;
  logic out_done;
  logic out_ntt_valid;
  ntt_cmd_t out_ntt_cmd;
  logic out_load_valid;
  logic [RF_COEF_W-1:0] out_load;
  logic out_store_ready;
  logic out_wr_cmd_valid;
  dma_cmd_t out_wr_cmd;
  logic out_beat_valid;
  dma_wbeat_t out_beat;

  assign out_start = state == ST_OUT_H && !started && !stop;

  rf_kgen_out #(
      .CFG(CFG),
      .dma_cmd_t(dma_cmd_t),
      .dma_wbeat_t(dma_wbeat_t),
      .ntt_cmd_t(ntt_cmd_t),
      .region_req_t(region_req_t),
      .region_rsp_t(region_rsp_t)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .start(out_start),
      .clear(side_clear),
      .logn(logn),
      .key_addr(key_addr),
      .busy(out_busy),
      .done(out_done),
      .region_valid(region_valid),
      .region_req(region_req),
      // a row asked for in the cycle before a stop is answered after it and dropped here
      .region_rsp_valid(region_rsp_valid && state == ST_OUT_H),
      .region_rsp(region_rsp),
      .ntt_cmd_valid(out_ntt_valid),
      .ntt_cmd_ready(ntt_cmd_ready),
      .ntt_cmd(out_ntt_cmd),
      .ntt_done_valid(ntt_done_valid && state == ST_OUT_H),
      .ntt_load_valid(out_load_valid),
      .ntt_load_ready(ntt_load_ready),
      .ntt_load(out_load),
      .ntt_store_valid(ntt_store_valid && state == ST_OUT_H),
      .ntt_store_ready(out_store_ready),
      .ntt_store(ntt_store),
      .wr_cmd_valid(out_wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_cmd(out_wr_cmd),
      .wr_beat_valid(out_beat_valid),
      .wr_beat_ready(wr_beat_ready),
      .wr_beat(out_beat)
  );

  // shared ports, each used by one unit at a time
  assign store_read_valid = check_read_valid || feed_read_valid || image_read_valid;
  assign store_read_req = check_read_valid ? check_read_req :
      feed_read_valid ? feed_read_req : image_read_req;

  assign pass_valid = check_pass_valid || ntru_pass_valid;
  assign pass_cmd = check_pass_valid ? check_pass_cmd : ntru_pass_cmd;

  assign ntt_cmd_valid = check_ntt_valid || out_ntt_valid;
  assign ntt_cmd = check_ntt_valid ? check_ntt_cmd : out_ntt_cmd;
  assign ntt_load_valid = check_load_valid || out_load_valid;
  assign ntt_load = check_load_valid ? check_load : out_load;
  assign ntt_store_ready = check_store_ready || out_store_ready;

  // write client: h, then the image, then zero beats owed by a stopped write
  logic image_wr_sent;
  logic [BEATS_W-1:0] wr_beats_left;
  logic [1:0] wr_open;
  logic image_cmd_valid;
  logic image_last;
  dma_cmd_t image_wr_cmd;

  always_comb begin
    image_wr_cmd = '0;
    image_wr_cmd.addr = export_addr;
    image_wr_cmd.len = 32'(1) << (logn + KGEN_LOGN_W'(3));
  end

  assign image_cmd_valid = state == ST_OUT_IMAGE && !image_wr_sent && !stop;
  assign wr_cmd_valid = (out_wr_cmd_valid || image_cmd_valid) && !stop;
  assign wr_cmd = image_cmd_valid ? image_wr_cmd : out_wr_cmd;
  assign image_out_ready = state == ST_EXPAND ? image_ready :
      state == ST_OUT_IMAGE && image_wr_sent && wr_beat_ready && !stop;
  assign image_last = state == ST_OUT_IMAGE && image_wr_sent && image_out_valid &&
    wr_beat_ready && image_out.last && !stop;

  always_comb begin
    wr_beat_valid = 1'b0;
    wr_beat = '0;
    if (state == ST_DRAIN) begin
      wr_beat_valid = wr_beats_left != '0;
      wr_beat.last  = wr_beats_left == BEATS_W'(1);
    end else if (state == ST_OUT_IMAGE) begin
      wr_beat_valid = image_wr_sent && image_out_valid;
      wr_beat.data  = image_out.data;
      wr_beat.last  = image_out.last;
    end else if (out_beat_valid) begin
      wr_beat_valid = 1'b1;
      wr_beat = out_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_beats_left <= '0;
      wr_open <= '0;
    end else if (kill) begin
      wr_beats_left <= '0;
      wr_open <= '0;
    end else begin
      if (wr_cmd_valid && wr_cmd_ready) wr_beats_left <= BEATS_W'(wr_cmd.len >> 4);
      else if (wr_beat_valid && wr_beat_ready) wr_beats_left <= wr_beats_left - 1'b1;
      wr_open <= wr_open + 2'(wr_cmd_valid && wr_cmd_ready) - 2'(wr_resp_valid);
    end
  end

  // the image unit is left running only if rf_keyx stopped before the last beat
  assign image_drop = state == ST_EXPAND && keyx_done_valid && image_busy;

  assign keyx_start = state == ST_EXPAND && image_start_valid && image_start_ready;

  assign unit_done = sample_done_valid || check_done_valid;

  // sequencer
  assign busy = state != ST_IDLE || done_valid;

  always_comb begin
    unique case (state)
      ST_IDLE: phase = done_valid ? KG_PH_FINISH : KG_PH_IDLE;
      ST_SEED: phase = KG_PH_SEED;
      ST_SAMPLE: phase = KG_PH_SAMPLE;
      ST_CHECK: phase = KG_PH_CHECK;
      ST_SOLVE: phase = KG_PH_SOLVE;
      ST_EXPAND: phase = KG_PH_EXPAND;
      ST_OUT_H: phase = KG_PH_OUT_H;
      ST_OUT_IMAGE: phase = KG_PH_OUT_IMAGE;
      default: phase = KG_PH_FINISH;
    endcase
  end

  logic [15:0] restarts_next;
  logic reject;
  logic at_limit;

  assign restarts_next = restarts + 1'b1;
  assign at_limit = restarts_next >= limit;

  // the result of the unit, from its done or from the register that kept it
  logic [1:0] reason;
  logic [TIMER_W-1:0] pad_end;

  assign reason = sample_done_valid ? 2'(sample_done.reason) :
      check_done_valid ? 2'(check_done.reason) : unit_reason;
  assign pad_end = (state == ST_SAMPLE) ? TIMER_W'(KGEN_SAMPLE_CYCLES - 1) : check_cycles;

  always_comb begin
    reject = 1'b0;
    unique case (state)
      ST_SAMPLE: reject = reason != 2'(KGEN_PASS);
      ST_CHECK:  reject = reason != 2'(KGEN_CHECK_PASS);
      ST_SOLVE:  reject = solve_hold ? solve_reject : solve_done.result != RF_SOLVE_OK;
      default:   ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      status <= RF_ST_OK;
      logn <= '0;
      msg_addr <= '0;
      key_addr <= '0;
      export_addr <= '0;
      export_image <= 1'b0;
      limit <= '0;
      restarts <= '0;
      elapsed <= '0;
      check_cycles <= '0;
      aborted <= 1'b0;
      write_error <= 1'b0;
      keyx_running <= 1'b0;
      started <= 1'b0;
      unit_done_seen <= 1'b0;
      unit_reason <= '0;
      image_wr_sent <= 1'b0;
      t_flush <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
    end else if (kill || (wipe && state == ST_IDLE)) begin
      state <= ST_IDLE;
      status <= RF_ST_OK;
      logn <= '0;
      msg_addr <= '0;
      key_addr <= '0;
      export_addr <= '0;
      export_image <= 1'b0;
      limit <= '0;
      restarts <= '0;
      elapsed <= '0;
      check_cycles <= '0;
      aborted <= 1'b0;
      write_error <= 1'b0;
      keyx_running <= 1'b0;
      started <= 1'b0;
      unit_done_seen <= 1'b0;
      unit_reason <= '0;
      image_wr_sent <= 1'b0;
      t_flush <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      t_flush <= 1'b0;
      done_valid <= 1'b0;
      if (elapsed != '1) elapsed <= elapsed + 1'b1;
      if ((sample_start_valid && sample_start_ready) || (check_start_valid && check_start_ready) ||
          (solve_valid && solve_ready) || (image_start_valid && image_start_ready) || out_start) begin
        started <= 1'b1;
      end
      if (keyx_start) keyx_running <= 1'b1;
      if (keyx_done_valid) keyx_running <= 1'b0;
      if (wr_resp_valid && wr_resp.err) write_error <= 1'b1;
      if (unit_done) begin
        unit_done_seen <= 1'b1;
        unit_reason <= sample_done_valid ? 2'(sample_done.reason) : 2'(check_done.reason);
      end

      unique case (state)
        ST_IDLE: begin
          if (start) begin
            logn <= KGEN_LOGN_W'(job.logn);
            msg_addr <= job.desc.msg_addr;
            key_addr <= job.desc.key_addr;
            export_addr <= job.desc.export_addr;
            export_image <= job.desc.flags[RF_KG_FLAG_EXPORT];
            limit <= (keygen_limit == '0) ? 16'd1 : keygen_limit;
            check_cycles <= TIMER_W'(kgen_check_cycles(CFG.fp_pipes, KGEN_LOGN_W'(job.logn)));
            status <= RF_ST_OK;
            restarts <= '0;
            aborted <= 1'b0;
            write_error <= 1'b0;
            started <= 1'b0;
            unit_done_seen <= 1'b0;
            image_wr_sent <= 1'b0;
            elapsed <= '0;
            state <= ST_SEED;
          end
        end

        // seed words or the seed read, then the prefix into sponge 0 and the squeeze
        ST_SEED: begin
          if (seed_done) begin
            started <= 1'b0;
            elapsed <= '0;
            state   <= seed_error ? ST_DRAIN : ST_SAMPLE;
          end
        end

        // the phase keeps its length whatever the stream stalls and the result
        ST_SAMPLE, ST_CHECK: begin
          if ((unit_done_seen || unit_done) && elapsed >= pad_end) begin
            started <= 1'b0;
            unit_done_seen <= 1'b0;
            unit_reason <= '0;
            elapsed <= '0;
            if (reject) begin
              restarts <= restarts_next;
              if (at_limit) begin
                status <= RF_ST_LIMIT;
                state  <= ST_DRAIN;
              end else begin
                state <= ST_SAMPLE;
              end
            end else begin
              state <= (state == ST_SAMPLE) ? ST_CHECK : ST_SOLVE;
            end
          end
        end

        ST_SOLVE: begin
          if (solve_done_valid && !solve_odd || solve_hold) begin
            started <= 1'b0;
            elapsed <= '0;
            if (reject) begin
              restarts <= restarts_next;
              if (at_limit) begin
                status <= RF_ST_LIMIT;
                state  <= ST_DRAIN;
              end else begin
                state <= ST_SAMPLE;
              end
            end else begin
              state <= ST_EXPAND;
            end
          end
        end

        // rf_keyx takes the image as a LOAD_KEY source and reports its checks
        ST_EXPAND: begin
          if (keyx_done_valid) begin
            started <= 1'b0;
            elapsed <= '0;
            if (keyx_done.status == RF_ST_OK) begin
              state <= ST_OUT_H;
            end else begin
              status <= keyx_done.status;
              state  <= ST_DRAIN;
            end
          end
        end

        ST_OUT_H: begin
          if (out_done) begin
            started <= 1'b0;
            elapsed <= '0;
            state   <= (export_image && !write_error) ? ST_OUT_IMAGE : ST_FINISH;
          end
        end

        ST_OUT_IMAGE: begin
          if (image_cmd_valid && wr_cmd_ready) image_wr_sent <= 1'b1;
          if (image_last) begin
            started <= 1'b0;
            elapsed <= '0;
            state   <= ST_FINISH;
          end
        end

        // every write response, then the sponge and the sampler are flushed
        ST_FINISH: begin
          if (wr_open == '0 || (wr_open == 2'd1 && wr_resp_valid)) begin
            t_flush <= 1'b1;
            elapsed <= '0;
            state   <= ST_DONE;
          end
        end

        // only the DMA and rf_keyx are waited for, the rest is flushed and wiped by the context
        ST_DRAIN: begin
          if (rd_idle && wr_idle && !keyx_running) begin
            t_flush <= 1'b1;
            elapsed <= '0;
            state   <= ST_DONE;
          end
        end

        default: begin
          done_valid <= 1'b1;
          done.restarts <= restarts;
          if (aborted) done.status <= RF_ST_ABORTED;
          else if (seed_error || write_error) done.status <= RF_ST_DMA_ERROR;
          else done.status <= status;
          started <= 1'b0;
          unit_done_seen <= 1'b0;
          unit_reason <= '0;
          image_wr_sent <= 1'b0;
          state <= ST_IDLE;
        end
      endcase

      if (stop) begin
        if (abort_start) aborted <= 1'b1;
        started <= 1'b0;
        unit_done_seen <= 1'b0;
        unit_reason <= '0;
        elapsed <= '0;
        state <= ST_DRAIN;
      end
    end
  end

  // wipe of the store, the checks, the image unit and the solver
  logic wiping;
  logic [3:0] wiped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wiping <= 1'b0;
      wiped <= '0;
      wipe_done <= 1'b0;
    end else if (kill) begin
      wiping <= 1'b0;
      wiped <= '0;
      wipe_done <= 1'b0;
    end else begin
      wipe_done <= 1'b0;
      if (wipe && state == ST_IDLE) begin
        wiping <= 1'b1;
        wiped  <= '0;
      end else if (wiping) begin
        wiped <= wiped | {ntru_wipe_done, image_wipe_done, check_wipe_done, sample_wipe_done};
        if ((wiped | {ntru_wipe_done, image_wipe_done, check_wipe_done, sample_wipe_done}) == '1) begin
          wiping <= 1'b0;
          wiped <= '0;
          wipe_done <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic job_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_open <= 1'b0;
    else if (kill) job_open <= 1'b0;
    else if (start) job_open <= 1'b1;
    else if (done_valid) job_open <= 1'b0;
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE && !job_open);
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> job_open);
  a_busy_phase :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (phase != KG_PH_IDLE));
  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || kill) start |=> busy);
  a_kill_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) kill |=> !busy && !done_valid);
  // no command of the job reaches the DMA once it has been stopped
  a_no_command_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    aborted || state == ST_DRAIN |-> !rd_cmd_valid && !wr_cmd_valid);
  a_abort_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && aborted |-> done.status == RF_ST_ABORTED);
  a_ok_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == ST_DONE && !aborted && status == RF_ST_OK && !seed_error && !write_error |->
    wr_open == '0);
  a_restarts_limit :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> restarts <= limit);
  a_trng_in_seed :
  assert property (@(posedge clk) disable iff (!rst_n) trng_ready |-> state == ST_SEED);
  a_rd_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || side_clear)
    rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid && $stable(
      rd_cmd
  ));
  a_wr_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || side_clear)
    wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid && $stable(
      wr_cmd
  ));
  a_wr_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || side_clear)
    wr_beat_valid && !wr_beat_ready |=> wr_beat_valid && $stable(
      wr_beat
  ));
  a_image_hold :
  assert property (@(posedge clk) disable iff (!rst_n || side_clear)
    image_valid && !image_ready |=> image_valid && $stable(
      image
  ));
  a_beats_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_cmd_valid && wr_cmd_ready |-> wr_beats_left == '0);
  a_one_pass_issuer :
  assert property (@(posedge clk) disable iff (!rst_n) !(check_pass_valid && ntru_pass_valid));
  a_one_ntt_issuer :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(check_busy && out_busy) && !(check_store_ready && out_store_ready));
  a_one_store_reader :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {check_read_valid, feed_read_valid, image_read_valid}
  ));
  a_store_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_read_valid |-> state inside {ST_CHECK, ST_SOLVE, ST_EXPAND, ST_OUT_IMAGE});
  a_sampler_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_start_valid |-> sample_start_ready && !sample_busy && !check_busy && !feed_busy &&
    !image_busy);
  a_check_ready :
  assert property (@(posedge clk) disable iff (!rst_n) check_start_valid |-> check_start_ready);
  a_solve_align :
  assert property (@(posedge clk) disable iff (!rst_n || kill || stop)
    state == ST_SOLVE && solve_done_valid |=> (state == ST_SOLVE) == $past(
      solve_odd
  ));
  a_solve_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n || kill || stop)
    solve_hold |-> !solve_done_valid ##1 state != ST_SOLVE);
  a_feed_after_solve :
  assert property (@(posedge clk) disable iff (!rst_n) feed_start |-> !feed_busy && !ntru_busy);
  a_keyx_once :
  assert property (@(posedge clk) disable iff (!rst_n) keyx_start |-> !keyx_running);
  a_keyx_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) keyx_done_valid |-> keyx_running);
  a_wipe_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |-> state == ST_IDLE && !wiping);
  // the sampler wipe is the longest part, and the F wipe leaves 2^MAX_LOGN + 10 cycles
  logic [CFG.max_logn+1:0] wipe_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wipe_cycles <= '0;
    else if (!wiping || kill) wipe_cycles <= '0;
    else wipe_cycles <= wipe_cycles + 1'b1;
  end

  a_wipe_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(wipe_cycles) <= (1 << CFG.max_logn) + 10);
  // a stopped job completes within ABORT_CYCLES of the DMA clients and rf_keyx going idle
  logic [2:0] drain_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_cycles <= '0;
    else if (!(state inside {ST_DRAIN, ST_DONE} && rd_idle && wr_idle && !keyx_running) || kill)
      drain_cycles <= '0;
    else if (drain_cycles != '1) drain_cycles <= drain_cycles + 1'b1;
  end

  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(drain_cycles) <= ABORT_CYCLES);
`else
  logic unused_status;
  assign unused_status = ^{sample_busy, check_busy, feed_busy, out_busy, ntru_busy};
`endif

  // the trace port serves the solver testbench only, and the region is rf_fctx's
  logic unused_fields;
  assign unused_fields = ^{trace_valid, trace, job.region, keyx_done.restarts, solve_done.tag};

endmodule
