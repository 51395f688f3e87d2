module rf_kgen_feed
  import rf_kgen_pkg::*;
#(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type read_req_t = rf_kgen_pkg::rf_kgen_read_req_t,
    parameter type read_rsp_t = rf_kgen_pkg::rf_kgen_read_rsp_t,
    parameter type small_beat_t = rf_pkg::rf_small_beat_t
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic clear,
    input logic [KGEN_LOGN_W-1:0] logn,
    output logic busy,

    // candidate store of rf_kgen_sample
    output logic read_valid,
    input logic read_ready,
    output read_req_t read_req,
    input read_rsp_t read_rsp,

    // f then g into rf_ntru
    output logic beat_valid,
    input logic beat_ready,
    output small_beat_t beat
);

  import rf_pkg::*;

  localparam int unsigned COUNT_W = CFG.max_logn + 2;
  // two entries beyond the read latency keep one read a cycle going
  localparam int unsigned FIFO_DEPTH = KGEN_READ_LATENCY + 2;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(KGEN_READ_LATENCY + 1);

  typedef logic [COUNT_W-1:0] count_t;

  count_t index_mask;
  count_t total;
  count_t issued;
  count_t taken;
  logic [KGEN_READ_LATENCY-1:0] read_pending;
  logic [FLIGHT_W-1:0] in_flight;
  logic read_take;
  logic fifo_in_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [RF_COEF_W-1:0] fifo_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic finish;

  assign read_valid = busy && !clear && (issued != total) &&
    (32'(in_flight) + 32'(fifo_count) < FIFO_DEPTH);
  assign read_take = read_valid && read_ready;

  always_comb begin
    read_req = '0;
    read_req.g = (issued & ~index_mask) != '0;
    read_req.index = RF_LOGN_LIMIT'(issued & index_mask);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= '0;
      in_flight <= '0;
    end else if (clear) begin
      read_pending <= '0;
      in_flight <= '0;
    end else begin
      read_pending <= {read_pending[KGEN_READ_LATENCY-2:0], read_take};
      in_flight <= in_flight + FLIGHT_W'(read_take) - FLIGHT_W'(read_pending[KGEN_READ_LATENCY-1]);
    end
  end

  // responses are taken by the pending bit of their request, so answers to reads made before a
  // clear are dropped
  rf_fifo #(
      .data_t(logic [RF_COEF_W-1:0]),
      .DEPTH(FIFO_DEPTH),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear || finish),
      .in_valid(read_pending[KGEN_READ_LATENCY-1]),
      .in_ready(fifo_in_ready),
      .in_data(read_rsp.value),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data(fifo_data),
      .count(fifo_count)
  );

  assign beat_valid = busy && !clear && fifo_valid;
  assign fifo_pop = beat_valid && beat_ready;
  assign finish = fifo_pop && taken + 1'b1 == total;

  always_comb begin
    beat = '0;
    if (beat_valid) begin
      beat.value = fifo_data;
      beat.last  = taken + 1'b1 == total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      index_mask <= '0;
      total <= '0;
      issued <= '0;
      taken <= '0;
    end else if (clear || finish) begin
      busy <= 1'b0;
      index_mask <= '0;
      total <= '0;
      issued <= '0;
      taken <= '0;
    end else if (start) begin
      busy <= 1'b1;
      index_mask <= COUNT_W'((1 << logn) - 1);
      total <= COUNT_W'(2) << logn;
      issued <= '0;
      taken <= '0;
    end else if (busy) begin
      if (read_take) issued <= issued + 1'b1;
      if (fifo_pop) taken <= taken + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_pending[KGEN_READ_LATENCY-1] |-> fifo_in_ready);
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));
`endif

endmodule
