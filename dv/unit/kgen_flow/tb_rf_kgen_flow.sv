`timescale 1ns / 1ps

module tb_rf_kgen_flow
  import rf_pkg::*;
  import rf_kgen_pkg::*;
#(
    parameter int unsigned MAX_LOGN = RF_CFG_DEFAULT.max_logn,
    parameter int unsigned PIPES = RF_CFG_DEFAULT.fp_pipes
);

  localparam rf_cfg_t CFG = '{
      sampler_lanes: RF_CFG_DEFAULT.sampler_lanes,
      fp_pipes: PIPES,
      key_slots: RF_CFG_DEFAULT.key_slots,
      max_logn: MAX_LOGN
  };
  localparam int unsigned P = CFG.fp_pipes;
  localparam int unsigned PRIMES = RF_KG_PRIME_LIMIT;
  localparam int unsigned SCHED_ROWS = 16 * (RF_LOGN_LIMIT - RF_MIN_LOGN + 1);
  localparam int unsigned MAX_N = 1 << MAX_LOGN;
  localparam int unsigned MAX_CANDIDATES = 64;
  localparam int unsigned TIMEOUT = 2_000_000;
  localparam int unsigned WIPE_BOUND = (1 << MAX_LOGN) + 10;
  // fixed latencies of the memory models
  localparam int unsigned RD_LATENCY = 6;
  localparam int unsigned WR_LATENCY = 5;
  localparam int unsigned REGION_LATENCY = 2;
  // rf_keyx stub: cycles from the last image beat to its done, and from an abort to its done
  localparam int unsigned KEYX_CYCLES = 40;
  localparam int unsigned KEYX_ABORT_CYCLES = 4;
  localparam int unsigned PHASES = 9;
  localparam int unsigned KILL_STATUS = 15;
  localparam longint unsigned MSG_ADDR = 64'h0000_0001_0000_0023;
  localparam longint unsigned KEY_ADDR = 64'h0000_0002_0000_0000;
  localparam longint unsigned EXPORT_ADDR = 64'h0000_0003_0000_0100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // unit under test
  logic start = 1'b0;
  rf_f_job_t job = '0;
  logic job_abort = 1'b0;
  logic kill = 1'b0;
  logic busy;
  logic done_valid;
  rf_f_done_t done;
  logic [15:0] keygen_limit = 16'd1024;
  rf_kgen_phase_e phase;
  logic wipe = 1'b0;
  logic wipe_done;
  rf_kg_scalars_t kg_scalars = '0;
  rf_kg_cdt_t kg_cdt;
  logic prime_req_valid;
  rf_prime_req_t prime_req;
  rf_prime_t prime;
  logic sched_req_valid;
  rf_sched_req_t sched_req;
  rf_sched_t sched;
  logic trng_valid;
  logic trng_ready;
  logic [63:0] trng_data;
  logic rd_cmd_valid;
  logic rd_cmd_ready;
  rf_dma_cmd_t rd_cmd;
  logic rd_beat_valid;
  logic rd_beat_ready;
  rf_dma_rbeat_t rd_beat;
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  rf_dma_cmd_t wr_cmd;
  logic wr_beat_valid;
  logic wr_beat_ready;
  rf_dma_wbeat_t wr_beat;
  logic wr_resp_valid;
  rf_dma_wresp_t wr_resp;
  logic rd_idle;
  logic wr_idle;
  logic t_flush;
  logic t_cmd_valid;
  logic t_cmd_ready;
  rf_spg_cmd_t t_cmd;
  logic t_cmd_done;
  logic t_absorb_valid;
  logic t_absorb_ready;
  rf_byte_beat_t t_absorb;
  logic t_out_valid;
  logic t_out_ready;
  rf_byte_beat_t t_out;
  logic pass_valid;
  logic pass_ready;
  rf_pass_cmd_t pass_cmd;
  logic pass_done_valid;
  rf_pass_done_t pass_done;
  logic coef_valid;
  logic coef_ready;
  rf_coef_beat_t coef;
  logic f64_valid;
  logic f64_ready;
  rf_f64_beat_t f64;
  logic k_valid;
  logic k_ready;
  rf_coef_beat_t k;
  logic ntt_cmd_valid;
  logic ntt_cmd_ready;
  rf_ntt_cmd_t ntt_cmd;
  logic ntt_done_valid;
  rf_ntt_done_t ntt_done;
  logic ntt_load_valid;
  logic ntt_load_ready;
  logic [RF_COEF_W-1:0] ntt_load;
  logic ntt_store_valid;
  logic ntt_store_ready;
  logic [RF_COEF_W-1:0] ntt_store;
  logic keyx_start;
  logic image_valid;
  logic image_ready;
  rf_kg_key_beat_t image;
  logic keyx_done_valid;
  rf_f_done_t keyx_done;
  logic region_valid;
  rf_region_req_t region_req;
  logic region_rsp_valid;
  rf_region_rsp_t region_rsp;

  rf_kgen #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .job(job),
      .job_abort(job_abort),
      .kill(kill),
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

  // rf_fctx flushes rf_fft and the F partition of rf_ntt in the cycle it raises the abort
  logic context_flush = 1'b0;

  // sponge 0 for the keygen stream, sponges 1 and 2 idle
  logic [RF_SPONGES-1:0] spg_cmd_ready;
  logic [RF_SPONGES-1:0] spg_cmd_done;
  logic [RF_SPONGES-1:0] spg_absorb_ready;
  logic [RF_SPONGES-1:0] spg_out_valid;
  rf_byte_beat_t [RF_SPONGES-1:0] spg_out;
  logic [RF_SPONGES-1:0] spg_coef_valid;
  logic [RF_SPONGES-1:0][15:0] spg_coef;
  logic spg_tape_valid;
  rf_tape_rec_t spg_tape;
  logic [RF_SPONGES-1:0] spg_state_valid;
  logic [RF_SPONGES-1:0][RF_KECCAK_W-1:0] spg_state;
  logic [RF_SPONGES-1:0][7:0] spg_state_pos;

  rf_keccak #(
      .CFG(CFG)
  ) u_keccak (
      .clk(clk),
      .rst_n(rst_n),
      .flush({2'b00, t_flush || kill}),
      .cmd_valid({2'b00, t_cmd_valid}),
      .cmd_ready(spg_cmd_ready),
      .cmd({rf_spg_cmd_t'('0), rf_spg_cmd_t'('0), t_cmd}),
      .cmd_done(spg_cmd_done),
      .absorb_valid({2'b00, t_absorb_valid}),
      .absorb_ready(spg_absorb_ready),
      .absorb({rf_byte_beat_t'('0), rf_byte_beat_t'('0), t_absorb}),
      .out_valid(spg_out_valid),
      .out_ready({2'b00, t_out_ready}),
      .out(spg_out),
      .coef_valid(spg_coef_valid),
      .coef_ready('0),
      .coef(spg_coef),
      .tape_valid(spg_tape_valid),
      .tape_ready(1'b0),
      .tape(spg_tape),
      .state_out_valid(spg_state_valid),
      .state_out(spg_state),
      .state_pos(spg_state_pos),
      .state_in('0)
  );

  assign t_cmd_ready = spg_cmd_ready[0];
  assign t_cmd_done = spg_cmd_done[0];
  assign t_absorb_ready = spg_absorb_ready[0];
  assign t_out_valid = spg_out_valid[0];
  assign t_out = spg_out[0];

  // pass engine and pipes, with the leaf and region ports unused
  logic [P-1:0] fpu_pass_valid;
  logic [P-1:0] fpu_pass_ready;
  rf_fpu_req_t fpu_pass_req[P];
  logic [P-1:0] fpu_rsp_valid;
  logic [P-1:0] fpu_rsp_leaf;
  rf_fpu_rsp_t fpu_rsp[P];
  logic div_valid;
  logic div_ready;
  rf_fdiv_req_t div_req;
  logic div_rsp_valid;
  rf_fdiv_rsp_t div_rsp;
  logic [P-1:0] fft_tw_valid;
  logic [10:0] fft_tw_index[P];
  rf_cplx_t fft_tw_data[P];
  logic fft_region_valid;
  rf_region_req_t fft_region_req;
  logic leaf_mem_ready;
  logic leaf_mem_rsp_valid;
  rf_cplx_t leaf_mem_rsp;
  logic [P-1:0] leaf_ready;
  rf_fpu_req_t leaf_req[P];

  always_comb begin
    for (int p = 0; p < P; p++) leaf_req[p] = '{op: RF_FPU_PASS, tag: 16'hffff, default: '0};
  end

  rf_fft #(
      .CFG(CFG)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .flush(context_flush),
      .cmd_valid(pass_valid),
      .cmd_ready(pass_ready),
      .cmd(pass_cmd),
      .done_valid(pass_done_valid),
      .done(pass_done),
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
      .region_req_ready(1'b1),
      .region_req(fft_region_req),
      .region_rsp_valid(1'b0),
      .region_rsp('0),
      .leaf_mem_valid(1'b0),
      .leaf_mem_ready(leaf_mem_ready),
      .leaf_mem_req('0),
      .leaf_mem_rsp_valid(leaf_mem_rsp_valid),
      .leaf_mem_rsp(leaf_mem_rsp),
      .coef_in_valid(coef_valid),
      .coef_in_ready(coef_ready),
      .coef_in(coef),
      .coef_out_valid(k_valid),
      .coef_out_ready(k_ready),
      .coef_out(k),
      .f64_in_valid(f64_valid),
      .f64_in_ready(f64_ready),
      .f64_in(f64)
  );

  rf_fpu #(
      .CFG(CFG)
  ) u_fpu (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .pass_valid(fpu_pass_valid),
      .pass_ready(fpu_pass_ready),
      .pass_req(fpu_pass_req),
      .leaf_valid('0),
      .leaf_ready(leaf_ready),
      .leaf_req(leaf_req),
      .rsp_valid(fpu_rsp_valid),
      .rsp_leaf(fpu_rsp_leaf),
      .rsp(fpu_rsp),
      .div_valid(div_valid),
      .div_ready(div_ready),
      .div_req(div_req),
      .div_rsp_valid(div_rsp_valid),
      .div_rsp(div_rsp)
  );

  // NTT unit, context F driven by the flow and context V idle
  logic [1:0] ntt_cmd_ready_all;
  logic [1:0] ntt_done_valid_all;
  rf_ntt_done_t [1:0] ntt_done_all;
  logic [1:0] ntt_in_ready;
  logic [1:0] ntt_out_valid;
  logic [1:0][RF_COEF_W-1:0] ntt_out;
  rf_scalars_t [1:0] ntt_scalars = '0;
  logic [1:0] ntt_tw_valid;
  logic [1:0] ntt_tw_inverse;
  logic [1:0][9:0] ntt_tw_index;
  logic [1:0][15:0] ntt_tw_data;

  rf_ntt #(
      .CFG(CFG)
  ) u_ntt (
      .clk(clk),
      .rst_n(rst_n),
      .flush({1'b0, context_flush}),
      .cmd_valid({1'b0, ntt_cmd_valid}),
      .cmd_ready(ntt_cmd_ready_all),
      .cmd({rf_ntt_cmd_t'('0), ntt_cmd}),
      .done_valid(ntt_done_valid_all),
      .done(ntt_done_all),
      .coef_in_valid({1'b0, ntt_load_valid}),
      .coef_in_ready(ntt_in_ready),
      .coef_in({16'h0, ntt_load}),
      .coef_out_valid(ntt_out_valid),
      .coef_out_ready({1'b0, ntt_store_ready}),
      .coef_out(ntt_out),
      .scalars(ntt_scalars),
      .tw_req_valid(ntt_tw_valid),
      .tw_inverse(ntt_tw_inverse),
      .tw_index(ntt_tw_index),
      .tw_data(ntt_tw_data)
  );

  assign ntt_cmd_ready = ntt_cmd_ready_all[0];
  assign ntt_done_valid = ntt_done_valid_all[0];
  assign ntt_done = ntt_done_all[0];
  assign ntt_load_ready = ntt_in_ready[0];
  assign ntt_store_valid = ntt_out_valid[0];
  assign ntt_store = ntt_out[0];

  // constant ports from the model's constant images
  rf_cplx_t gm[1024];
  rf_cplx_t fft_tw_pipe[P][RF_TW_LATENCY];
  logic [15:0] ntt_forward[1024];
  logic [15:0] ntt_inverse[1024];
  logic [1:0][15:0] ntt_tw_stage;
  rf_prime_t prime_table[PRIMES];
  rf_sched_t sched_table[SCHED_ROWS];
  rf_prime_t prime_q;
  rf_sched_t sched_q;
  int unsigned run_logn = RF_MIN_LOGN;

  always_ff @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      fft_tw_pipe[p][0] <= fft_tw_valid[p] ? gm[fft_tw_index[p][9:0]] : '1;
      for (int s = 1; s < RF_TW_LATENCY; s++) fft_tw_pipe[p][s] <= fft_tw_pipe[p][s-1];
    end
    for (int l = 0; l < 2; l++) begin
      if (ntt_tw_valid[l]) begin
        ntt_tw_stage[l] <= ntt_tw_inverse[l] ? ntt_inverse[ntt_tw_index[l]] :
            ntt_forward[ntt_tw_index[l]];
      end else begin
        ntt_tw_stage[l] <= '1;
      end
    end
    ntt_tw_data <= ntt_tw_stage;
    // rf_const returns a row two cycles after its request
    prime_q <= prime_req_valid ? prime_table[prime_req.index] : '1;
    sched_q <= sched_req_valid ? sched_table[16*(run_logn-RF_MIN_LOGN)+int'(sched_req.depth)] : '1;
    prime <= prime_q;
    sched <= sched_q;
  end

  always_comb begin
    for (int p = 0; p < P; p++) fft_tw_data[p] = fft_tw_pipe[p][RF_TW_LATENCY-1];
  end

  // case data
  int unsigned case_logn;
  int unsigned case_flags;
  int unsigned case_limit;
  int unsigned case_status;
  int unsigned case_restarts;
  int unsigned case_abort_phase;
  int unsigned case_abort_delay;
  bit case_rd_err;
  bit case_wr_err;
  bit case_invalid;
  string case_label;
  longint unsigned seed_words[6];
  int unsigned cand_count;
  int unsigned cand_phase[MAX_CANDIDATES];
  bit case_key;
  logic [127:0] key_beats[MAX_N/2];
  logic [15:0] ntt_h[MAX_N];
  logic [15:0] h_expect[MAX_N];

  // abort state seen by the models, from the cycle the abort is raised
  bit abort_seen = 1'b0;

  // TRNG: the case seed, then words that must never be taken
  int unsigned trng_taken = 0;

  assign trng_valid = 1'b1;
  assign trng_data  = (trng_taken < 6) ? seed_words[trng_taken] : 64'hbad0_bad0_bad0_bad0;

  always @(posedge clk) if (trng_valid && trng_ready) trng_taken <= trng_taken + 1;

  // DMA read client: three beats of 16 bytes after a fixed latency
  bit rd_open = 1'b0;
  int unsigned rd_wait = 0;
  int unsigned rd_left = 0;
  int unsigned rd_cmds = 0;

  assign rd_cmd_ready = !rd_open;
  assign rd_idle = !rd_open;
  assign rd_beat_valid = rd_open && rd_wait == 0 && rd_left != 0;

  always_comb begin
    rd_beat = '0;
    if (rd_beat_valid) begin
      for (int w = 0; w < 2; w++) rd_beat.data[64*w+:64] = seed_words[2*(3-rd_left)+w];
      rd_beat.bytes = 5'd16;
      rd_beat.last  = rd_left == 1;
      rd_beat.err   = case_rd_err;
    end
  end

  always @(posedge clk) begin
    if (rd_cmd_valid && abort_seen) fail("read command after the abort");
    if (rd_cmd_valid && rd_cmd_ready) begin
      rd_cmds <= rd_cmds + 1;
      check(rd_cmd.addr == MSG_ADDR && rd_cmd.len == 32'd48, $sformatf(
            "seed read at %h of %0d bytes", rd_cmd.addr, rd_cmd.len));
      rd_open <= 1'b1;
      rd_wait <= RD_LATENCY;
      rd_left <= 3;
    end else if (rd_open) begin
      if (rd_wait != 0) rd_wait <= rd_wait - 1;
      if (rd_beat_valid && rd_beat_ready) begin
        rd_left <= rd_left - 1;
        if (rd_left == 1) rd_open <= 1'b0;
      end
    end
  end

  // DMA write client: beats into a block memory, one response each after a fixed latency
  logic [127:0] wmem[longint unsigned];
  longint unsigned wr_addr = 0;
  int unsigned wr_owed = 0;
  int unsigned wr_cmds = 0;
  longint unsigned wr_cmd_addr[4];
  int unsigned wr_cmd_len[4];
  longint unsigned resp_due[$];
  bit resp_err[$];

  assign wr_cmd_ready = wr_owed == 0;
  assign wr_beat_ready = wr_owed != 0;
  assign wr_idle = wr_owed == 0 && resp_due.size() == 0;

  always @(posedge clk) begin
    wr_resp_valid <= 1'b0;
    wr_resp <= '0;
    if (wr_cmd_valid && abort_seen) fail("write command after the abort");
    if (wr_cmd_valid && wr_cmd_ready) begin
      if (wr_cmds < 4) begin
        wr_cmd_addr[wr_cmds] = wr_cmd.addr;
        wr_cmd_len[wr_cmds]  = wr_cmd.len;
      end
      wr_cmds <= wr_cmds + 1;
      wr_addr <= wr_cmd.addr;
      wr_owed <= wr_cmd.len / 16;
      check(wr_cmd.len % 16 == 0 && wr_cmd.len != 0, "write length not whole blocks");
    end else if (wr_beat_valid && wr_beat_ready) begin
      wmem[wr_addr] = wr_beat.data;
      wr_addr <= wr_addr + 16;
      wr_owed <= wr_owed - 1;
      check(wr_beat.last == (wr_owed == 1), "last flag of a write beat");
      if (wr_owed == 1) begin
        resp_due.push_back(cycle + WR_LATENCY);
        resp_err.push_back(case_wr_err && wr_cmds == 1);
      end
    end
    if (resp_due.size() != 0 && resp_due[0] <= cycle) begin
      void'(resp_due.pop_front());
      wr_resp_valid <= 1'b1;
      wr_resp.err   <= resp_err.pop_front();
    end
  end

  // key region rows, read REGION_LATENCY cycles after the request
  logic [RF_ROW_W-1:0] region_rows[1<<RF_RADDR_W];
  logic [REGION_LATENCY-1:0] region_pipe = '0;
  logic [RF_ROW_W-1:0] region_data[REGION_LATENCY];
  int unsigned region_reads = 0;

  always @(posedge clk) begin
    region_pipe <= {region_pipe[REGION_LATENCY-2:0], region_valid};
    region_data[0] <= region_valid ? region_rows[region_req.row] : '0;
    for (int s = 1; s < REGION_LATENCY; s++) region_data[s] <= region_data[s-1];
    if (region_valid) begin
      region_reads <= region_reads + 1;
      check(!region_req.write, "the flow writes the key region");
      check(phase == KG_PH_OUT_H, "region read outside OUT_H");
    end
  end

  assign region_rsp_valid = region_pipe[REGION_LATENCY-1];
  assign region_rsp.rdata = region_data[REGION_LATENCY-1];

  // rf_keyx stub: takes the image, leaves NTT(h) in the public key rows and reports
  typedef enum logic [1:0] {
    KX_IDLE,
    KX_LOAD,
    KX_WAIT,
    KX_ABORT
  } keyx_state_e;

  keyx_state_e kx_state = KX_IDLE;
  int unsigned kx_beats = 0;
  int unsigned kx_wait = 0;
  int unsigned kx_starts = 0;

  assign image_ready = kx_state == KX_LOAD;

  always @(posedge clk) begin
    keyx_done_valid <= 1'b0;
    keyx_done <= '0;
    if (keyx_start) begin
      kx_starts <= kx_starts + 1;
      check(kx_state == KX_IDLE, "keyx_start while rf_keyx runs");
      kx_state <= KX_LOAD;
      kx_beats <= 0;
    end else begin
      unique case (kx_state)
        KX_LOAD: begin
          if (image_valid && image_ready) begin
            check(case_key && image.data == key_beats[kx_beats], $sformatf(
                  "image beat %0d: %h, expected %h", kx_beats, image.data, key_beats[kx_beats]));
            check(
                image.bytes == 5'd16 && !image.err &&
                  image.last == (kx_beats + 1 == (1 << case_logn) / 2),
                $sformatf("image beat %0d fields", kx_beats));
            kx_beats <= kx_beats + 1;
            if (image.last) begin
              for (int i = 0; i < (1 << case_logn); i++) begin
                region_rows[rf_key_pk_row(case_logn)+i/16][16*(i%16)+:16] = ntt_h[i];
              end
              kx_wait  <= KEYX_CYCLES;
              kx_state <= KX_WAIT;
            end
          end
        end
        KX_WAIT: begin
          if (kx_wait == 0) begin
            keyx_done_valid <= 1'b1;
            keyx_done.status <= case_invalid ? RF_ST_INVALID : RF_ST_OK;
            kx_state <= KX_IDLE;
          end else begin
            kx_wait <= kx_wait - 1;
          end
        end
        KX_ABORT: begin
          if (kx_wait == 0) begin
            keyx_done_valid <= 1'b1;
            keyx_done.status <= RF_ST_ABORTED;
            kx_state <= KX_IDLE;
          end else begin
            kx_wait <= kx_wait - 1;
          end
        end
        default: ;
      endcase
      if (job_abort && kx_state inside {KX_LOAD, KX_WAIT}) begin
        kx_wait  <= KEYX_ABORT_CYCLES;
        kx_state <= KX_ABORT;
      end
    end
  end

  // phase sequence and the cycles of each phase
  rf_kgen_phase_e last_phase = KG_PH_IDLE;
  int unsigned phase_cycles = 0;
  int unsigned seq_phase[$];
  int unsigned seq_cycles[$];
  int unsigned done_count = 0;
  rf_f_done_t last_done;

  always @(posedge clk) begin
    if (rst_n) begin
      // consecutive candidates rejected by the sampler are separate SAMPLE phases
      if (phase != last_phase || (dut.sample_start_valid && dut.sample_start_ready &&
                                  last_phase == KG_PH_SAMPLE)) begin
        if (last_phase != KG_PH_IDLE) begin
          seq_phase.push_back(last_phase);
          seq_cycles.push_back(phase_cycles);
        end
        phase_cycles <= 1;
        last_phase   <= phase;
      end else begin
        phase_cycles <= phase_cycles + 1;
      end
      if (done_valid) begin
        done_count <= done_count + 1;
        last_done  <= done;
      end
    end
  end

  // cycles of the sampler and the checks inside their padded phases
  longint unsigned unit_start;
  int unsigned sample_max = 0;
  int unsigned sample_min = '1;
  int unsigned check_max = 0;
  bit check_odd;
  bit verbose = 1'b0;

  always @(posedge clk) begin
    if (dut.sample_start_valid && dut.sample_start_ready) unit_start <= cycle;
    if (dut.check_start_valid && dut.check_start_ready) unit_start <= cycle;
    if (dut.sample_done_valid && int'(cycle - unit_start) > sample_max) begin
      sample_max <= int'(cycle - unit_start);
    end
    if (dut.sample_done_valid && int'(cycle - unit_start) < sample_min) begin
      sample_min <= int'(cycle - unit_start);
    end
    if (dut.check_start_valid && dut.check_start_ready) check_odd <= u_fft.cycle_odd;
    if (dut.check_done_valid && verbose) begin
      $display("check of logn %0d: %0d cycles from a start of parity %0d, reason %0d, at %0d",
               run_logn, cycle - unit_start, check_odd, dut.check_done.reason, dut.elapsed);
    end
    if (dut.check_done_valid && int'(cycle - unit_start) > check_max) begin
      check_max <= int'(cycle - unit_start);
    end
  end

  // start parity and length of every SOLVE phase
  longint unsigned solve_start;
  bit solve_odd;
  bit solve_parity_seen[11][2];

  always @(posedge clk) begin
    if (phase == KG_PH_SOLVE && last_phase != KG_PH_SOLVE) begin
      solve_start <= cycle;
      solve_odd   <= u_fft.cycle_odd;
    end
    if (dut.solve_done_valid && dut.solve_done.result == RF_SOLVE_OK) begin
      solve_parity_seen[run_logn][solve_odd] = 1'b1;
    end
    if (phase != KG_PH_SOLVE && last_phase == KG_PH_SOLVE) begin
      if (verbose) begin
        $display("solve of logn %0d: %0d cycles from a start of parity %0d at %0d, result %0d",
                 run_logn, cycle - solve_start, solve_odd, solve_start, dut.solve_done.result);
      end
    end
  end

  // first count of each phase by logn and variant, and the counts to report
  int unsigned phase_seen[11][PHASES][8];

  function automatic int unsigned variant_of(int unsigned ph, int unsigned index,
                                             int unsigned solve_result);
    case (ph)
      KG_PH_SEED: return case_flags & 1;
      KG_PH_SOLVE: return solve_result;
      KG_PH_FINISH: return (case_status == 0) ? (case_flags >> 1) & 1 : (case_status == 5) ? 2 : 3;
      KG_PH_OUT_IMAGE, KG_PH_OUT_H, KG_PH_EXPAND: return case_invalid;
      default: return 0;
    endcase
  endfunction

  // the phases a complete run of the case passes through
  task automatic expected_sequence(output int unsigned want[$], output int unsigned solve_of[$]);
    want = {};
    solve_of = {};
    want.push_back(KG_PH_SEED);
    solve_of.push_back(0);
    if (case_rd_err) begin
      want.push_back(KG_PH_FINISH);
      solve_of.push_back(0);
      return;
    end
    for (int unsigned c = 0; c < cand_count; c++) begin
      int unsigned reach;
      reach = (cand_phase[c] == 0) ? KG_PH_SOLVE : cand_phase[c];
      for (int unsigned p = KG_PH_SAMPLE; p <= reach; p++) begin
        want.push_back(p);
        solve_of.push_back((p == KG_PH_SOLVE && cand_phase[c] == 0) ? 1 : 0);
      end
    end
    if (case_key) begin
      want.push_back(KG_PH_EXPAND);
      solve_of.push_back(0);
      if (!case_invalid) begin
        want.push_back(KG_PH_OUT_H);
        solve_of.push_back(0);
        if ((case_flags & 2) != 0) begin
          want.push_back(KG_PH_OUT_IMAGE);
          solve_of.push_back(0);
        end
      end
    end
    want.push_back(KG_PH_FINISH);
    solve_of.push_back(0);
  endtask

  task automatic check_sequence(bit complete);
    int unsigned want[$];
    int unsigned solve_of[$];
    int unsigned count;
    expected_sequence(want, solve_of);
    count = seq_phase.size();
    if (complete) begin
      check(count == want.size(), $sformatf(
            "%s: %0d phases, expected %0d", case_label, count, want.size()));
    end else begin
      check(count >= 2 && count <= want.size() && seq_phase[count-1] == KG_PH_FINISH, $sformatf(
            "%s: a stopped run of %0d phases does not end in FINISH", case_label, count));
    end
    for (int unsigned i = 0; i < count && i < want.size(); i++) begin
      if (!complete && i == count - 1) break;
      check(seq_phase[i] == want[i], $sformatf(
            "%s: phase %0d is %0d, expected %0d", case_label, i, seq_phase[i], want[i]));
      if (complete && seq_phase[i] == want[i]) begin
        int unsigned v;
        int unsigned first;
        v = variant_of(want[i], i, solve_of[i]);
        first = phase_seen[case_logn][want[i]][v];
        if (first == 0) begin
          phase_seen[case_logn][want[i]][v] = seq_cycles[i];
        end else begin
          check(seq_cycles[i] == first, $sformatf(
                "%s: phase %0d (%0d) took %0d cycles, earlier %0d",
                case_label,
                i,
                want[i],
                seq_cycles[i],
                first
                ));
        end
      end
    end
  endtask

  // outputs in memory
  task automatic check_outputs();
    int unsigned n;
    int unsigned h_blocks;
    n = 1 << case_logn;
    h_blocks = (2 * n + 15) / 16;
    for (int unsigned b = 0; b < h_blocks; b++) begin
      logic [127:0] want;
      logic [127:0] seen;
      want = '0;
      for (int unsigned i = 0; i < 8 && 8 * b + i < n; i++) want[16*i+:16] = h_expect[8*b+i];
      seen = wmem.exists(KEY_ADDR + 16 * b) ? wmem[KEY_ADDR+16*b] : 'x;
      check(seen === want, $sformatf("%s: h block %0d %h, expected %h", case_label, b, seen, want));
    end
    check(wr_cmd_addr[0] == KEY_ADDR && wr_cmd_len[0] == 16 * h_blocks, $sformatf(
          "%s: h write at %h of %0d bytes", case_label, wr_cmd_addr[0], wr_cmd_len[0]));
    if ((case_flags & 2) != 0) begin
      check(wr_cmds == 2 && wr_cmd_addr[1] == EXPORT_ADDR && wr_cmd_len[1] == 8 * n, $sformatf(
            "%s: %0d writes, the image at %h of %0d bytes",
            case_label,
            wr_cmds,
            wr_cmd_addr[1],
            wr_cmd_len[1]
            ));
      for (int unsigned b = 0; b < n / 2; b++) begin
        logic [127:0] seen;
        seen = wmem.exists(EXPORT_ADDR + 16 * b) ? wmem[EXPORT_ADDR+16*b] : 'x;
        check(seen === key_beats[b], $sformatf("%s: exported beat %0d", case_label, b));
      end
    end else begin
      check(wr_cmds == 1, $sformatf("%s: %0d writes without the export", case_label, wr_cmds));
    end
  endtask

  // wipe, then the candidate store and the solver memory must hold zero
  int unsigned wipes = 0;

  task automatic run_wipe();
    longint unsigned from;
    bit clear;
    @(negedge clk);
    wipe = 1'b1;
    from = cycle;
    @(negedge clk);
    wipe = 1'b0;
    while (!wipe_done && cycle - from <= WIPE_BOUND + 4) @(negedge clk);
    check(wipe_done && cycle - from <= WIPE_BOUND, $sformatf(
          "wipe_done %0d cycles after the wipe, bound %0d", cycle - from, WIPE_BOUND));
    if (wipes++ == 0) $display("wipe_done %0d cycles after the wipe", cycle - from);
    @(negedge clk);
    check(!wipe_done, "wipe_done longer than one cycle");
    clear = 1'b1;
    for (int unsigned r = 0; r < MAX_N; r++) clear &= dut.u_sample.u_store.g_flops.array[r] == '0;
    check(clear, "the candidate store holds data after the wipe");
    clear = 1'b1;
    for (int unsigned r = 0; r < (2 << MAX_LOGN) / 4; r++) begin
      clear &= dut.u_ntru.u_core.u_mem.g_bank[0].u_bank.g_flops.array[r] == '0;
      clear &= dut.u_ntru.u_core.u_mem.g_bank[1].u_bank.g_flops.array[r] == '0;
      clear &= dut.u_ntru.u_core.u_mem.g_bank[2].u_bank.g_flops.array[r] == '0;
      clear &= dut.u_ntru.u_core.u_mem.g_bank[3].u_bank.g_flops.array[r] == '0;
    end
    check(clear, "the solver memory holds data after the wipe");
    check(dut.u_seed.seed == '0 && dut.restarts == '0 && dut.limit == '0,
          "a register of the flow holds data after the wipe");
  endtask

  int unsigned fg_of[11];
  int unsigned norm_of[11];
  longint unsigned gs_of[11];
  int unsigned ninv_of[11];

  task automatic load_constants(int fd);
    string tag;
    int count;
    int unsigned q_value;
    int unsigned barrett_value;
    longint unsigned q_squared;
    if ($fscanf(fd, "%s %d", tag, count) != 2 || tag != "fftw" || count != 1024) begin
      $fatal(1, "TEST FAILED: unparsed FFT twiddles");
    end
    for (int i = 0; i < 1024; i++) begin
      longint unsigned re;
      longint unsigned im;
      if ($fscanf(fd, "%h %h", re, im) != 2) $fatal(1, "TEST FAILED: unparsed FFT twiddle");
      gm[i] = '{re: re, im: im};
    end
    if ($fscanf(fd, "%s %d", tag, count) != 2 || tag != "nttw" || count != 1024) begin
      $fatal(1, "TEST FAILED: unparsed NTT twiddles");
    end
    for (int i = 0; i < 1024; i++) begin
      int unsigned forward;
      int unsigned inverse;
      if ($fscanf(fd, "%h %h", forward, inverse) != 2)
        $fatal(1, "TEST FAILED: unparsed NTT twiddle");
      ntt_forward[i] = 16'(forward);
      ntt_inverse[i] = 16'(inverse);
    end
    if ($fscanf(fd, "%s %d %d", tag, q_value, barrett_value) != 3 || tag != "q") begin
      $fatal(1, "TEST FAILED: unparsed q");
    end
    ntt_scalars[0].q = RF_Q_W'(q_value);
    ntt_scalars[0].barrett = barrett_value;
    if ($fscanf(
            fd, "%s %d %h", tag, count, q_squared
        ) != 3 || tag != "rows" || count != int'(MAX_LOGN) - 1) begin
      $fatal(1, "TEST FAILED: unparsed keygen rows");
    end
    kg_scalars.q_squared = q_squared;
    for (int r = 0; r < count; r++) begin
      int unsigned logn;
      int unsigned fg_bits;
      int unsigned norm_bound;
      longint unsigned gs_bound;
      if ($fscanf(fd, "%d %d %d %h", logn, fg_bits, norm_bound, gs_bound) != 4 || logn > 10) begin
        $fatal(1, "TEST FAILED: unparsed keygen row");
      end
      fg_of[logn]   = fg_bits;
      norm_of[logn] = norm_bound;
      gs_of[logn]   = gs_bound;
    end
    if ($fscanf(
            fd, "%s %d", tag, count
        ) != 2 || tag != "table" || count != RF_CW_KG_CDT_ENTRIES) begin
      $fatal(1, "TEST FAILED: unparsed table header");
    end
    for (int i = 0; i < RF_CW_KG_CDT_ENTRIES; i++) begin
      longint unsigned entry;
      if ($fscanf(fd, "%h", entry) != 1) $fatal(1, "TEST FAILED: unparsed table entry");
      kg_cdt[i] = entry[62:0];
    end
    if ($fscanf(fd, "%s %d", tag, count) != 2 || tag != "ninv" || count != int'(MAX_LOGN) - 1) begin
      $fatal(1, "TEST FAILED: unparsed 1/n rows");
    end
    for (int r = 0; r < count; r++) begin
      int unsigned logn;
      int unsigned value;
      if ($fscanf(fd, "%d %d", logn, value) != 2 || logn > 10)
        $fatal(1, "TEST FAILED: unparsed 1/n");
      ninv_of[logn] = value;
    end
  endtask

  function automatic bit load_case(int fd);
    string tag;
    if ($fscanf(fd, "%s", tag) != 1 || tag != "case") return 1'b0;
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %s",
            case_logn,
            case_flags,
            case_limit,
            case_status,
            case_restarts,
            case_abort_phase,
            case_abort_delay,
            case_rd_err,
            case_wr_err,
            case_invalid,
            case_label
        ) != 11 || case_logn > MAX_LOGN) begin
      $fatal(1, "TEST FAILED: unparsed case header");
    end
    for (int w = 0; w < 6; w++) begin
      if ($fscanf(fd, "%h", seed_words[w]) != 1) $fatal(1, "TEST FAILED: unparsed seed");
    end
    if ($fscanf(
            fd, "%s %d", tag, cand_count
        ) != 2 || tag != "cands" || cand_count > MAX_CANDIDATES) begin
      $fatal(1, "TEST FAILED: unparsed candidates");
    end
    for (int c = 0; c < cand_count; c++) begin
      if ($fscanf(fd, "%d", cand_phase[c]) != 1) $fatal(1, "TEST FAILED: unparsed candidate");
    end
    if ($fscanf(fd, "%s", tag) != 1) $fatal(1, "TEST FAILED: no key line");
    case_key = tag == "key";
    if (case_key) begin
      for (int b = 0; b < (1 << case_logn) / 2; b++) begin
        if ($fscanf(fd, "%h", key_beats[b]) != 1) $fatal(1, "TEST FAILED: unparsed image");
      end
      for (int i = 0; i < (1 << case_logn); i++) begin
        if ($fscanf(fd, "%h", ntt_h[i]) != 1) $fatal(1, "TEST FAILED: unparsed NTT(h)");
      end
      for (int i = 0; i < (1 << case_logn); i++) begin
        if ($fscanf(fd, "%h", h_expect[i]) != 1) $fatal(1, "TEST FAILED: unparsed h");
      end
    end else if (tag != "nokey") begin
      $fatal(1, "TEST FAILED: unparsed key line");
    end
    return 1'b1;
  endfunction

  task automatic run_case();
    longint unsigned from;
    bit stopped;
    stopped = case_abort_phase != 0 || case_rd_err || case_wr_err;
    run_logn = case_logn;
    kg_scalars.fg_bits = 4'(fg_of[case_logn]);
    kg_scalars.norm_bound = 32'(norm_of[case_logn]);
    kg_scalars.gs_bound = gs_of[case_logn];
    ntt_scalars[0].ninv = RF_Q_W'(ninv_of[case_logn]);
    keygen_limit = 16'(case_limit);
    trng_taken = 0;
    rd_cmds = 0;
    wr_cmds = 0;
    region_reads = 0;
    kx_starts = 0;
    wmem.delete();
    seq_phase  = {};
    seq_cycles = {};
    abort_seen = 1'b0;
    for (int r = 0; r < (1 << RF_RADDR_W); r++) region_rows[r] = '0;

    @(negedge clk);
    job = '0;
    job.logn = 4'(case_logn);
    job.region = 3'd2;
    job.desc.opcode = RF_OP_KEYGEN;
    job.desc.logn = 8'(case_logn);
    job.desc.flags = 8'(case_flags);
    job.desc.msg_addr = MSG_ADDR;
    job.desc.key_addr = KEY_ADDR;
    job.desc.export_addr = EXPORT_ADDR;
    start = 1'b1;
    from = cycle;
    @(negedge clk);
    start = 1'b0;
    check(busy, "not busy after the start");

    if (case_abort_phase != 0) begin
      while (phase != rf_kgen_phase_e'(case_abort_phase) && !done_valid && cycle - from < TIMEOUT) begin
        @(negedge clk);
      end
      repeat (case_abort_delay) @(negedge clk);
      check(phase == rf_kgen_phase_e'(case_abort_phase), $sformatf(
            "%s: phase %0d when the abort is raised", case_label, phase));
      // a kill returns every part to idle at once and gives no done
      if (case_status == KILL_STATUS) begin
        kill = 1'b1;
        context_flush = 1'b1;
        abort_seen = 1'b1;
        @(negedge clk);
        kill = 1'b0;
        context_flush = 1'b0;
        check(!busy && phase == KG_PH_IDLE, $sformatf("%s: busy after the kill", case_label));
        check(
            !dut.u_ntru.busy && !dut.u_check.busy && !dut.u_image.busy && !dut.u_feed.busy &&
              !dut.u_out.busy && dut.u_seed.state == 0,
            $sformatf("%s: a unit is busy after the kill", case_label));
        repeat (200) @(negedge clk);
        check(done_count == 0 && !busy, $sformatf("%s: done after the kill", case_label));
        // rf_keyx is killed by the context too
        kx_state = KX_IDLE;
        while (!rd_idle || !wr_idle) @(negedge clk);
        $display("%s: killed in phase %0d", case_label, case_abort_phase);
        abort_seen = 1'b0;
        repeat (80) @(negedge clk);
        run_wipe();
        return;
      end
      job_abort = 1'b1;
      context_flush = 1'b1;
      abort_seen = 1'b1;
      @(negedge clk);
      context_flush = 1'b0;
    end

    while (done_count == 0 && cycle - from < TIMEOUT) @(negedge clk);
    job_abort = 1'b0;
    check(done_count == 1, $sformatf("%s: %0d dones", case_label, done_count));
    check(last_done.status == rf_status_e'(case_status), $sformatf(
          "%s: status %0d, expected %0d", case_label, last_done.status, case_status));
    if (case_abort_phase == 0 && !case_rd_err && !case_wr_err) begin
      check(last_done.restarts == 16'(case_restarts), $sformatf(
            "%s: restarts %0d, expected %0d", case_label, last_done.restarts, case_restarts));
    end
    repeat (3) @(negedge clk);
    check(!busy && phase == KG_PH_IDLE && done_count == 1, $sformatf(
          "%s: busy or a second done after the done", case_label));
    check_sequence(!stopped);

    // seed source
    if ((case_flags & 1) != 0) begin
      check(trng_taken == 0 && rd_cmds == 1, $sformatf(
            "%s: %0d TRNG words and %0d reads with the seed in memory",
            case_label,
            trng_taken,
            rd_cmds
            ));
    end else if (case_abort_phase == 0) begin
      check(trng_taken == 6 && rd_cmds == 0, $sformatf(
            "%s: %0d TRNG words and %0d reads", case_label, trng_taken, rd_cmds));
    end

    // outputs
    if (case_status == RF_ST_OK) check_outputs();
    if (case_status inside {RF_ST_LIMIT, RF_ST_INVALID} || case_rd_err) begin
      check(wr_cmds == 0, $sformatf("%s: %0d writes without a key", case_label, wr_cmds));
    end
    if (case_key && case_abort_phase inside {0, KG_PH_OUT_H, KG_PH_OUT_IMAGE} && !case_rd_err) begin
      check(kx_starts == 1, $sformatf("%s: rf_keyx started %0d times", case_label, kx_starts));
    end
    $display("%s: status %0d, restarts %0d, %0d phases, %0d cycles", case_label, last_done.status,
             last_done.restarts, seq_phase.size(), cycle - from);
    done_count = 0;

    // the context flushes and wipes after every job
    @(negedge clk);
    context_flush = 1'b1;
    @(negedge clk);
    context_flush = 1'b0;
    repeat (80) @(negedge clk);
    run_wipe();
  endtask

  initial begin
    string dir;
    string tag;
    int fd;
    int cases;
    if (!$value$plusargs("cases=%s", dir)) dir = ".";
    verbose = $test$plusargs("verbose");
    $readmemh({dir, "/primes.hex"}, prime_table);
    $readmemh({dir, "/sched.hex"}, sched_table);
    if ($isunknown(prime_table[PRIMES-1]) || $isunknown(sched_table[SCHED_ROWS-1])) begin
      $fatal(1, "TEST FAILED: constant files missing or short in %s", dir);
    end
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no case file in %s", dir);
    load_constants(fd);
    if ($fscanf(fd, "%s %d", tag, cases) != 2 || tag != "cases") $fatal(1, "TEST FAILED: no cases");
    for (int l = 0; l < 11; l++) for (int p = 0; p < PHASES; p++) phase_seen[l][p] = '{default: 0};

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    // the store is not reset, so a wipe follows reset
    run_wipe();
    for (int c = 0; c < cases; c++) begin
      if (!load_case(fd)) $fatal(1, "TEST FAILED: case %0d missing", c);
      run_case();
    end
    check(cases > 0, "no case run");
    // the solver aligns itself to the parity of its start, which SOLVE must hide
    for (int l = 2; l <= 3; l++) begin
      check(solve_parity_seen[l][0] && solve_parity_seen[l][1], $sformatf(
            "logn %0d: whole solves did not start on both parities", l));
    end

    for (int l = 2; l <= 10; l++) begin
      for (int p = 1; p < PHASES; p++) begin
        for (int v = 0; v < 8; v++) begin
          if (phase_seen[l][p][v] != 0) begin
            $display("logn %0d phase %0d variant %0d: %0d cycles", l, p, v, phase_seen[l][p][v]);
          end
        end
      end
    end
    $display("sampler runs of %0d to %0d cycles in a %0d-cycle SAMPLE phase", sample_min,
             sample_max, dut.KGEN_SAMPLE_CYCLES);
    $display("longest check run %0d cycles", check_max);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

endmodule
