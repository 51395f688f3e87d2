module rf_formal_hostq #(
  parameter rf_pkg::rf_cfg_t CFG = '{sampler_lanes: 1, fp_pipes: 1, key_slots: 1, max_logn: 9}
) (
  input logic clk,
  input logic rst_n,

  // host register writes
  input logic [rf_pkg::RF_LITE_ADDR_W-1:0] s_axil_awaddr,
  input logic s_axil_awvalid,
  input logic [rf_pkg::RF_LITE_DATA_W-1:0] s_axil_wdata,
  input logic s_axil_wvalid,
  input logic const_wr_ready,
  input logic const_valid,
  input logic wipe_done,
  input logic [rf_pkg::rf_regions(CFG)-1:0] region_max_key,
  input logic [rf_pkg::rf_regions(CFG)-1:0] zeroize_hold,
  input logic engine_idle,

  // sequencer choices
  input logic [2:0] take,
  input logic [2:0] finish,
  input rf_pkg::rf_status_e done_status,

  // DMA choices
  input logic rd_cmd_ready,
  input logic rd_addr_go,
  input logic rd_beat_go,
  input logic [rf_pkg::RF_AXI_DATA_W-1:0] rd_data,
  input logic rd_err,
  input logic wr_cmd_ready,
  input logic wr_addr_go,
  input logic wr_beat_ready,
  input logic wr_resp_go,
  input logic wr_resp_err,
  input logic fault_valid
);

  import rf_pkg::*;

  localparam int unsigned CONTEXTS = 3;
  localparam int unsigned QUEUES = RF_QUEUES;
  localparam int unsigned INDEX_W = $clog2(RF_RING_ENTRIES);
  localparam int unsigned DESC_BEATS = $bits(rf_desc_t) / RF_AXI_DATA_W;
  localparam int unsigned CPL_FIFO = 4;
`ifdef RF_FORMAL_ALL_QUEUES
  localparam int unsigned ACTIVE_QUEUES = RF_QUEUES;
`else
  localparam int unsigned ACTIVE_QUEUES = 2;
