module rf_formal_hostq_sva #(
  parameter int unsigned CONTEXTS = 3
) (
  input logic clk,
  input logic rst_n,
  input logic [CONTEXTS-1:0] job_valid,
  input logic [CONTEXTS-1:0] job_ready,
  input rf_pkg::rf_job_t job[CONTEXTS],
  input logic done_valid,
  input logic done_ready,
  // verilator lint_off UNUSEDSIGNAL
  // the checks look at the queue and index of each entry only
  input rf_pkg::rf_job_done_t done,
  input logic wr_beat_valid,
  input logic wr_beat_ready,
  input rf_pkg::rf_dma_wbeat_t wr_beat,
  // verilator lint_on UNUSEDSIGNAL
  input logic wr_resp_valid,
  input rf_pkg::rf_dma_wresp_t wr_resp
);

  import rf_pkg::*;

  localparam int unsigned QUEUES = RF_QUEUES;
  localparam int unsigned INDEX_W = $clog2(RF_RING_ENTRIES);
  localparam int unsigned WINDOW = 6;

  typedef logic [INDEX_W-1:0] index_t;

  // entry of the completion write in flight
  // verilator lint_off UNUSEDSIGNAL
  rf_cpl_t beat_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic [7:0] sent_queue;
  logic [7:0] sent_index;
  logic ring_ok;

  assign beat_entry = rf_cpl_t'(wr_beat.data);
  assign ring_ok = wr_resp_valid && !wr_resp.err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_queue <= '0;
      sent_index <= '0;
    end else if (wr_beat_valid && wr_beat_ready) begin
      sent_queue <= beat_entry.queue_id;
      sent_index <= beat_entry.index;
    end
  end

  // next completion index and running job per queue
  index_t cpl_next[QUEUES];
  logic [QUEUES-1:0] in_flight;
  logic [QUEUES-1:0] dispatched;
  logic [QUEUES-1:0] finished;

  always_comb begin
    dispatched = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (job_valid[c] && job_ready[c]) dispatched[job[c].queue_id] = 1'b1;
    end
    finished = '0;
    if (done_valid && done_ready) finished[done.queue_id] = 1'b1;
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cpl_next[q] <= '0;
        in_flight[q] <= 1'b0;
      end else begin
        if (ring_ok && sent_queue == 8'(q)) cpl_next[q] <= cpl_next[q] + 1'b1;
        if (dispatched[q]) in_flight[q] <= 1'b1;
        else if (finished[q]) in_flight[q] <= 1'b0;
      end
    end
  end

  function automatic logic outstanding(logic [1:0] queue, index_t index);
    return index_t'(index - cpl_next[queue]) < index_t'(WINDOW);
  endfunction

  a_cpl_order: assert property (@(posedge clk) disable iff (!rst_n)
    ring_ok |-> sent_queue < 8'(QUEUES) && sent_index == 8'(cpl_next[sent_queue[1:0]]));
  a_done_not_written: assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_ready |-> outstanding(done.queue_id, done.index));
  a_done_dispatched: assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_ready |-> in_flight[done.queue_id]);
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    a_job_not_written: assert property (@(posedge clk) disable iff (!rst_n)
      job_valid[c] && job_ready[c] |-> outstanding(job[c].queue_id, job[c].index));
    a_one_per_queue: assert property (@(posedge clk) disable iff (!rst_n)
      job_valid[c] && job_ready[c] |-> !in_flight[job[c].queue_id] || finished[job[c].queue_id]);
  end

endmodule
