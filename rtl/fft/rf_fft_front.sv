module rf_fft_front #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    // the read stage reads the addressing and source fields of the phase
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_fft_pkg::rf_fft_phase_t phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cycle_odd,
    output logic busy,
    // work-memory reads
    output rf_fft_pkg::rf_fft_item_t item,
    output logic [rf_fft_pkg::SLOTS-1:0] slot_valid,
    input logic [rf_fft_pkg::SLOTS-1:0] slot_hit,
    input logic [rf_fft_pkg::SLOTS-1:0] slot_grant,
    input rf_pkg::rf_cplx_t [rf_fft_pkg::SLOTS-1:0][rf_fft_pkg::LANES-1:0] slot_rdata,
    output logic [rf_fft_pkg::LANES-1:0] clear_mask,
    input logic leaf_urgent,
    // region reads
    output logic region_read_want,
    output logic [1:0] region_slot,
    input logic region_read_fire,
    input logic fill_valid,
    input logic [1:0] fill_slot,
    input logic fill_half,
    input rf_pkg::rf_cplx_t [1:0] fill_data,
    // twiddles
    output logic [CFG.fp_pipes-1:0] tw_req_valid,
    output logic [10:0] tw_index[CFG.fp_pipes],
    input rf_pkg::rf_cplx_t tw_data[CFG.fp_pipes],
    // operand heads for the issue
    input logic issue,
    output logic [rf_fft_pkg::SLOTS-1:0] slot_ready,
    output rf_pkg::rf_cplx_t [rf_fft_pkg::SLOTS-1:0][rf_fft_pkg::LANES-1:0] slot_head,
    output logic tw_ready,
    output rf_pkg::rf_cplx_t [rf_fft_pkg::LANES-1:0] tw_head,
    output logic meta_valid,
    output rf_fft_pkg::rf_fft_meta_t meta_head
);

  import rf_fft_pkg::*;

  localparam int unsigned P = CFG.fp_pipes;
  localparam int unsigned LP = (P == 2) ? 1 : 0;
  localparam int unsigned BUF = 4;
  localparam int unsigned BUF_W = 2;

  typedef rf_pkg::rf_cplx_t [LANES-1:0] row_t;

  logic item_valid;
  logic item_ready;
  logic items_busy;
  logic pipe_phase;
  logic clear_phase;
  logic [SLOTS-1:0] need_work;
  logic [SLOTS-1:0] need_region;
  logic [SLOTS-1:0] pend_work_q;
  logic [SLOTS-1:0] pend_region_q;
  logic [SLOTS-1:0] pend_work;
  logic [SLOTS-1:0] pend_region;
  logic started_q;
  logic begin_item;
  logic active_item;
  logic [SLOTS-1:0] ret_valid;
  logic [1:0] tw_valid_q;
  logic [LANES-1:0] lane_on;
  logic [SLOTS-1:0] slot_push;
  row_t [SLOTS-1:0] slot_in;
  logic [SLOTS-1:0] slot_room;
  logic [SLOTS-1:0][BUF_W:0] slot_count;
  row_t tw_in;
  logic tw_room;
  logic [BUF_W:0] tw_count;
  logic meta_room;
  rf_fft_meta_t meta_in;
  logic [BUF_W:0] meta_count;
  logic [BUF_W:0] buf_count;

  assign busy = items_busy || started_q || buf_count != '0;

  // items
  rf_fft_items #(
      .LP(LP)
  ) u_items (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .phase(phase),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_item(item),
      .busy(items_busy)
  );

  // read stage
  assign pipe_phase  = phase.kind == FFT_KIND_PIPE;
  assign clear_phase = phase.kind == FFT_KIND_CLEAR;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      need_work[s]   = item.slot_on[s] && (clear_phase || phase.slot[s].src == FFT_SLOT_WORK);
      need_region[s] = item.slot_on[s] && pipe_phase && phase.slot[s].src == FFT_SLOT_REGION;
    end
  end

  for (genvar p = 0; p < LANES; p++) begin : g_lane_on
    assign lane_on[p] = (p < P) && (p == 0 || !phase.one_lane);
  end

  // a butterfly item starts only in its own cycle parity, see rf_fft_mem
  assign begin_item = item_valid && !started_q && !leaf_urgent &&
                      (clear_phase || 32'(buf_count) < BUF) &&
                      (!phase.parity || (cycle_odd == item.set));
  assign active_item = started_q || begin_item;
  assign pend_work = started_q ? pend_work_q : (begin_item ? need_work : '0);
  assign pend_region = started_q ? pend_region_q : (begin_item ? need_region : '0);

  // a row that an earlier phase has yet to write is read once the write lands
  assign slot_valid = pend_work & ~slot_hit;

  always_comb begin
    region_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (pend_region[s]) region_slot = 2'(s);
    end
  end
  assign region_read_want = pend_region != '0;

  assign item_ready = active_item && (pend_work & ~slot_grant) == '0 &&
                      (pend_region & ~(SLOTS'(region_read_fire) << region_slot)) == '0;

  assign clear_mask = phase.one_lane ? (phase.slot[0].swap ? LANES'(2) : LANES'(1)) : lane_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      pend_work_q <= '0;
      pend_region_q <= '0;
      ret_valid <= '0;
      tw_valid_q <= '0;
    end else if (flush) begin
      started_q <= 1'b0;
      pend_work_q <= '0;
      pend_region_q <= '0;
      ret_valid <= '0;
      tw_valid_q <= '0;
    end else begin
      started_q <= active_item && !item_ready;
      pend_work_q <= pend_work & ~slot_grant;
      pend_region_q <= pend_region & ~(SLOTS'(region_read_fire) << region_slot);
      ret_valid <= slot_grant & {SLOTS{pipe_phase}};
      tw_valid_q <= {tw_valid_q[0], begin_item && pipe_phase && phase.tw_enable};
    end
  end

  for (genvar p = 0; p < P; p++) begin : g_tw
    assign tw_req_valid[p] = begin_item && pipe_phase && phase.tw_enable && lane_on[p];
    assign tw_index[p] = item.tw[p];
  end

  // operand buffer, one fifo per operand: every source returns its rows in item order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) buf_count <= '0;
    else if (flush) buf_count <= '0;
    else buf_count <= buf_count + (BUF_W + 1)'(begin_item && pipe_phase) - (BUF_W + 1)'(issue);
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_push[s] = ret_valid[s] || (fill_valid && fill_slot == 2'(s));
      slot_in[s]   = slot_rdata[s];
      if (phase.slot[s].src == FFT_SLOT_REGION) begin
        slot_in[s] = fill_data;
        if (P == 1) slot_in[s][0] = fill_data[fill_half];
      end
    end
    for (int p = 0; p < LANES; p++) tw_in[p] = (p < P) ? tw_data[(P==2)?p : 0] : '0;
    meta_in.dest_row = item.dest_row;
    meta_in.dest_bank = item.dest_bank;
    meta_in.set = item.set;
    meta_in.last = item.last;
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    rf_fifo #(
        .data_t(row_t),
        .DEPTH(BUF),
        .CLEAR_ON_FLUSH(1'b1)
    ) u_operand (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .in_valid(slot_push[s]),
        .in_ready(slot_room[s]),
        .in_data(slot_in[s]),
        .out_valid(slot_ready[s]),
        .out_ready(issue && phase.slot[s].src inside {FFT_SLOT_WORK, FFT_SLOT_REGION}),
        .out_data(slot_head[s]),
        .count(slot_count[s])
    );
  end

  rf_fifo #(
      .data_t(row_t),
      .DEPTH (BUF)
  ) u_twiddle (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(tw_valid_q[1]),
      .in_ready(tw_room),
      .in_data(tw_in),
      .out_valid(tw_ready),
      .out_ready(issue && phase.tw_enable),
      .out_data(tw_head),
      .count(tw_count)
  );

  rf_fifo #(
      .data_t(rf_fft_meta_t),
      .DEPTH (BUF)
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(begin_item && pipe_phase),
      .in_ready(meta_room),
      .in_data(meta_in),
      .out_valid(meta_valid),
      .out_ready(issue),
      .out_data(meta_head),
      .count(meta_count)
  );

`ifndef SYNTHESIS
  a_buf_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(buf_count) <= BUF && meta_count == buf_count && tw_count <= buf_count);
  a_meta_room :
  assert property (@(posedge clk) disable iff (!rst_n) begin_item && pipe_phase |-> meta_room);
  a_tw_room :
  assert property (@(posedge clk) disable iff (!rst_n) tw_valid_q[1] |-> tw_room);
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_slot_room :
    assert property (@(posedge clk) disable iff (!rst_n) slot_push[s] |-> slot_room[s]);
    a_slot_bound :
    assert property (@(posedge clk) disable iff (!rst_n) slot_count[s] <= buf_count);
    a_no_pending_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_grant[s] && !clear_phase |-> !slot_hit[s]);
  end
`endif

endmodule