`endif

  typedef logic [INDEX_W-1:0] index_t;

  logic [CONTEXTS-1:0] job_valid;
  logic [CONTEXTS-1:0] job_ready;
  rf_job_t job[CONTEXTS];
  logic abort_valid;
  logic [1:0] abort_queue;
  logic [5:0] abort_index;
  logic done_valid;
  logic done_ready;
  rf_job_done_t done;
  logic [CONTEXTS-1:0] ctx_busy;
  logic rd_cmd_valid;
  rf_dma_cmd_t rd_cmd;
  logic rd_beat_valid;
  logic rd_beat_ready;
  rf_dma_rbeat_t rd_beat;
  logic fetch_addr_issued;
  logic wr_cmd_valid;
  rf_dma_cmd_t wr_cmd;
  logic wr_beat_valid;
  rf_dma_wbeat_t wr_beat;
  logic wr_resp_valid;
  rf_dma_wresp_t wr_resp;
  logic cpl_addr_issued;
  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic const_wr_valid;
  logic [RF_CONST_ADDR_W-1:0] const_wr_addr;
  logic [31:0] const_wr_data;
  logic const_rd_valid;
  logic [RF_CONST_ADDR_W-1:0] const_rd_addr;
  logic const_set;
  logic const_lock;
  logic [15:0] restart_limit;
  logic [15:0] keygen_limit;
  logic [31:0] dma_timeout;
  logic dispatch_enable;
  logic fault;
  logic irq;
  logic rd_cmd_ready_gated;
  logic wr_cmd_ready_gated;
  logic wr_beat_ready_gated;

  rf_hostq #(
    .CFG(CFG)
  ) u_hostq (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(3'b000),
    .s_axil_wstrb(4'hF),
    .s_axil_arprot(3'b000),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(1'b1),
    .s_axil_araddr('0),
    .s_axil_arvalid(1'b0),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(1'b1),
    .const_wr_valid(const_wr_valid),
    .const_wr_ready(const_wr_ready),
    .const_wr_addr(const_wr_addr),
    .const_wr_data(const_wr_data),
    .const_wr_err(1'b0),
    .const_rd_valid(const_rd_valid),
    .const_rd_ready(1'b1),
    .const_rd_addr(const_rd_addr),
    .const_rd_data('0),
    .const_rd_err(1'b0),
    .const_set(const_set),
    .const_valid(const_valid),
    .const_lock(const_lock),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job(job),
    .abort_valid(abort_valid),
    .abort_queue(abort_queue),
    .abort_index(abort_index),
    .done_valid(done_valid),
    .done_ready(done_ready),
    .done(done),
    .ctx_busy(ctx_busy),
    .engine_idle(engine_idle),
    .wipe_done(wipe_done),
    .region_max_key(region_max_key),
    .zeroize_hold(zeroize_hold),
    .restart_limit(restart_limit),
    .keygen_limit(keygen_limit),
    .dma_timeout(dma_timeout),
    .dispatch_enable(dispatch_enable),
    .fault(fault),
    .rd_cmd_valid(rd_cmd_valid),
    .rd_cmd_ready(rd_cmd_ready_gated),
    .rd_cmd(rd_cmd),
    .rd_beat_valid(rd_beat_valid),
    .rd_beat_ready(rd_beat_ready),
    .rd_beat(rd_beat),
    .fetch_addr_issued(fetch_addr_issued),
    .wr_cmd_valid(wr_cmd_valid),
    .wr_cmd_ready(wr_cmd_ready_gated),
    .wr_cmd(wr_cmd),
    .wr_beat_valid(wr_beat_valid),
    .wr_beat_ready(wr_beat_ready_gated),
    .wr_beat(wr_beat),
    .wr_resp_valid(wr_resp_valid),
    .wr_resp(wr_resp),
    .cpl_addr_issued(cpl_addr_issued),
    .fault_valid(fault_valid),
    .fault_channel(RF_CH_AR),
    .fault_addr('0),
    .fault_client(2'd0),
    .irq(irq)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // register writes go to the control and abort registers and to queues 0 and 1 only,
  // and every descriptor field except the opcode reads as zero, to shorten the solver runs
  logic [15:0] queue_offset;

  assign queue_offset = s_axil_awaddr - RF_REG_QUEUE_BASE;

  always_comb begin
    if (s_axil_awvalid) begin
      assume (s_axil_awaddr == RF_REG_CTRL || s_axil_awaddr == RF_REG_ABORT ||
        (s_axil_awaddr >= RF_REG_QUEUE_BASE && queue_offset < 16'(ACTIVE_QUEUES) * RF_REG_QUEUE_STRIDE &&
         (queue_offset[4:0] == RF_REG_Q_TAIL[4:0] || queue_offset[4:0] == RF_REG_Q_ENABLE[4:0])));
    end
    assume (rd_data[RF_AXI_DATA_W-1:8] == '0);
  end

  // descriptor read channel: command, address, then the beats of one descriptor
  typedef enum logic [1:0] {
    RD_IDLE,
    RD_ADDR,
    RD_BEATS
  } rd_state_e;

  rd_state_e rd_state;
  logic [$clog2(DESC_BEATS)-1:0] rd_count;

  assign rd_cmd_ready_gated = (rd_state == RD_IDLE) && rd_cmd_ready;
  assign fetch_addr_issued = (rd_state == RD_ADDR) && rd_addr_go;
  assign rd_beat_valid = (rd_state == RD_BEATS) && rd_beat_go;
  assign rd_beat = '{data: rd_data, bytes: 5'd16, last: (rd_count == DESC_BEATS - 1), err: rd_err};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state <= RD_IDLE;
      rd_count <= '0;
    end else begin
      unique case (rd_state)
        RD_IDLE: if (rd_cmd_valid && rd_cmd_ready_gated) rd_state <= RD_ADDR;
        RD_ADDR: begin
          if (rd_addr_go) begin
            rd_state <= RD_BEATS;
            rd_count <= '0;
          end
        end
        RD_BEATS: begin
          if (rd_beat_go) begin
            rd_count <= rd_count + 1'b1;
            if (rd_count == DESC_BEATS - 1) rd_state <= RD_IDLE;
          end
        end
        default: rd_state <= RD_IDLE;
      endcase
    end
  end

  // completion write channel: command, address, one beat, response
  typedef enum logic [1:0] {
    WR_IDLE,
    WR_ADDR,
    WR_BEAT,
    WR_RESP
  } wr_state_e;

  wr_state_e wr_state;
  rf_cpl_t beat_entry;
  logic [7:0] sent_queue;
  logic [7:0] sent_index;

  assign wr_cmd_ready_gated = (wr_state == WR_IDLE) && wr_cmd_ready;
  assign cpl_addr_issued = (wr_state == WR_ADDR) && wr_addr_go;
  assign wr_beat_ready_gated = (wr_state == WR_BEAT) && wr_beat_ready;
  assign wr_resp_valid = (wr_state == WR_RESP) && wr_resp_go;
  assign wr_resp = '{err: wr_resp_err};
  assign beat_entry = rf_cpl_t'(wr_beat.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state <= WR_IDLE;
      sent_queue <= '0;
      sent_index <= '0;
    end else begin
      unique case (wr_state)
        WR_IDLE: if (wr_cmd_valid && wr_cmd_ready_gated) wr_state <= WR_ADDR;
        WR_ADDR: if (wr_addr_go) wr_state <= WR_BEAT;
        WR_BEAT: begin
          if (wr_beat_valid) begin
            wr_state <= WR_RESP;
            sent_queue <= beat_entry.queue_id;
            sent_index <= beat_entry.index;
          end
        end
        WR_RESP: if (wr_resp_go) wr_state <= WR_IDLE;
        default: wr_state <= WR_IDLE;
      endcase
    end
  end

  // abstract sequencer, one job per context, finished after any delay
  logic [CONTEXTS-1:0] held;
  logic [CONTEXTS-1:0] held_keygen;
  logic [CONTEXTS-1:0] finished;
  logic [1:0] held_queue[CONTEXTS];
  index_t held_index[CONTEXTS];
  logic presenting;
  logic [1:0] present_ctx;
  logic [1:0] next_ctx;
  logic any_finished;

  assign ctx_busy = held;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    assign job_ready[c] = !held[c] && take[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held[c] <= 1'b0;
        finished[c] <= 1'b0;
        held_queue[c] <= '0;
        held_index[c] <= '0;
        held_keygen[c] <= 1'b0;
      end else begin
        if (job_valid[c] && job_ready[c]) begin
          held[c] <= 1'b1;
          held_keygen[c] <= job[c].desc.opcode == RF_OP_KEYGEN;
          held_queue[c] <= job[c].queue_id;
          held_index[c] <= job[c].index;
        end
        if (held[c] && finish[c]) finished[c] <= 1'b1;
        if (done_valid && done_ready && present_ctx == 2'(c)) begin
          held[c] <= 1'b0;
          finished[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    next_ctx = '0;
    any_finished = 1'b0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (finished[c]) begin
        next_ctx = 2'(c);
        any_finished = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presenting <= 1'b0;
      present_ctx <= '0;
    end else if (presenting) begin
      if (done_ready) presenting <= 1'b0;
    end else if (any_finished) begin
      presenting <= 1'b1;
      present_ctx <= next_ctx;
    end
  end

  assign done_valid = presenting;

  always_comb begin
    done = '0;
    done.status = done_status;
    done.queue_id = held_queue[present_ctx];
    done.index = held_index[present_ctx];
    // the top tag bit marks a KEYGEN entry
    done.tag = {held_keygen[present_ctx], 31'(held_index[present_ctx])};
  end

  // the master passes no write response from the fault on, and no read beat once the fault is
  // recorded and the fetch is cancelled, as rf_dma proves
  logic fault_seen_q;
  logic fetch_waiting_q;
  logic writer_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_seen_q <= 1'b0;
      fetch_waiting_q <= 1'b0;
      writer_waiting_q <= 1'b0;
    end else begin
      fault_seen_q <= fault_seen_q || fault_valid;
      fetch_waiting_q <= u_hostq.fault_seen && !rd_cmd_valid;
      writer_waiting_q <= u_hostq.fault_seen && !wr_cmd_valid && !wr_beat_valid;
    end
  end

  always_comb begin
    if (fault_seen_q) assume (!rd_beat_go);
    if (fault_seen_q || fault_valid) assume (!wr_resp_go);
  end

  // after a fault IDLE follows the sequencer alone, and the fetch and the writer wait for nothing
  always_comb begin
    if (started && rst_n) begin
      if (u_hostq.fault_seen) assert (u_hostq.status_idle == engine_idle);
      if (fetch_waiting_q) assert (u_hostq.fetch_idle);
      if (writer_waiting_q) assert (!u_hostq.cpl_active);
    end
  end

  // ghost index of the next completion per queue
  index_t cpl_next[QUEUES];
  logic ring_ok;

  assign ring_ok = wr_resp_valid && !wr_resp.err;

  for (genvar q = 0; q < QUEUES; q++) begin : g_ghost
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) cpl_next[q] <= '0;
      else if (ring_ok && sent_queue == 8'(q)) cpl_next[q] <= cpl_next[q] + 1'b1;
    end
  end

  function automatic logic outstanding(logic [1:0] queue, index_t index);
    return index_t'(index - cpl_next[queue]) < index_t'(CPL_FIFO + 2);
  endfunction

  // checks
  always_comb begin
    if (started && rst_n) begin
      if (ring_ok) begin
        assert (sent_queue < 8'(QUEUES));
        assert (sent_index == 8'(cpl_next[sent_queue[1:0]]));
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (job_valid[c] && job_ready[c]) begin
          assert (outstanding(job[c].queue_id, job[c].index));
          // the queue's previous job may hand its entry over in this cycle
          for (int other = 0; other < CONTEXTS; other++) begin
            assert (!(held[other] && held_queue[other] == job[c].queue_id &&
                      !(done_valid && done_ready && present_ctx == 2'(other))));
          end
        end
      end
      if (done_valid && done_ready) assert (outstanding(done.queue_id, done.index));
    end
  end

  // KEYGEN jobs through the contexts and the completion writer
  logic sent_keygen;
  logic [QUEUES-1:0] keygen_waited;

  for (genvar q = 0; q < QUEUES; q++) begin : g_keygen_wait
    rf_desc_t head;

    assign head = rf_desc_t'(u_hostq.head_desc[q]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) keygen_waited[q] <= 1'b0;
      else if (u_hostq.load_held[q] && head.opcode == RF_OP_KEYGEN) keygen_waited[q] <= 1'b1;
      else if (job_valid[0] && job_ready[0] && job[0].queue_id == 2'(q)) keygen_waited[q] <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent_keygen <= 1'b0;
    else if (wr_state == WR_BEAT && wr_beat_valid) sent_keygen <= beat_entry.tag[31];
  end

`ifndef RF_FORMAL_WRAP
  // a completion of every open queue, a second one of a queue, and an abort that meets a held job
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      for (int q = 0; q < ACTIVE_QUEUES; q++) cover (ring_ok && sent_queue == 8'(q));
      cover (ring_ok && sent_index == 8'd1);
      cover (ring_ok && sent_queue == 8'd1 && cpl_next[0] == index_t'(1));
      cover (u_hostq.fault_seen && engine_idle && u_hostq.status_idle && wr_state == WR_RESP);
      cover (job_valid[0] && job_ready[0] && job[0].desc.opcode == RF_OP_KEYGEN && keygen_waited[job[0].queue_id]);
      cover (ring_ok && sent_keygen);
      for (int c = 0; c < CONTEXTS; c++) begin
        cover (abort_valid && held[c] && !finished[c] && abort_queue == held_queue[c] &&
          abort_index == 6'(held_index[c]));
      end
    end
  end
`else
  // every fetch fails and the ring takes nothing, so the completion FIFO fills and wraps
  always_comb begin
    assume (rd_err);
    assume (!wr_cmd_ready);
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) cover (u_hostq.u_cpl.u_fifo.push && u_hostq.u_cpl.u_fifo.wr_ptr == 2'd3);
  end
`endif

endmodule
