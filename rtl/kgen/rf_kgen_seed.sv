module rf_kgen_seed #(
    parameter type dma_cmd_t   = rf_pkg::rf_dma_cmd_t,
    parameter type dma_rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type spg_cmd_t   = rf_pkg::rf_spg_cmd_t,
    parameter type byte_beat_t = rf_pkg::rf_byte_beat_t
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic clear,
    input logic wipe,
    input logic from_memory,
    input logic [3:0] logn,
    input logic [rf_pkg::RF_AXI_ADDR_W-1:0] msg_addr,
    input logic [31:0] squeeze_bytes,
    output logic done,
    output logic read_error,

    // TRNG
    input logic trng_valid,
    output logic trng_ready,
    input logic [63:0] trng_data,

    // DMA read client
    output logic rd_cmd_valid,
    input logic rd_cmd_ready,
    output dma_cmd_t rd_cmd,
    input logic rd_beat_valid,
    output logic rd_beat_ready,
    input dma_rbeat_t rd_beat,

    // sponge 0
    output logic t_cmd_valid,
    input logic t_cmd_ready,
    output spg_cmd_t t_cmd,
    input logic t_cmd_done,
    output logic t_absorb_valid,
    input logic t_absorb_ready,
    output byte_beat_t t_absorb
);

  import rf_pkg::*;

  localparam int unsigned SEED_BITS = 8 * RF_KG_SEED_BYTES;
  localparam int unsigned BEAT_BITS = RF_AXI_DATA_W;
  localparam int unsigned SEED_BEATS = SEED_BITS / BEAT_BITS;
  // domain byte, logn byte and seed
  localparam int unsigned PREFIX_BYTES = RF_KG_SEED_BYTES + 2;
  localparam int unsigned PREFIX_BEATS = (PREFIX_BYTES + 15) / 16;
  localparam int unsigned PREFIX_BITS = PREFIX_BEATS * BEAT_BITS;
  localparam logic [7:0] DOMAIN = 8'h06;

  typedef enum logic [2:0] {
    SEED_IDLE,
    SEED_TRNG,
    SEED_READ,
    SEED_INIT,
    SEED_ABSORB,
    SEED_FINAL,
    SEED_SQUEEZE
  } state_e;

  state_e state;
  logic [SEED_BITS-1:0] seed;
  logic [2:0] word_count;
  logic [1:0] beat_count;
  logic rd_sent;
  logic read_last;
  logic t_sent;
  logic [2:0] absorb_count;
  logic [PREFIX_BITS-1:0] prefix;

  assign prefix = PREFIX_BITS'({seed, 4'd0, logn, DOMAIN});

  // seed words
  assign trng_ready = state == SEED_TRNG && !clear;

  always_comb begin
    rd_cmd = '0;
    rd_cmd.addr = msg_addr;
    rd_cmd.len = 32'(RF_KG_SEED_BYTES);
  end

  assign rd_cmd_valid  = state == SEED_READ && !rd_sent && !clear;
  assign rd_beat_ready = state == SEED_READ && rd_sent && !read_last;

  // sponge commands and the absorbed prefix
  always_comb begin
    t_cmd = '0;
    t_cmd_valid = 1'b0;
    unique case (state)
      SEED_INIT: begin
        t_cmd_valid = !t_sent;
        t_cmd.op = RF_SPG_INIT;
      end
      SEED_ABSORB: begin
        t_cmd_valid = !t_sent;
        t_cmd.op = RF_SPG_ABSORB;
        t_cmd.count = 32'(PREFIX_BYTES);
      end
      SEED_FINAL: begin
        t_cmd_valid = !t_sent;
        t_cmd.op = RF_SPG_FINAL;
      end
      SEED_SQUEEZE: begin
        t_cmd_valid = !read_error;
        t_cmd.op = RF_SPG_SQUEEZE_BYTES;
        t_cmd.count = squeeze_bytes;
      end
      default: ;
    endcase
    if (clear) t_cmd_valid = 1'b0;
  end

  always_comb begin
    t_absorb = '0;
    t_absorb_valid = state == SEED_ABSORB && t_sent && 32'(absorb_count) < PREFIX_BEATS && !clear;
    if (t_absorb_valid) begin
      t_absorb.data  = prefix[BEAT_BITS*absorb_count+:BEAT_BITS];
      t_absorb.last  = 32'(absorb_count) == PREFIX_BEATS - 1;
      t_absorb.bytes = t_absorb.last ? 5'(PREFIX_BYTES - 16 * (PREFIX_BEATS - 1)) : 5'd16;
    end
  end

  assign done = state == SEED_SQUEEZE && !clear && ((t_cmd_valid && t_cmd_ready) || read_error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SEED_IDLE;
      seed <= '0;
      word_count <= '0;
      beat_count <= '0;
      rd_sent <= 1'b0;
      read_last <= 1'b0;
      read_error <= 1'b0;
      t_sent <= 1'b0;
      absorb_count <= '0;
    end else if (clear || wipe) begin
      state <= SEED_IDLE;
      seed <= '0;
      word_count <= '0;
      beat_count <= '0;
      rd_sent <= 1'b0;
      read_last <= 1'b0;
      read_error <= 1'b0;
      t_sent <= 1'b0;
      absorb_count <= '0;
    end else begin
      if (t_cmd_valid && t_cmd_ready) t_sent <= 1'b1;

      unique case (state)
        SEED_IDLE: begin
          if (start) begin
            word_count <= '0;
            beat_count <= '0;
            rd_sent <= 1'b0;
            read_last <= 1'b0;
            read_error <= 1'b0;
            t_sent <= 1'b0;
            absorb_count <= '0;
            state <= from_memory ? SEED_READ : SEED_TRNG;
          end
        end

        SEED_TRNG: begin
          if (trng_valid && trng_ready) begin
            seed[64*word_count+:64] <= trng_data;
            word_count <= word_count + 1'b1;
            if (32'(word_count) == RF_KG_TRNG_WORDS - 1) state <= SEED_INIT;
          end
        end

        // the read buffer hands whole beats of 16 bytes whatever the alignment
        SEED_READ: begin
          if (rd_cmd_valid && rd_cmd_ready) rd_sent <= 1'b1;
          if (rd_beat_valid && rd_beat_ready) begin
            if (32'(beat_count) < SEED_BEATS) seed[BEAT_BITS*beat_count+:BEAT_BITS] <= rd_beat.data;
            beat_count <= beat_count + 1'b1;
            if (rd_beat.err) read_error <= 1'b1;
            if (rd_beat.last) read_last <= 1'b1;
          end
          if (read_last) begin
            // nothing of a failed read reaches the sponge
            if (read_error) begin
              seed  <= '0;
              state <= SEED_SQUEEZE;
            end else begin
              state <= SEED_INIT;
            end
          end
        end

        SEED_INIT: begin
          if (t_sent && t_cmd_done) begin
            t_sent <= 1'b0;
            state  <= SEED_ABSORB;
          end
        end

        SEED_ABSORB: begin
          if (t_absorb_valid && t_absorb_ready) begin
            absorb_count <= absorb_count + 1'b1;
            if (t_absorb.last) seed <= '0;
          end
          if (t_sent && t_cmd_done) begin
            t_sent <= 1'b0;
            state  <= SEED_FINAL;
          end
        end

        SEED_FINAL: begin
          if (t_sent && t_cmd_done) begin
            t_sent <= 1'b0;
            state  <= SEED_SQUEEZE;
          end
        end

        default: begin
          if (done) begin
            t_sent <= 1'b0;
            state  <= SEED_IDLE;
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == SEED_IDLE);
  a_words_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    trng_valid && trng_ready |-> 32'(word_count) < RF_KG_TRNG_WORDS);
  a_read_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_beat_valid && rd_beat_ready && rd_beat.last && !rd_beat.err |->
    32'(beat_count) == SEED_BEATS - 1 && rd_beat.bytes == 5'd16);
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    t_cmd_valid && !t_cmd_ready |=> t_cmd_valid && $stable(
      t_cmd
  ));
  a_rd_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid);
  a_seed_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {SEED_FINAL, SEED_SQUEEZE, SEED_IDLE} |-> seed == '0);
`endif

endmodule
