module rf_sign_write #(
    parameter type dma_wbeat_t = rf_pkg::rf_dma_wbeat_t,
    parameter type dma_wresp_t = rf_pkg::rf_dma_wresp_t,
    parameter type pass_cmd_t = rf_pkg::rf_pass_cmd_t
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic clear,
    input logic pack_clear,
    input logic [rf_sign_pkg::LOGN_W-1:0] logn,
    input logic [rf_sign_pkg::AW-1:0] n,
    input logic [rf_sign_pkg::AW-1:0] half_n,
    input logic [8*rf_sign_pkg::SALT_BYTES-1:0] salt,
    output logic done,
    output logic write_error,

    // DMA write client
    output logic wr_cmd_valid,
    input logic wr_cmd_ready,
    output logic wr_beat_valid,
    input logic wr_beat_ready,
    output dma_wbeat_t wr_beat,
    input logic wr_resp_valid,
    input dma_wresp_t wr_resp,

    // s2 rounded out of the work memory
    output logic pass_valid,
    input logic pass_ready,
    output pass_cmd_t pass_cmd,
    input logic passes_idle,
    input logic coef_out_valid,
    output logic coef_out_ready,
    input logic [15:0] coef_out
);

  import rf_pkg::*;
  import rf_sign_pkg::*;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WRITE,
    ST_RESPONSE
  } state_e;

  state_e state;
  logic pass_sent;
  logic wr_sent;
  logic wr_got;

  assign pass_valid = state == ST_WRITE && !pass_sent;
  assign pass_cmd = pass_op(RF_PASS_STORE_RND, logn, half_n * AW'(5), '0, '0);
  assign wr_cmd_valid = state == ST_WRITE && !wr_sent;

  // signature bytes, salt then s2, zero padded to whole beats
  rf_sign_pack #(
      .wbeat_t(dma_wbeat_t)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .clear(pack_clear || clear),
      .fill(state == ST_WRITE),
      .send(state == ST_WRITE && wr_sent),
      .salt(salt),
      .count(n),
      .coef_valid(coef_out_valid && pass_sent),
      .coef_ready(coef_out_ready),
      .coef(coef_out),
      .beat_valid(wr_beat_valid),
      .beat_ready(wr_beat_ready),
      .beat(wr_beat)
  );

  assign done = state == ST_RESPONSE && (wr_got || wr_resp_valid) && passes_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      pass_sent <= 1'b0;
      wr_sent <= 1'b0;
      wr_got <= 1'b0;
      write_error <= 1'b0;
    end else if (clear) begin
      state <= ST_IDLE;
      pass_sent <= 1'b0;
      wr_sent <= 1'b0;
      wr_got <= 1'b0;
      write_error <= 1'b0;
    end else begin
      if (pass_valid && pass_ready) pass_sent <= 1'b1;

      unique case (state)
        ST_IDLE: begin
          if (start) begin
            pass_sent <= 1'b0;
            wr_sent <= 1'b0;
            wr_got <= 1'b0;
            write_error <= 1'b0;
            state <= ST_WRITE;
          end
        end

        // signature image to memory
        ST_WRITE: begin
          if (wr_cmd_valid && wr_cmd_ready) wr_sent <= 1'b1;
          if (wr_beat_valid && wr_beat_ready && wr_beat.last) state <= ST_RESPONSE;
        end

        default: begin
          if (wr_resp_valid) begin
            wr_got <= 1'b1;
            if (wr_resp.err) write_error <= 1'b1;
          end
          if (done) state <= ST_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    pass_valid && !pass_ready |=> pass_valid && $stable(pass_cmd));
`endif

endmodule
