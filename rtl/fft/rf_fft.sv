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
    parameter type coef_t = rf_pkg::rf_coef_beat_t,
    parameter type f64_t = rf_pkg::rf_f64_beat_t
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
    output coef_t coef_out,
    // binary64 stream
    input logic f64_in_valid,
    output logic f64_in_ready,
    input f64_t f64_in
);

  import rf_fft_pkg::*;

  localparam int unsigned P = CFG.fp_pipes;
  localparam int unsigned LP = (P == 2) ? 1 : 0;
  localparam int unsigned DESC_DEPTH = rf_pkg::RF_FPU_LATENCY + 5;
  localparam int unsigned REGION_WRITES = 4;
  localparam int unsigned QUERIES = SLOTS + 1;
  // pipe results drain within a pipe latency of a flush, the divider within two operations
  localparam int unsigned FLUSH_CYCLES = 2 * (rf_fp_pkg::RF_FP_DIV_STEPS + 3) + 4;

  typedef rf_pkg::rf_cplx_t [LANES-1:0] row_t;

  // sequencer
  rf_fft_phase_t phase;
  logic load;
  logic start;
  logic [7:0] phase_tag;
  logic phase_mark;
  logic seq_queued;
  logic seq_live;
  logic live_hit;
  logic seq_done_valid;
  logic [7:0] seq_done_tag;
  logic seq_done_flagged;
  logic front_done;
  logic drained;
  logic cycle_odd;

  // read stage and operand buffer, the item's write-back fields travel in the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  rf_fft_item_t item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic front_busy;
  logic pipe_phase;
  logic clear_phase;
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_hit;
  logic [SLOTS-1:0] slot_grant;
  row_t [SLOTS-1:0] slot_rdata;
  logic [1:0] region_slot;
  logic [P-1:0] lane_on;
  logic [LANES-1:0] clear_mask;
  logic [SLOTS-1:0] slot_ready;
  row_t [SLOTS-1:0] slot_head;
  logic tw_ready;
  row_t tw_head;
  logic meta_valid;
  rf_fft_meta_t meta_head;

  // issue
  logic head_ready;
  logic feed_needed;
  logic issue;
  logic issue_parity;
  logic pipes_ready;
  logic delay_w1;
  logic late_q;
  logic [1:0] late_bank_q;
  logic late_clash;
  logic region_room;
  logic [3:0] region_held;
  row_t feed_row;
  logic feed_row_valid;
  rf_fft_desc_t desc_in;

  // pending writes and write back
  logic desc_valid;
  logic desc_room;
  rf_fft_desc_t desc_head;
  logic desc_older;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  logic [QUERIES-1:0] query_all;
  logic [QUERIES-1:0][ROW_W-1:0] query_row;
  logic [QUERIES-1:0] query_hit;
  logic rsp_take;
  logic [2:0] wr_valid;
  logic [2:0][ROW_W-1:0] wr_row;
  logic [2:0][1:0] wr_bank;
  logic [2:0][LANES-1:0] wr_mask;
  row_t [2:0] wr_data;
  logic [2:0] wb_pend_valid;
  logic [2:0] wb_pend_older;
  logic [2:0][ROW_W-1:0] wb_pend_row;
  logic wb_busy;
  logic wb_dropping;
  logic wb_done_valid;
  logic [7:0] wb_done_tag;

  // region
  logic rwr_push;
  region_req_t rwr_in;
  logic region_back;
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
  logic leaf_block;

  // feeder
  logic feed_mem_valid;
  logic [ROW_W-1:0] feed_mem_row;
  logic feed_mem_grant;
  row_t feed_mem_rdata;
  logic feed_busy;
  logic feed_dropping;
  logic feed_flag;

  // sequencer
  rf_fft_seq #(
      .LP(LP),
      .cmd_t(cmd_t)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .front_done(front_done),
      .drained(drained),
      .phase(phase),
      .load(load),
      .start(start),
      .tag(phase_tag),
      .mark(phase_mark),
      .queued(seq_queued),
      .busy(seq_live),
      .done_valid(seq_done_valid),
      .done_tag(seq_done_tag),
      .done_flagged(seq_done_flagged)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_odd <= 1'b0;
    else cycle_odd <= !cycle_odd;
  end

  // passes complete in issue order, from the sequencer or from their last write
  assign done_valid = seq_done_valid || wb_done_valid;

  always_comb begin
    done = '0;
    done.tag = seq_done_valid ? seq_done_tag : wb_done_tag;
    done.flag = seq_done_valid && seq_done_flagged && feed_flag;
  end

  assign front_done = !front_busy && !feed_busy && !feed_row_valid;

  assign pipe_phase  = phase.kind == FFT_KIND_PIPE;
  assign clear_phase = phase.kind == FFT_KIND_CLEAR;

  for (genvar p = 0; p < P; p++) begin : g_lane_on
    assign lane_on[p] = p == 0 || !phase.one_lane;
  end
  assign drained = front_done && desc_count == '0 && !wb_busy && rwr_count == '0 &&
                   region_held == '0 && !region_port_busy;

  rf_fft_front #(
      .CFG(CFG)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .phase(phase),
      .cycle_odd(cycle_odd),
      .busy(front_busy),
      .item(item),
      .slot_valid(slot_valid),
      .slot_hit(slot_hit),
      .slot_grant(slot_grant),
      .slot_rdata(slot_rdata),
      .clear_mask(clear_mask),
      .leaf_urgent(leaf_urgent),
      .region_read_want(region_read_want),
      .region_slot(region_slot),
      .region_read_fire(region_read_fire),
      .fill_valid(fill_valid),
      .fill_slot(fill_slot),
      .fill_half(fill_half),
      .fill_data(fill_data),
      .tw_req_valid(tw_req_valid),
      .tw_index(tw_index),
      .tw_data(tw_data),
      .issue(issue),
      .slot_ready(slot_ready),
      .slot_head(slot_head),
      .tw_ready(tw_ready),
      .tw_head(tw_head),
      .meta_valid(meta_valid),
      .meta_head(meta_head)
  );

  // issue
  always_comb begin
    feed_needed = 1'b0;
    for (int s = 0; s < SLOTS; s++) feed_needed |= phase.xsel[s] inside {FFT_X_FEED, FFT_X_MERGE};
  end

  always_comb begin
    head_ready = meta_valid && pipe_phase && (tw_ready || !phase.tw_enable);
    for (int s = 0; s < SLOTS; s++) begin
      if (phase.slot[s].src inside {FFT_SLOT_WORK, FFT_SLOT_REGION}) head_ready &= slot_ready[s];
    end
  end
  assign issue_parity = !phase.parity || (cycle_odd != meta_head.set);
  assign pipes_ready = &(pass_ready | ~lane_on);

  assign delay_w1 = phase.dest[0].enable && phase.dest[1].enable && !phase.dest[0].region &&
                    meta_head.dest_bank[0] == meta_head.dest_bank[1];
  assign region_room = !phase.dest[0].region || (32'(region_held) + 32'(rwr_count) < REGION_WRITES);

  // A late second-row write of the item issued last cycle lands together with
  // this item's writes. Within a phase aligned bases keep them apart, across
  // phases the item waits a cycle when they share a bank.
  assign late_clash = late_q &&
      ((phase.dest[0].enable && !phase.dest[0].region && meta_head.dest_bank[0] == late_bank_q) ||
       (phase.dest[1].enable && !delay_w1 && meta_head.dest_bank[1] == late_bank_q));

  assign issue = head_ready && (!feed_needed || feed_row_valid) && pipes_ready && issue_parity &&
                 region_room && !leaf_hold_issue && !late_clash && desc_room && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
      late_bank_q <= '0;
    end else begin
      late_q <= issue && delay_w1;
      late_bank_q <= meta_head.dest_bank[1];
    end
  end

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
      FFT_X_MERGE: return '{re: data[1'(lane)^slot.swap].re, im: fed[lane].im};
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

  // every issued item carries its write-back fields, so the next phase can start behind it
  always_comb begin
    desc_in.enable = {phase.dest[1].enable, phase.dest[0].enable};
    desc_in.row = meta_head.dest_row;
    desc_in.bank = meta_head.dest_bank;
    desc_in.delay = delay_w1;
    desc_in.region = phase.dest[0].region;
    desc_in.pair_out = phase.pair_out;
    desc_in.one_lane = phase.one_lane;
    desc_in.take_y1 = {phase.dest[1].take_y1, phase.dest[0].take_y1};
    desc_in.swap = {phase.dest[1].swap, phase.dest[0].swap};
    desc_in.mark = meta_head.last && phase_mark;
    desc_in.tag = phase_tag;
  end

  // pending writes, row checks for the operand slots and the leaf port
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      query_all[s] = 1'b0;
      query_row[s] = item.row[s];
    end
    query_all[SLOTS] = 1'b1;
    query_row[SLOTS] = leaf_row;
    slot_hit = query_hit[SLOTS-1:0];
  end

  rf_fft_track #(
      .DEPTH  (DESC_DEPTH),
      .QUERIES(QUERIES),
      .EXTRA  (3)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push(issue),
      .room(desc_room),
      .push_desc(desc_in),
      .head_valid(desc_valid),
      .pop(rsp_take),
      .head(desc_head),
      .head_older(desc_older),
      .count(desc_count),
      .age(load),
      .extra_valid(wb_pend_valid),
      .extra_older(wb_pend_older),
      .extra_row(wb_pend_row),
      .query_all(query_all),
      .query_row(query_row),
      .query_hit(query_hit)
  );

  // rows the current phase may still write, the issued ones are also tracked
  function automatic logic in_rows(logic [ROW_W-1:0] row, logic [ROW_W-1:0] base,
                                   logic [COUNT_W:0] rows);
    return row >= (base >> LP) && (COUNT_W + 1)'(row) < (COUNT_W + 1)'(base >> LP) + rows;
  endfunction

  always_comb begin
    live_hit = 1'b0;
    if (phase.dest[0].enable && !phase.dest[0].region &&
        in_rows(leaf_row, phase.dest[0].base, {phase.count, 1'b0})) begin
      live_hit = 1'b1;
    end
    if (phase.dest[1].enable && in_rows(leaf_row, phase.dest[1].base, {phase.count, 1'b0})) begin
      live_hit = 1'b1;
    end
    if (clear_phase && in_rows(leaf_row, phase.slot[0].base, {1'b0, phase.count})) live_hit = 1'b1;
  end

  // the leaf port waits for queued passes and for rows with a pending write, and
  // a leaf write also waits for the running phase, which may still read the row
  assign leaf_block = seq_queued || (seq_live && (live_hit || leaf_write)) || query_hit[SLOTS];

  rf_fft_wb #(
      .CFG(CFG),
      .rsp_t(rsp_t),
      .region_req_t(region_req_t)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .age(load),
      .issue(issue),
      .rsp_valid(rsp_valid),
      .rsp_leaf(rsp_leaf),
      .rsp(rsp),
      .desc_valid(desc_valid),
      .desc_head(desc_head),
      .desc_older(desc_older),
      .take(rsp_take),
      .wr_valid(wr_valid),
      .wr_row(wr_row),
      .wr_bank(wr_bank),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .pend_valid(wb_pend_valid),
      .pend_older(wb_pend_older),
      .pend_row(wb_pend_row),
      .region_push(rwr_push),
      .region_write(rwr_in),
      .region_back(region_back),
      .busy(wb_busy),
      .dropping(wb_dropping),
      .done_valid(wb_done_valid),
      .done_tag(wb_done_tag)
  );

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
      .coef_t(coef_t),
      .f64_t(f64_t)
  ) u_feed (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .phase(phase),
      .busy(feed_busy),
      .dropping(feed_dropping),
      .flag(feed_flag),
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
      .f64_in_valid(f64_in_valid),
      .f64_in_ready(f64_in_ready),
      .f64_in(f64_in),
      .row_valid(feed_row_valid),
      .row_ready(issue && feed_needed),
      .row_data(feed_row)
  );

  // region results counted from issue until they leave for the region port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) region_held <= '0;
    else if (flush) region_held <= '0;
    else region_held <= region_held + 4'(issue && phase.dest[0].region) - 4'(region_back);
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
      .mem_block(leaf_block),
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
  // completions against a record of accepted tags
  localparam int unsigned TAGS = 8;
  logic [TAGS-1:0][7:0] accepted_tag;
  logic [$clog2(TAGS)-1:0] accept_index;
  logic [$clog2(TAGS)-1:0] done_index;
  logic [$clog2(TAGS):0] open_passes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_index <= '0;
      done_index <= '0;
      open_passes <= '0;
    end else if (flush) begin
      accept_index <= '0;
      done_index <= '0;
      open_passes <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        accepted_tag[accept_index] <= cmd.tag;
        accept_index <= accept_index + 1'b1;
      end
      if (done_valid) done_index <= done_index + 1'b1;
      open_passes <= open_passes + $bits(open_passes)'(cmd_valid && cmd_ready) -
                     $bits(open_passes)'(done_valid);
    end
  end

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_valid |-> open_passes != '0 && done.tag == accepted_tag[done_index]);
  a_one_done_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_done_valid && wb_done_valid));
  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(open_passes) < TAGS);
  a_no_pending_leaf :
  assert property (@(posedge clk) disable iff (!rst_n)
    leaf_grant |-> !query_hit[SLOTS] && !seq_queued && !(seq_live && (live_hit || leaf_write)));
  a_late_write_clear :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    issue && late_q |->
      (!phase.dest[0].enable || phase.dest[0].region ||
       meta_head.dest_bank[0] != late_bank_q) &&
      (!phase.dest[1].enable || delay_w1 || meta_head.dest_bank[1] != late_bank_q));
  a_desc_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(desc_count) <= rf_pkg::RF_FPU_LATENCY + 1);
  a_front_before_load :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> front_done);
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush |=> !done_valid && pass_valid == '0 && !front_busy && desc_count == '0);
  logic [6:0] since_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_flush <= '1;
    else if (flush) since_flush <= '0;
    else if (since_flush != '1) since_flush <= since_flush + 1'b1;
  end

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(since_flush) >= FLUSH_CYCLES |-> !wb_dropping && !feed_dropping);
`endif

endmodule
