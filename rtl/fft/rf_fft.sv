module rf_fft #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter type done_t = rf_pkg::rf_pass_done_t,
    parameter type req_t = rf_pkg::rf_fpu_req_t,
    parameter type rsp_t = rf_pkg::rf_fpu_rsp_t,
    parameter type dreq_t = rf_pkg::rf_fdiv_req_t,
    parameter type drsp_t = rf_pkg::rf_fdiv_rsp_t,
    parameter type leaf_req_t = rf_pkg::rf_leaf_mem_req_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type region_rsp_t = rf_pkg::rf_region_rsp_t,
    parameter type coef_t = rf_pkg::rf_coef_beat_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    // pass commands
    input logic cmd_valid,
    output logic cmd_ready,
    input cmd_t cmd,
    output logic done_valid,
    output done_t done,
    // rf_fpu pass side
    output logic [CFG.fp_pipes-1:0] pass_valid,
    input logic [CFG.fp_pipes-1:0] pass_ready,
    output req_t pass_req[CFG.fp_pipes],
    input logic [CFG.fp_pipes-1:0] rsp_valid,
    input logic [CFG.fp_pipes-1:0] rsp_leaf,
    input rsp_t rsp[CFG.fp_pipes],
    // rf_fpu iterative unit
    output logic div_valid,
    input logic div_ready,
    output dreq_t div_req,
    input logic div_rsp_valid,
    input drsp_t div_rsp,
    // rf_const twiddles
    output logic [CFG.fp_pipes-1:0] tw_req_valid,
    output logic [10:0] tw_index[CFG.fp_pipes],
    input rf_pkg::rf_cplx_t tw_data[CFG.fp_pipes],
    // key region
    output logic region_req_valid,
    input logic region_req_ready,
    output region_req_t region_req,
    input logic region_rsp_valid,
    input region_rsp_t region_rsp,
    // leaf engine access
    input logic leaf_mem_valid,
    output logic leaf_mem_ready,
    input leaf_req_t leaf_mem_req,
    output logic leaf_mem_rsp_valid,
    output rf_pkg::rf_cplx_t leaf_mem_rsp,
    // coefficient streams
    input logic coef_in_valid,
    output logic coef_in_ready,
    input coef_t coef_in,
    output logic coef_out_valid,
    input logic coef_out_ready,
    output coef_t coef_out
);

  import rf_fft_pkg::*;

  localparam int unsigned P = CFG.fp_pipes;
  localparam int unsigned LP = (P == 2) ? 1 : 0;
  localparam int unsigned BUF = 4;
  localparam int unsigned BUF_W = 2;
  localparam int unsigned DESC_DEPTH = 32;
  localparam int unsigned REGION_WRITES = 4;

  typedef rf_pkg::rf_cplx_t [LANES-1:0] row_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PLAN,
    ST_START,
    ST_RUN
  } state_e;

  typedef struct packed {
    logic [1:0] enable;
    logic [1:0][ROW_W-1:0] row;
    logic [1:0][1:0] bank;
    logic delay;
  } desc_t;

  // sequencer
  state_e state;
  cmd_t cmd_q;
  logic [STEP_W-1:0] step;
  rf_fft_phase_t phase;
  logic start;
  logic drained;
  logic pass_back;
  logic [4:0] pass_inflight;
  logic [4:0] pass_drop;
  logic cycle_odd;

  // item stream
  logic item_valid;
  logic item_ready;
  // the last flag serves the generator only
  /* verilator lint_off UNUSEDSIGNAL */
  rf_fft_item_t item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic items_busy;

  // read stage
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
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_grant;
  row_t [SLOTS-1:0] slot_rdata;
  logic [SLOTS-1:0] ret_valid;
  logic [1:0] tw_valid_q;
  logic [1:0] region_slot;
  logic [LANES-1:0] lane_on;
  logic [LANES-1:0] clear_mask;

  // operand buffer
  typedef struct packed {
    logic [1:0][ROW_W-1:0] dest_row;
    logic [1:0][1:0] dest_bank;
    logic set;
  } meta_t;

  logic [SLOTS-1:0] slot_push;
  row_t [SLOTS-1:0] slot_in;
  logic [SLOTS-1:0] slot_ready;
  row_t [SLOTS-1:0] slot_head;
  logic tw_ready;
  row_t tw_in;
  row_t tw_head;
  logic meta_valid;
  meta_t meta_in;
  meta_t meta_head;
  logic [BUF_W:0] buf_count;
  logic [SLOTS-1:0] slot_room;
  logic [SLOTS-1:0][BUF_W:0] slot_count;
  logic tw_room;
  logic [BUF_W:0] tw_count;
  logic meta_room;
  logic [BUF_W:0] meta_count;

  // issue
  logic head_ready;
  logic feed_needed;
  logic issue;
  logic issue_parity;
  logic pipes_ready;
  logic delay_w1;
  logic region_room;
  logic [3:0] region_held;
  row_t feed_row;
  logic feed_row_valid;
  desc_t desc_in;

  // write back
  logic desc_valid;
  logic desc_room;
  desc_t desc_head;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  logic rsp_take;
  logic wb_valid;
  desc_t wb_desc;
  rf_pkg::rf_cplx_t [LANES-1:0] wb_y0;
  rf_pkg::rf_cplx_t [LANES-1:0] wb_y1;
  row_t [1:0] wb_row;
  logic [1:0][LANES-1:0] wb_mask;
  logic dly_valid;
  logic [ROW_W-1:0] dly_row;
  logic [1:0] dly_bank;
  row_t dly_data;
  logic [LANES-1:0] dly_mask;
  logic [2:0] wr_valid;
  logic [2:0][ROW_W-1:0] wr_row;
  logic [2:0][1:0] wr_bank;
  logic [2:0][LANES-1:0] wr_mask;
  row_t [2:0] wr_data;

  // region
  logic half_valid;
  rf_pkg::rf_cplx_t half_data;
  logic rwr_push;
  region_req_t rwr_in;
  logic [$clog2(REGION_WRITES+1)-1:0] rwr_count;
  logic region_read_want;
  logic region_port_busy;
  logic region_read_fire;
  logic fill_valid;
  logic [1:0] fill_slot;
  logic fill_half;
  rf_pkg::rf_cplx_t [1:0] fill_data;

  // leaf port
  logic leaf_work_valid;
  logic leaf_urgent;
  logic leaf_write;
  logic [ROW_W-1:0] leaf_row;
  logic [LANES-1:0] leaf_mask;
  rf_pkg::rf_cplx_t leaf_data;
  logic leaf_grant;
  row_t leaf_rdata;
  logic leaf_hold_issue;

  // feeder
  logic feed_mem_valid;
  logic [ROW_W-1:0] feed_mem_row;
  logic feed_mem_grant;
  row_t feed_mem_rdata;
  logic feed_busy;

  // sequencer
  // one pass at a time, a command waits for the last write of the previous pass
  assign cmd_ready = state == ST_IDLE && !flush;
  assign start = state == ST_START && phase.kind != FFT_KIND_SKIP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step <= '0;
      done_valid <= 1'b0;
      cycle_odd <= 1'b0;
      phase <= '0;
    end else begin
      if (state == ST_PLAN) phase <= rf_fft_plan(cmd_q, step, LP);
      cycle_odd  <= !cycle_odd;
      done_valid <= 1'b0;
      if (flush) begin
        state <= ST_IDLE;
        step  <= '0;
      end else begin
        case (state)
          ST_IDLE: begin
            if (cmd_valid) begin
              state <= ST_PLAN;
              step  <= '0;
            end
          end
          ST_PLAN: state <= ST_START;
          ST_START: begin
            if (phase.kind == FFT_KIND_SKIP) begin
              state <= ST_IDLE;
              done_valid <= 1'b1;
            end else begin
              state <= ST_RUN;
            end
          end
          default: begin
            if (drained) begin
              if (phase.last) begin
                state <= ST_IDLE;
                done_valid <= 1'b1;
              end else begin
                state <= ST_PLAN;
                step  <= step + 1'b1;
              end
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) cmd_q <= cmd;
  end

  always_comb begin
    done = '0;
    done.tag = cmd_q.tag;
  end

  assign drained = !items_busy && !started_q && buf_count == '0 && desc_count == '0 &&
                   !wb_valid && !dly_valid && !feed_busy && !feed_row_valid &&
                   rwr_count == '0 && !half_valid && region_held == '0 && !region_port_busy;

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
  assign slot_valid = pend_work;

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
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    rf_fifo #(
        .data_t(row_t),
        .DEPTH (BUF)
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
      .data_t(meta_t),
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

  // issue
  always_comb begin
    feed_needed = 1'b0;
    for (int s = 0; s < SLOTS; s++) feed_needed |= phase.xsel[s] == FFT_X_FEED;
  end

  always_comb begin
    head_ready = meta_valid && pipe_phase && (tw_ready || !phase.tw_enable);
    for (int s = 0; s < SLOTS; s++) begin
      if (phase.slot[s].src inside {FFT_SLOT_WORK, FFT_SLOT_REGION}) head_ready &= slot_ready[s];
    end
  end
  assign issue_parity = !phase.parity || (cycle_odd != meta_head.set);
  assign pipes_ready = &(pass_ready | ~lane_on[P-1:0]);

  assign delay_w1 = phase.dest[0].enable && phase.dest[1].enable && !phase.dest[0].region &&
                    meta_head.dest_bank[0] == meta_head.dest_bank[1];
  assign region_room = !phase.dest[0].region || (32'(region_held) + 32'(rwr_count) < REGION_WRITES);

  assign issue = head_ready && (!feed_needed || feed_row_valid) && pipes_ready && issue_parity &&
                 region_room && !leaf_hold_issue;

  // only the source and swap fields of a slot matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rf_pkg::rf_cplx_t operand(rf_fft_xsel_e sel, rf_fft_slot_t slot, row_t data,
                                               row_t tw, row_t fed, rf_pkg::rf_f64_t scalar,
                                               int unsigned lane);
    case (sel)
      FFT_X_SLOT: begin
        if (slot.src == FFT_SLOT_CONST) return tw[lane];
        return data[1'(lane)^slot.swap];
      end
      FFT_X_FEED: return fed[lane];
      FFT_X_TWIDDLE: return tw[lane];
      FFT_X_SCALAR: return '{re: scalar, im: '0};
      default: return '0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < P; p++) begin : g_issue
    always_comb begin
      pass_req[p] = '0;
      pass_req[p].op = phase.op;
      if (phase.pair_in) begin
        pass_req[p].x0 = slot_head[p][0];
        pass_req[p].x1 = slot_head[p][LANES-1];
      end else begin
        pass_req[p].x0 =
            operand(phase.xsel[0], phase.slot[0], slot_head[0], tw_head, feed_row, phase.scalar, p);
        pass_req[p].x1 =
            operand(phase.xsel[1], phase.slot[1], slot_head[1], tw_head, feed_row, phase.scalar, p);
      end
      pass_req[p].x2 =
          operand(phase.xsel[2], phase.slot[2], slot_head[2], tw_head, feed_row, phase.scalar, p);
      pass_req[p].x3 =
          operand(phase.xsel[3], phase.slot[3], slot_head[3], tw_head, feed_row, phase.scalar, p);
    end
    assign pass_valid[p] = issue && lane_on[p];
  end

  always_comb begin
    desc_in.enable = {phase.dest[1].enable, phase.dest[0].enable};
    desc_in.row = meta_head.dest_row;
    desc_in.bank = meta_head.dest_bank;
    desc_in.delay = delay_w1;
  end

  rf_fifo #(
      .data_t(desc_t),
      .DEPTH (DESC_DEPTH)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(issue),
      .in_ready(desc_room),
      .in_data(desc_in),
      .out_valid(desc_valid),
      .out_ready(rsp_take),
      .out_data(desc_head),
      .count(desc_count)
  );

  // write back, one cycle after the response
  assign pass_back = rsp_valid[0] && !rsp_leaf[0];
  assign rsp_take  = pass_back && pass_drop == '0 && desc_valid;

  // results of operations issued before a flush are dropped by count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_inflight <= '0;
      pass_drop <= '0;
    end else begin
      pass_inflight <= pass_inflight + 5'(issue) - 5'(pass_back);
      if (flush) pass_drop <= pass_inflight + 5'(issue) - 5'(pass_back);
      else if (pass_back && pass_drop != '0) pass_drop <= pass_drop - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid  <= 1'b0;
      dly_valid <= 1'b0;
    end else if (flush) begin
      wb_valid  <= 1'b0;
      dly_valid <= 1'b0;
    end else begin
      wb_valid  <= rsp_take;
      dly_valid <= wb_valid && wb_desc.enable[1] && wb_desc.delay;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      wb_desc <= desc_head;
      for (int p = 0; p < LANES; p++) begin
        wb_y0[p] <= (p < P) ? rsp[(P==2)?p : 0].y0 : '0;
        wb_y1[p] <= (p < P) ? rsp[(P==2)?p : 0].y1 : '0;
      end
    end
    if (wb_valid) begin
      dly_row  <= wb_desc.row[1];
      dly_bank <= wb_desc.bank[1];
      dly_data <= wb_row[1];
      dly_mask <= wb_mask[1];
    end
  end

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      if (phase.pair_out) begin
        wb_row[d] = '0;
        wb_row[d][0] = wb_y0[d];
        wb_row[d][LANES-1] = wb_y1[d];
        wb_mask[d] = '1;
      end else begin
        for (int p = 0; p < LANES; p++) begin
          wb_row[d][p] = phase.dest[d].take_y1 ? wb_y1[1'(p) ^ phase.dest[d].swap] :
                                                 wb_y0[1'(p) ^ phase.dest[d].swap];
        end
        wb_mask[d] = phase.one_lane ? (phase.dest[d].swap ? LANES'(2) : LANES'(1)) : lane_on;
      end
    end
  end

  assign wr_valid[0] = wb_valid && wb_desc.enable[0] && !phase.dest[0].region;
  assign wr_valid[1] = wb_valid && wb_desc.enable[1] && !wb_desc.delay;
  assign wr_valid[2] = dly_valid;
  assign wr_row = {dly_row, wb_desc.row[1], wb_desc.row[0]};
  assign wr_bank = {dly_bank, wb_desc.bank[1], wb_desc.bank[0]};
  assign wr_mask = {dly_mask, wb_mask[1], wb_mask[0]};
  assign wr_data = {dly_data, wb_row[1], wb_row[0]};

  // work memory
  rf_fft_mem #(
      .CFG(CFG)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_row(wr_row),
      .wr_bank(wr_bank),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .slot_valid(slot_valid),
      .slot_write(clear_phase),
      .slot_row(item.row),
      .slot_bank(item.bank),
      .slot_mask(clear_mask),
      .slot_grant(slot_grant),
      .slot_rdata(slot_rdata),
      .feed_valid(feed_mem_valid),
      .feed_row(feed_mem_row),
      .feed_grant(feed_mem_grant),
      .feed_rdata(feed_mem_rdata),
      .leaf_valid(leaf_work_valid),
      .leaf_urgent(leaf_urgent),
      .leaf_write(leaf_write),
      .leaf_row(leaf_row),
      .leaf_mask(leaf_mask),
      .leaf_data(leaf_data),
      .leaf_grant(leaf_grant),
      .leaf_rdata(leaf_rdata)
  );

  // iterative unit and coefficient streams
  rf_fft_feed #(
      .CFG(CFG),
      .dreq_t(dreq_t),
      .drsp_t(drsp_t),
      .coef_t(coef_t)
  ) u_feed (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .phase(phase),
      .busy(feed_busy),
      .mem_valid(feed_mem_valid),
      .mem_row(feed_mem_row),
      .mem_grant(feed_mem_grant),
      .mem_rdata(feed_mem_rdata),
      .div_valid(div_valid),
      .div_ready(div_ready),
      .div_req(div_req),
      .div_rsp_valid(div_rsp_valid),
      .div_rsp(div_rsp),
      .coef_in_valid(coef_in_valid),
      .coef_in_ready(coef_in_ready),
      .coef_in(coef_in),
      .coef_out_valid(coef_out_valid),
      .coef_out_ready(coef_out_ready),
      .coef_out(coef_out),
      .row_valid(feed_row_valid),
      .row_ready(issue && feed_needed),
      .row_data(feed_row)
  );

  // region writes: whole 256-bit rows, two entries
  always_comb begin
    rwr_in = '0;
    rwr_in.write = 1'b1;
    if (P == 2) begin
      rwr_in.row   = rf_pkg::RF_RADDR_W'(wb_desc.row[0]);
      rwr_in.wdata = wb_row[0];
    end else begin
      rwr_in.row   = rf_pkg::RF_RADDR_W'(wb_desc.row[0] >> 1);
      rwr_in.wdata = {wb_row[0][0], half_data};
    end
  end
  assign rwr_push = wb_valid && wb_desc.enable[0] && phase.dest[0].region &&
                    (P == 2 || wb_desc.row[0][0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid  <= 1'b0;
      region_held <= '0;
    end else if (flush) begin
      half_valid  <= 1'b0;
      region_held <= '0;
    end else begin
      if (wb_valid && phase.dest[0].region && P == 1) half_valid <= !wb_desc.row[0][0];
      region_held <= region_held + 4'(issue && phase.dest[0].region) -
                     4'(wb_valid && phase.dest[0].region);
    end
  end

  always_ff @(posedge clk) begin
    if (wb_valid && !wb_desc.row[0][0]) half_data <= wb_row[0][0];
  end

  rf_fft_ports #(
      .CFG(CFG),
      .leaf_req_t(leaf_req_t),
      .region_req_t(region_req_t),
      .region_rsp_t(region_rsp_t),
      .WRITE_DEPTH(REGION_WRITES)
  ) u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .leaf_mem_valid(leaf_mem_valid),
      .leaf_mem_ready(leaf_mem_ready),
      .leaf_mem_req(leaf_mem_req),
      .leaf_mem_rsp_valid(leaf_mem_rsp_valid),
      .leaf_mem_rsp(leaf_mem_rsp),
      .region_req_valid(region_req_valid),
      .region_req_ready(region_req_ready),
      .region_req(region_req),
      .region_rsp_valid(region_rsp_valid),
      .region_rsp(region_rsp),
      .mem_valid(leaf_work_valid),
      .mem_urgent(leaf_urgent),
      .mem_write(leaf_write),
      .mem_row(leaf_row),
      .mem_mask(leaf_mask),
      .mem_data(leaf_data),
      .mem_grant(leaf_grant),
      .mem_rdata(leaf_rdata),
      .hold_issue(leaf_hold_issue),
      .read_valid(region_read_want),
      .read_row(rf_pkg::RF_RADDR_W'(item.row[region_slot] >> (1 - LP))),
      .read_slot(region_slot),
      .read_half(item.row[region_slot][0]),
      .read_fire(region_read_fire),
      .write_push(rwr_push),
      .write_req(rwr_in),
      .write_count(rwr_count),
      .port_busy(region_port_busy),
      .fill_valid(fill_valid),
      .fill_slot(fill_slot),
      .fill_half(fill_half),
      .fill_data(fill_data)
  );

`ifndef SYNTHESIS
  // A second result row that shares a bank with the first is written a cycle
  // late. The next item's rows then have the other low row bit, so they never
  // meet the late write. Aligned bases guarantee it, checked here.
  logic delay_prev_q;
  logic [1:0] delay_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_prev_q <= 1'b0;
      delay_bank_q <= '0;
    end else begin
      delay_prev_q <= issue && delay_w1 && !flush;
      delay_bank_q <= meta_head.dest_bank[1];
    end
  end

  a_late_write_clear :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    issue && delay_prev_q |->
      (!phase.dest[0].enable || phase.dest[0].region ||
       meta_head.dest_bank[0] != delay_bank_q) &&
      (!phase.dest[1].enable || delay_w1 || meta_head.dest_bank[1] != delay_bank_q));
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    cmd_valid && !cmd_ready |=> cmd_valid);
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
  end
  a_desc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(desc_count) < DESC_DEPTH);
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pass_back && pass_drop == '0 |-> desc_valid);
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> desc_room);
  for (genvar p = 1; p < P; p++) begin : g_rsp_check
    a_pipes_together :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[p] && !rsp_leaf[p] |-> rsp_valid[0] && !rsp_leaf[0]);
  end
`endif

endmodule
