module rf_formal_kgen_flow #(
  // rf_ntru does not elaborate at MAX_LOGN 2, so the build is of MAX_LOGN 3 and the jobs of logn 2
  parameter rf_pkg::rf_cfg_t CFG = '{sampler_lanes: 1, fp_pipes: 1, key_slots: 1, max_logn: 3},
  parameter int unsigned LOGN = 2,
  parameter int unsigned LIMIT = 2,
  // longest wait of the environment on any handshake it answers
  parameter int unsigned WAIT = 2,
  // bounds of the abstracted units, from their start handshake
  parameter int unsigned SAMPLE_MAX = rf_kgen_sample_pkg::KGEN_SAMPLE_LATENCY + 64,
  parameter int unsigned CHECK_MAX = 317,
  parameter int unsigned SOLVE_MAX = 4096,
  parameter int unsigned KEYX_MAX = 512,
  parameter int unsigned KEYX_STOP = 16
) (
  input logic clk,
  input logic rst_n,

  // job
  input logic start,
  input rf_pkg::rf_f_job_t job_in,
  input logic job_abort,
  input logic [15:0] keygen_limit,
  input logic wipe,

  // TRNG and DMA
  input logic trng_valid,
  input logic [63:0] trng_data,
  input logic rd_cmd_ready,
  input logic rd_beat_valid,
  input rf_pkg::rf_dma_rbeat_t rd_beat,
  input logic wr_cmd_ready,
  input logic wr_beat_ready,
  input logic wr_resp_valid,
  input rf_pkg::rf_dma_wresp_t wr_resp,

  // sponge 0
  input logic t_cmd_ready,
  input logic t_cmd_done,
  input logic t_absorb_ready,
  input logic t_out_valid,
  input rf_pkg::rf_byte_beat_t t_out,

  // rf_fft, rf_ntt, rf_keyx and the key region
  input logic pass_ready,
  input logic pass_done_valid,
  input rf_pkg::rf_pass_done_t pass_done,
  input logic coef_ready,
  input logic f64_ready,
  input logic k_valid,
  input rf_pkg::rf_coef_beat_t k,
  input logic ntt_cmd_ready,
  input logic ntt_done_valid,
  input rf_pkg::rf_ntt_done_t ntt_done,
  input logic ntt_load_ready,
  input logic ntt_store_valid,
  input logic [rf_pkg::RF_COEF_W-1:0] ntt_store,
  input logic image_ready,
  input logic keyx_done_valid,
  input rf_pkg::rf_f_done_t keyx_done,
  input logic region_rsp_valid,
  input rf_pkg::rf_region_rsp_t region_rsp,

  // constants
  input rf_pkg::rf_kg_scalars_t kg_scalars,
  input rf_pkg::rf_prime_t prime,
  input rf_pkg::rf_sched_t sched
);

  import rf_pkg::*;
  import rf_kgen_pkg::*;

  localparam int unsigned N = 1 << LOGN;
  localparam int unsigned IMAGE_BEATS = N / 2;
  localparam int unsigned SEED_BEATS = RF_KG_SEED_BYTES / 16;
  localparam int unsigned AGE_W = 20;

  // rf_kgen states by their codes, because read_slang does not reach an enum member through a
  // hierarchical name
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_SEED = 4'd1;
  localparam logic [3:0] ST_SAMPLE = 4'd2;
  localparam logic [3:0] ST_CHECK = 4'd3;
  localparam logic [3:0] ST_SOLVE = 4'd4;
  localparam logic [3:0] ST_EXPAND = 4'd5;
  localparam logic [3:0] ST_OUT_H = 4'd6;
  localparam logic [3:0] ST_OUT_IMAGE = 4'd7;
  localparam logic [3:0] ST_FINISH = 4'd8;
  localparam logic [3:0] ST_DRAIN = 4'd9;
  localparam logic [3:0] ST_DONE = 4'd10;

  rf_f_job_t job;
  rf_kg_cdt_t kg_cdt;
  logic busy;
  logic done_valid;
  rf_f_done_t done;
  rf_kgen_phase_e phase;
  logic wipe_done;
  logic prime_req_valid;
  rf_prime_req_t prime_req;
  logic sched_req_valid;
  rf_sched_req_t sched_req;
  logic trng_ready;
  logic rd_cmd_valid;
  rf_dma_cmd_t rd_cmd;
  logic rd_beat_ready;
  logic wr_cmd_valid;
  rf_dma_cmd_t wr_cmd;
  logic wr_beat_valid;
  rf_dma_wbeat_t wr_beat;
  logic rd_idle;
  logic wr_idle;
  logic t_flush;
  logic t_cmd_valid;
  rf_spg_cmd_t t_cmd;
  logic t_absorb_valid;
  rf_byte_beat_t t_absorb;
  logic t_out_ready;
  logic pass_valid;
  rf_pass_cmd_t pass_cmd;
  logic coef_valid;
  rf_coef_beat_t coef;
  logic f64_valid;
  rf_f64_beat_t f64;
  logic k_ready;
  logic ntt_cmd_valid;
  rf_ntt_cmd_t ntt_cmd;
  logic ntt_load_valid;
  logic [RF_COEF_W-1:0] ntt_load;
  logic ntt_store_ready;
  logic keyx_start;
  logic image_valid;
  rf_kg_key_beat_t image;
  logic region_valid;
  rf_region_req_t region_req;

  assign job = job_in;
  assign kg_cdt = '{default: '0};

  rf_kgen #(
    .CFG(CFG)
  ) u_kgen (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .job(job),
    .job_abort(job_abort),
    .kill(1'b0),
    .busy(busy),
    .done_valid(done_valid),
    .done(done),
    .keygen_limit(keygen_limit),
    .phase(phase),
    .wipe(wipe),
    .wipe_done(wipe_done),
    .kg_scalars(kg_scalars),
    .kg_cdt(kg_cdt),
    .prime_req_valid(prime_req_valid),
    .prime_req(prime_req),
    .prime(prime),
    .sched_req_valid(sched_req_valid),
    .sched_req(sched_req),
    .sched(sched),
    .trng_valid(trng_valid),
    .trng_ready(trng_ready),
    .trng_data(trng_data),
    .rd_cmd_valid(rd_cmd_valid),
    .rd_cmd_ready(rd_cmd_ready),
    .rd_cmd(rd_cmd),
    .rd_beat_valid(rd_beat_valid),
    .rd_beat_ready(rd_beat_ready),
    .rd_beat(rd_beat),
    .wr_cmd_valid(wr_cmd_valid),
    .wr_cmd_ready(wr_cmd_ready),
    .wr_cmd(wr_cmd),
    .wr_beat_valid(wr_beat_valid),
    .wr_beat_ready(wr_beat_ready),
    .wr_beat(wr_beat),
    .wr_resp_valid(wr_resp_valid),
    .wr_resp(wr_resp),
    .rd_idle(rd_idle),
    .wr_idle(wr_idle),
    .t_flush(t_flush),
    .t_cmd_valid(t_cmd_valid),
    .t_cmd_ready(t_cmd_ready),
    .t_cmd(t_cmd),
    .t_cmd_done(t_cmd_done),
    .t_absorb_valid(t_absorb_valid),
    .t_absorb_ready(t_absorb_ready),
    .t_absorb(t_absorb),
    .t_out_valid(t_out_valid),
    .t_out_ready(t_out_ready),
    .t_out(t_out),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass_cmd(pass_cmd),
    .pass_done_valid(pass_done_valid),
    .pass_done(pass_done),
    .coef_valid(coef_valid),
    .coef_ready(coef_ready),
    .coef(coef),
    .f64_valid(f64_valid),
    .f64_ready(f64_ready),
    .f64(f64),
    .k_valid(k_valid),
    .k_ready(k_ready),
    .k(k),
    .ntt_cmd_valid(ntt_cmd_valid),
    .ntt_cmd_ready(ntt_cmd_ready),
    .ntt_cmd(ntt_cmd),
    .ntt_done_valid(ntt_done_valid),
    .ntt_done(ntt_done),
    .ntt_load_valid(ntt_load_valid),
    .ntt_load_ready(ntt_load_ready),
    .ntt_load(ntt_load),
    .ntt_store_valid(ntt_store_valid),
    .ntt_store_ready(ntt_store_ready),
    .ntt_store(ntt_store),
    .keyx_start(keyx_start),
    .image_valid(image_valid),
    .image_ready(image_ready),
    .image(image),
    .keyx_done_valid(keyx_done_valid),
    .keyx_done(keyx_done),
    .region_valid(region_valid),
    .region_req(region_req),
    .region_rsp_valid(region_rsp_valid),
    .region_rsp(region_rsp)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // job: started only while the unit is idle and not wiping, held while it runs, and a wipe
  // only between jobs
  rf_f_job_t job_q;
  logic job_open;
  logic abort_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
      job_open <= 1'b0;
    end else begin
      if (start) begin
        job_q <= job;
        job_open <= 1'b1;
      end else if (done_valid) begin
        job_open <= 1'b0;
      end
    end
  end

  always_comb begin
    if (start) assume (!busy && !u_kgen.wiping && !wipe);
    if (busy && !start) assume (job == job_q);
    assume (job.logn == 4'(LOGN));
    assume (keygen_limit >= 16'd1 && keygen_limit <= 16'(LIMIT));
    if (wipe) assume (!busy && !u_kgen.wiping && !job_open);
    // rf_fctx_job holds the abort until the job ends
    if (abort_seen && job_open && !done_valid) assume (job_abort);
  end

  // bounded waits of the environment, one counter a handshake
  localparam int unsigned WAITS = 14;

  logic [WAITS-1:0] waiting;
  logic [WAITS-1:0] served;
  logic [2:0] wait_count[WAITS];

  for (genvar w = 0; w < WAITS; w++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_count[w] <= '0;
      else if (!waiting[w] || served[w]) wait_count[w] <= '0;
      else if (wait_count[w] != '1) wait_count[w] <= wait_count[w] + 1'b1;
    end

    always_comb begin
      if (waiting[w] && 32'(wait_count[w]) >= WAIT) assume (served[w]);
    end
  end

  // DMA read client: the 48-byte seed arrives as three beats, the last one marked
  logic [1:0] rd_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_owed <= '0;
    else if (rd_cmd_valid && rd_cmd_ready) rd_owed <= 2'(SEED_BEATS);
    else if (rd_beat_valid && rd_beat_ready) rd_owed <= rd_owed - 1'b1;
  end

  assign rd_idle = rd_owed == '0;

  always_comb begin
    if (rd_beat_valid) assume (rd_owed != '0);
    if (rd_beat_valid) assume (rd_beat.last == (rd_owed == 2'd1) && rd_beat.bytes == 5'd16);
    if (rd_owed != '0) assume (!rd_cmd_ready);
  end

  // DMA write client: one response after the last beat of each write
  logic [1:0] wr_cmds;
  logic [1:0] wr_resps_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_cmds <= '0;
      wr_resps_owed <= '0;
    end else begin
      wr_cmds <= wr_cmds + 2'(wr_cmd_valid && wr_cmd_ready) - 2'(wr_resp_valid);
      wr_resps_owed <= wr_resps_owed + 2'(wr_beat_valid && wr_beat_ready && wr_beat.last) -
        2'(wr_resp_valid);
    end
  end

  assign wr_idle = wr_cmds == '0;

  always_comb begin
    if (wr_resp_valid) assume (wr_resps_owed != '0);
    if (wr_cmds == 2'd2) assume (!wr_cmd_ready);
  end

  // sponge 0: a command is done after it is taken, the squeeze runs until the flush
  logic t_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) t_open <= 1'b0;
    else if (t_flush || t_cmd_done) t_open <= 1'b0;
    else if (t_cmd_valid && t_cmd_ready) t_open <= 1'b1;
  end

  always_comb begin
    if (t_cmd_done) assume (t_open);
    if (t_open) assume (!t_cmd_ready);
  end

  // F partition of rf_ntt: a store returns n coefficients before its done
  logic ntt_open;
  logic ntt_store_cmd;
  logic [LOGN:0] store_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ntt_open <= 1'b0;
      ntt_store_cmd <= 1'b0;
      store_left <= '0;
    end else begin
      if (ntt_cmd_valid && ntt_cmd_ready) begin
        ntt_open <= 1'b1;
        ntt_store_cmd <= ntt_cmd.op == RF_NTT_STORE;
        store_left <= (ntt_cmd.op == RF_NTT_STORE) ? (LOGN + 1)'(N) : '0;
      end else begin
        if (ntt_done_valid) ntt_open <= 1'b0;
        if (ntt_store_valid && ntt_store_ready) store_left <= store_left - 1'b1;
      end
    end
  end

  always_comb begin
    if (ntt_done_valid) assume (ntt_open && store_left == '0);
    if (ntt_store_valid) assume (ntt_open && ntt_store_cmd && store_left != '0);
    if (ntt_open) assume (!ntt_cmd_ready);
  end

  // key region: one row read in flight
  logic region_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) region_open <= 1'b0;
    else if (region_valid) region_open <= 1'b1;
    else if (region_rsp_valid) region_open <= 1'b0;
  end

  always_comb begin
    if (region_rsp_valid) assume (region_open && !region_valid);
  end

  // rf_keyx: done within KEYX_MAX cycles of its start, and within KEYX_STOP of an abort
  logic keyx_open;
  logic [9:0] keyx_age;
  logic [5:0] keyx_stop_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keyx_open <= 1'b0;
      keyx_age <= '0;
      keyx_stop_age <= '0;
    end else begin
      if (keyx_start) begin
        keyx_open <= 1'b1;
        keyx_age <= '0;
      end else if (keyx_done_valid) begin
        keyx_open <= 1'b0;
      end else if (keyx_open && keyx_age != '1) begin
        keyx_age <= keyx_age + 1'b1;
      end
      if (!(keyx_open && job_abort)) keyx_stop_age <= '0;
      else if (keyx_stop_age != '1) keyx_stop_age <= keyx_stop_age + 1'b1;
    end
  end

  always_comb begin
    if (keyx_done_valid) assume (keyx_open && !keyx_start);
    if (keyx_open && 32'(keyx_age) >= KEYX_MAX) assume (keyx_done_valid);
    if (keyx_open && 32'(keyx_stop_age) >= KEYX_STOP) assume (keyx_done_valid);
  end

  // abstracted units: a start taken while idle, a done within the bound, idle after a flush
  logic sample_open;
  logic [11:0] sample_age;
  logic check_open;
  logic [8:0] check_age;
  logic solve_open;
  logic [12:0] solve_age;
  logic image_open;
  logic [LOGN-1:0] image_left;
  logic [3:0] unit_wipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_open <= 1'b0;
      sample_age <= '0;
      check_open <= 1'b0;
      check_age <= '0;
      solve_open <= 1'b0;
      solve_age <= '0;
      image_open <= 1'b0;
      image_left <= '0;
      unit_wipe <= '0;
    end else begin
      if (u_kgen.sample_flush || u_kgen.sample_done_valid) sample_open <= 1'b0;
      else if (u_kgen.sample_start_valid && u_kgen.sample_start_ready) sample_open <= 1'b1;
      sample_age <= sample_open ? sample_age + 1'b1 : '0;

      if (u_kgen.side_clear || u_kgen.check_done_valid) check_open <= 1'b0;
      else if (u_kgen.check_start_valid && u_kgen.check_start_ready) check_open <= 1'b1;
      check_age <= check_open ? check_age + 1'b1 : '0;

      if (u_kgen.ntru_flush || u_kgen.solve_done_valid) solve_open <= 1'b0;
      else if (u_kgen.solve_valid && u_kgen.solve_ready) solve_open <= 1'b1;
      solve_age <= solve_open ? solve_age + 1'b1 : '0;

      if (u_kgen.ntru_flush) begin
        image_open <= 1'b0;
        image_left <= '0;
      end else if (u_kgen.image_start_valid && u_kgen.image_start_ready) begin
        image_open <= 1'b1;
        image_left <= '0;
      end else if (u_kgen.image_out_valid && u_kgen.image_out_ready) begin
        image_left <= image_left + 1'b1;
        if (32'(image_left) == IMAGE_BEATS - 1) image_open <= 1'b0;
      end

      if (wipe && u_kgen.state == ST_IDLE) unit_wipe <= '1;
      else begin
        if (u_kgen.sample_wipe_done) unit_wipe[0] <= 1'b0;
        if (u_kgen.check_wipe_done) unit_wipe[1] <= 1'b0;
        if (u_kgen.image_wipe_done) unit_wipe[2] <= 1'b0;
        if (u_kgen.ntru_wipe_done) unit_wipe[3] <= 1'b0;
      end
    end
  end

  always_comb begin
    assume (u_kgen.sample_start_ready == !sample_open);
    assume (u_kgen.sample_busy == sample_open);
    if (u_kgen.sample_done_valid) assume (sample_open);
    if (sample_open && 32'(sample_age) >= SAMPLE_MAX) assume (u_kgen.sample_done_valid);
    assume (u_kgen.store_read_ready == !sample_open);

    assume (u_kgen.check_start_ready == !check_open);
    assume (u_kgen.check_busy == check_open);
    if (u_kgen.check_done_valid) assume (check_open);
    if (check_open && 32'(check_age) >= CHECK_MAX) assume (u_kgen.check_done_valid);
    assume (!u_kgen.check_read_valid && !u_kgen.check_pass_valid && !u_kgen.check_ntt_valid);
    assume (!u_kgen.check_load_valid && !u_kgen.check_store_ready && !coef_valid);

    assume (u_kgen.solve_ready == !solve_open);
    assume (u_kgen.ntru_busy == solve_open);
    if (u_kgen.solve_done_valid) assume (solve_open);
    if (solve_open && 32'(solve_age) >= SOLVE_MAX) assume (u_kgen.solve_done_valid);
    assume (!u_kgen.ntru_pass_valid && !f64_valid && !prime_req_valid && !sched_req_valid);

    assume (u_kgen.image_start_ready == !image_open);
    assume (u_kgen.image_busy == image_open);
    assume (!u_kgen.image_read_valid && !u_kgen.solve_read_valid);
    if (u_kgen.image_out_valid) assume (image_open);
    if (u_kgen.image_out_valid) assume (u_kgen.image_out.last == (32'(image_left) == IMAGE_BEATS - 1));

    if (u_kgen.sample_wipe_done) assume (unit_wipe[0]);
    if (u_kgen.check_wipe_done) assume (unit_wipe[1]);
    if (u_kgen.image_wipe_done) assume (unit_wipe[2]);
    if (u_kgen.ntru_wipe_done) assume (unit_wipe[3]);
  end

  // the handshakes with a bounded wait
  assign waiting = {
    unit_wipe[3],
    unit_wipe[2],
    unit_wipe[1],
    unit_wipe[0],
    image_open,
    image_valid,
    region_open,
    ntt_open && (ntt_store_cmd ? store_left != '0 : 1'b1),
    ntt_cmd_valid || ntt_load_valid,
    t_open || t_absorb_valid,
    t_cmd_valid,
    wr_resps_owed != '0 || wr_cmd_valid || wr_beat_valid,
    rd_owed != '0 || rd_cmd_valid,
    trng_ready
  };
  assign served = {
    u_kgen.ntru_wipe_done,
    u_kgen.image_wipe_done,
    u_kgen.check_wipe_done,
    u_kgen.sample_wipe_done,
    u_kgen.image_out_valid,
    image_ready,
    region_rsp_valid,
    ntt_store_cmd ? ntt_store_valid : ntt_done_valid,
    (!ntt_cmd_valid || ntt_cmd_ready) && (!ntt_load_valid || ntt_load_ready),
    t_open ? t_cmd_done : t_absorb_ready,
    t_cmd_ready,
    (wr_resps_owed == '0 || wr_resp_valid) && (!wr_cmd_valid || wr_cmd_ready) &&
      (!wr_beat_valid || wr_beat_ready),
    rd_cmd_valid ? rd_cmd_ready : rd_beat_valid,
    trng_valid
  };

  // job age, abort age and the budget of the phases passed
  logic [AGE_W-1:0] job_age;
  logic [7:0] abort_age;
  logic stopped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_age <= '0;
      abort_seen <= 1'b0;
      abort_age <= '0;
      stopped <= 1'b0;
    end else begin
      if (start) job_age <= '0;
      else if (job_open && job_age != '1) job_age <= job_age + 1'b1;
      if (start || done_valid) begin
        abort_seen <= 1'b0;
        abort_age <= '0;
        stopped <= 1'b0;
      end else if (job_open && (abort_seen || job_abort)) begin
        abort_seen <= 1'b1;
        if (abort_age != '1) abort_age <= abort_age + 1'b1;
        if (u_kgen.abort_start) stopped <= 1'b1;
      end
    end
  end

  // checks
  localparam int unsigned ABORT_BOUND = 32;

  always_comb begin
    if (started && rst_n) begin
      // an abort ends the job ABORTED within the bound, with no DMA command after it
      if (job_open) assert (32'(abort_age) <= ABORT_BOUND);
      if (job_open && (abort_seen || job_abort)) assert (!rd_cmd_valid && !wr_cmd_valid);
      if (done_valid && (stopped || u_kgen.abort_start)) assert (done.status == RF_ST_ABORTED);
      if (done_valid) assert (job_open && !start);
      if (!job_open) assert (!busy || done_valid);
    end
  end

  // induction invariants: the environment trackers agree with the controller and its units
  logic [3:0] state;

  assign state = u_kgen.state;

  always_comb begin
    if (started && rst_n) begin
      assert (job_open == (state != ST_IDLE || done_valid));
      if (state != ST_IDLE) assert (32'(u_kgen.logn) == LOGN);
      if (state inside {ST_SEED, ST_SAMPLE, ST_CHECK, ST_SOLVE, ST_EXPAND, ST_OUT_H}) assert (!u_kgen.image_wr_sent);
      if (!abort_seen) assert (abort_age == '0 && !stopped);
      if (abort_seen) assert (job_open && (state inside {ST_DRAIN, ST_DONE} || done_valid));
      if (stopped) assert (u_kgen.aborted);
      assert (keyx_open == u_kgen.keyx_running);
      if (keyx_open) assert (state inside {ST_EXPAND, ST_DRAIN});
      assert (wr_cmds == u_kgen.wr_open && wr_cmds <= 2'd2);
      assert (wr_cmds == wr_resps_owed + 2'(u_kgen.wr_beats_left != '0));
      assert (u_kgen.wr_beats_left <= (LOGN + 2)'(IMAGE_BEATS));
      if (rd_owed != '0) assert (state inside {ST_SEED, ST_DRAIN});
      assert (rd_owed <= 2'(SEED_BEATS));
      if (u_kgen.u_seed.state != '0) assert (state == ST_SEED);
      if (u_kgen.out_busy) assert (state == ST_OUT_H);
      if (!(state inside {ST_OUT_H, ST_OUT_IMAGE, ST_FINISH, ST_DRAIN})) assert (wr_cmds == '0);
      if (!(state inside {ST_OUT_H, ST_OUT_IMAGE, ST_DRAIN})) assert (u_kgen.wr_beats_left == '0);
      if (image_open) assert (state inside {ST_EXPAND, ST_OUT_IMAGE} && 32'(image_left) < IMAGE_BEATS);

      // the h unit starts clear and packs every coefficient it stores
      if (!u_kgen.u_out.busy) begin
        assert (!u_kgen.u_out.wr_beat_valid && !u_kgen.u_out.wr_sent && !u_kgen.u_out.beats_finished);
        assert (u_kgen.u_out.stored == '0 && u_kgen.u_out.pack_count == '0);
      end else begin
        assert (32'(u_kgen.u_out.n) == N && 32'(u_kgen.u_out.stored) <= N);
        assert (32'(u_kgen.u_out.pack_count) == 32'(u_kgen.u_out.stored) % N);
        if (u_kgen.u_out.wr_beat_valid || u_kgen.u_out.beats_finished) assert (32'(u_kgen.u_out.stored) == N);
        if (u_kgen.u_out.stored != '0) assert (u_kgen.u_out.wr_sent);
      end

      // h is one beat at logn 2
      if (state == ST_OUT_H) begin
        assert (wr_cmds <= 2'd1);
        assert (u_kgen.wr_beats_left == (LOGN + 2)'(u_kgen.u_out.wr_sent && !u_kgen.u_out.beats_finished));
        if (u_kgen.u_out.wr_beat_valid) assert (u_kgen.u_out.wr_beat.last && u_kgen.u_out.wr_sent);
        if (u_kgen.u_out.beats_finished) assert (!u_kgen.u_out.wr_beat_valid);
      end

      // the image write takes the beats of the image
      if (state == ST_OUT_IMAGE) begin
        if (!u_kgen.image_wr_sent) assert (u_kgen.wr_beats_left == '0);
        if (u_kgen.image_wr_sent && image_open) assert (u_kgen.wr_beats_left == (LOGN + 2)'(IMAGE_BEATS - 32'(image_left)));
        if (u_kgen.image_wr_sent && !image_open) assert (u_kgen.wr_beats_left == '0);
        if (!u_kgen.image_wr_sent) assert (image_left == '0);
      end
    end
  end

  // covers
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (done_valid && done.status == RF_ST_ABORTED && stopped);
      cover (u_kgen.abort_start && u_kgen.state == ST_SAMPLE);
      cover (u_kgen.abort_start && u_kgen.state == ST_SEED && rd_owed != '0);
    end
  end

endmodule
