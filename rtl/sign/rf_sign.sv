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
    input logic kill,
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
    input logic rd_idle,
    input logic wr_idle,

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
    input logic [7:0] pass_done_tag,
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

  localparam int unsigned NORM_W = 48;
  // cycles from an abort seen with both DMA clients idle to the completion
  localparam int unsigned ABORT_CYCLES = 3;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_FRONT,
    ST_TARGET,
    ST_SAMPLE,
    ST_BACK,
    ST_ROUND,
    ST_CHECK,
    ST_VERIFY,
    ST_WRITE,
    ST_CLEAR,
    ST_ABORT,
    ST_FINISH
  } state_e;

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
  logic aborted;
  logic abort_start;
  logic side_clear;
  logic [15:0] restarts;
  logic [4:0] step;
  logic pass_sent;
  logic [7:0] pass_tag;
  logic passes_idle;
  issue_e ntt_state;
  issue_e tree_state;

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

  // salt, message, c, seed and tape
  logic front_start;
  logic front_done;
  logic front_failed;
  logic front_error;
  logic wipe;
  logic [8*SALT_BYTES-1:0] salt;
  logic front_pass_valid;
  pass_cmd_t front_pass_cmd;
  logic front_ntt_valid;
  ntt_cmd_t front_ntt_cmd;
  logic front_load_valid;
  logic [15:0] front_load;
  logic front_region_valid;
  region_req_t front_region_req;
  logic front_beat_ready;

  assign front_start = state == ST_IDLE && start;
  assign wipe = state == ST_FINISH;

  // an abort drops every command at once, the flush of the receivers closes the handshakes
  assign abort_start = job_abort && !(state inside {ST_IDLE, ST_ABORT, ST_FINISH});
  assign side_clear = kill || abort_start;

  always_comb begin
    rd_cmd = '0;
    rd_cmd.addr = job_q.desc.msg_addr;
    rd_cmd.len = job_q.desc.msg_len;
  end

  rf_sign_front #(
      .dma_rbeat_t(dma_rbeat_t),
      .spg_cmd_t(spg_cmd_t),
      .byte_beat_t(byte_beat_t),
      .pass_cmd_t(pass_cmd_t),
      .coef_t(coef_t),
      .region_req_t(region_req_t),
      .region_rsp_t(region_rsp_t),
      .ntt_cmd_t(ntt_cmd_t)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .start(front_start),
      .clear(side_clear),
      .wipe(wipe),
      .det(det),
      .start_logn(job.logn),
      .logn(logn),
      .n(n),
      .msg_len(job_q.desc.msg_len),
      .scalars(scalars),
      .done(front_done),
      .failed(front_failed),
      .read_error(front_error),
      .salt(salt),
      .trng_valid(trng_valid),
      .trng_ready(trng_ready),
      .trng_data(trng_data),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat_ready(front_beat_ready),
      .rd_beat(rd_beat),
      .t_cmd_valid(t_cmd_valid),
      .t_cmd_ready(t_cmd_ready),
      .t_cmd(t_cmd),
      .t_cmd_done(t_cmd_done),
      .t_absorb_valid(t_absorb_valid),
      .t_absorb_ready(t_absorb_ready),
      .t_absorb(t_absorb),
      .t_coef_valid(t_coef_valid),
      .t_coef_ready(t_coef_ready),
      .t_coef(t_coef),
      .s_cmd_valid(s_cmd_valid),
      .s_cmd_ready(s_cmd_ready),
      .s_cmd(s_cmd),
      .s_cmd_done(s_cmd_done),
      .s_absorb_valid(s_absorb_valid),
      .s_absorb_ready(s_absorb_ready),
      .s_absorb(s_absorb),
      .s_out_valid(s_out_valid),
      .s_out_ready(s_out_ready),
      .s_out(s_out),
      .s_state(s_state),
      .pass_valid(front_pass_valid),
      .pass_ready(pass_ready),
      .pass_cmd(front_pass_cmd),
      .passes_idle(passes_idle),
      .coef_in_valid(coef_in_valid),
      .coef_in_ready(coef_in_ready),
      .coef_in(coef_in),
      .ntt_cmd_valid(front_ntt_valid),
      .ntt_cmd_ready(ntt_cmd_ready),
      .ntt_cmd(front_ntt_cmd),
      .ntt_done_valid(ntt_done_valid),
      .ntt_load_valid(front_load_valid),
      .ntt_load_ready(ntt_load_ready),
      .ntt_load(front_load),
      .region_valid(front_region_valid),
      .region_req(front_region_req),
      .region_rsp_valid(region_rsp_valid),
      .region_rsp(region_rsp)
  );

  // pass programs of the sampling loop and the clear, chained without waiting where the
  // results stay in the work memory
  pass_cmd_t pass_cmd_d;
  logic pass_want;
  logic core_pass_valid;
  logic core_ntt_valid;

  always_comb begin
    pass_want  = 1'b0;
    pass_cmd_d = '0;
    unique case (state)
      ST_TARGET: begin
        pass_want  = 1'b1;
        pass_cmd_d = target_pass(step, logn, half_n, scalars.inv_q);
      end
      ST_SAMPLE: begin
        pass_want = step < SAMPLE_TREE;
        pass_cmd_d = step[0] ? pass_op(RF_PASS_COPY, logn, addr_t1, '0, addr_tt1) :
            pass_op(RF_PASS_COPY, logn, addr_t0, '0, addr_tt0);
      end
      ST_BACK: begin
        pass_want  = 1'b1;
        pass_cmd_d = back_pass(step, logn, half_n);
      end
      ST_ROUND: begin
        pass_want  = step[1:0] == 2'd0 || (step[1:0] == 2'd2 && !pass_sent);
        pass_cmd_d = pass_op(RF_PASS_STORE_RND, logn, step[1] ? addr_z1 : addr_z0, '0, '0);
      end
      ST_CLEAR: begin
        pass_want  = !step[0];
        pass_cmd_d = pass_op(RF_PASS_CLEAR, LOGN_W'(CFG.max_logn + 2), '0, '0, '0);
      end
      default: ;
    endcase
  end

  // NTT commands of the rounding and the clear
  ntt_cmd_t ntt_cmd_d;
  logic ntt_want;

  always_comb begin
    ntt_want = 1'b0;
    ntt_cmd_d = '0;
    ntt_cmd_d.logn = logn;
    unique case (state)
      ST_ROUND: begin
        ntt_want = step[1:0] == 2'd2;
        ntt_cmd_d.op = RF_NTT_LOAD;
        ntt_cmd_d.a = NW'(n);
        ntt_cmd_d.signed_load = 1'b1;
      end
      ST_CLEAR: begin
        ntt_want = !step[1];
        ntt_cmd_d.op = RF_NTT_CLEAR;
        ntt_cmd_d.logn = LOGN_W'(CFG.max_logn);
      end
      default: ;
    endcase
  end

  // ffSampling once the copies are written, the walker then owns the pass port
  assign tree_valid = state == ST_SAMPLE && step == SAMPLE_TREE && tree_state == ISSUE_IDLE &&
                      passes_idle;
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

  // rounded coefficients, s2 also into the NTT partition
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
  assign norm_clear = state == ST_BACK && core_pass_valid && pass_ready && step == BACK_LAST;

  rf_sign_norm #(
      .NORM_W(NORM_W)
  ) u_norm (
      .clk(clk),
      .rst_n(rst_n),
      .clear(norm_clear),
      .flush(kill || done_valid),
      .take(round_take),
      .s2(round_s2),
      .value($signed(coef_out.value)),
      .half_q(16'(scalars.q >> 1)),
      .busy(norm_busy),
      .sum(norm_sum),
      .over(norm_over),
      .s2_bad(s2_range_bad)
  );

  // public key and verify-after-sign
  logic verify_start;
  logic verify_done;
  logic verify_failed;
  logic verify_ntt_valid;
  ntt_cmd_t verify_ntt_cmd;
  logic verify_load_valid;
  logic [15:0] verify_load;
  logic verify_region_valid;
  region_req_t verify_region_req;

  rf_sign_verify #(
      .region_req_t(region_req_t),
      .region_rsp_t(region_rsp_t),
      .ntt_cmd_t(ntt_cmd_t),
      .ntt_done_t(ntt_done_t)
  ) u_verify (
      .clk(clk),
      .rst_n(rst_n),
      .start(verify_start),
      .clear(side_clear),
      .logn(logn),
      .n(n),
      .s2_range_bad(s2_range_bad),
      .done(verify_done),
      .failed(verify_failed),
      .region_valid(verify_region_valid),
      .region_req(verify_region_req),
      .region_rsp_valid(region_rsp_valid),
      .region_rsp(region_rsp),
      .ntt_cmd_valid(verify_ntt_valid),
      .ntt_cmd_ready(ntt_cmd_ready),
      .ntt_cmd(verify_ntt_cmd),
      .ntt_done_valid(ntt_done_valid),
      .ntt_done(ntt_done),
      .ntt_load_valid(verify_load_valid),
      .ntt_load_ready(ntt_load_ready),
      .ntt_load(verify_load)
  );

  // signature write
  logic write_start;
  logic write_done;
  logic write_error;
  logic write_pass_valid;
  pass_cmd_t write_pass_cmd;
  logic write_coef_ready;
  logic write_beat_valid;
  dma_wbeat_t write_beat;
  logic [AW-1:0] wr_beats_left;

  assign write_start = state == ST_VERIFY && verify_done && !verify_failed && !abort_start;

  always_comb begin
    wr_cmd = '0;
    wr_cmd.addr = job_q.desc.sig_addr;
    wr_cmd.len = (32'(SALT_BYTES) + (32'(n) << 1) + 32'd15) & ~32'd15;
  end

  rf_sign_write #(
      .dma_wbeat_t(dma_wbeat_t),
      .dma_wresp_t(dma_wresp_t),
      .pass_cmd_t(pass_cmd_t)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .start(write_start),
      .clear(side_clear),
      .pack_clear(state == ST_VERIFY && verify_done && !verify_failed),
      .logn(logn),
      .n(n),
      .half_n(half_n),
      .salt(salt),
      .done(write_done),
      .write_error(write_error),
      .wr_cmd_valid(wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_beat_valid(write_beat_valid),
      .wr_beat_ready(wr_beat_ready),
      .wr_beat(write_beat),
      .wr_resp_valid(wr_resp_valid),
      .wr_resp(wr_resp),
      .pass_valid(write_pass_valid),
      .pass_ready(pass_ready),
      .pass_cmd(write_pass_cmd),
      .passes_idle(passes_idle),
      .coef_out_valid(coef_out_valid),
      .coef_out_ready(write_coef_ready),
      .coef_out(coef_out.value[15:0])
  );

  // after an abort, read beats are dropped and a write already accepted is padded with zero
  // beats, so the DMA clients drain even where the context cancels them late
  assign rd_beat_ready = front_beat_ready || state == ST_ABORT;
  always_comb begin
    wr_beat_valid = write_beat_valid;
    wr_beat = write_beat;
    if (state == ST_ABORT) begin
      wr_beat_valid = wr_beats_left != '0;
      wr_beat = '0;
      wr_beat.last = wr_beats_left == AW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_beats_left <= '0;
    end else if (kill) begin
      wr_beats_left <= '0;
    end else if (wr_cmd_valid && wr_cmd_ready) begin
      wr_beats_left <= AW'(wr_cmd.len >> 4);
    end else if (wr_beat_valid && wr_beat_ready) begin
      wr_beats_left <= wr_beats_left - 1'b1;
    end
  end

  // command ports shared by the sides
  assign core_pass_valid = pass_want;
  assign core_ntt_valid = ntt_state == ISSUE_IDLE && ntt_want;
  assign pass_valid = front_pass_valid || write_pass_valid || core_pass_valid;
  always_comb begin
    pass_cmd = front_pass_valid ? front_pass_cmd : write_pass_valid ? write_pass_cmd : pass_cmd_d;
    pass_cmd.tag = pass_tag;
  end

  // outstanding passes by tag, where passes left behind by an abort may still report until the
  // context flushes rf_fft
  rf_pass_track u_passes (
      .clk(clk),
      .rst_n(rst_n),
      .clear(side_clear || front_start),
      .issue(pass_valid && pass_ready),
      .done_valid(pass_done && !(state inside {ST_IDLE, ST_ABORT, ST_FINISH})),
      .done_tag(pass_done_tag),
      .issue_tag(pass_tag),
      .idle(passes_idle)
  );
  assign ntt_cmd_valid = front_ntt_valid || verify_ntt_valid || core_ntt_valid;
  assign ntt_cmd = front_ntt_valid ? front_ntt_cmd : verify_ntt_valid ? verify_ntt_cmd : ntt_cmd_d;
  assign coef_out_ready = (state == ST_ROUND) ? round_take : write_coef_ready;

  always_comb begin
    ntt_load_valid = front_load_valid || verify_load_valid;
    ntt_load = front_load_valid ? front_load : verify_load;
    if (state == ST_ROUND) begin
      ntt_load_valid = round_flow && round_s2 && coef_out_valid;
      ntt_load = coef_out.value[15:0];
    end
  end

  assign region_valid = front_region_valid || verify_region_valid;
  assign region_req = front_region_valid ? front_region_req : verify_region_req;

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
      aborted <= 1'b0;
      restarts <= '0;
      step <= '0;
      pass_sent <= 1'b0;
      ntt_state <= ISSUE_IDLE;
      tree_state <= ISSUE_IDLE;
      t_flush <= 1'b0;
      s_flush <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
    end else if (kill) begin
      state <= ST_IDLE;
      job_q <= '0;
      det <= 1'b0;
      status <= RF_ST_OK;
      logn <= '0;
      n <= '0;
      half_n <= '0;
      aborted <= 1'b0;
      restarts <= '0;
      step <= '0;
      pass_sent <= 1'b0;
      ntt_state <= ISSUE_IDLE;
      tree_state <= ISSUE_IDLE;
      t_flush <= 1'b0;
      s_flush <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      t_flush <= 1'b0;
      s_flush <= 1'b0;
      done_valid <= 1'b0;

      if (core_ntt_valid && ntt_cmd_ready) ntt_state <= ISSUE_WAIT;
      if (ntt_state == ISSUE_WAIT && ntt_done_valid) ntt_state <= ISSUE_DONE;
      if (tree_valid && tree_ready) tree_state <= ISSUE_WAIT;
      if (tree_state == ISSUE_WAIT && tree_done_valid) tree_state <= ISSUE_DONE;

      unique case (state)
        ST_IDLE: begin
          if (start) begin
            job_q <= job;
            det <= job.desc.opcode == RF_OP_SIGN_DET;
            logn <= job.logn;
            n <= AW'(1) << job.logn;
            half_n <= AW'(1) << (job.logn - 1'b1);
            status <= RF_ST_OK;
            aborted <= 1'b0;
            restarts <= '0;
            step <= '0;
            state <= ST_FRONT;
          end
        end

        // salt, message hash, c into both memories, seed and tape
        ST_FRONT: begin
          if (front_done) begin
            step  <= '0;
            state <= front_failed ? ST_CLEAR : ST_TARGET;
          end
        end

        // t0 = scale(C b11, 1/q), t1 = scale(C b01, -1/q)
        ST_TARGET: begin
          if (core_pass_valid && pass_ready) begin
            step <= step + 1'b1;
            if (step == TARGET_LAST) begin
              step  <= '0;
              state <= ST_SAMPLE;
            end
          end
        end

        // walker copies of the target, then ffSampling
        ST_SAMPLE: begin
          if (core_pass_valid && pass_ready) step <= step + 1'b1;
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
        end

        // (t - z) times the basis, inverse transforms
        ST_BACK: begin
          if (core_pass_valid && pass_ready) begin
            step <= step + 1'b1;
            if (step == BACK_LAST) begin
              step  <= '0;
              state <= ST_ROUND;
            end
          end
        end

        // s1 then s2 rounded, s2 also into the NTT partition
        ST_ROUND: begin
          unique case (step[1:0])
            2'd0: if (core_pass_valid && pass_ready) step <= 5'd1;
            2'd1: if (passes_idle) step <= 5'd2;
            2'd2: begin
              if (core_pass_valid && pass_ready) pass_sent <= 1'b1;
              if (pass_sent && ntt_state != ISSUE_IDLE) step <= 5'd3;
            end
            default: begin
              if (passes_idle && ntt_state == ISSUE_DONE) begin
                pass_sent <= 1'b0;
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
              state <= ST_VERIFY;
            end else if (restarts + 1'b1 >= ((restart_limit == '0) ? 16'd1 : restart_limit)) begin
              restarts <= restarts + 1'b1;
              status <= RF_ST_LIMIT;
              state <= ST_CLEAR;
            end else begin
              restarts <= restarts + 1'b1;
              state <= ST_SAMPLE;
            end
          end
        end

        // NTT(h) from the public key rows, then s1 + s2 h = c and the bound on rf_ntt
        ST_VERIFY: begin
          if (verify_done) begin
            step <= '0;
            if (verify_failed) begin
              status <= RF_ST_VERIFY_FAIL;
              state  <= ST_CLEAR;
            end else begin
              state <= ST_WRITE;
            end
          end
        end

        // signature image to memory and its write response
        ST_WRITE: begin
          if (write_done) begin
            step  <= '0;
            state <= ST_CLEAR;
          end
        end

        // clear the work memory and the NTT partition, drop both sponge states
        ST_CLEAR: begin
          if (core_pass_valid && pass_ready) step[0] <= 1'b1;
          if (core_ntt_valid && ntt_cmd_ready) step[1] <= 1'b1;
          if (step[1:0] == 2'b11 && passes_idle && ntt_state == ISSUE_DONE) begin
            ntt_state <= ISSUE_IDLE;
            t_flush <= 1'b1;
            s_flush <= 1'b1;
            state <= ST_FINISH;
          end
        end

        // only the DMA is waited for, the rest is flushed and wiped by the context
        ST_ABORT: begin
          if (rd_idle && wr_idle) begin
            t_flush <= 1'b1;
            s_flush <= 1'b1;
            state <= ST_FINISH;
          end
        end

        default: begin
          done_valid <= 1'b1;
          done.restarts <= restarts;
          if (aborted) done.status <= RF_ST_ABORTED;
          else if (front_error || write_error) done.status <= RF_ST_DMA_ERROR;
          else done.status <= status;
          state <= ST_IDLE;
        end
      endcase

      if (abort_start) begin
        aborted <= 1'b1;
        step <= '0;
        pass_sent <= 1'b0;
        ntt_state <= ISSUE_IDLE;
        tree_state <= ISSUE_IDLE;
        state <= ST_ABORT;
      end
    end
  end

  assign verify_start = state == ST_CHECK && !norm_busy && !norm_over &&
                        norm_sum <= NORM_W'(scalars.bound) && !abort_start;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  // an abort or a kill withdraws commands on purpose, as their receivers are flushed
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n || side_clear)
    pass_valid && !pass_ready |=> pass_valid && $stable(pass_cmd));
  a_ntt_hold :
  assert property (@(posedge clk) disable iff (!rst_n || side_clear)
    ntt_cmd_valid && !ntt_cmd_ready |=> ntt_cmd_valid && $stable(ntt_cmd));
  // an abort completes within ABORT_CYCLES cycles of DMA idle, counted from the abort or from
  // the cycle the DMA drains, whichever is later
  logic [2:0] abort_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_cycles <= '0;
    else if (!(busy && job_abort && rd_idle && wr_idle) || kill) abort_cycles <= '0;
    else if (abort_cycles != '1) abort_cycles <= abort_cycles + 1'b1;
  end

  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(abort_cycles) <= ABORT_CYCLES);
  a_abort_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && aborted |-> done.status == RF_ST_ABORTED);
  a_kill_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) kill |=> !busy && !done_valid);
  a_tree_after_passes :
  assert property (@(posedge clk) disable iff (!rst_n) tree_valid |-> passes_idle);
  a_one_pass_issuer :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({front_pass_valid, write_pass_valid, core_pass_valid}));
`endif

endmodule
