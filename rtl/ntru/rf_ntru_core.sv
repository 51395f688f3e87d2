module rf_ntru_core #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type cmd_t = rf_ntru_pkg::rf_ntru_cmd_t,
    parameter type done_t = rf_ntru_pkg::rf_ntru_done_t,
    parameter type f64_beat_t = rf_pkg::rf_f64_beat_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic  cmd_valid,
    output logic  cmd_ready,
    input  cmd_t  cmd,
    output logic  done_valid,
    output done_t done,

    input logic row_valid,
    output logic row_ready,
    input logic row_write,
    input rf_ntru_pkg::row_addr_t row_addr,
    input rf_ntru_pkg::row_t row_wdata,
    output logic row_rvalid,
    output rf_ntru_pkg::row_t row_rdata,

    output logic f64_valid,
    input logic f64_ready,
    output f64_beat_t f64
);

  import rf_ntru_pkg::*;

  localparam int unsigned READ_LATENCY = 2;

  logic busy;
  logic ntt_ready;
  logic ntt_done_valid;
  done_t ntt_done;
  logic ntt_busy;
  logic conv_ready;
  logic conv_done_valid;
  done_t conv_done;
  logic conv_busy;
  logic cmd_take;
  logic approx_ready;
  logic approx_done_valid;
  done_t approx_done;
  logic approx_busy;
  logic clear_ready;
  logic clear_done_valid;
  done_t clear_done;
  logic clear_busy;
  logic [GROUP_ROWS-1:0] approx_rd_valid;
  row_addr_t [GROUP_ROWS-1:0] approx_rd_row;
  logic [GROUP_ROWS-1:0] clear_rd_valid;
  row_addr_t [GROUP_ROWS-1:0] clear_rd_row;
  logic [GROUP_ROWS-1:0] clear_wr_valid;
  row_addr_t [GROUP_ROWS-1:0] clear_wr_row;
  row_t [GROUP_ROWS-1:0] clear_wr_data;
  logic msub_ready;
  logic msub_done_valid;
  done_t msub_done;
  logic msub_busy;
  logic [GROUP_ROWS-1:0] msub_rd_valid;
  row_addr_t [GROUP_ROWS-1:0] msub_rd_row;
  logic [GROUP_ROWS-1:0] msub_wr_valid;
  row_addr_t [GROUP_ROWS-1:0] msub_wr_row;
  row_t [GROUP_ROWS-1:0] msub_wr_data;
  logic [GROUP_ROWS-1:0] ntt_rd_valid;
  row_addr_t [GROUP_ROWS-1:0] ntt_rd_row;
  logic [GROUP_ROWS-1:0] ntt_wr_valid;
  row_addr_t [GROUP_ROWS-1:0] ntt_wr_row;
  row_t [GROUP_ROWS-1:0] ntt_wr_data;
  logic [GROUP_ROWS-1:0] conv_rd_valid;
  row_addr_t [GROUP_ROWS-1:0] conv_rd_row;
  logic [GROUP_ROWS-1:0] conv_wr_valid;
  row_addr_t [GROUP_ROWS-1:0] conv_wr_row;
  row_t [GROUP_ROWS-1:0] conv_wr_data;
  logic [GROUP_ROWS-1:0] mem_rd_valid;
  row_addr_t [GROUP_ROWS-1:0] mem_rd_row;
  row_t [GROUP_ROWS-1:0] mem_rd_data;
  logic [GROUP_ROWS-1:0] mem_wr_valid;
  row_addr_t [GROUP_ROWS-1:0] mem_wr_row;
  row_t [GROUP_ROWS-1:0] mem_wr_data;

  logic [LANES-1:0] ntt_lane_valid;
  lane_mode_e ntt_lane_mode;
  word_t [LANES-1:0] ntt_lane_u;
  word_t [LANES-1:0] ntt_lane_v;
  word_t [LANES-1:0] ntt_lane_w;
  rf_ntru_prime_t ntt_lane_prime;
  logic [LANES-1:0] conv_lane_valid;
  lane_mode_e conv_lane_mode;
  word_t [LANES-1:0] conv_lane_u;
  word_t [LANES-1:0] conv_lane_v;
  word_t [LANES-1:0] conv_lane_w;
  rf_ntru_prime_t conv_lane_prime;
  logic [LANES-1:0] lane_valid;
  lane_mode_e lane_mode;
  word_t [LANES-1:0] lane_u;
  word_t [LANES-1:0] lane_v;
  word_t [LANES-1:0] lane_w;
  rf_ntru_prime_t lane_prime;
  logic [LANES-1:0] lane_out_valid;
  word_t [LANES-1:0] lane_out0;
  word_t [LANES-1:0] lane_out1;

  // one operation at a time, on the sequencer of its kind

  assign cmd_ready = ntt_ready && conv_ready && approx_ready && clear_ready && msub_ready;
  assign cmd_take = cmd_valid && cmd_ready;
  assign busy = ntt_busy || conv_busy || approx_busy || clear_busy || msub_busy;
  assign done_valid = ntt_done_valid || conv_done_valid || approx_done_valid || clear_done_valid ||
      msub_done_valid;
  assign done = conv_done_valid ? conv_done : approx_done_valid ? approx_done :
                clear_done_valid ? clear_done : msub_done_valid ? msub_done : ntt_done;

  rf_ntru_ntt #(
      .CFG(CFG),
      .cmd_t(cmd_t),
      .done_t(done_t)
  ) u_ntt (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .cmd_valid(cmd_take && ntt_op(cmd.op)),
      .cmd_ready(ntt_ready),
      .cmd(cmd),
      .done_valid(ntt_done_valid),
      .done(ntt_done),
      .busy(ntt_busy),
      .rd_valid(ntt_rd_valid),
      .rd_row(ntt_rd_row),
      .rd_data(mem_rd_data),
      .wr_valid(ntt_wr_valid),
      .wr_row(ntt_wr_row),
      .wr_data(ntt_wr_data),
      .lane_valid(ntt_lane_valid),
      .lane_mode(ntt_lane_mode),
      .lane_u(ntt_lane_u),
      .lane_v(ntt_lane_v),
      .lane_w(ntt_lane_w),
      .lane_prime(ntt_lane_prime),
      .lane_out_valid(conv_busy ? '0 : lane_out_valid),
      .lane_out0(lane_out0),
      .lane_out1(lane_out1)
  );

  rf_ntru_conv #(
      .CFG(CFG),
      .cmd_t(cmd_t),
      .done_t(done_t)
  ) u_conv (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .cmd_valid(cmd_take && conv_op(cmd.op)),
      .cmd_ready(conv_ready),
      .cmd(cmd),
      .done_valid(conv_done_valid),
      .done(conv_done),
      .busy(conv_busy),
      .rd_valid(conv_rd_valid),
      .rd_row(conv_rd_row),
      .rd_data(mem_rd_data),
      .wr_valid(conv_wr_valid),
      .wr_row(conv_wr_row),
      .wr_data(conv_wr_data),
      .lane_valid(conv_lane_valid),
      .lane_mode(conv_lane_mode),
      .lane_u(conv_lane_u),
      .lane_v(conv_lane_v),
      .lane_w(conv_lane_w),
      .lane_prime(conv_lane_prime),
      .lane_out_valid(ntt_busy ? '0 : lane_out_valid),
      .lane_out0(lane_out0),
      .lane_out1(lane_out1)
  );

  rf_ntru_approx #(
      .CFG(CFG),
      .cmd_t(cmd_t),
      .done_t(done_t),
      .f64_beat_t(f64_beat_t)
  ) u_approx (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .cmd_valid(cmd_take && cmd.op == NTRU_APPROX),
      .cmd_ready(approx_ready),
      .cmd(cmd),
      .done_valid(approx_done_valid),
      .done(approx_done),
      .busy(approx_busy),
      .rd_valid(approx_rd_valid),
      .rd_row(approx_rd_row),
      .rd_data(mem_rd_data),
      .f64_valid(f64_valid),
      .f64_ready(f64_ready),
      .f64(f64)
  );

  rf_ntru_clear #(
      .CFG(CFG),
      .cmd_t(cmd_t),
      .done_t(done_t)
  ) u_clear (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .cmd_valid(cmd_take && cmd.op == NTRU_CLEAR),
      .cmd_ready(clear_ready),
      .cmd(cmd),
      .done_valid(clear_done_valid),
      .done(clear_done),
      .busy(clear_busy),
      .rd_valid(clear_rd_valid),
      .rd_row(clear_rd_row),
      .wr_valid(clear_wr_valid),
      .wr_row(clear_wr_row),
      .wr_data(clear_wr_data)
  );

  rf_ntru_msub #(
      .CFG(CFG),
      .cmd_t(cmd_t),
      .done_t(done_t)
  ) u_msub (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .cmd_valid(cmd_take && msub_op(cmd.op)),
      .cmd_ready(msub_ready),
      .cmd(cmd),
      .done_valid(msub_done_valid),
      .done(msub_done),
      .busy(msub_busy),
      .rd_valid(msub_rd_valid),
      .rd_row(msub_rd_row),
      .rd_data(mem_rd_data),
      .wr_valid(msub_wr_valid),
      .wr_row(msub_wr_row),
      .wr_data(msub_wr_data)
  );

  // lanes, shared by the two sequencers

  always_comb begin
    lane_valid = ntt_lane_valid;
    lane_mode  = ntt_lane_mode;
    lane_u     = ntt_lane_u;
    lane_v     = ntt_lane_v;
    lane_w     = ntt_lane_w;
    lane_prime = ntt_lane_prime;
    if (conv_busy) begin
      lane_valid = conv_lane_valid;
      lane_mode  = conv_lane_mode;
      lane_u     = conv_lane_u;
      lane_v     = conv_lane_v;
      lane_w     = conv_lane_w;
      lane_prime = conv_lane_prime;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    rf_ntru_lane u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(lane_valid[l]),
        .mode(lane_mode),
        .u(lane_u[l]),
        .v(lane_v[l]),
        .w(lane_w[l]),
        .p(lane_prime.p),
        .p0i(lane_prime.p0i),
        .out_valid(lane_out_valid[l]),
        .out0(lane_out0[l]),
        .out1(lane_out1[l])
    );
  end

  // row port, served on port 0 while no operation runs
  logic accept;
  logic [READ_LATENCY-1:0] row_read_q;

  assign row_ready = !busy && !cmd_valid;
  assign accept = row_valid && row_ready;

  always_comb begin
    mem_rd_valid = ntt_rd_valid;
    mem_rd_row   = ntt_rd_row;
    mem_wr_valid = ntt_wr_valid;
    mem_wr_row   = ntt_wr_row;
    mem_wr_data  = ntt_wr_data;
    if (conv_busy) begin
      mem_rd_valid = conv_rd_valid;
      mem_rd_row   = conv_rd_row;
      mem_wr_valid = conv_wr_valid;
      mem_wr_row   = conv_wr_row;
      mem_wr_data  = conv_wr_data;
    end
    if (approx_busy) begin
      mem_rd_valid = approx_rd_valid;
      mem_rd_row   = approx_rd_row;
      mem_wr_valid = '0;
    end
    if (clear_busy) begin
      mem_rd_valid = clear_rd_valid;
      mem_rd_row   = clear_rd_row;
      mem_wr_valid = clear_wr_valid;
      mem_wr_row   = clear_wr_row;
      mem_wr_data  = clear_wr_data;
    end
    if (msub_busy) begin
      mem_rd_valid = msub_rd_valid;
      mem_rd_row   = msub_rd_row;
      mem_wr_valid = msub_wr_valid;
      mem_wr_row   = msub_wr_row;
      mem_wr_data  = msub_wr_data;
    end
    if (!busy) begin
      mem_rd_valid = {{(GROUP_ROWS - 1) {1'b0}}, accept && !row_write};
      mem_rd_row   = {{(GROUP_ROWS - 1) {row_addr_t'(0)}}, row_addr};
      mem_wr_valid = {{(GROUP_ROWS - 1) {1'b0}}, accept && row_write};
      mem_wr_row   = {{(GROUP_ROWS - 1) {row_addr_t'(0)}}, row_addr};
      mem_wr_data  = {{(GROUP_ROWS - 1) {row_t'(0)}}, row_wdata};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_read_q <= '0;
    else row_read_q <= {row_read_q[READ_LATENCY-2:0], accept && !row_write};
  end

  assign row_rvalid = row_read_q[READ_LATENCY-1];
  assign row_rdata  = mem_rd_data[0];

  rf_ntru_mem #(
      .CFG(CFG)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(mem_rd_valid),
      .rd_row(mem_rd_row),
      .rd_data(mem_rd_data),
      .wr_valid(mem_wr_valid),
      .wr_row(mem_wr_row),
      .wr_data(mem_wr_data)
  );

`ifndef SYNTHESIS
  a_row_port_idle :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !busy && !cmd_valid);
  a_ntt_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (ntt_rd_valid | ntt_wr_valid) != '0 |-> ntt_busy);
  a_conv_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (conv_rd_valid | conv_wr_valid) != '0 |-> conv_busy);
  a_msub_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (msub_rd_valid | msub_wr_valid) != '0 |-> msub_busy);
  a_one_sequencer :
  assert property (@(posedge clk) disable iff (!rst_n) !(ntt_busy && conv_busy));
  a_approx_busy :
  assert property (@(posedge clk) disable iff (!rst_n) approx_rd_valid != '0 |-> approx_busy);
  a_clear_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (clear_rd_valid | clear_wr_valid) != '0 |-> clear_busy);
  a_memory_sequencer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ntt_busy || conv_busy, approx_busy, clear_busy, msub_busy}
  ));
  a_lane_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !conv_busy |-> conv_lane_valid == '0);
  a_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !row_write |-> ##2 row_rvalid);
`endif

endmodule
