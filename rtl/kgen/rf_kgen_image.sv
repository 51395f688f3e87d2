module rf_kgen_image
  import rf_kgen_pkg::*;
#(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type cmd_t = rf_kgen_pkg::rf_kgen_image_cmd_t,
    parameter type read_req_t = rf_kgen_pkg::rf_kgen_read_req_t,
    parameter type read_rsp_t = rf_kgen_pkg::rf_kgen_read_rsp_t,
    parameter type small_beat_t = rf_pkg::rf_small_beat_t,
    parameter type beat_t = rf_pkg::rf_kg_key_beat_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic flush,
    input  logic wipe,
    output logic wipe_done,
    output logic busy,

    input  logic start_valid,
    output logic start_ready,
    input  cmd_t start,

    // candidate store of rf_kgen_sample
    output logic      read_valid,
    input  logic      read_ready,
    output read_req_t read_req,
    input  logic      read_rvalid,
    input  read_rsp_t read_rsp,

    // F and G from rf_ntru
    output logic        solve_read_valid,
    input  logic        solve_read_ready,
    input  logic        small_out_valid,
    output logic        small_out_ready,
    input  small_beat_t small_out,

    // key source image as DMA read beats
    output logic  image_valid,
    input  logic  image_ready,
    output beat_t image
);

  import rf_pkg::*;

  localparam int unsigned COUNT_W = CFG.max_logn + 2;
  localparam int unsigned BEAT_W = CFG.max_logn;
  localparam int unsigned BEAT_BYTES = RF_AXI_DATA_W / 8;
  localparam int unsigned BEAT_COEFS = RF_AXI_DATA_W / RF_COEF_W;
  localparam int unsigned PACK_W = $clog2(BEAT_COEFS + 1);
  // a read is answered KGEN_READ_LATENCY cycles later, and two more entries keep one read a
  // cycle going
  localparam int unsigned FIFO_DEPTH = KGEN_READ_LATENCY + 2;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(KGEN_READ_LATENCY + 1);

  typedef logic [COUNT_W-1:0] count_t;

  logic on;
  count_t index_mask;
  count_t half_total;
  logic [BEAT_W-1:0] last_beat;

  logic start_take;
  logic wipe_take;
  logic clear;
  logic finish;

  assign start_ready = !on && !flush && !wipe;
  assign start_take = start_valid && start_ready;
  assign wipe_take = wipe && !on && !flush;
  assign clear = flush || wipe_take || finish;
  assign finish = image_valid && image_ready && image.last && !flush;

  // image size
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on <= 1'b0;
      index_mask <= '0;
      half_total <= '0;
      last_beat <= '0;
    end else if (clear) begin
      on <= 1'b0;
      index_mask <= '0;
      half_total <= '0;
      last_beat <= '0;
    end else if (start_take) begin
      on <= 1'b1;
      index_mask <= COUNT_W'((1 << start.logn) - 1);
      half_total <= COUNT_W'(2) << start.logn;
      last_beat <= BEAT_W'((1 << (start.logn - 1'b1)) - 1);
    end
  end

  // f and g from the store
  count_t issued;
  logic [KGEN_READ_LATENCY-1:0] read_pending;
  logic [FLIGHT_W-1:0] in_flight;
  logic read_take;
  logic fifo_push;
  logic [RF_COEF_W-1:0] fifo_in;
  logic fifo_in_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [RF_COEF_W-1:0] fifo_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  assign read_valid = on && (issued != half_total) &&
    (32'(in_flight) + 32'(fifo_count) < FIFO_DEPTH);
  assign read_take = read_valid && read_ready;

  always_comb begin
    read_req = '0;
    read_req.g = (issued & ~index_mask) != '0;
    read_req.index = RF_LOGN_LIMIT'(issued & index_mask);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= '0;
      read_pending <= '0;
      in_flight <= '0;
    end else if (clear) begin
      issued <= '0;
      read_pending <= '0;
      in_flight <= '0;
    end else begin
      if (read_take) issued <= issued + 1'b1;
      read_pending <= {read_pending[KGEN_READ_LATENCY-2:0], read_take};
      in_flight <= in_flight + FLIGHT_W'(read_take) - FLIGHT_W'(read_pending[KGEN_READ_LATENCY-1]);
    end
  end

  // F and G from the solver
  // the solver read is asked for at the start, and its stream waits until every store
  // response is in the FIFO
  logic   solve_asked;
  count_t small_taken;
  logic   small_take;

  assign solve_read_valid = on && !solve_asked;
  assign small_out_ready = on && solve_asked && (issued == half_total) && (read_pending == '0) &&
    fifo_in_ready;
  assign small_take = small_out_valid && small_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_asked <= 1'b0;
      small_taken <= '0;
    end else if (clear) begin
      solve_asked <= 1'b0;
      small_taken <= '0;
    end else begin
      if (solve_read_valid && solve_read_ready) solve_asked <= 1'b1;
      if (small_take) small_taken <= small_taken + 1'b1;
    end
  end

  // coefficient FIFO
  // a store response is taken by the pending bit of its request, so that answers to reads
  // made before a flush are dropped
  assign fifo_push = read_pending[KGEN_READ_LATENCY-1] || small_take;
  assign fifo_in   = read_pending[KGEN_READ_LATENCY-1] ? read_rsp.value : small_out.value;

  rf_fifo #(
      .data_t(logic [RF_COEF_W-1:0]),
      .DEPTH(FIFO_DEPTH),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_coefs (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .in_valid(fifo_push),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data(fifo_data),
      .count(fifo_count)
  );

  // beat packing
  // coefficients shift in from the top, so the first of a beat ends in bits 15 to 0
  logic [RF_AXI_DATA_W-1:0] pack_data;
  logic [PACK_W-1:0] pack_count;
  logic pack_full;
  logic pack_move;
  logic [BEAT_W-1:0] beat_index;

  assign pack_full = pack_count == PACK_W'(BEAT_COEFS);
  assign pack_move = pack_full && (!image_valid || image_ready);
  assign fifo_pop  = fifo_valid && (!pack_full || pack_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_data  <= '0;
      pack_count <= '0;
      beat_index <= '0;
    end else if (clear) begin
      pack_data  <= '0;
      pack_count <= '0;
      beat_index <= '0;
    end else begin
      if (fifo_pop) pack_data <= {fifo_data, pack_data[RF_AXI_DATA_W-1:RF_COEF_W]};
      pack_count <= (pack_move ? '0 : pack_count) + PACK_W'(fifo_pop);
      if (pack_move) beat_index <= beat_index + 1'b1;
    end
  end

  // output beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_valid <= 1'b0;
      image <= '0;
    end else if (clear) begin
      image_valid <= 1'b0;
      image <= '0;
    end else if (pack_move) begin
      image_valid <= 1'b1;
      image <= '0;
      image.data <= pack_data;
      image.bytes <= 5'(BEAT_BYTES);
      image.last <= beat_index == last_beat;
    end else if (image_ready) begin
      image_valid <= 1'b0;
      image <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wipe_done <= 1'b0;
    else wipe_done <= wipe_take;
  end

  assign busy = on || (read_pending != '0);

`ifndef SYNTHESIS
  // handshakes
  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    start_valid && !start_ready |=> start_valid && $stable(
      start
  ));
  a_start_logn :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_take |-> start.logn >= KGEN_LOGN_W'(RF_MIN_LOGN) &&
      start.logn <= KGEN_LOGN_W'(CFG.max_logn));
  a_image_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    image_valid && !image_ready |=> image_valid && $stable(
      image
  ));
  a_solve_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    solve_read_valid && !solve_read_ready |=> solve_read_valid);
  a_wipe_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |-> !busy && !flush && !start_valid);

  // store reads
  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_pending[KGEN_READ_LATENCY-1] |-> read_rvalid);
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready);
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_pending[KGEN_READ_LATENCY-1] |-> !small_take);
  a_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_take |-> (COUNT_W'(read_req.index) & ~index_mask) == '0);

  // the solver ends its stream on coefficient n - 1 of G
  a_small_last :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    small_take |-> small_out.last == (small_taken + 1'b1 == half_total));
  a_small_count :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    small_take |-> small_taken != half_total);

  // beats
  a_image_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    image_valid |-> image.bytes == 5'(BEAT_BYTES) && !image.err);
  a_image_end :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    finish |-> small_taken == half_total && fifo_count == '0 && pack_count == '0);
  a_image_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !image_valid |-> image == '0);
  a_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    !on |-> !solve_asked && small_taken == '0 && issued == '0);
`endif

endmodule
