module rf_sign #(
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
    parameter type coef_t = rf_pkg::rf_coef_beat_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type region_rsp_t = rf_pkg::rf_region_rsp_t,
    parameter type tree_cmd_t = rf_pkg::rf_tree_cmd_t,
    parameter type tree_done_t = rf_pkg::rf_tree_done_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter type ntt_done_t = rf_pkg::rf_ntt_done_t
) (
    input logic clk,
    input logic rst_n,

    // job
    input logic start,
    input job_t job,
    input logic job_abort,
    output logic busy,
    output logic done_valid,
    output done_t done,
    // the target and the norm use a few of the scalars
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_pkg::rf_scalars_t scalars,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [15:0] restart_limit,

    // TRNG
    input logic trng_valid,
    output logic trng_ready,
    input logic [63:0] trng_data,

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

    // sponge 0, target and tape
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

    // sponge 2, seed of SIGN_DET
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
    // a seed squeeze always ends on its count
    /* verilator lint_off UNUSEDSIGNAL */
    input byte_beat_t s_out,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [rf_pkg::RF_KECCAK_W-1:0] s_state,

    // rf_fft passes and coefficient streams
    output logic pass_valid,
    input logic pass_ready,
    output pass_cmd_t pass_cmd,
    input logic pass_done,
    output logic coef_in_valid,
    input logic coef_in_ready,
    output coef_t coef_in,
    input logic coef_out_valid,
    output logic coef_out_ready,
    // the rounded stream is counted, its last flag is redundant
    /* verilator lint_off UNUSEDSIGNAL */
    input coef_t coef_out,
    /* verilator lint_on UNUSEDSIGNAL */

    // key region reads
    output logic region_valid,
    output region_req_t region_req,
    input logic region_rsp_valid,
    input region_rsp_t region_rsp,

    // ffSampling
    output logic tree_valid,
    input logic tree_ready,
    output tree_cmd_t tree_cmd,
    input logic tree_done_valid,
    input tree_done_t tree_done,

    // F partition of rf_ntt
    output logic ntt_cmd_valid,
    input logic ntt_cmd_ready,
    output ntt_cmd_t ntt_cmd,
    input logic ntt_done_valid,
    // only the flag of the verify is used here, raised when the check fails
    /* verilator lint_off UNUSEDSIGNAL */
    input ntt_done_t ntt_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ntt_load_valid,
    input logic ntt_load_ready,
    output logic [15:0] ntt_load
);

  import rf_pkg::*;
  import rf_sign_pkg::*;

  localparam int unsigned SALT_BYTES = 40;
  localparam int unsigned SEED_BYTES = 64;
  localparam int unsigned TRNG_WORDS = 13;
  localparam int unsigned SALT_WORDS = 5;
  localparam int unsigned PREFIX_ROWS = 7;
  localparam int unsigned PK_COEFS = RF_ROW_W / RF_COEF_W;
  localparam int unsigned NORM_W = 48;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_SALT,
    ST_PREFIX,
    ST_HASH,
    ST_COEFS,
    ST_SEED,
    ST_TAPE,
    ST_TARGET,
    ST_SAMPLE,
    ST_BACK,
    ST_ROUND,
    ST_CHECK,
    ST_PK,
    ST_VERIFY,
    ST_WRITE,
    ST_RESPONSE,
    ST_CLEAR,
    ST_FINISH
  } state_e;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_WAIT,
    ISSUE_DONE
  } issue_e;

  state_e state;
  // the region and logn of the job are taken at the start
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic det;
  rf_status_e status;
  logic [LOGN_W-1:0] logn;
  logic [AW-1:0] n;
  logic [AW-1:0] half_n;
  logic stop;
  logic read_error;
  logic [15:0] restarts;
  logic [4:0] step;
  issue_e pass_state;
  issue_e ntt_state;
  issue_e tree_state;

  logic [8*SALT_BYTES-1:0] salt;
  logic [8*SEED_BYTES-1:0] seed;
  logic [7:0] restore_pos;
  logic [RF_KECCAK_W-1:0] s_state_q;
  logic [6:0] seed_bytes;
  logic wr_got;
  logic [3:0] word_count;

  // work memory in entries of H = n/2, with t0, t1, walker copies, z0, z1 and scratch
  logic [AW-1:0] addr_t0;
  logic [AW-1:0] addr_t1;
  logic [AW-1:0] addr_tt0;
  logic [AW-1:0] addr_tt1;
  logic [AW-1:0] addr_z0;
  logic [AW-1:0] addr_z1;
  logic [AW-1:0] addr_a;

  assign addr_t0  = '0;
  assign addr_t1  = half_n;
  assign addr_tt0 = half_n << 1;
  assign addr_tt1 = half_n * AW'(3);
  assign addr_z0  = half_n << 2;
  assign addr_z1  = half_n * AW'(5);
  assign addr_a   = half_n * AW'(6);

  // NTT partition slots
  logic [NW-1:0] ntt_c;
  logic [NW-1:0] ntt_s2;
  logic [NW-1:0] ntt_h;

  assign s_state = s_state_q;
  assign ntt_c   = '0;
  assign ntt_s2  = NW'(n);
  assign ntt_h   = NW'(n) << 1;

  // pass programs
  pass_cmd_t pass_cmd_d;
  logic pass_want;

  always_comb begin
    pass_want  = 1'b0;
    pass_cmd_d = '0;
    unique case (state)
      ST_COEFS: begin
        pass_want  = 1'b1;
        pass_cmd_d = pass_op(RF_PASS_LOAD_INT, logn, addr_a, '0, addr_a);
      end
      ST_TARGET: begin
        pass_want  = !stop;
        pass_cmd_d = target_pass(step, logn, half_n, scalars.inv_q);
      end
      ST_SAMPLE: begin
        pass_want = !stop && step < SAMPLE_TREE;
        pass_cmd_d = step[0] ? pass_op(RF_PASS_COPY, logn, addr_t1, '0, addr_tt1) :
            pass_op(RF_PASS_COPY, logn, addr_t0, '0, addr_tt0);
      end
      ST_BACK: begin
        pass_want  = !stop;
        pass_cmd_d = back_pass(step, logn, half_n);
      end
      ST_ROUND: begin
        pass_want  = step[1:0] == 2'd0 || step[1:0] == 2'd2;
        pass_cmd_d = pass_op(RF_PASS_STORE_RND, logn, step[1] ? addr_z1 : addr_z0, '0, '0);
      end
      ST_WRITE: begin
        pass_want  = step == '0;
        pass_cmd_d = pass_op(RF_PASS_STORE_RND, logn, addr_z1, '0, '0);
      end
      ST_CLEAR: begin
        pass_want  = !step[0];
        pass_cmd_d = pass_op(RF_PASS_CLEAR, LOGN_W'(CFG.max_logn + 2), '0, '0, '0);
      end
      default: ;
    endcase
  end

  assign pass_valid = pass_state == ISSUE_IDLE && pass_want;
  assign pass_cmd   = pass_cmd_d;

  // NTT commands
  ntt_cmd_t ntt_cmd_d;
  logic ntt_want;

  always_comb begin
    ntt_want = 1'b0;
    ntt_cmd_d = '0;
    ntt_cmd_d.logn = logn;
    unique case (state)
      ST_COEFS: begin
        ntt_want = 1'b1;
        ntt_cmd_d.op = RF_NTT_LOAD;
        ntt_cmd_d.a = ntt_c;
      end
      ST_ROUND: begin
        ntt_want = step[1:0] == 2'd2;
        ntt_cmd_d.op = RF_NTT_LOAD;
        ntt_cmd_d.a = ntt_s2;
        ntt_cmd_d.signed_load = 1'b1;
      end
      ST_PK: begin
        ntt_want = step == '0;
        ntt_cmd_d.op = RF_NTT_LOAD;
        ntt_cmd_d.a = ntt_h;
      end
      ST_VERIFY: begin
        ntt_want  = !stop;
        ntt_cmd_d = verify_ntt(step, logn, n);
      end
      ST_CLEAR: begin
        ntt_want = !step[1];
        ntt_cmd_d.op = RF_NTT_CLEAR;
        ntt_cmd_d.logn = LOGN_W'(CFG.max_logn);
      end
      default: ;
    endcase
  end

  assign ntt_cmd_valid = ntt_state == ISSUE_IDLE && ntt_want;
  assign ntt_cmd = ntt_cmd_d;

  // ffSampling
  assign tree_valid = state == ST_SAMPLE && step == SAMPLE_TREE && tree_state == ISSUE_IDLE && !stop;
  always_comb begin
    tree_cmd = '0;
    tree_cmd.logn = logn;
    tree_cmd.t0 = addr_tt0;
    tree_cmd.t1 = addr_tt1;
    tree_cmd.z0 = addr_z0;
    tree_cmd.z1 = addr_z1;
    tree_cmd.scratch = addr_a;
    tree_cmd.tree_row = RF_RADDR_W'(rf_key_tree_row(32'(logn)));
  end

  // TRNG words, salt first
  assign trng_ready = state == ST_SALT && !det && 32'(word_count) < TRNG_WORDS;

  // message read, absorbed into sponge 0 after the salt and into sponge 2 for SIGN_DET
  logic [1:0] salt_beat;
  logic salt_sent;
  logic msg_done;
  logic rd_sent;
  logic t_absorb_take;
  logic [2:0] seed_beat;

  assign rd_cmd_valid = state == ST_HASH && !rd_sent && step >= 5'd2;
  always_comb begin
    rd_cmd = '0;
    rd_cmd.addr = job_q.desc.msg_addr;
    rd_cmd.len = job_q.desc.msg_len;
  end

  always_comb begin
    t_absorb = '0;
    if (state == ST_TAPE) begin
      t_absorb.data  = seed[128*seed_beat[1:0]+:128];
      t_absorb.bytes = 5'd16;
      t_absorb.last  = seed_beat == 3'd3;
    end else if (!salt_sent) begin
      t_absorb.data = (salt_beat == 2'd2) ? 128'(salt[8*SALT_BYTES-1:256]) : salt[128*salt_beat+:128];
      t_absorb.bytes = (salt_beat == 2'd2) ? 5'd8 : 5'd16;
    end else begin
      t_absorb.data  = rd_beat.data;
      t_absorb.bytes = rd_beat.bytes;
      t_absorb.last  = rd_beat.last;
    end
  end

  assign t_absorb_take = state == ST_HASH && step >= 5'd2 && salt_sent && !msg_done &&
                         rd_beat_valid && t_absorb_ready && (!det || s_absorb_ready);
  assign rd_beat_ready = t_absorb_take;
  assign t_absorb_valid = (state == ST_HASH && step >= 5'd2 && !msg_done &&
                           (!salt_sent || (rd_beat_valid && (!det || s_absorb_ready)))) ||
                          (state == ST_TAPE && step == 5'd2 && seed_beat != 3'd4);

  always_comb begin
    s_absorb = '0;
    s_absorb.data = rd_beat.data;
    s_absorb.bytes = rd_beat.bytes;
    s_absorb.last = rd_beat.last;
  end
  assign s_absorb_valid = det && state == ST_HASH && step >= 5'd2 && salt_sent && !msg_done &&
                          rd_beat_valid && t_absorb_ready;

  // sponge commands
  logic t_sent;
  logic s_sent;
  logic t_wait;
  logic s_wait;

  always_comb begin
    t_cmd = '0;
    t_cmd_valid = 1'b0;
    s_cmd = '0;
    s_cmd_valid = 1'b0;
    unique case (state)
      ST_HASH: begin
        // init and absorb, with sponge 2 restoring the prefix
        t_cmd_valid = !t_sent && step < 5'd2;
        t_cmd.op = (step == '0) ? RF_SPG_INIT : RF_SPG_ABSORB;
        t_cmd.count = 32'(SALT_BYTES) + job_q.desc.msg_len;
        s_cmd_valid = det && !s_sent && step < 5'd2;
        s_cmd.op = (step == '0) ? RF_SPG_RESTORE : RF_SPG_ABSORB;
        s_cmd.count = (step == '0) ? 32'(restore_pos) : job_q.desc.msg_len;
      end
      ST_COEFS: begin
        t_cmd_valid = !t_sent && step <= 5'd1;
        t_cmd.op = (step == '0) ? RF_SPG_FINAL : RF_SPG_SQUEEZE_COEFS;
        t_cmd.count = 32'(n);
        t_cmd.q = scalars.q;
        t_cmd.kq = scalars.hash_kq;
      end
      ST_SEED: begin
        s_cmd_valid = !s_sent && step <= 5'd1;
        s_cmd.op = (step == '0) ? RF_SPG_FINAL : RF_SPG_SQUEEZE_BYTES;
        s_cmd.count = 32'(SEED_BYTES);
      end
      ST_TAPE: begin
        t_cmd_valid = !t_sent && step != 5'd2 && step <= 5'd4;
        unique case (step)
          5'd0: t_cmd.op = RF_SPG_INIT;
          5'd1: t_cmd.op = RF_SPG_ABSORB;
          5'd3: t_cmd.op = RF_SPG_FINAL;
          default: t_cmd.op = RF_SPG_SQUEEZE_TAPE;
        endcase
        t_cmd.count = 32'(SEED_BYTES);
      end
      default: ;
    endcase
  end

  assign s_out_ready = state == ST_SEED;

  // hash-to-point coefficients into the work memory and the NTT partition
  logic c_flow;
  logic [AW:0] c_count;

  assign c_flow = state == ST_COEFS && step == 5'd1 && pass_state == ISSUE_WAIT &&
                  ntt_state == ISSUE_WAIT && t_sent;

  // rounded coefficients
  logic round_s2;
  logic round_flow;
  logic round_take;
  logic norm_clear;
  logic norm_busy;
  logic [NORM_W-1:0] norm_sum;
  logic norm_over;
  logic s2_range_bad;

  assign round_s2 = step[1];
  assign round_flow = state == ST_ROUND && (step[1:0] == 2'd1 ||
                      (step[1:0] == 2'd3 && ntt_state == ISSUE_WAIT));
  assign round_take = round_flow && coef_out_valid && (!round_s2 || ntt_load_ready);
  assign norm_clear = state == ST_BACK && pass_state == ISSUE_DONE && step == BACK_LAST;

  rf_sign_norm #(
      .NORM_W(NORM_W)
  ) u_norm (
      .clk(clk),
      .rst_n(rst_n),
      .clear(norm_clear),
      .take(round_take),
      .s2(round_s2),
      .value($signed(coef_out.value)),
      .half_q(16'(scalars.q >> 1)),
      .busy(norm_busy),
      .sum(norm_sum),
      .over(norm_over),
      .s2_bad(s2_range_bad)
  );

  // signature bytes, salt then s2, zero padded to whole beats
  logic pack_clear;
  logic pack_coef_ready;
  logic wr_sent;

  assign pack_clear = state == ST_VERIFY && ntt_state == ISSUE_DONE && step == VERIFY_LAST;

  rf_sign_pack #(
      .wbeat_t(dma_wbeat_t)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .clear(pack_clear),
      .fill(state == ST_WRITE),
      .send(state == ST_WRITE && wr_sent),
      .salt(salt),
      .count(n),
      .coef_valid(coef_out_valid && pass_state == ISSUE_WAIT),
      .coef_ready(pack_coef_ready),
      .coef(coef_out.value[15:0]),
      .beat_valid(wr_beat_valid),
      .beat_ready(wr_beat_ready),
      .beat(wr_beat)
  );

  assign wr_cmd_valid = state == ST_WRITE && !wr_sent;
  always_comb begin
    wr_cmd = '0;
    wr_cmd.addr = job_q.desc.sig_addr;
    wr_cmd.len = (32'(SALT_BYTES) + (32'(n) << 1) + 32'd15) & ~32'd15;
  end

  always_comb begin
    coef_out_ready = 1'b0;
    if (state == ST_ROUND) coef_out_ready = round_take;
    if (state == ST_WRITE) coef_out_ready = pack_coef_ready;
  end

  always_comb begin
    coef_in = '0;
    coef_in.value = 32'(t_coef);
    coef_in.last = c_count == (AW + 1)'(n - 1'b1);
  end
  assign coef_in_valid = c_flow && t_coef_valid && ntt_load_ready;
  assign t_coef_ready  = c_flow && coef_in_ready && ntt_load_ready;

  // public key rows into the NTT partition
  logic [RF_ROW_W-1:0] pk_row_data;
  logic [$clog2(PK_COEFS+1)-1:0] pk_left;
  logic pk_pending;
  logic [AW-1:0] pk_read;
  logic [AW:0] pk_sent;
  logic pk_flow;

  assign pk_flow = state == ST_PK && ntt_state == ISSUE_WAIT && pk_left != '0;

  always_comb begin
    ntt_load_valid = 1'b0;
    ntt_load = '0;
    if (c_flow) begin
      ntt_load_valid = t_coef_valid && coef_in_ready;
      ntt_load = t_coef;
    end else if (state == ST_ROUND) begin
      ntt_load_valid = round_flow && round_s2 && coef_out_valid;
      ntt_load = coef_out.value[15:0];
    end else if (state == ST_PK) begin
      ntt_load_valid = pk_flow;
      ntt_load = pk_row_data[15:0];
    end
  end

  // prefix and public key rows from the region
  logic [2:0] prefix_read;
  logic [2:0] prefix_got;

  always_comb begin
    region_valid = 1'b0;
    region_req   = '0;
    if (state == ST_PREFIX && 32'(prefix_read) < PREFIX_ROWS) begin
      region_valid   = 1'b1;
      region_req.row = RF_RADDR_W'(rf_key_prefix_row(32'(logn))) + RF_RADDR_W'(prefix_read);
    end else if (state == ST_PK && step == 5'd1 && !pk_pending && pk_left == '0 &&
                 pk_sent != (AW + 1)'(n)) begin
      region_valid   = 1'b1;
      region_req.row = RF_RADDR_W'(rf_key_pk_row(32'(logn))) + RF_RADDR_W'(pk_read);
    end
  end

  // sequencer
  assign busy = state != ST_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      job_q <= '0;
      det <= 1'b0;
      status <= RF_ST_OK;
      logn <= '0;
      n <= '0;
      half_n <= '0;
      stop <= 1'b0;
      read_error <= 1'b0;
      restarts <= '0;
      step <= '0;
      pass_state <= ISSUE_IDLE;
      ntt_state <= ISSUE_IDLE;
      tree_state <= ISSUE_IDLE;
      salt <= '0;
      seed <= '0;
      restore_pos <= '0;
      word_count <= '0;
      salt_beat <= '0;
      salt_sent <= 1'b0;
      msg_done <= 1'b0;
      rd_sent <= 1'b0;
      seed_beat <= '0;
      seed_bytes <= '0;
      wr_got <= 1'b0;
      t_sent <= 1'b0;
      s_sent <= 1'b0;
      t_wait <= 1'b0;
      s_wait <= 1'b0;
      c_count <= '0;
      wr_sent <= 1'b0;
      pk_row_data <= '0;
      pk_left <= '0;
      pk_pending <= 1'b0;
      pk_read <= '0;
      pk_sent <= '0;
      prefix_read <= '0;
      prefix_got <= '0;
      s_state_q <= '0;
      t_flush <= 1'b0;
      s_flush <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      t_flush <= 1'b0;
      s_flush <= 1'b0;
      done_valid <= 1'b0;
      // once the signature is being written the job runs to its end
      if (job_abort && state != ST_IDLE && state < ST_WRITE) stop <= 1'b1;

      // one command in flight per port
      if (pass_valid && pass_ready) pass_state <= ISSUE_WAIT;
      if (pass_state == ISSUE_WAIT && pass_done) pass_state <= ISSUE_DONE;
      if (ntt_cmd_valid && ntt_cmd_ready) ntt_state <= ISSUE_WAIT;
      if (ntt_state == ISSUE_WAIT && ntt_done_valid) ntt_state <= ISSUE_DONE;
      if (tree_valid && tree_ready) tree_state <= ISSUE_WAIT;
      if (tree_state == ISSUE_WAIT && tree_done_valid) tree_state <= ISSUE_DONE;
      if (t_cmd_valid && t_cmd_ready) begin
        t_sent <= 1'b1;
        t_wait <= 1'b1;
      end
      if (t_wait && t_cmd_done) t_wait <= 1'b0;
      if (s_cmd_valid && s_cmd_ready) begin
        s_sent <= 1'b1;
        s_wait <= 1'b1;
      end
      if (s_wait && s_cmd_done) s_wait <= 1'b0;

      unique case (state)
        ST_IDLE: begin
          if (start) begin
            job_q <= job;
            det <= job.desc.opcode == RF_OP_SIGN_DET;
            logn <= job.logn;
            n <= AW'(1) << job.logn;
            half_n <= AW'(1) << (job.logn - 1'b1);
            status <= RF_ST_OK;
            stop <= 1'b0;
            read_error <= 1'b0;
            restarts <= '0;
            step <= '0;
            word_count <= '0;
            salt <= {{(8 * SALT_BYTES - 96) {1'b0}}, "TED_NOCLAF", 4'd0, job.logn, 8'd0};
            prefix_read <= '0;
            prefix_got <= '0;
            state <= ST_SALT;
          end
        end

        // salt and seed from the TRNG, or the fixed salt and the saved prefix
        ST_SALT: begin
          if (det) begin
            state <= ST_PREFIX;
          end else if (trng_valid && trng_ready) begin
            word_count <= word_count + 1'b1;
            if (32'(word_count) < SALT_WORDS) salt[64*word_count[2:0]+:64] <= trng_data;
            else seed[64*3'(word_count-4'd5)+:64] <= trng_data;
            if (32'(word_count) == TRNG_WORDS - 1) begin
              step <= '0;
              t_sent <= 1'b0;
              s_sent <= 1'b0;
              salt_beat <= '0;
              salt_sent <= 1'b0;
              msg_done <= 1'b0;
              rd_sent <= 1'b0;
              state <= ST_HASH;
            end
          end
        end

        ST_PREFIX: begin
          if (region_valid) prefix_read <= prefix_read + 1'b1;
          // the last row holds the top lane of the state and the byte position
          if (region_rsp_valid) begin
            prefix_got <= prefix_got + 1'b1;
            if (32'(prefix_got) == PREFIX_ROWS - 1) begin
              s_state_q[RF_KECCAK_W-1:(PREFIX_ROWS-1)*RF_ROW_W] <=
                region_rsp.rdata[RF_KECCAK_W-(PREFIX_ROWS-1)*RF_ROW_W-1:0];
              restore_pos <= region_rsp.rdata[RF_KECCAK_W-(PREFIX_ROWS-1)*RF_ROW_W+:8];
            end else begin
              s_state_q[RF_ROW_W*prefix_got+:RF_ROW_W] <= region_rsp.rdata;
            end
          end
          if (32'(prefix_got) == PREFIX_ROWS) begin
            step <= '0;
            t_sent <= 1'b0;
            s_sent <= 1'b0;
            salt_beat <= '0;
            salt_sent <= 1'b0;
            msg_done <= 1'b0;
            rd_sent <= 1'b0;
            state <= ST_HASH;
          end
        end

        // init and restore, absorb commands, then salt and message beats
        ST_HASH: begin
          // the absorb commands stay open while the beats flow
          if ((step == '0 && t_sent && !t_wait && (!det || (s_sent && !s_wait))) ||
              (step == 5'd1 && t_sent && (!det || s_sent))) begin
            step   <= step + 1'b1;
            t_sent <= 1'b0;
            s_sent <= 1'b0;
          end
          if (rd_cmd_valid && rd_cmd_ready) rd_sent <= 1'b1;
          if (t_absorb_valid && t_absorb_ready && !salt_sent) begin
            salt_beat <= salt_beat + 1'b1;
            if (salt_beat == 2'd2) salt_sent <= 1'b1;
          end
          if (t_absorb_take) begin
            if (rd_beat.err) read_error <= 1'b1;
            if (rd_beat.last) msg_done <= 1'b1;
          end
          if (msg_done && !t_wait && !s_wait) begin
            step <= '0;
            t_sent <= 1'b0;
            c_count <= '0;
            state <= (read_error || stop) ? ST_CLEAR : ST_COEFS;
          end
        end

        // final, then squeeze c into both memories
        ST_COEFS: begin
          if (step == '0 && t_sent && !t_wait) begin
            step   <= 5'd1;
            t_sent <= 1'b0;
          end
          if (c_flow && t_coef_valid && t_coef_ready) c_count <= c_count + 1'b1;
          if (step == 5'd1 && pass_state == ISSUE_DONE && ntt_state == ISSUE_DONE && t_sent && !t_wait) begin
            pass_state <= ISSUE_IDLE;
            ntt_state <= ISSUE_IDLE;
            step <= '0;
            t_sent <= 1'b0;
            s_sent <= 1'b0;
            seed_beat <= '0;
            seed_bytes <= '0;
            if (det) seed <= '0;
            state <= det ? ST_SEED : ST_TAPE;
          end
        end

        // seed of SIGN_DET from sponge 2
        ST_SEED: begin
          if (step == '0 && s_sent && !s_wait) begin
            step   <= 5'd1;
            s_sent <= 1'b0;
          end
          if (s_out_valid && s_out_ready) begin
            seed <= seed | ((8 * SEED_BYTES)'(s_out.data) << (8 * seed_bytes));
            seed_bytes <= seed_bytes + 7'(s_out.bytes);
          end
          if (step == 5'd1 && s_sent && !s_wait) begin
            step <= '0;
            t_sent <= 1'b0;
            seed_beat <= '0;
            state <= ST_TAPE;
          end
        end

        // sponge 0 again, on the seed, left streaming tape records
        ST_TAPE: begin
          if (t_absorb_valid && t_absorb_ready) seed_beat <= seed_beat + 1'b1;
          unique case (step)
            5'd0, 5'd3: begin
              if (t_sent && !t_wait) begin
                step   <= step + 1'b1;
                t_sent <= 1'b0;
              end
            end
            5'd1: begin
              if (t_sent) step <= 5'd2;
            end
            5'd2: begin
              if (seed_beat == 3'd4 && !t_wait) begin
                step   <= 5'd3;
                t_sent <= 1'b0;
              end
            end
            default: begin
              if (t_sent && !t_wait) begin
                step  <= '0;
                state <= ST_TARGET;
              end
            end
          endcase
        end

        // t0 = scale(C b11, 1/q), t1 = scale(C b01, -1/q)
        ST_TARGET: begin
          if (pass_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
            step <= step + 1'b1;
            if (step == TARGET_LAST) begin
              step  <= '0;
              state <= ST_SAMPLE;
            end
          end
          if (stop && pass_state == ISSUE_IDLE) begin
            step  <= '0;
            state <= ST_CLEAR;
          end
        end

        // walker copies of the target, then ffSampling
        ST_SAMPLE: begin
          if (pass_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
            step <= step + 1'b1;
          end
          if (tree_state == ISSUE_DONE) begin
            tree_state <= ISSUE_IDLE;
            step <= '0;
            if (tree_done.limit) begin
              status <= RF_ST_LIMIT;
              state  <= ST_CLEAR;
            end else begin
              state <= ST_BACK;
            end
          end
          if (stop && pass_state == ISSUE_IDLE && tree_state == ISSUE_IDLE) begin
            step  <= '0;
            state <= ST_CLEAR;
          end
        end

        // (t - z) times the basis, inverse transforms
        ST_BACK: begin
          if (pass_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
            step <= step + 1'b1;
            if (step == BACK_LAST) begin
              step  <= '0;
              state <= ST_ROUND;
            end
          end
          if (stop && pass_state == ISSUE_IDLE) begin
            step  <= '0;
            state <= ST_CLEAR;
          end
        end

        // s1 then s2 rounded, s2 also into the NTT partition
        ST_ROUND: begin
          unique case (step[1:0])
            2'd0: if (pass_valid && pass_ready) step <= 5'd1;
            2'd1: begin
              if (pass_state == ISSUE_DONE) begin
                pass_state <= ISSUE_IDLE;
                step <= 5'd2;
              end
            end
            2'd2: if (pass_state != ISSUE_IDLE && ntt_state != ISSUE_IDLE) step <= 5'd3;
            default: begin
              if (pass_state == ISSUE_DONE && ntt_state == ISSUE_DONE) begin
                pass_state <= ISSUE_IDLE;
                ntt_state <= ISSUE_IDLE;
                step <= '0;
                state <= ST_CHECK;
              end
            end
          endcase
        end

        // norm against the bound, restart with the tape running on
        ST_CHECK: begin
          if (!norm_busy) begin
            step <= '0;
            if (!norm_over && norm_sum <= NORM_W'(scalars.bound)) begin
              pk_read <= '0;
              pk_sent <= '0;
              pk_left <= '0;
              pk_pending <= 1'b0;
              state <= stop ? ST_CLEAR : ST_PK;
            end else if (restarts + 1'b1 >= ((restart_limit == '0) ? 16'd1 : restart_limit)) begin
              restarts <= restarts + 1'b1;
              status <= RF_ST_LIMIT;
              state <= ST_CLEAR;
            end else begin
              restarts <= restarts + 1'b1;
              state <= stop ? ST_CLEAR : ST_SAMPLE;
            end
          end
        end

        // NTT(h) from the public key rows
        ST_PK: begin
          if (step == '0 && ntt_state != ISSUE_IDLE) step <= 5'd1;
          if (region_valid) begin
            pk_pending <= 1'b1;
            pk_read <= pk_read + 1'b1;
          end
          if (region_rsp_valid && pk_pending) begin
            pk_pending <= 1'b0;
            pk_row_data <= region_rsp.rdata;
            pk_left <= ((pk_sent + (AW + 1)'(PK_COEFS)) > (AW + 1)'(n)) ? $bits(
                pk_left
            )'(n) : $bits(
                pk_left
            )'(PK_COEFS);
          end
          if (pk_flow && ntt_load_ready) begin
            pk_row_data <= pk_row_data >> RF_COEF_W;
            pk_left <= pk_left - 1'b1;
            pk_sent <= pk_sent + 1'b1;
          end
          if (step == 5'd1 && ntt_state == ISSUE_DONE) begin
            ntt_state <= ISSUE_IDLE;
            step <= '0;
            state <= ST_VERIFY;
          end
        end

        // s1 + s2 h = c and the bound on rf_ntt
        ST_VERIFY: begin
          if (ntt_state == ISSUE_DONE) begin
            ntt_state <= ISSUE_IDLE;
            step <= step + 1'b1;
            if (step == VERIFY_LAST) begin
              step <= '0;
              wr_sent <= 1'b0;
              wr_got <= 1'b0;
              if (ntt_done.flag || s2_range_bad) begin
                status <= RF_ST_VERIFY_FAIL;
                state  <= ST_CLEAR;
              end else begin
                state <= stop ? ST_CLEAR : ST_WRITE;
              end
            end
          end
          if (stop && ntt_state == ISSUE_IDLE) begin
            step  <= '0;
            state <= ST_CLEAR;
          end
        end

        // signature image to memory
        ST_WRITE: begin
          if (wr_cmd_valid && wr_cmd_ready) wr_sent <= 1'b1;
          if (pass_valid && pass_ready) step <= 5'd1;
          if (wr_beat_valid && wr_beat_ready && wr_beat.last) state <= ST_RESPONSE;
        end

        ST_RESPONSE: begin
          if (wr_resp_valid) begin
            wr_got <= 1'b1;
            if (wr_resp.err) read_error <= 1'b1;
          end
          if ((wr_got || wr_resp_valid) && pass_state != ISSUE_WAIT) begin
            pass_state <= ISSUE_IDLE;
            step <= '0;
            state <= ST_CLEAR;
          end
        end

        // clear the work memory and the NTT partition, drop both sponge states
        ST_CLEAR: begin
          if (pass_state == ISSUE_DONE && !step[0]) pass_state <= ISSUE_IDLE;
          if (pass_valid && pass_ready) step[0] <= 1'b1;
          if (ntt_cmd_valid && ntt_cmd_ready) step[1] <= 1'b1;
          if (step[1:0] == 2'b11 && pass_state == ISSUE_DONE && ntt_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
            ntt_state <= ISSUE_IDLE;
            t_flush <= 1'b1;
            s_flush <= 1'b1;
            state <= ST_FINISH;
          end
        end

        default: begin
          done_valid <= 1'b1;
          done.restarts <= restarts;
          if (read_error) done.status <= RF_ST_DMA_ERROR;
          else if (stop && status == RF_ST_OK) done.status <= RF_ST_ABORTED;
          else done.status <= status;
          s_state_q <= '0;
          salt <= '0;
          seed <= '0;
          state <= ST_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_valid && !pass_ready |=> pass_valid && $stable(
      pass_cmd
  ));
  a_ntt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ntt_cmd_valid && !ntt_cmd_ready |=> ntt_cmd_valid && $stable(
      ntt_cmd
  ));
  a_trng_only_sign :
  assert property (@(posedge clk) disable iff (!rst_n) trng_ready |-> !det);
`endif

endmodule
