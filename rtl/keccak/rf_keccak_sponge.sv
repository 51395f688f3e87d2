module rf_keccak_sponge #(
    parameter type cmd_t = rf_pkg::rf_spg_cmd_t,
    parameter type beat_t = rf_pkg::rf_byte_beat_t,
    parameter type rec_t = rf_pkg::rf_tape_rec_t,
    parameter bit HAS_TAPE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic cmd_valid,
    output logic cmd_ready,
    input  cmd_t cmd,
    output logic cmd_done,

    input  logic  absorb_valid,
    output logic  absorb_ready,
    input  beat_t absorb,

    output logic  out_valid,
    input  logic  out_ready,
    output beat_t out,

    output logic coef_valid,
    input logic coef_ready,
    output logic [15:0] coef,

    output logic tape_valid,
    input  logic tape_ready,
    output rec_t tape,

    output logic state_out_valid,
    output logic [rf_pkg::RF_KECCAK_W-1:0] state_out,
    output logic [7:0] state_pos,
    input logic [rf_pkg::RF_KECCAK_W-1:0] state_in,

    output logic round_request,
    output logic [4:0] round_index,
    input logic round_grant,
    input logic [rf_pkg::RF_KECCAK_W-1:0] round_result
);

  import rf_pkg::*;

  localparam int unsigned RATE_BYTES = 136;
  localparam int unsigned RATE_LANES = 17;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned LAST_ROUND = 23;
  localparam int unsigned QUEUE_BYTES = 32;
  localparam int unsigned QUEUE_W = 8 * QUEUE_BYTES;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned REC_BYTES = 18;
  localparam int unsigned COEF_DEPTH = 12;
  localparam int unsigned COUNT_W = $clog2(QUEUE_BYTES + 1);
  localparam int unsigned PENDING_W = $clog2(COEF_DEPTH + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LANE_W-1:0] lane_t;

  typedef enum logic [3:0] {
    MODE_IDLE,
    MODE_ABSORB,
    MODE_FINAL,
    MODE_WAIT,
    MODE_BYTES,
    MODE_COEFS,
    MODE_TAPE,
    MODE_SAVE,
    MODE_SAVE_OUT
  } mode_e;

  mode_e mode;
  logic squeezing;
  logic permuting;
  logic [4:0] round;
  logic [7:0] pos;
  logic [QUEUE_W-1:0] queue;
  count_t queue_count;
  logic [31:0] remaining;
  logic [RF_Q_W-1:0] modulus;
  logic [15:0] limit;
  logic [PENDING_W-1:0] pending;
  logic [RF_KECCAK_W-1:0] state;

  logic cmd_fire;
  logic absorb_fire;
  logic done_now;

  function automatic logic [127:0] byte_mask(logic [4:0] bytes);
    logic [127:0] mask;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) mask[8*i+:8] = (5'(i) < bytes) ? 8'hFF : 8'h00;
    return mask;
  endfunction

  // command accept

  assign cmd_ready = (mode == MODE_IDLE) || (mode == MODE_TAPE);
  assign cmd_fire  = cmd_valid && cmd_ready;

  // rate window at the current position

  logic [4:0] lane_index;
  logic [2:0] lane_offset;
  logic [2*LANE_W-1:0] lane_pair;
  logic [127:0] window;
  logic [4:0] window_bytes;

  assign lane_index  = pos[7:3];
  assign lane_offset = pos[2:0];

  always_comb begin
    lane_pair = state[LANE_W*lane_index+:2*LANE_W];
    if (lane_index == 5'(RATE_LANES - 1)) lane_pair[2*LANE_W-1:LANE_W] = '0;
    window = lane_pair >> (8 * lane_offset);
    window_bytes = ((lane_index == 5'(RATE_LANES - 1)) ? 5'd8 : 5'd16) - 5'(lane_offset);
  end

  // absorb side

  logic [1:0] drain_lanes;
  logic pad_now;
  logic fold_now;

  assign absorb_ready = (mode == MODE_ABSORB) && (queue_count <= count_t'(BEAT_BYTES));
  assign absorb_fire  = absorb_valid && absorb_ready;

  always_comb begin
    drain_lanes = 2'd0;
    if (!squeezing && !permuting) begin
      if (queue_count >= count_t'(16) && lane_index < 5'(RATE_LANES - 1)) drain_lanes = 2'd2;
      else if (queue_count >= count_t'(8)) drain_lanes = 2'd1;
    end
  end

  assign pad_now  = (mode == MODE_FINAL) && !squeezing && !permuting && (queue_count < count_t'(8));
  assign fold_now = (mode == MODE_SAVE) && !squeezing && !permuting && (queue_count < count_t'(8));

  // squeeze side

  logic extract;
  logic beat_push;
  logic beat_ready;
  logic [4:0] beat_bytes;
  logic coef_issue;
  logic [15:0] coef_value;
  logic coef_accept;
  logic rec_push;
  logic rec_ready;

  always_comb begin
    extract = 1'b0;
    if (squeezing && !permuting && (32'(queue_count) + 32'(window_bytes) <= QUEUE_BYTES)) begin
      unique case (mode)
        MODE_BYTES: extract = 32'(queue_count) < remaining;
        MODE_COEFS: extract = remaining != '0;
        MODE_TAPE: extract = HAS_TAPE;
        default: extract = 1'b0;
      endcase
    end
  end

  always_comb begin
    beat_bytes = 5'(BEAT_BYTES);
    if (32'(queue_count) < 32'(beat_bytes)) beat_bytes = 5'(queue_count);
    if (remaining < 32'(beat_bytes)) beat_bytes = 5'(remaining);
  end

  assign beat_push = (mode == MODE_BYTES) && (remaining != '0) && (queue_count != '0) && beat_ready;

  assign coef_value = {queue[7:0], queue[15:8]};
  assign coef_accept = coef_value < limit;
  assign coef_issue = (mode == MODE_COEFS) && (remaining != '0) && (queue_count >= count_t'(2)) &&
    (32'(pending) < COEF_DEPTH);

  assign rec_push = HAS_TAPE && (mode == MODE_TAPE) && (queue_count >= count_t'(REC_BYTES)) &&
    rec_ready;

  // byte queue

  count_t pop_bytes;
  count_t push_bytes;
  logic [127:0] push_data;
  logic [QUEUE_W-1:0] queue_next;

  always_comb begin
    pop_bytes  = '0;
    push_bytes = '0;
    push_data  = '0;
    if (absorb_fire) begin
      push_bytes = (absorb.bytes > 5'(BEAT_BYTES)) ? count_t'(BEAT_BYTES) : count_t'(absorb.bytes);
      push_data  = absorb.data & byte_mask(5'(push_bytes));
    end else if (extract) begin
      push_bytes = count_t'(window_bytes);
      push_data  = window;
    end
    if (drain_lanes != 2'd0) pop_bytes = count_t'(8 * drain_lanes);
    else if (beat_push) pop_bytes = count_t'(beat_bytes);
    else if (coef_issue) pop_bytes = count_t'(2);
    else if (rec_push) pop_bytes = count_t'(REC_BYTES);
    queue_next = (queue >> (8 * pop_bytes)) |
      (QUEUE_W'(push_data) << (8 * (queue_count - pop_bytes)));
  end

  // rate lane updates

  lane_t low_lane;
  lane_t high_lane;
  logic xor_enable;
  logic [RF_KECCAK_W-1:0] xor_pattern;

  always_comb begin
    low_lane  = queue[LANE_W-1:0];
    high_lane = (drain_lanes == 2'd2) ? queue[2*LANE_W-1:LANE_W] : '0;
    if (pad_now) low_lane = low_lane | (lane_t'(8'h1F) << (8 * queue_count[2:0]));
    xor_enable  = (drain_lanes != 2'd0) || pad_now || fold_now;
    xor_pattern = '0;
    for (int unsigned l = 0; l < RATE_LANES; l++) begin
      if (5'(l) == lane_index) xor_pattern[LANE_W*l+:LANE_W] = low_lane;
      if (5'(l) == lane_index + 5'd1) begin
        xor_pattern[LANE_W*l+:LANE_W] = xor_pattern[LANE_W*l+:LANE_W] ^ high_lane;
      end
    end
    if (pad_now) xor_pattern[8*RATE_BYTES-1] = ~xor_pattern[8*RATE_BYTES-1];
  end

  // position after this cycle's transfer

  logic [7:0] pos_step;
  logic [7:0] pos_moved;
  logic block_end;

  assign pos_step = (drain_lanes != 2'd0) ? 8'(8 * drain_lanes) : extract ? 8'(window_bytes) : 8'd0;
  assign pos_moved = pos + pos_step;
  assign block_end = (pos_step != '0) && (pos_moved == 8'(RATE_BYTES));

  // control

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode <= MODE_IDLE;
      squeezing <= 1'b0;
      permuting <= 1'b0;
      round <= '0;
      pos <= '0;
      queue <= '0;
      queue_count <= '0;
      remaining <= '0;
      modulus <= '0;
      limit <= '0;
      state <= '0;
      done_now <= 1'b0;
    end else if (flush) begin
      mode <= MODE_IDLE;
      squeezing <= 1'b0;
      permuting <= 1'b0;
      round <= '0;
      pos <= '0;
      queue <= '0;
      queue_count <= '0;
      remaining <= '0;
      state <= '0;
      done_now <= 1'b0;
    end else begin
      done_now <= 1'b0;

      // data movement
      queue <= queue_next;
      queue_count <= queue_count - pop_bytes + push_bytes;
      if (block_end) begin
        pos <= '0;
        permuting <= 1'b1;
        round <= '0;
      end else begin
        pos <= pos_moved;
      end
      if (round_grant) begin
        state <= round_result;
        round <= round + 5'd1;
        if (round == 5'(LAST_ROUND)) permuting <= 1'b0;
      end else if (xor_enable) begin
        state <= state ^ xor_pattern;
      end
      if (beat_push) remaining <= remaining - 32'(beat_bytes);
      if (coef_issue && coef_accept) remaining <= remaining - 32'd1;

      // command steps
      unique case (mode)
        MODE_ABSORB: begin
          if (absorb_fire && absorb.last) begin
            mode <= MODE_IDLE;
            done_now <= 1'b1;
          end
        end
        MODE_FINAL: begin
          if (squeezing) begin
            mode <= MODE_IDLE;
            done_now <= 1'b1;
          end else if (pad_now) begin
            squeezing <= 1'b1;
            permuting <= 1'b1;
            round <= '0;
            pos <= '0;
            queue <= '0;
            queue_count <= '0;
            mode <= MODE_WAIT;
          end
        end
        MODE_WAIT: begin
          if (!permuting) begin
            mode <= MODE_IDLE;
            done_now <= 1'b1;
          end
        end
        MODE_BYTES: begin
          if (remaining == '0) begin
            mode <= MODE_IDLE;
            done_now <= 1'b1;
          end
        end
        MODE_COEFS: begin
          if (remaining == '0 && pending == '0) begin
            mode <= MODE_IDLE;
            done_now <= 1'b1;
          end
        end
        MODE_SAVE: begin
          if (fold_now) begin
            queue <= '0;
            mode  <= MODE_SAVE_OUT;
          end else if (squeezing && !permuting) begin
            mode <= MODE_SAVE_OUT;
          end
        end
        MODE_SAVE_OUT: begin
          mode <= MODE_IDLE;
          done_now <= 1'b1;
        end
        default: ;
      endcase

      // new command, which also ends a tape stream
      if (cmd_fire) begin
        if (mode == MODE_TAPE) begin
          queue <= '0;
          queue_count <= '0;
          mode <= MODE_IDLE;
        end
        unique case (cmd.op)
          RF_SPG_INIT: begin
            state <= '0;
            squeezing <= 1'b0;
            permuting <= 1'b0;
            pos <= '0;
            queue <= '0;
            queue_count <= '0;
            done_now <= 1'b1;
          end
          RF_SPG_ABSORB: mode <= MODE_ABSORB;
          RF_SPG_FINAL: mode <= MODE_FINAL;
          RF_SPG_SQUEEZE_BYTES: begin
            remaining <= cmd.count;
            mode <= MODE_BYTES;
          end
          RF_SPG_SQUEEZE_COEFS: begin
            remaining <= cmd.count;
            modulus <= cmd.q;
            limit <= cmd.kq;
            mode <= MODE_COEFS;
          end
          RF_SPG_SQUEEZE_TAPE: begin
            if (HAS_TAPE) mode <= MODE_TAPE;
            done_now <= 1'b1;
          end
          RF_SPG_SAVE: mode <= MODE_SAVE;
          RF_SPG_RESTORE: begin
            state <= state_in;
            squeezing <= 1'b0;
            permuting <= 1'b0;
            pos <= {cmd.count[7:3], 3'b000};
            queue <= '0;
            queue_count <= count_t'(cmd.count[2:0]);
            done_now <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  assign cmd_done = done_now;
  assign round_request = permuting;
  assign round_index = round;
  assign state_out_valid = (mode == MODE_SAVE_OUT);
  assign state_out = state;
  assign state_pos = pos + 8'(queue_count);

  // byte beats out

  beat_t beat;
  logic [1:0] out_count;
  logic unused_out_count;

  assign unused_out_count = ^out_count;

  always_comb begin
    beat = '0;
    beat.data = queue[127:0] & byte_mask(beat_bytes);
    beat.bytes = beat_bytes;
    beat.last = (remaining == 32'(beat_bytes));
  end

  rf_fifo #(
      .data_t(beat_t),
      .DEPTH(2),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(beat_push),
      .in_ready(beat_ready),
      .in_data(beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out),
      .count(out_count)
  );

  // hash-to-point coefficients

  logic reduced_valid;
  logic [15:0] reduced_value;
  logic coef_room;
  logic coef_pop;
  logic [$clog2(COEF_DEPTH+1)-1:0] coef_count;

  rf_keccak_reduce u_reduce (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .modulus(modulus),
      .in_valid(coef_issue && coef_accept),
      .in_value(coef_value),
      .out_valid(reduced_valid),
      .out_value(reduced_value)
  );

  rf_fifo #(
      .data_t(logic [15:0]),
      .DEPTH(COEF_DEPTH),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_coef_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(reduced_valid),
      .in_ready(coef_room),
      .in_data(reduced_value),
      .out_valid(coef_valid),
      .out_ready(coef_ready),
      .out_data(coef),
      .count(coef_count)
  );

  assign coef_pop = coef_valid && coef_ready;

  // values in the ladder or the fifo, so the fifo can never overflow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= '0;
    else if (flush) pending <= '0;
    else pending <= pending + PENDING_W'(coef_issue && coef_accept) - PENDING_W'(coef_pop);
  end

  // tape records

  if (HAS_TAPE) begin : g_tape
    rec_t record;
    logic [1:0] tape_count;
    logic unused_tape_count;

    assign unused_tape_count = ^tape_count;

    always_comb begin
      record = '0;
      record.base = queue[71:0];
      record.sign = queue[72];
      record.accept = queue[143:80];
    end

    rf_fifo #(
        .data_t(rec_t),
        .DEPTH(2),
        .CLEAR_ON_FLUSH(1'b1)
    ) u_tape_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush || (cmd_fire && mode == MODE_TAPE)),
        .in_valid(rec_push),
        .in_ready(rec_ready),
        .in_data(record),
        .out_valid(tape_valid),
        .out_ready(tape_ready),
        .out_data(tape),
        .count(tape_count)
    );
  end else begin : g_no_tape
    logic unused_tape;

    assign unused_tape = tape_ready;
    assign rec_ready = 1'b0;
    assign tape_valid = 1'b0;
    assign tape = '0;
  end

`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_BYTES);
  a_pos_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pos) < RATE_BYTES);
  a_coef_room :
  assert property (@(posedge clk) disable iff (!rst_n) reduced_valid |-> coef_room);
  a_pending_covers_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pending) >= 32'(coef_count));
  a_beat_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    absorb_fire |-> 32'(absorb.bytes) <= BEAT_BYTES);
  a_restore_pos :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_fire && cmd.op == RF_SPG_RESTORE |-> cmd.count < RATE_BYTES);
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    cmd_valid && !cmd_ready |=> cmd_valid);
  a_absorb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    absorb_valid && !absorb_ready |=> absorb_valid && $stable(
      absorb
  ));
  a_absorb_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_fire && cmd.op == RF_SPG_ABSORB |-> !squeezing);
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) round_grant |-> permuting);
  a_single_state_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(round_grant && xor_enable));
  a_one_pop_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {drain_lanes != 2'd0, beat_push, coef_issue, rec_push}
  ));
`endif

endmodule
