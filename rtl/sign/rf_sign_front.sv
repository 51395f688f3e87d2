module rf_sign_front #(
    parameter type dma_rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type spg_cmd_t = rf_pkg::rf_spg_cmd_t,
    parameter type byte_beat_t = rf_pkg::rf_byte_beat_t,
    parameter type pass_cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter type coef_t = rf_pkg::rf_coef_beat_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type region_rsp_t = rf_pkg::rf_region_rsp_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic clear,
    input logic wipe,
    input logic det,
    input logic [rf_sign_pkg::LOGN_W-1:0] start_logn,
    input logic [rf_sign_pkg::LOGN_W-1:0] logn,
    input logic [rf_sign_pkg::AW-1:0] n,
    input logic [31:0] msg_len,
    // the hash-to-point uses q and its multiple only
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_pkg::rf_scalars_t scalars,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic done,
    output logic failed,
    output logic read_error,
    output logic [8*rf_sign_pkg::SALT_BYTES-1:0] salt,

    // TRNG
    input logic trng_valid,
    output logic trng_ready,
    input logic [63:0] trng_data,

    // message from the DMA read client
    output logic rd_cmd_valid,
    input logic rd_cmd_ready,
    input logic rd_beat_valid,
    output logic rd_beat_ready,
    input dma_rbeat_t rd_beat,

    // sponge 0, target and tape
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

    // c into the work memory and the NTT partition
    output logic pass_valid,
    input logic pass_ready,
    output pass_cmd_t pass_cmd,
    input logic passes_idle,
    output logic coef_in_valid,
    input logic coef_in_ready,
    output coef_t coef_in,
    output logic ntt_cmd_valid,
    input logic ntt_cmd_ready,
    output ntt_cmd_t ntt_cmd,
    input logic ntt_done_valid,
    output logic ntt_load_valid,
    input logic ntt_load_ready,
    output logic [15:0] ntt_load,

    // saved prefix of SIGN_DET
    output logic region_valid,
    output region_req_t region_req,
    input logic region_rsp_valid,
    input region_rsp_t region_rsp
);

  import rf_pkg::*;
  import rf_sign_pkg::*;

  localparam int unsigned SEED_BYTES = 64;
  localparam int unsigned TRNG_WORDS = 13;
  localparam int unsigned SALT_WORDS = 5;
  localparam int unsigned PREFIX_ROWS = 7;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SALT,
    ST_PREFIX,
    ST_HASH,
    ST_COEFS,
    ST_SEED,
    ST_TAPE
  } state_e;

  state_e state;
  logic pass_sent;
  issue_e ntt_state;
  logic [4:0] step;

  logic [8*SEED_BYTES-1:0] seed;
  logic [7:0] restore_pos;
  logic [RF_KECCAK_W-1:0] s_state_q;
  logic [6:0] seed_bytes;
  logic [3:0] word_count;
  logic [1:0] salt_beat;
  logic salt_sent;
  logic msg_done;
  logic rd_sent;
  logic t_absorb_take;
  logic [2:0] seed_beat;
  logic t_sent;
  logic s_sent;
  logic t_wait;
  logic s_wait;
  logic c_flow;
  logic [AW:0] c_count;
  logic [2:0] prefix_read;
  logic [2:0] prefix_got;

  assign s_state = s_state_q;

  // TRNG words, salt first
  assign trng_ready = state == ST_SALT && !det && 32'(word_count) < TRNG_WORDS;

  // message read, absorbed into sponge 0 after the salt and into sponge 2 for SIGN_DET
  assign rd_cmd_valid = state == ST_HASH && !rd_sent && step >= 5'd2;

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
        t_cmd.count = 32'(SALT_BYTES) + msg_len;
        s_cmd_valid = det && !s_sent && step < 5'd2;
        s_cmd.op = (step == '0) ? RF_SPG_RESTORE : RF_SPG_ABSORB;
        s_cmd.count = (step == '0) ? 32'(restore_pos) : msg_len;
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
  assign pass_valid = state == ST_COEFS && !pass_sent;
  assign pass_cmd = pass_op(RF_PASS_LOAD_INT, logn, n * AW'(3), '0, n * AW'(3));

  always_comb begin
    ntt_cmd = '0;
    ntt_cmd.op = RF_NTT_LOAD;
    ntt_cmd.logn = logn;
  end
  assign ntt_cmd_valid = state == ST_COEFS && ntt_state == ISSUE_IDLE;

  assign c_flow = state == ST_COEFS && step == 5'd1 && pass_sent && ntt_state == ISSUE_WAIT &&
                  t_sent;

  always_comb begin
    coef_in = '0;
    coef_in.value = 32'(t_coef);
    coef_in.last = c_count == (AW + 1)'(n - 1'b1);
  end
  assign coef_in_valid = c_flow && t_coef_valid && ntt_load_ready;
  assign t_coef_ready = c_flow && coef_in_ready && ntt_load_ready;
  assign ntt_load_valid = c_flow && t_coef_valid && coef_in_ready;
  assign ntt_load = t_coef;

  // prefix rows from the region
  always_comb begin
    region_valid = state == ST_PREFIX && 32'(prefix_read) < PREFIX_ROWS;
    region_req = '0;
    region_req.row = RF_RADDR_W'(rf_key_prefix_row(32'(logn))) + RF_RADDR_W'(prefix_read);
  end

  assign failed = state == ST_HASH && msg_done && !t_wait && !s_wait && read_error;
  assign done = failed ||
                (state == ST_TAPE && step > 5'd3 && t_sent && !t_wait);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      pass_sent <= 1'b0;
      ntt_state <= ISSUE_IDLE;
      step <= '0;
      read_error <= 1'b0;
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
      t_sent <= 1'b0;
      s_sent <= 1'b0;
      t_wait <= 1'b0;
      s_wait <= 1'b0;
      c_count <= '0;
      prefix_read <= '0;
      prefix_got <= '0;
      s_state_q <= '0;
    end else if (clear) begin
      state <= ST_IDLE;
      pass_sent <= 1'b0;
      ntt_state <= ISSUE_IDLE;
      step <= '0;
      read_error <= 1'b0;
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
      t_sent <= 1'b0;
      s_sent <= 1'b0;
      t_wait <= 1'b0;
      s_wait <= 1'b0;
      c_count <= '0;
      prefix_read <= '0;
      prefix_got <= '0;
      s_state_q <= '0;
    end else begin
      if (pass_valid && pass_ready) pass_sent <= 1'b1;
      if (ntt_cmd_valid && ntt_cmd_ready) ntt_state <= ISSUE_WAIT;
      if (ntt_state == ISSUE_WAIT && ntt_done_valid) ntt_state <= ISSUE_DONE;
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
            read_error <= 1'b0;
            step <= '0;
            word_count <= '0;
            salt <= {{(8 * SALT_BYTES - 96) {1'b0}}, "TED_NOCLAF", 4'd0, start_logn, 8'd0};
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
            pass_sent <= 1'b0;
            state <= read_error ? ST_IDLE : ST_COEFS;
          end
        end

        // final, then squeeze c into both memories
        ST_COEFS: begin
          if (step == '0 && t_sent && !t_wait) begin
            step   <= 5'd1;
            t_sent <= 1'b0;
          end
          if (c_flow && t_coef_valid && t_coef_ready) c_count <= c_count + 1'b1;
          if (step == 5'd1 && pass_sent && passes_idle && ntt_state == ISSUE_DONE && t_sent &&
              !t_wait) begin
            pass_sent <= 1'b0;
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
        default: begin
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
                seed  <= '0;
                state <= ST_IDLE;
              end
            end
          endcase
        end
      endcase

      if (wipe) begin
        s_state_q <= '0;
        salt <= '0;
        seed <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  a_trng_only_sign :
  assert property (@(posedge clk) disable iff (!rst_n) trng_ready |-> !det);
`endif

endmodule
