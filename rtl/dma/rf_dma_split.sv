module rf_dma_split #(
    parameter int unsigned BEAT_W  = rf_pkg::RF_AXI_ADDR_W - 4,
    parameter int unsigned COUNT_W = 29
) (
    input logic clk,
    input logic rst_n,
    input logic cancel,
    input logic start_valid,
    output logic start_ready,
    input logic [BEAT_W-1:0] start_beat,
    input logic [COUNT_W-1:0] start_count,
    output logic burst_valid,
    input logic burst_ready,
    output logic [BEAT_W-1:0] burst_beat,
    output logic [3:0] burst_len,
    output logic burst_last,
    output logic idle
);

  localparam int unsigned MAX_BEATS = 16;

  logic active;
  logic [BEAT_W-1:0] beat;
  logic [COUNT_W-1:0] remaining;
  logic [4:0] room;
  logic [4:0] take;
  logic fits;

  // bursts stop at 256-byte lines, so they never cross 4 KB
  assign room = 5'(MAX_BEATS) - {1'b0, beat[3:0]};
  assign fits = remaining <= COUNT_W'(room);
  assign take = fits ? remaining[4:0] : room;

  assign start_ready = !active;
  assign burst_valid = active;
  assign burst_beat = beat;
  assign burst_len = 4'(take - 5'd1);
  assign burst_last = fits;
  assign idle = !active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      beat <= '0;
      remaining <= '0;
    end else if (cancel) begin
      active <= 1'b0;
    end else if (start_valid && start_ready) begin
      active <= (start_count != '0);
      beat <= start_beat;
      remaining <= start_count;
    end else if (burst_valid && burst_ready) begin
      active <= !fits;
      beat <= beat + BEAT_W'(take);
      remaining <= remaining - COUNT_W'(take);
    end
  end

`ifndef SYNTHESIS
  a_burst_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_valid && !burst_ready && !cancel |=> burst_valid && $stable(
      burst_beat
  ) && $stable(
      burst_len
  ));
  a_take_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> take != '0);
  a_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    active |-> 5'(beat[3:0]) + 5'(burst_len) <= 5'd15);
`endif

endmodule
