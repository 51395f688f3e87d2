module rf_fft_seq #(
    parameter int unsigned LP = 1,
    parameter type cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter int unsigned CMD_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    // pass commands
    input logic cmd_valid,
    output logic cmd_ready,
    input cmd_t cmd,
    // engine state
    input logic front_done,
    input logic drained,
    // current phase
    output rf_fft_pkg::rf_fft_phase_t phase,
    output logic load,
    output logic start,
    output logic [7:0] tag,
    output logic mark,
    output logic queued,
    output logic busy,
    // completion of a pass that ends on an empty engine
    output logic done_valid,
    output logic [7:0] done_tag,
    output logic done_flagged
);

  import rf_fft_pkg::*;

  logic queue_valid;
  logic queue_pop;
  logic queue_push;
  logic bypass;
  logic queue_room;
  cmd_t queue_head;
  logic [$clog2(CMD_DEPTH+1)-1:0] queue_count;

  logic plan_valid;
  rf_fft_phase_t plan;
  logic [7:0] plan_tag;
  logic [STEP_W-1:0] plan_step;
  rf_fft_phase_t plan_next;
  logic plan_take;

  logic live;
  logic starting;
  logic retire;
  logic chain_now;
  logic chain_next;

  // command queue
  assign cmd_ready = queue_room && !flush;

  rf_fifo #(
      .data_t(cmd_t),
      .DEPTH (CMD_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(queue_push),
      .in_ready(queue_room),
      .in_data(cmd),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_head),
      .count(queue_count)
  );

  // planner, one phase ahead of the engine; a command meeting an empty queue is planned at once
  assign bypass = cmd_valid && cmd_ready && !queue_valid && (!plan_valid || load);
  assign plan_next = rf_fft_plan(bypass ? cmd : queue_head, plan_step, LP);
  assign plan_take = bypass || (queue_valid && (!plan_valid || load));
  assign queue_push = cmd_valid && cmd_ready && !(bypass && plan_next.last);
  assign queue_pop = !bypass && plan_take && plan_next.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
      plan_step <= '0;
    end else if (flush) begin
      plan_valid <= 1'b0;
      plan_step <= '0;
    end else begin
      if (load) plan_valid <= 1'b0;
      if (plan_take) begin
        plan_valid <= 1'b1;
        plan_step  <= plan_next.last ? '0 : plan_step + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (plan_take) begin
      plan <= plan_next;
      plan_tag <= bypass ? cmd.tag : queue_head.tag;
    end
  end

  // phase start and retirement
  assign chain_now = rf_fft_chainable(phase);
  assign chain_next = rf_fft_chainable(plan);
  assign retire = live && !starting && front_done && (chain_now || drained);
  assign load = plan_valid && (!live || retire) && (chain_next || drained) && !flush;
  assign start = starting && phase.kind != FFT_KIND_SKIP;
  assign mark = phase.last && chain_now;
  assign queued = queue_valid || plan_valid;
  assign busy = live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      starting <= 1'b0;
      done_valid <= 1'b0;
      done_tag <= '0;
      done_flagged <= 1'b0;
      phase <= '0;
      tag <= '0;
    end else if (flush) begin
      live <= 1'b0;
      starting <= 1'b0;
      done_valid <= 1'b0;
      done_tag <= '0;
      done_flagged <= 1'b0;
      phase <= '0;
      tag <= '0;
    end else begin
      starting <= load;
      done_valid <= retire && phase.last && !chain_now;
      if (retire) done_tag <= tag;
      if (retire) done_flagged <= rf_fft_flagged(phase);
      if (retire) live <= 1'b0;
      if (load) begin
        live  <= 1'b1;
        phase <= plan;
        tag   <= plan_tag;
      end
    end
  end

`ifndef SYNTHESIS
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    cmd_valid && !cmd_ready |=> cmd_valid);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= CMD_DEPTH);
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !live || retire);
  a_start_front :
  assert property (@(posedge clk) disable iff (!rst_n) starting |-> live);
`endif

endmodule
