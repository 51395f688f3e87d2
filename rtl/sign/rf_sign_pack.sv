module rf_sign_pack #(
    parameter type wbeat_t = rf_pkg::rf_dma_wbeat_t,
    localparam int unsigned SALT_BYTES = 40,
    localparam int unsigned AW = rf_pkg::RF_WADDR_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic fill,
    input logic send,
    input logic [8*SALT_BYTES-1:0] salt,
    input logic [AW-1:0] count,
    input logic coef_valid,
    output logic coef_ready,
    input logic [15:0] coef,
    output logic beat_valid,
    input logic beat_ready,
    output wbeat_t beat
);

  localparam int unsigned SALT_WORDS = SALT_BYTES / 8;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned HOLD_BYTES = 32;
  localparam int unsigned HOLD_W = $clog2(HOLD_BYTES + 1);

  logic [8*HOLD_BYTES-1:0] held;
  logic [HOLD_W-1:0] held_bytes;
  logic [2:0] salt_words;
  logic [AW:0] coefs;
  logic push_salt;
  logic inputs_done;

  // bytes are taken while fewer than one beat is held, so the holder never overflows
  assign push_salt = fill && 32'(salt_words) < SALT_WORDS && held_bytes < HOLD_W'(BEAT_BYTES);
  assign coef_ready = fill && 32'(salt_words) == SALT_WORDS && held_bytes < HOLD_W'(BEAT_BYTES) &&
                      coefs != (AW + 1)'(count);
  assign inputs_done = 32'(salt_words) == SALT_WORDS && coefs == (AW + 1)'(count);
  assign beat_valid = send && (held_bytes >= HOLD_W'(BEAT_BYTES) ||
                               (inputs_done && held_bytes != '0));

  always_comb begin
    beat = '0;
    beat.data = held[8*BEAT_BYTES-1:0];
    beat.last = inputs_done && held_bytes <= HOLD_W'(BEAT_BYTES);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      held_bytes <= '0;
      salt_words <= '0;
      coefs <= '0;
    end else if (clear) begin
      held <= '0;
      held_bytes <= '0;
      salt_words <= '0;
      coefs <= '0;
    end else begin
      logic [8*HOLD_BYTES-1:0] data_next;
      logic [HOLD_W-1:0] bytes_next;
      data_next  = held;
      bytes_next = held_bytes;
      if (beat_valid && beat_ready) begin
        data_next  = data_next >> (8 * BEAT_BYTES);
        bytes_next = (bytes_next > HOLD_W'(BEAT_BYTES)) ? bytes_next - HOLD_W'(BEAT_BYTES) : '0;
      end
      if (push_salt) begin
        data_next  = data_next | ((8 * HOLD_BYTES)'(salt[64*salt_words+:64]) << (8 * bytes_next));
        bytes_next = bytes_next + HOLD_W'(8);
        salt_words <= salt_words + 1'b1;
      end else if (coef_valid && coef_ready) begin
        data_next  = data_next | ((8 * HOLD_BYTES)'(coef) << (8 * bytes_next));
        bytes_next = bytes_next + HOLD_W'(2);
        coefs <= coefs + 1'b1;
      end
      held <= data_next;
      held_bytes <= bytes_next;
    end
  end

`ifndef SYNTHESIS
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_bytes) <= HOLD_BYTES);
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));
`endif

endmodule
