module tb_rf_hostq;
  import rf_pkg::*;

  localparam int unsigned QUEUES = RF_QUEUES;
  localparam int unsigned CONTEXTS = 3;
  localparam int unsigned RD = RF_DMA_RD_CLIENTS;
  localparam int unsigned WR = RF_DMA_WR_CLIENTS;
  localparam int unsigned ID_W = RF_AXI_ID_W;
  localparam int unsigned DATA_W = RF_AXI_DATA_W;
  localparam longint unsigned RING_BASE = 64'h0000_0010_0000_0000;
  localparam longint unsigned CPL_BASE = 64'h0000_0020_0000_0000;
  localparam longint unsigned UNSET = 64'hffff_ffff_ffff_ffff;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 30) $fatal(1, "too many errors");
  endfunction

  // AXI4-Lite
  logic [15:0] lite_awaddr;
  logic [2:0] lite_awprot;
  logic lite_awvalid;
  logic lite_awready;
  logic [31:0] lite_wdata;
  logic [3:0] lite_wstrb;
  logic lite_wvalid;
  logic lite_wready;
  logic [1:0] lite_bresp;
  logic lite_bvalid;
  logic lite_bready;
  logic [15:0] lite_araddr;
  logic [2:0] lite_arprot;
  logic lite_arvalid;
  logic lite_arready;
  logic [31:0] lite_rdata;
  logic [1:0] lite_rresp;
  logic lite_rvalid;
  logic lite_rready;

  // constant store model
  logic const_wr_valid;
  logic const_wr_ready;
  logic [RF_CONST_ADDR_W-1:0] const_wr_addr;
  logic [31:0] const_wr_data;
  logic const_wr_err;
  logic const_rd_valid;
  logic const_rd_ready;
  logic [RF_CONST_ADDR_W-1:0] const_rd_addr;
  logic [31:0] const_rd_data;
  logic const_rd_err;
  logic const_set;
  logic const_valid;
  logic const_lock;

  // sequencer model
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
  logic engine_idle;
  logic wipe_done;
  logic [rf_regions(RF_CFG_DEFAULT)-1:0] region_max_key;
  logic [rf_regions(RF_CFG_DEFAULT)-1:0] zeroize_hold;
  logic [15:0] restart_limit;
  logic [15:0] keygen_limit;
  logic [31:0] dma_timeout;
  logic dispatch_enable;
  logic fault;
  logic irq;

  // DMA clients
  logic [RD-1:0] rd_cmd_valid;
  logic [RD-1:0] rd_cmd_ready;
  rf_dma_cmd_t rd_cmd[RD];
  logic [RD-1:0] rd_beat_valid;
  logic [RD-1:0] rd_beat_ready;
  rf_dma_rbeat_t rd_beat[RD];
  logic [WR-1:0] wr_cmd_valid;
  logic [WR-1:0] wr_cmd_ready;
  rf_dma_cmd_t wr_cmd[WR];
  logic [WR-1:0] wr_beat_valid;
  logic [WR-1:0] wr_beat_ready;
  rf_dma_wbeat_t wr_beat[WR];
  logic [WR-1:0] wr_resp_valid;
  rf_dma_wresp_t wr_resp[WR];
  logic [RD-1:0] rd_addr_issued;
  logic [WR-1:0] wr_addr_issued;
  logic fault_due;
  logic fault_valid;
  rf_axi_ch_e fault_channel;
  logic [63:0] fault_addr;
  logic [1:0] fault_client;

  // AXI4
  logic [ID_W-1:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [ID_W-1:0] arid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  rf_hostq u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awaddr(lite_awaddr),
    .s_axil_awprot(lite_awprot),
    .s_axil_wstrb(lite_wstrb),
    .s_axil_arprot(lite_arprot),
    .s_axil_awvalid(lite_awvalid),
    .s_axil_awready(lite_awready),
    .s_axil_wdata(lite_wdata),
    .s_axil_wvalid(lite_wvalid),
    .s_axil_wready(lite_wready),
    .s_axil_bresp(lite_bresp),
    .s_axil_bvalid(lite_bvalid),
    .s_axil_bready(lite_bready),
    .s_axil_araddr(lite_araddr),
    .s_axil_arvalid(lite_arvalid),
    .s_axil_arready(lite_arready),
    .s_axil_rdata(lite_rdata),
    .s_axil_rresp(lite_rresp),
    .s_axil_rvalid(lite_rvalid),
    .s_axil_rready(lite_rready),
    .const_wr_valid(const_wr_valid),
    .const_wr_ready(const_wr_ready),
    .const_wr_addr(const_wr_addr),
    .const_wr_data(const_wr_data),
    .const_wr_err(const_wr_err),
    .const_rd_valid(const_rd_valid),
    .const_rd_ready(const_rd_ready),
    .const_rd_addr(const_rd_addr),
    .const_rd_data(const_rd_data),
    .const_rd_err(const_rd_err),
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
    .rd_cmd_valid(rd_cmd_valid[RF_DMA_HOST]),
    .rd_cmd_ready(rd_cmd_ready[RF_DMA_HOST]),
    .rd_cmd(rd_cmd[RF_DMA_HOST]),
    .rd_beat_valid(rd_beat_valid[RF_DMA_HOST]),
    .rd_beat_ready(rd_beat_ready[RF_DMA_HOST]),
    .rd_beat(rd_beat[RF_DMA_HOST]),
    .fetch_addr_issued(rd_addr_issued[RF_DMA_HOST]),
    .wr_cmd_valid(wr_cmd_valid[RF_DMA_HOST]),
    .wr_cmd_ready(wr_cmd_ready[RF_DMA_HOST]),
    .wr_cmd(wr_cmd[RF_DMA_HOST]),
    .wr_beat_valid(wr_beat_valid[RF_DMA_HOST]),
    .wr_beat_ready(wr_beat_ready[RF_DMA_HOST]),
    .wr_beat(wr_beat[RF_DMA_HOST]),
    .wr_resp_valid(wr_resp_valid[RF_DMA_HOST]),
    .wr_resp(wr_resp[RF_DMA_HOST]),
    .cpl_addr_issued(wr_addr_issued[RF_DMA_HOST]),
    .fault_valid(fault_valid),
    .fault_channel(fault_channel),
    .fault_addr(fault_addr),
    .fault_client(fault_client),
    .irq(irq)
  );

  // other DMA clients, quiet unless a test drives them
  logic [RD-1:0] client_rd_valid = '0;
  rf_dma_cmd_t client_rd_cmd[RD];
  logic [WR-1:0] client_wr_valid = '0;
  rf_dma_cmd_t client_wr_cmd[WR];
  logic [WR-1:0] client_beat_valid = '0;
  rf_dma_wbeat_t client_beat[WR];

  for (genvar c = 1; c < RD; c++) begin : g_rd_client
    assign rd_cmd_valid[c] = client_rd_valid[c];
    assign rd_cmd[c] = client_rd_cmd[c];
    assign rd_beat_ready[c] = 1'b1;
  end
  for (genvar c = 1; c < WR; c++) begin : g_wr_client
    assign wr_cmd_valid[c] = client_wr_valid[c];
    assign wr_cmd[c] = client_wr_cmd[c];
    assign wr_beat_valid[c] = client_beat_valid[c];
    assign wr_beat[c] = client_beat[c];
  end

  rf_dma u_dma (
    .clk(clk),
    .rst_n(rst_n),
    .timeout(dma_timeout),
    .rd_cmd_valid(rd_cmd_valid),
    .rd_cmd_ready(rd_cmd_ready),
    .rd_cmd(rd_cmd),
    .rd_beat_valid(rd_beat_valid),
    .rd_beat_ready(rd_beat_ready),
    .rd_beat(rd_beat),
    .wr_cmd_valid(wr_cmd_valid),
    .wr_cmd_ready(wr_cmd_ready),
    .wr_cmd(wr_cmd),
    .wr_beat_valid(wr_beat_valid),
    .wr_beat_ready(wr_beat_ready),
    .wr_beat(wr_beat),
    .wr_resp_valid(wr_resp_valid),
    .wr_resp(wr_resp),
    .rd_addr_issued(rd_addr_issued),
    .wr_addr_issued(wr_addr_issued),
    .fault_due(fault_due),
    .fault_valid(fault_valid),
    .fault_channel(fault_channel),
    .fault_addr(fault_addr),
    .fault_client(fault_client),
    .m_axi_awid(awid),
    .m_axi_awaddr(awaddr),
    .m_axi_awlen(awlen),
    .m_axi_awsize(awsize),
    .m_axi_awburst(awburst),
    .m_axi_awlock(awlock),
    .m_axi_awcache(awcache),
    .m_axi_awprot(awprot),
    .m_axi_awvalid(awvalid),
    .m_axi_awready(awready),
    .m_axi_wdata(wdata),
    .m_axi_wstrb(wstrb),
    .m_axi_wlast(wlast),
    .m_axi_wvalid(wvalid),
    .m_axi_wready(wready),
    .m_axi_bid(bid),
    .m_axi_bresp(bresp),
    .m_axi_bvalid(bvalid),
    .m_axi_bready(bready),
    .m_axi_arid(arid),
    .m_axi_araddr(araddr),
    .m_axi_arlen(arlen),
    .m_axi_arsize(arsize),
    .m_axi_arburst(arburst),
    .m_axi_arlock(arlock),
    .m_axi_arcache(arcache),
    .m_axi_arprot(arprot),
    .m_axi_arvalid(arvalid),
    .m_axi_arready(arready),
    .m_axi_rid(rid),
    .m_axi_rdata(rdata),
    .m_axi_rresp(rresp),
    .m_axi_rlast(rlast),
    .m_axi_rvalid(rvalid),
    .m_axi_rready(rready)
  );

  rf_tb_axi_mem #(
    .ADDR_W(64),
    .DATA_W(DATA_W),
    .ID_W  (ID_W)
  ) u_mem (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awid(awid),
    .s_axi_awaddr(awaddr),
    .s_axi_awlen(awlen),
    .s_axi_awsize(awsize),
    .s_axi_awburst(awburst),
    .s_axi_awlock(awlock),
    .s_axi_awcache(awcache),
    .s_axi_awprot(awprot),
    .s_axi_awvalid(awvalid),
    .s_axi_awready(awready),
    .s_axi_wdata(wdata),
    .s_axi_wstrb(wstrb),
    .s_axi_wlast(wlast),
    .s_axi_wvalid(wvalid),
    .s_axi_wready(wready),
    .s_axi_bid(bid),
    .s_axi_bresp(bresp),
    .s_axi_bvalid(bvalid),
    .s_axi_bready(bready),
    .s_axi_arid(arid),
    .s_axi_araddr(araddr),
    .s_axi_arlen(arlen),
    .s_axi_arsize(arsize),
    .s_axi_arburst(arburst),
    .s_axi_arlock(arlock),
    .s_axi_arcache(arcache),
    .s_axi_arprot(arprot),
    .s_axi_arvalid(arvalid),
    .s_axi_arready(arready),
    .s_axi_rid(rid),
    .s_axi_rdata(rdata),
    .s_axi_rresp(rresp),
    .s_axi_rlast(rlast),
    .s_axi_rvalid(rvalid),
    .s_axi_rready(rready)
  );

  rf_tb_axil_master u_lite (
    .clk(clk),
    .rst_n(rst_n),
    .m_axil_awaddr(lite_awaddr),
    .m_axil_awprot(lite_awprot),
    .m_axil_awvalid(lite_awvalid),
    .m_axil_awready(lite_awready),
    .m_axil_wdata(lite_wdata),
    .m_axil_wstrb(lite_wstrb),
    .m_axil_wvalid(lite_wvalid),
    .m_axil_wready(lite_wready),
    .m_axil_bresp(lite_bresp),
    .m_axil_bvalid(lite_bvalid),
    .m_axil_bready(lite_bready),
    .m_axil_araddr(lite_araddr),
    .m_axil_arprot(lite_arprot),
    .m_axil_arvalid(lite_arvalid),
    .m_axil_arready(lite_arready),
    .m_axil_rdata(lite_rdata),
    .m_axil_rresp(lite_rresp),
    .m_axil_rvalid(lite_rvalid),
    .m_axil_rready(lite_rready)
  );

  // constant store: a small word array, locked as the lock input says
  logic [31:0] const_words[RF_CONST_PAGES << RF_CONST_WORD_W];
  logic const_coin;
  int unsigned const_writes = 0;

  assign const_wr_ready = const_coin;
  assign const_rd_ready = const_coin;
  assign const_wr_err = const_lock;
  assign const_rd_err = const_lock;
  assign const_rd_data = const_words[const_rd_addr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      const_valid <= 1'b0;
      const_coin <= 1'b0;
    end else begin
      const_coin <= ($urandom_range(2, 0) == 0);
      if (const_wr_valid && const_wr_ready && !const_lock) begin
        const_words[const_wr_addr] <= const_wr_data;
        const_writes <= const_writes + 1;
      end
      if (const_set) const_valid <= 1'b1;
      else if (const_wr_valid && const_wr_ready && !const_lock) const_valid <= 1'b0;
    end
  end

  // per-descriptor record, keyed by queue and posting sequence
  typedef struct {
    rf_desc_t desc;
    int unsigned index;
    bit fetch_error;
    longint unsigned t_ar;
    longint unsigned t_full;
    longint unsigned t_disp;
    longint unsigned t_land;
    longint unsigned t_aw;
    longint unsigned t_resp;
    longint unsigned t_done;
    bit dispatched;
    bit abort_sent;
    bit done_seen;
    rf_status_e model_status;
    logic [15:0] model_restarts;
    bit written;
  } rec_t;

  rec_t rec[longint];
  int unsigned posted[QUEUES];
  int unsigned consumed[QUEUES];
  int unsigned seq_at_index[QUEUES][64];
  int unsigned hw_written[QUEUES];
  int unsigned dispatch_log_queue[$];
  int unsigned dispatch_log_ctx[$];
  bit check_priority;
  int unsigned completions;
  int unsigned max_cpl_backlog;
  int unsigned cycle_checks;

  function automatic longint key(int unsigned queue, int unsigned seq);
    return (longint'(queue) << 32) | longint'(seq);
  endfunction

  function automatic int unsigned context_for(rf_opcode_e opcode);
    case (opcode)
      RF_OP_VERIFY: return 1;
      RF_OP_ZEROIZE: return 2;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned queue_of(longint unsigned addr);
    return int'((addr - RING_BASE) >> 12);
  endfunction

  function automatic void reset_records();
    rec.delete();
    for (int q = 0; q < QUEUES; q++) begin
      posted[q] = 0;
      consumed[q] = 0;
      hw_written[q] = 0;
      for (int i = 0; i < 64; i++) seq_at_index[q][i] = 0;
    end
    dispatch_log_queue.delete();
    dispatch_log_ctx.delete();
    for (int c = 0; c < CONTEXTS; c++) begin
      turn[c] = 0;
      used[c] = 0;
    end
    for (int q = 0; q < QUEUES; q++) next_seq[q] = 0;
  endfunction

  // arbitration model, valid while no descriptor completes without dispatch
  bit weighted_mode;
  logic [7:0] weight_of[QUEUES];
  int unsigned turn[CONTEXTS];
  int unsigned used[CONTEXTS];
  int unsigned next_seq[QUEUES];
  int unsigned picks_checked;
  int unsigned weight_holds;

  // a job leaves flight in the cycle its entry enters the completion FIFO
  function automatic bit finished_by_now(int unsigned q, int unsigned seq);
    longint k;
    k = key(q, seq);
    if (!rec.exists(k)) return 1'b0;
    if (rec[k].t_done != UNSET && rec[k].t_done <= cycle) return 1'b1;
    return done_valid && done_ready && done.queue_id == 2'(q) && seq_at_index[q][done.index] == seq;
  endfunction

  function automatic bit candidate(int unsigned p, int unsigned c);
    longint pk;
    pk = key(p, next_seq[p]);
    if (!rec.exists(pk) || next_seq[p] >= posted[p]) return 1'b0;
    if (rec[pk].t_full == UNSET || rec[pk].t_full >= cycle) return 1'b0;
    if (context_for(rec[pk].desc.opcode) != c) return 1'b0;
    if (next_seq[p] > 0 && rec[key(p, next_seq[p] - 1)].dispatched && !finished_by_now(p, next_seq[p] - 1))
      return 1'b0;
    if (c == 0 && rec[pk].desc.opcode == RF_OP_LOAD_KEY && zeroize_hold != '0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void check_pick(int unsigned q, int unsigned c);
    int unsigned expect_q;
    bit found;
    int unsigned w;
    found = 1'b0;
    expect_q = 0;
    if (!candidate(q, c)) fail($sformatf("queue %0d dispatched to context %0d but the model sees no candidate", q, c));
    w = (weight_of[turn[c]] == 0) ? 1 : weight_of[turn[c]];
    if (!weighted_mode) begin
      for (int p = QUEUES - 1; p >= 0; p--) if (candidate(p, c)) begin expect_q = p; found = 1'b1; end
    end else if (candidate(turn[c], c) && used[c] < w) begin
      expect_q = turn[c];
      found = 1'b1;
    end else begin
      for (int step = QUEUES; step >= 1; step--) begin
        if (candidate((turn[c] + step) % QUEUES, c)) begin
          expect_q = (turn[c] + step) % QUEUES;
          found = 1'b1;
        end
      end
    end
    if (found && expect_q != q)
      fail($sformatf("context %0d went to queue %0d, the %s model picks %0d", c, q,
                     weighted_mode ? "weighted" : "strict", expect_q));
    if (weighted_mode) begin
      if (q == turn[c] && used[c] > 0 && used[c] < w) begin
        for (int p = 0; p < QUEUES; p++) if (p != q && candidate(p, c)) begin weight_holds++; break; end
      end
      if (q == turn[c] && used[c] < w) used[c]++;
      else begin
        turn[c] = q;
        used[c] = 1;
      end
    end
    picks_checked++;
  endfunction

  // monitors: fetch, dispatch, completion write, abort landing
  int unsigned doorbells_in_fetch;
  int unsigned aborts_meeting_write;
  int unsigned local_completions;
  int unsigned dispatches_at_finish;
  int unsigned fetch_q[$];
  longint unsigned fetch_rlast;
  longint unsigned fetch_latency_min;
  longint unsigned fetch_latency_max;
  int unsigned fetch_seq[$];
  longint unsigned slot_aw[256];
  int unsigned last_slot;
  logic [15:0] lite_aw_seen;
  logic [31:0] lite_w_seen;
  logic lite_b_prev;
  logic ar_held;
  logic aw_held;

  // an address still waiting from the cycle before is not new
  always @(posedge clk) begin
    ar_held <= rst_n && arvalid && !arready;
    aw_held <= rst_n && awvalid && !awready;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_q.delete();
      fetch_seq.delete();
      lite_b_prev <= 1'b0;
    end else begin
      // fetch command, first cycle of the address, address handshake, last beat
      if (rd_cmd_valid[0] && rd_cmd_ready[0]) begin
        int unsigned q;
        int unsigned index;
        q = queue_of(rd_cmd[0].addr);
        index = int'(rd_cmd[0].addr[11:6]);
        fetch_q.push_back(q);
        fetch_seq.push_back(seq_at_index[q][index]);
        if (!rec.exists(key(q, seq_at_index[q][index])))
          fail($sformatf("fetch of queue %0d index %0d that was never posted", q, index));
        if (rd_cmd[0].len != 64) fail("descriptor fetch is not 64 bytes");
      end
      if (arvalid && !ar_held && arid == 0) begin
        if (fetch_q.size() == 0) fail("descriptor read address with no fetch");
        else rec[key(fetch_q[$], fetch_seq[$])].t_ar = cycle;
      end
      if (arvalid && arready && arid == 0 && fetch_q.size() == 0) fail("descriptor read handshake with no fetch");
      if (rvalid && rready && rlast && rid == 0) fetch_rlast = cycle;
      if (rd_beat_valid[0] && rd_beat_ready[0] && rd_beat[0].last) begin
        if (cycle > fetch_rlast + 5) fail($sformatf("descriptor complete %0d cycles after its last R beat", cycle - fetch_rlast + 1));
        if (cycle - fetch_rlast > fetch_latency_max) fetch_latency_max = cycle - fetch_rlast;
        if (cycle - fetch_rlast < fetch_latency_min) fetch_latency_min = cycle - fetch_rlast;
        rec[key(fetch_q[0], fetch_seq[0])].t_full = cycle;
        void'(fetch_q.pop_front());
        void'(fetch_seq.pop_front());
      end

      // dispatch
      for (int c = 0; c < CONTEXTS; c++) begin
        if (job_valid[c] && job_ready[c]) begin
          int unsigned q;
          longint k;
          q = job[c].queue_id;
          k = key(q, seq_at_index[q][job[c].index]);
          if (!rec.exists(k)) begin
            fail("dispatch of an unknown descriptor");
          end else begin
            if (rec[k].dispatched) fail($sformatf("queue %0d index %0d dispatched twice", q, job[c].index));
            if (job[c].desc != rec[k].desc) fail($sformatf("queue %0d index %0d: job descriptor differs", q, job[c].index));
            if (context_for(rec[k].desc.opcode) != c) fail("descriptor sent to the wrong context");
            if (rec[k].fetch_error) fail("descriptor with a fetch error dispatched");
            if (rec[k].t_full == UNSET || rec[k].t_full >= cycle) fail("dispatch before the fetch completed");
            if (seq_at_index[q][job[c].index] > 0 && rec[key(q, seq_at_index[q][job[c].index] - 1)].dispatched &&
                !finished_by_now(q, seq_at_index[q][job[c].index] - 1))
              fail($sformatf("queue %0d index %0d dispatched before the previous entry entered the FIFO", q,
                             job[c].index));
            if (check_priority) check_pick(q, c);
            if (done_valid && done_ready && done.queue_id == 2'(q)) dispatches_at_finish++;
            rec[k].dispatched = 1'b1;
            rec[k].t_disp = cycle;
            next_seq[q] = seq_at_index[q][job[c].index] + 1;
            dispatch_log_queue.push_back(q);
            dispatch_log_ctx.push_back(c);
          end
        end
      end

      // completion writes, attributed through the entry already in memory
      if (awvalid && !aw_held && awid == 0) slot_aw[(awaddr - CPL_BASE) >> 4] = cycle;
      if (awvalid && awready && awid == 0) last_slot = int'((awaddr - CPL_BASE) >> 4);
      if (wr_resp_valid[0]) begin
        rf_cpl_t entry;
        int unsigned slot;
        longint k;
        slot = last_slot;
        for (int b = 0; b < 16; b++) entry[8*b+:8] = u_mem.read_byte(CPL_BASE + 64'(16 * slot + b));
        k = key(entry.queue_id, hw_written[entry.queue_id]);
        if (!wr_resp[0].err) begin
          if (!rec.exists(k)) begin
            fail("completion written for nothing posted");
          end else begin
            rec[k].t_aw = slot_aw[slot];
            rec[k].t_resp = cycle;
            hw_written[entry.queue_id]++;
          end
        end
      end

      // a register write lands in the cycle its response rises
      if (lite_awvalid && lite_awready) lite_aw_seen <= lite_awaddr;
      if (lite_wvalid && lite_wready) lite_w_seen <= lite_wdata;
      lite_b_prev <= lite_bvalid;
      if (lite_bvalid && !lite_b_prev && lite_aw_seen >= RF_REG_QUEUE_BASE &&
          lite_aw_seen < RF_REG_QUEUE_BASE + 16'(QUEUES) * RF_REG_QUEUE_STRIDE &&
          lite_aw_seen[4:0] == RF_REG_Q_TAIL[4:0] && fetch_q.size() != 0 &&
          fetch_q[0] == int'((lite_aw_seen - RF_REG_QUEUE_BASE) >> 5))
        doorbells_in_fetch++;
      if (u_dut.u_regs.abort_write && u_dut.u_regs.abort_meets_write) aborts_meeting_write++;
      if (lite_bvalid && !lite_b_prev && lite_aw_seen == RF_REG_ABORT) begin
        int unsigned q;
        int unsigned index;
        longint k;
        q = lite_w_seen[9:8];
        index = lite_w_seen[5:0];
        k = key(q, seq_at_index[q][index]);
        if (rec.exists(k) && seq_at_index[q][index] >= hw_written[q] && rec[k].t_land == UNSET &&
            seq_at_index[q][index] < posted[q])
          rec[k].t_land = cycle;
      end

      // a head completed after an abort enters the FIFO no earlier than ta
      if (u_dut.local_fire && !u_dut.head_err[u_dut.local_pick]) begin
        int unsigned q;
        longint unsigned seq;
        longint unsigned ta;
        q = u_dut.local_pick;
        seq = seq_at_index[q][u_dut.head_index[q]];
        ta = rec[key(q, seq)].t_land;
        if (rec[key(q, seq)].t_full + 1 > ta) ta = rec[key(q, seq)].t_full + 1;
        if (seq > 0 && rec[key(q, seq - 1)].dispatched && rec[key(q, seq - 1)].t_done + 1 > ta)
          ta = rec[key(q, seq - 1)].t_done + 1;
        if (rec[key(q, seq)].t_land == UNSET || cycle < ta)
          fail($sformatf("queue %0d index %0d completed in its head buffer at %0d, before ta %0d", q,
                         u_dut.head_index[q], cycle, ta));
        local_completions++;
      end
    end
  end

  // sequencer model: each context takes a job after a random delay, runs it for the
  // cycles its descriptor asks and completes it with the status it asks
  logic [CONTEXTS-1:0] held;
  logic [CONTEXTS-1:0] formed;
  logic [CONTEXTS-1:0] abort_hit;
  rf_job_t held_job[CONTEXTS];
  int unsigned remaining[CONTEXTS];
  rf_job_done_t result[CONTEXTS];
  int unsigned ready_pct;
  int unsigned presenting;
  bit model_stall;

  assign ctx_busy = held;
  assign engine_idle = (held == '0) && !done_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      formed <= '0;
      abort_hit <= '0;
      job_ready <= '0;
      done_valid <= 1'b0;
      done <= '0;
      presenting = 0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (job_valid[c] && job_ready[c]) begin
          held[c] <= 1'b1;
          formed[c] <= 1'b0;
          abort_hit[c] <= 1'b0;
          held_job[c] <= job[c];
          remaining[c] <= job[c].desc.reserved[31:0];
        end else if (held[c] && !formed[c]) begin
          bit hit;
          hit = abort_valid && abort_queue == held_job[c].queue_id && abort_index == held_job[c].index &&
            held_job[c].desc.opcode != RF_OP_ZEROIZE;
          if (hit) begin
            abort_hit[c] <= 1'b1;
            if (remaining[c] > 3) remaining[c] <= 3;
          end
          if (remaining[c] <= 1) begin
            rf_status_e status;
            status = rf_status_e'(held_job[c].desc.reserved[35:32]);
            formed[c] <= 1'b1;
            result[c].status <= (abort_hit[c] || hit) ? RF_ST_ABORTED : status;
            result[c].restarts <= held_job[c].desc.reserved[51:36];
            result[c].queue_id <= held_job[c].queue_id;
            result[c].index <= held_job[c].index;
            result[c].tag <= held_job[c].desc.tag;
          end else if (!(hit && remaining[c] > 3)) begin
            remaining[c] <= remaining[c] - 1;
          end
        end
        job_ready[c] <= !held[c] && !(job_valid[c] && job_ready[c]) && ($urandom_range(99, 0) < ready_pct);
      end

      // one completion port, held last_wait taken
      if (done_valid && done_ready) begin
        held[presenting] <= 1'b0;
        formed[presenting] <= 1'b0;
        done_valid <= 1'b0;
        rec[key(done.queue_id, seq_at_index[done.queue_id][done.index])].done_seen = 1'b1;
        rec[key(done.queue_id, seq_at_index[done.queue_id][done.index])].t_done = cycle;
        rec[key(done.queue_id, seq_at_index[done.queue_id][done.index])].model_status = done.status;
        rec[key(done.queue_id, seq_at_index[done.queue_id][done.index])].model_restarts = done.restarts;
      end else if (!done_valid && !model_stall) begin
        for (int c = CONTEXTS - 1; c >= 0; c--) begin
          if (formed[c] && held[c]) begin
            presenting = c;
          end
        end
        if (formed[presenting] && held[presenting]) begin
          done_valid <= 1'b1;
          done <= result[presenting];
        end
      end
    end
  end

  // firmware side
  bit consume_enabled;
  int unsigned cpl_read;

  task automatic lite_write(logic [15:0] addr, logic [31:0] data);
    u_lite.write_ok(addr, data);
  endtask

  task automatic lite_read(logic [15:0] addr, output logic [31:0] data);
    u_lite.read_ok(addr, data);
  endtask

  task automatic lite_expect(logic [15:0] addr, logic [31:0] want, logic [31:0] mask = '1);
    logic [31:0] data;
    lite_read(addr, data);
    if ((data & mask) != (want & mask))
      fail($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, want, mask));
  endtask

  function automatic rf_desc_t make_desc(rf_opcode_e opcode, int unsigned duration, rf_status_e status);
    rf_desc_t desc;
    desc = '0;
    desc.opcode = opcode;
    desc.logn = 8'd9;
    desc.slot = 8'($urandom_range(1, 0));
    desc.tag = $urandom();
    desc.msg_addr = {$urandom(), $urandom()};
    desc.key_addr = {$urandom(), $urandom()};
    desc.sig_addr = {$urandom(), $urandom()};
    desc.msg_len = $urandom();
    desc.reserved[31:0] = duration;
    desc.reserved[35:32] = status;
    desc.reserved[51:36] = 16'($urandom());
    return desc;
  endfunction

  function automatic rf_desc_t random_desc(int unsigned max_duration);
    rf_opcode_e opcode;
    rf_status_e status;
    case ($urandom_range(9, 0))
      0, 1: opcode = RF_OP_SIGN;
      2: opcode = RF_OP_SIGN_DET;
      3: opcode = RF_OP_LOAD_KEY;
      4, 5, 6: opcode = RF_OP_VERIFY;
      7: opcode = RF_OP_ZEROIZE;
      8: opcode = rf_opcode_e'(8'h77);
      default: opcode = RF_OP_VERIFY;
    endcase
    status = rf_status_e'($urandom_range(5, 0));
    if (opcode == 8'h77) status = RF_ST_INVALID;
    return make_desc(opcode, $urandom_range(max_duration, 1), status);
  endfunction

  // place a descriptor at the queue's software tail, without the doorbell
  task automatic post(int unsigned q, rf_desc_t desc);
    rec_t entry;
    int unsigned index;
    longint unsigned addr;
    while (posted[q] - hw_written[q] >= 63) @(negedge clk);
    index = posted[q] % 64;
    addr = RING_BASE + 64'(q) * 64'h1000 + 64'(index) * 64;
    for (int b = 0; b < 64; b++) u_mem.write_byte(addr + 64'(b), desc[8*b+:8]);
    entry.desc = desc;
    entry.index = index;
    entry.fetch_error = 1'b0;
    entry.t_ar = UNSET;
    entry.t_full = UNSET;
    entry.t_disp = UNSET;
    entry.t_land = UNSET;
    entry.t_aw = UNSET;
    entry.t_resp = UNSET;
    entry.t_done = UNSET;
    entry.dispatched = 1'b0;
    entry.abort_sent = 1'b0;
    entry.done_seen = 1'b0;
    entry.model_status = RF_ST_OK;
    entry.model_restarts = '0;
    entry.written = 1'b0;
    rec[key(q, posted[q])] = entry;
    seq_at_index[q][index] = posted[q];
    posted[q]++;
  endtask

  task automatic doorbell(int unsigned q);
    lite_write(RF_REG_QUEUE_BASE + 16'(q) * RF_REG_QUEUE_STRIDE + RF_REG_Q_TAIL, posted[q] % 64);
  endtask

  task automatic abort(int unsigned q, int unsigned index);
    lite_write(RF_REG_ABORT, (q << 8) | index);
  endtask

  // cycles the descriptor waited in its head buffer, from port events
  function automatic longint unsigned waited(int unsigned q, int unsigned seq);
    rec_t r;
    longint unsigned last_wait;
    r = rec[key(q, seq)];
    if (r.dispatched) return r.t_disp - r.t_full - 1;
    last_wait = 0;
    if (seq > 0 && rec[key(q, seq - 1)].dispatched && rec[key(q, seq - 1)].t_done > r.t_full)
      last_wait = rec[key(q, seq - 1)].t_done;
    if (!r.fetch_error && r.t_land != UNSET && r.t_land - 1 > r.t_full && r.t_land - 1 > last_wait)
      last_wait = r.t_land - 1;
    return (last_wait > r.t_full) ? last_wait - r.t_full : 0;
  endfunction

  function automatic void check_entry(rf_cpl_t entry);
    int unsigned q;
    int unsigned seq;
    rec_t r;
    longint unsigned expect_cycles;
    q = entry.queue_id;
    if (q >= QUEUES) begin
      fail($sformatf("completion names queue %0d", q));
      return;
    end
    seq = consumed[q];
    if (!rec.exists(key(q, seq))) begin
      fail($sformatf("queue %0d: completion %0d with nothing posted", q, seq));
      return;
    end
    r = rec[key(q, seq)];
    if (entry.index != 8'(r.index)) fail($sformatf("queue %0d: completion for index %0d, expected %0d", q, entry.index, r.index));
    if (entry.reserved_st != 0 || entry.reserved_lo != 0 || entry.reserved_hi != 0) fail("reserved completion bits set");
    if (r.fetch_error) begin
      if (entry.status != RF_ST_DMA_ERROR || entry.tag != 0 || entry.restarts != 0 || r.dispatched)
        fail($sformatf("queue %0d index %0d: fetch error completed as %s tag %h", q, r.index, entry.status.name(), entry.tag));
    end else if (!r.dispatched) begin
      if (entry.status != RF_ST_ABORTED || r.t_land == UNSET || r.desc.opcode == RF_OP_ZEROIZE)
        fail($sformatf("queue %0d index %0d: completed %s without dispatch", q, r.index, entry.status.name()));
      if (entry.tag != r.desc.tag || entry.restarts != 0) fail("local completion fields wrong");
    end else begin
      if (!r.done_seen) fail($sformatf("queue %0d index %0d: written before the sequencer finished", q, r.index));
      if (entry.status != r.model_status || entry.restarts != r.model_restarts || entry.tag != r.desc.tag)
        fail($sformatf("queue %0d index %0d: entry %s/%0d/%h, sequencer gave %s/%0d/%h", q, r.index,
                       entry.status.name(), entry.restarts, entry.tag, r.model_status.name(), r.model_restarts, r.desc.tag));
    end
    if (r.t_ar == UNSET || r.t_aw == UNSET || r.t_full == UNSET) begin
      fail($sformatf("queue %0d index %0d: missing timing record", q, r.index));
    end else begin
      expect_cycles = r.t_aw - r.t_ar - waited(q, seq);
      if (64'(entry.cycles) != expect_cycles)
        fail($sformatf("queue %0d index %0d: cycles %0d, measured %0d (ar %0d full %0d disp %0d land %0d aw %0d)", q,
                       r.index, entry.cycles, expect_cycles, r.t_ar, r.t_full, r.t_disp, r.t_land, r.t_aw));
      cycle_checks++;
    end
    rec[key(q, seq)].written = 1'b1;
    consumed[q]++;
    completions++;
  endfunction

  // read every new completion entry and hand the slots back
  task automatic consume();
    logic [31:0] tail;
    lite_read(RF_REG_CPL_TAIL, tail);
    if (((tail - cpl_read) & 32'hff) > max_cpl_backlog) max_cpl_backlog = (tail - cpl_read) & 32'hff;
    while ((cpl_read & 32'hff) != tail) begin
      rf_cpl_t entry;
      for (int b = 0; b < 16; b++) entry[8*b+:8] = u_mem.read_byte(CPL_BASE + 64'(16 * (cpl_read % 256) + b));
      check_entry(entry);
      cpl_read++;
    end
    lite_write(RF_REG_CPL_HEAD, cpl_read % 256);
  endtask

  bit consumer_busy;

  initial begin
    consumer_busy = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && consume_enabled) begin
        consumer_busy = 1'b1;
        consume();
        consumer_busy = 1'b0;
        repeat ($urandom_range(40, 0)) @(negedge clk);
      end
    end
  end

  function automatic int unsigned outstanding();
    int unsigned total = 0;
    for (int q = 0; q < QUEUES; q++) total += posted[q] - consumed[q];
    return total;
  endfunction

  task automatic drain(int unsigned limit);
    int unsigned waited_cycles = 0;
    while (outstanding() != 0) begin
      @(negedge clk);
      waited_cycles++;
      if (waited_cycles > limit) begin
        fail($sformatf("%0d descriptors never completed", outstanding()));
        for (int q = 0; q < QUEUES; q++) $display("  queue %0d posted %0d consumed %0d written %0d", q, posted[q], consumed[q], hw_written[q]);
        return;
      end
    end
  endtask

  task automatic reset_all();
    consume_enabled = 1'b0;
    while (consumer_busy) @(negedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    reset_records();
    cpl_read = 0;
    u_mem.clear_injections();
    rst_n = 1'b1;
  endtask

  task automatic setup(bit dispatch);
    for (int q = 0; q < QUEUES; q++) begin
      logic [63:0] base;
      base = RING_BASE + 64'(q) * 64'h1000;
      lite_write(RF_REG_QUEUE_BASE + 16'(q) * RF_REG_QUEUE_STRIDE + RF_REG_Q_BASE_LO, base[31:0]);
      lite_write(RF_REG_QUEUE_BASE + 16'(q) * RF_REG_QUEUE_STRIDE + RF_REG_Q_BASE_HI, base[63:32]);
      lite_write(RF_REG_QUEUE_BASE + 16'(q) * RF_REG_QUEUE_STRIDE + RF_REG_Q_ENABLE, 1);
    end
    lite_write(RF_REG_CPL_BASE_LO, CPL_BASE[31:0]);
    lite_write(RF_REG_CPL_BASE_HI, CPL_BASE[63:32]);
    lite_write(RF_REG_CONST_VALID, 1);
    lite_write(RF_REG_IRQ_ENABLE, 4'hf);
    if (dispatch) lite_write(RF_REG_CTRL, 1 << RF_CTRL_DISPATCH);
  endtask

  // register map, reset values, responses and the constant window
  task automatic test_registers();
    logic [1:0] resp;
    logic [31:0] data;
    logic [15:0] offsets[6];
    offsets = '{16'h0038, 16'h0114, 16'h011C, 16'h0180, 16'h0210, 16'h7FFC};
    lite_expect(RF_REG_ID, RF_ID_VALUE);
    lite_expect(RF_REG_BUILD, 32'h0A02_0202);
    lite_expect(RF_REG_CTRL, 0);
    lite_expect(RF_REG_STATUS, 32'h3);
    lite_expect(RF_REG_CONST_VALID, 0);
    lite_expect(RF_REG_RESTART_LIMIT, 32'hFFFF);
    lite_expect(RF_REG_DMA_TIMEOUT, 32'h0001_0000);
    lite_expect(RF_REG_WEIGHTS, 32'h0101_0101);
    lite_expect(RF_REG_FAULT, 0);
    lite_expect(RF_REG_CPL_TAIL, 0);
    lite_write(RF_REG_RESTART_LIMIT, 32'hABCD_1234);
    lite_expect(RF_REG_RESTART_LIMIT, 32'h1234);
    if (restart_limit != 16'h1234) fail("restart_limit output");
    lite_write(RF_REG_DMA_TIMEOUT, 32'h0000_4000);
    if (dma_timeout != 32'h4000) fail("dma_timeout output");
    lite_write(RF_REG_Q_BASE_LO + RF_REG_QUEUE_BASE + RF_REG_QUEUE_STRIDE, 32'hFFFF_FFFF);
    lite_expect(RF_REG_Q_BASE_LO + RF_REG_QUEUE_BASE + RF_REG_QUEUE_STRIDE, 32'hFFFF_FFC0);
    lite_write(RF_REG_CPL_BASE_LO, 32'hFFFF_FFFF);
    lite_expect(RF_REG_CPL_BASE_LO, 32'hFFFF_FFF0);
    // upper halves, queue enable and completion head read back as written
    lite_write(RF_REG_Q_BASE_HI + RF_REG_QUEUE_BASE + RF_REG_QUEUE_STRIDE, 32'h89AB_CDEF);
    lite_expect(RF_REG_Q_BASE_HI + RF_REG_QUEUE_BASE + RF_REG_QUEUE_STRIDE, 32'h89AB_CDEF);
    lite_write(RF_REG_CPL_BASE_HI, 32'h0123_4567);
    lite_expect(RF_REG_CPL_BASE_HI, 32'h0123_4567);
    lite_write(RF_REG_Q_ENABLE + RF_REG_QUEUE_BASE + 3 * RF_REG_QUEUE_STRIDE, 32'hFFFF_FFFF);
    lite_expect(RF_REG_Q_ENABLE + RF_REG_QUEUE_BASE + 3 * RF_REG_QUEUE_STRIDE, 1);
    lite_write(RF_REG_Q_ENABLE + RF_REG_QUEUE_BASE + 3 * RF_REG_QUEUE_STRIDE, 0);
    lite_expect(RF_REG_Q_ENABLE + RF_REG_QUEUE_BASE + 3 * RF_REG_QUEUE_STRIDE, 0);
    lite_expect(RF_REG_CPL_HEAD, 0);
    // read-only registers ignore writes with OKAY
    u_lite.write(RF_REG_ID, 0, resp);
    if (resp != 2'b00) fail("write to ID not OKAY");
    lite_expect(RF_REG_ID, RF_ID_VALUE);
    u_lite.write(RF_REG_CPL_TAIL, 5, resp);
    lite_expect(RF_REG_CPL_TAIL, 0);
    lite_expect(RF_REG_ABORT, 0);
    // unmapped offsets
    for (int i = 0; i < 6; i++) begin
      u_lite.read(offsets[i], data, resp);
      if (resp != 2'b10 || data != 0) fail($sformatf("read of unmapped %h gave %0d/%h", offsets[i], resp, data));
      u_lite.write(offsets[i], 32'h1, resp);
      if (resp != 2'b10) fail($sformatf("write of unmapped %h gave %0d", offsets[i], resp));
    end
    // constant window: open while dispatch is off and nothing runs
    lite_write(16'h8000 + 16'h0124, 32'hCAFE_0001);
    lite_write(16'hFFFC, 32'h1234_5678);
    lite_expect(16'h8000 + 16'h0124, 32'hCAFE_0001);
    lite_expect(16'hFFFC, 32'h1234_5678);
    if (const_words[13'h49] != 32'hCAFE_0001 || const_words[13'h1FFF] != 32'h1234_5678) fail("window word index wrong");
    lite_write(RF_REG_CONST_VALID, 0);
    lite_expect(RF_REG_CONST_VALID, 0);
    lite_write(RF_REG_CONST_VALID, 1);
    lite_expect(RF_REG_CONST_VALID, 1);
    lite_write(RF_REG_CTRL, 1 << RF_CTRL_DISPATCH);
    if (!dispatch_enable || !const_lock) fail("dispatch enable or constant lock not raised");
    u_lite.write(16'h8000, 32'h1, resp);
    if (resp != 2'b10) fail("window write with dispatch enabled not SLVERR");
    u_lite.read(16'h8000 + 16'h0124, data, resp);
    if (resp != 2'b10 || data != 0) fail("window read with dispatch enabled not SLVERR");
    lite_expect(RF_REG_CONST_VALID, 1);
    lite_write(RF_REG_CTRL, 0);
    // interrupt enable and status
    lite_write(RF_REG_IRQ_ENABLE, 32'hFF);
    lite_expect(RF_REG_IRQ_ENABLE, 32'hF);
    lite_expect(RF_REG_IRQ_STATUS, 0);
    if (irq) fail("irq without a cause");
  endtask

  // keygen limit and the constant page, after a reset so that the reset values show
  task automatic test_keygen_registers();
    logic [1:0] resp;
    logic [31:0] data;
    lite_expect(RF_REG_KEYGEN_LIMIT, 32'h0400);
    if (keygen_limit != 16'h0400) fail("keygen_limit reset value");
    lite_expect(RF_REG_RESTART_LIMIT, 32'hFFFF);
    lite_write(RF_REG_KEYGEN_LIMIT, 32'h5A5A_0037);
    lite_expect(RF_REG_KEYGEN_LIMIT, 32'h0037);
    if (keygen_limit != 16'h0037) fail("keygen_limit output");
    if (restart_limit != 16'hFFFF) fail("keygen_limit write changed restart_limit");
    lite_expect(RF_REG_CONST_PAGE, 0);

    // page 0 by default, page 1 behind the same window once selected
    lite_write(16'h8000 + 16'h0124, 32'hCAFE_0001);
    lite_write(RF_REG_CONST_VALID, 1);
    lite_write(RF_REG_CONST_PAGE, 32'hFFFF_FFFF);
    lite_expect(RF_REG_CONST_PAGE, 1);
    lite_expect(RF_REG_CONST_VALID, 1);
    lite_write(16'h8000 + 16'h0124, 32'hCAFE_1001);
    lite_write(16'hFFFC, 32'h8765_4321);
    lite_expect(16'h8000 + 16'h0124, 32'hCAFE_1001);
    lite_expect(16'hFFFC, 32'h8765_4321);
    if (const_words[14'h2049] != 32'hCAFE_1001 || const_words[14'h3FFF] != 32'h8765_4321) fail("page 1 word index wrong");
    if (const_words[13'h49] != 32'hCAFE_0001) fail("page 1 write reached page 0");
    lite_expect(RF_REG_CONST_VALID, 0);
    lite_write(RF_REG_CTRL, 1 << RF_CTRL_DISPATCH);
    u_lite.read(16'h8000 + 16'h0124, data, resp);
    if (resp != 2'b10 || data != 0) fail("page 1 read with dispatch enabled not SLVERR");
    lite_write(RF_REG_CTRL, 0);
    lite_write(RF_REG_CONST_PAGE, 0);
    lite_expect(RF_REG_CONST_PAGE, 0);
    lite_expect(16'h8000 + 16'h0124, 32'hCAFE_0001);
  endtask

  // random jobs on all four queues with strict priority; rings wrap
  task automatic test_traffic(int unsigned per_queue, int unsigned max_duration);
    check_priority = 1'b1;
    ready_pct = 30;
    consume_enabled = 1'b1;
    for (int q = 0; q < QUEUES; q++) begin
      automatic int unsigned queue = q;
      fork
        begin
          int unsigned sent = 0;
          while (sent < per_queue) begin
            int unsigned batch;
            batch = $urandom_range(5, 1);
            for (int k = 0; k < batch && sent < per_queue; k++) begin
              post(queue, random_desc(max_duration));
              sent++;
            end
            doorbell(queue);
            repeat ($urandom_range(60, 0)) @(negedge clk);
          end
        end
      join_none
    end
    wait fork;
    drain(400000);
    check_priority = 1'b0;
  endtask

  // the completion ring fills: the writer stalls, then the FIFO and the contexts
  task automatic test_full_ring();
    int unsigned total;
    logic [31:0] tail;
    consume_enabled = 1'b0;
    ready_pct = 100;
    total = 0;
    while (total < 300) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (posted[q] - hw_written[q] < 63) begin
          post(q, random_desc(3));
          doorbell(q);
          total++;
        end
      end
      if (outstanding() >= 270) break;
      @(negedge clk);
    end
    for (int i = 0; i < 400; i++) begin
      repeat (100) @(negedge clk);
      lite_read(RF_REG_CPL_TAIL, tail);
      if (tail == ((cpl_read + 255) & 32'hff)) break;
    end
    repeat (300) @(negedge clk);
    lite_read(RF_REG_CPL_TAIL, tail);
    if (tail != ((cpl_read + 255) & 32'hff)) fail($sformatf("ring not full: tail %0d head %0d", tail, cpl_read));
    // the FIFO is full and a finished job stays in its context
    if (!done_valid || done_ready) fail("sequencer completion not held back by the full ring");
    repeat (500) @(negedge clk);
    lite_expect(RF_REG_CPL_TAIL, tail);
    if (!done_valid || done_ready || held == '0) fail("context released while the ring was full");
    if (u_dut.u_cpl.count != 4) fail($sformatf("%0d entries wait in the FIFO behind the full ring", u_dut.u_cpl.count));
    consume_enabled = 1'b1;
    drain(200000);
    if (max_cpl_backlog != 255) fail($sformatf("ring backlog peaked at %0d", max_cpl_backlog));
  endtask

  // wait last_wait a queue's next descriptor sits fetched in the head buffer
  task automatic wait_fetched(int unsigned q, int unsigned seq);
    int unsigned guard = 0;
    while (rec[key(q, seq)].t_full == UNSET || rec[key(q, seq)].t_full + 2 > cycle) begin
      @(negedge clk);
      if (++guard > 20000) begin
        fail($sformatf("queue %0d descriptor %0d never fetched", q, seq));
        return;
      end
    end
  endtask

  task automatic wait_dispatched(int unsigned q, int unsigned seq);
    int unsigned guard = 0;
    while (!rec[key(q, seq)].dispatched) begin
      @(negedge clk);
      if (++guard > 20000) begin
        fail($sformatf("queue %0d descriptor %0d never dispatched", q, seq));
        return;
      end
    end
  endtask

  task automatic test_aborts();
    int unsigned seq;
    logic [31:0] data;
    ready_pct = 100;
    consume_enabled = 1'b1;

    // in the head buffer: queue 0 holds F, queue 1 waits for it
    post(0, make_desc(RF_OP_SIGN, 3000, RF_ST_OK));
    doorbell(0);
    wait_dispatched(0, posted[0] - 1);
    seq = posted[1];
    post(1, make_desc(RF_OP_SIGN, 50, RF_ST_OK));
    doorbell(1);
    wait_fetched(1, seq);
    abort(1, seq % 64);
    repeat (100) @(negedge clk);
    if (rec[key(1, seq)].dispatched) fail("descriptor aborted in the head buffer was dispatched");

    // in flight: the job stops with ABORTED
    wait_dispatched(0, posted[0] - 1);
    abort(0, (posted[0] - 1) % 64);
    drain(20000);
    if (rec[key(0, posted[0] - 1)].model_status != RF_ST_ABORTED) fail("in-flight abort did not reach the job");

    // during the fetch, and before the doorbell tail moves past it
    lite_write(RF_REG_CTRL, 0);
    seq = posted[2];
    post(2, make_desc(RF_OP_VERIFY, 20, RF_ST_OK));
    post(2, make_desc(RF_OP_VERIFY, 20, RF_ST_OK));
    u_mem.set_traffic(100, 30, 30);
    doorbell(2);
    while (!(fetch_q.size() != 0 && fetch_q[0] == 2)) @(negedge clk);
    abort(2, seq % 64);
    // a ZEROIZE ignores its abort
    post(2, make_desc(RF_OP_ZEROIZE, 20, RF_ST_OK));
    doorbell(2);
    abort(2, (seq + 2) % 64);
    lite_write(RF_REG_CTRL, 1 << RF_CTRL_DISPATCH);
    drain(20000);
    u_mem.set_traffic(70, 0, 20);
    if (rec[key(2, seq)].dispatched || !rec[key(2, seq + 1)].dispatched || !rec[key(2, seq + 2)].dispatched)
      fail("abort during fetch or of a ZEROIZE handled wrongly");

    // in the completion cycle: the entry is formed and waits, the abort changes nothing
    consume_enabled = 1'b0;
    model_stall = 1'b1;
    seq = posted[3];
    post(3, make_desc(RF_OP_VERIFY, 10, RF_ST_VERIFY_FAIL));
    doorbell(3);
    wait_dispatched(3, seq);
    repeat (30) @(negedge clk);
    model_stall = 1'b0;
    while (!done_valid) @(negedge clk);
    abort(3, seq % 64);
    consume_enabled = 1'b1;
    drain(20000);
    if (rec[key(3, seq)].model_status != RF_ST_VERIFY_FAIL) fail("formed completion changed by an abort");

    // outside the window: dropped and flagged
    lite_read(RF_REG_IRQ_STATUS, data);
    lite_write(RF_REG_IRQ_STATUS, data);
    abort(1, (posted[1] + 5) % 64);
    lite_expect(RF_REG_STATUS, 1 << RF_STATUS_ABORT_DROPPED, 1 << RF_STATUS_ABORT_DROPPED);
    lite_expect(RF_REG_IRQ_STATUS, 1 << RF_IRQ_ABORT_DROPPED, 1 << RF_IRQ_ABORT_DROPPED);
    repeat (3) @(negedge clk);
    if (!irq) fail("irq not raised by a dropped abort");
    lite_write(RF_REG_STATUS, 1 << RF_STATUS_ABORT_DROPPED);
    lite_write(RF_REG_IRQ_STATUS, 1 << RF_IRQ_ABORT_DROPPED);
    lite_expect(RF_REG_STATUS, 0, 1 << RF_STATUS_ABORT_DROPPED);
    // an index already completed is outside the window too
    abort(0, (posted[0] - 1) % 64);
    lite_expect(RF_REG_STATUS, 1 << RF_STATUS_ABORT_DROPPED, 1 << RF_STATUS_ABORT_DROPPED);
    lite_write(RF_REG_STATUS, 1 << RF_STATUS_ABORT_DROPPED);
  endtask

  // aborts swept across the completion write of their own job: the entry never
  // changes and no pending bit outlives its descriptor
  task automatic test_abort_race();
    int unsigned seq;
    logic [31:0] status;
    consume_enabled = 1'b1;
    ready_pct = 100;
    u_lite.delay_max = 0;
    u_mem.set_traffic(100, 6, 6);
    for (int attempt = 0; attempt < 48; attempt++) begin
      seq = posted[1];
      post(1, make_desc(RF_OP_VERIFY, 4, RF_ST_OK));
      doorbell(1);
      // the firmware thread keeps off the port, so the sweep moves the abort one cycle a step
      consume_enabled = 1'b0;
      while (consumer_busy) @(negedge clk);
      while (!rec[key(1, seq)].done_seen) @(negedge clk);
      repeat (attempt % 24) @(negedge clk);
      abort(1, seq % 64);
      consume_enabled = 1'b1;
      drain(5000);
      if (rec[key(1, seq)].model_status != RF_ST_OK) fail("a formed completion changed");
    end
    lite_read(RF_REG_STATUS, status);
    if (!status[RF_STATUS_ABORT_DROPPED]) fail("no late abort was dropped");
    lite_write(RF_REG_STATUS, 1 << RF_STATUS_ABORT_DROPPED);
    // every index of the ring again, none aborted
    for (int k = 0; k < 70; k++) begin
      post(1, make_desc(RF_OP_VERIFY, 2, RF_ST_OK));
      if (k % 10 == 9) doorbell(1);
    end
    drain(40000);
    u_lite.delay_max = 2;
    u_mem.set_traffic(70, 0, 20);
    if (aborts_meeting_write == 0) fail("no abort met its completion write");
  endtask

  // a LOAD_KEY waits while a ZEROIZE holds a region it overwrites, other F jobs go ahead
  function automatic rf_desc_t key_desc(rf_opcode_e opcode, int unsigned slot, int unsigned half,
                                        int unsigned logn);
    rf_desc_t desc;
    desc = make_desc(opcode, 20, RF_ST_OK);
    desc.slot = 8'(slot);
    desc.half = 8'(half);
    desc.logn = 8'(logn);
    return desc;
  endfunction

  task automatic test_load_hold();
    int unsigned held_seq;
    int unsigned pair_seq;
    int unsigned free_seq;
    int unsigned sign_seq;
    bit priority_checked;
    ready_pct = 100;
    consume_enabled = 1'b1;
    priority_checked = check_priority;
    check_priority = 1'b0;

    // region 2 is slot 1 half 0, region 3 holds a key of the largest logn
    zeroize_hold = 4'b0100;
    region_max_key = 4'b1000;
    held_seq = posted[0];
    post(0, key_desc(RF_OP_LOAD_KEY, 1, 0, 9));
    pair_seq = posted[1];
    post(1, key_desc(RF_OP_LOAD_KEY, 1, 1, 9));
    free_seq = posted[2];
    post(2, key_desc(RF_OP_LOAD_KEY, 0, 1, 9));
    sign_seq = posted[3];
    post(3, key_desc(RF_OP_SIGN, 1, 0, 9));
    for (int q = 0; q < QUEUES; q++) doorbell(q);
    repeat (400) @(negedge clk);
    if (rec[key(0, held_seq)].dispatched) fail("LOAD_KEY of a held region dispatched");
    if (rec[key(1, pair_seq)].dispatched) fail("LOAD_KEY over the partner of a held region dispatched");
    if (!rec[key(2, free_seq)].dispatched) fail("LOAD_KEY of a free region held");
    if (!rec[key(3, sign_seq)].dispatched) fail("SIGN held behind a LOAD_KEY of another queue");

    // a LOAD_KEY of the largest logn overwrites the partner half too
    region_max_key = '0;
    zeroize_hold = 4'b0010;
    for (int wait_cycles = 0; !(rec[key(0, held_seq)].dispatched && rec[key(1, pair_seq)].dispatched);
         wait_cycles++) begin
      @(negedge clk);
      if (wait_cycles == 2000) begin
        fail("LOAD_KEYs of a released slot stayed held");
        break;
      end
    end
    free_seq = posted[2];
    post(2, key_desc(RF_OP_LOAD_KEY, 0, 0, 10));
    doorbell(2);
    repeat (200) @(negedge clk);
    if (rec[key(2, free_seq)].dispatched) fail("LOAD_KEY of the largest logn dispatched beside a held partner");
    zeroize_hold = '0;
    drain(20000);
    check_priority = priority_checked;
  endtask

  function automatic rf_desc_t invalid_desc(rf_desc_t desc);
    rf_desc_t bad;
    bad = desc;
    bad.reserved[35:32] = RF_ST_INVALID;
    return bad;
  endfunction

  // a slot or half outside the build names no region, so a ZEROIZE never holds it
  task automatic test_load_hold_outside();
    int unsigned slot_seq;
    int unsigned wide_seq;
    int unsigned half_seq;
    int unsigned held_seq;
    bit priority_checked;
    ready_pct = 100;
    consume_enabled = 1'b1;
    priority_checked = check_priority;
    check_priority = 1'b0;

    // slot 3 and slot 5 would fold onto slot 1, half 2 onto half 0
    zeroize_hold = 4'b0100;
    region_max_key = '0;
    slot_seq = posted[0];
    post(0, invalid_desc(key_desc(RF_OP_LOAD_KEY, 3, 0, 9)));
    wide_seq = posted[1];
    post(1, invalid_desc(key_desc(RF_OP_KEYGEN, 5, 0, 9)));
    half_seq = posted[2];
    post(2, invalid_desc(key_desc(RF_OP_LOAD_KEY, 1, 2, 9)));
    held_seq = posted[3];
    post(3, key_desc(RF_OP_LOAD_KEY, 1, 0, 9));
    for (int q = 0; q < QUEUES; q++) doorbell(q);
    repeat (400) @(negedge clk);
    if (!rec[key(0, slot_seq)].dispatched) fail("LOAD_KEY of slot 3 held by a ZEROIZE of slot 1");
    if (!rec[key(1, wide_seq)].dispatched) fail("KEYGEN of slot 5 held by a ZEROIZE of slot 1");
    if (!rec[key(2, half_seq)].dispatched) fail("LOAD_KEY of half 2 held by a ZEROIZE of half 0");
    if (rec[key(3, held_seq)].dispatched) fail("LOAD_KEY of a held region dispatched");
    zeroize_hold = '0;
    drain(20000);
    check_priority = priority_checked;
  endtask

  // turnaround of the completion writer: from the B handshake of one entry to the address of
  // the next entry already waiting in the FIFO
  // an address of another client that the slave still holds on AW in the last cycle of the
  // turnaround keeps the channel until its handshake, and the next entry must follow in the cycle
  // after it, because AXI holds AWVALID and the address until AWREADY
  longint unsigned b_cycle;
  longint unsigned other_aw_cycle;
  bit next_waiting;
  bit other_aw_held;
  bit other_aw_taken;
  int unsigned turnarounds;
  int unsigned turnarounds_behind_other;
  longint unsigned turnaround_max;
  longint unsigned behind_other_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_waiting <= 1'b0;
      other_aw_held <= 1'b0;
      other_aw_taken <= 1'b0;
    end else begin
      if (bvalid && bready && bid == 0) begin
        b_cycle <= cycle;
        next_waiting <= u_dut.u_cpl.count >= 2 && 8'(u_dut.u_cpl.ring_tail + 8'd2) != u_dut.u_cpl.ring_head;
        other_aw_held <= 1'b0;
        other_aw_taken <= 1'b0;
      end else if (awvalid && !aw_held && awid == 0 && next_waiting) begin
        next_waiting <= 1'b0;
        turnarounds <= turnarounds + 1;
        if (other_aw_taken) begin
          turnarounds_behind_other <= turnarounds_behind_other + 1;
          if (cycle - b_cycle > behind_other_max) behind_other_max <= cycle - b_cycle;
          if (cycle != other_aw_cycle + 1)
            fail($sformatf("completion address %0d cycles after the handshake of the address held ahead of it",
                           cycle - other_aw_cycle));
        end else begin
          if (cycle - b_cycle > turnaround_max) turnaround_max <= cycle - b_cycle;
          if (cycle - b_cycle > 6)
            fail($sformatf("completion writer turnaround of %0d cycles, the limit is 6", cycle - b_cycle));
        end
      end else if (next_waiting) begin
        if (cycle - b_cycle == 5 && awvalid && !awready && awid != 0) other_aw_held <= 1'b1;
        if (other_aw_held && !other_aw_taken && awvalid && awready) begin
          other_aw_taken <= 1'b1;
          other_aw_cycle <= cycle;
        end
      end
    end
  end

  // a read that meets a write of the same register: the old value up to the cycle of the
  // later write handshake, the new value after it
  longint unsigned lite_aw_cycle;
  longint unsigned lite_w_cycle;
  longint unsigned lite_ar_cycle;

  always @(posedge clk) begin
    if (lite_awvalid && lite_awready) lite_aw_cycle <= cycle;
    if (lite_wvalid && lite_wready) lite_w_cycle <= cycle;
    if (lite_arvalid && lite_arready) lite_ar_cycle <= cycle;
  end

  task automatic test_read_write_order();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    logic [1:0] wresp;
    logic [1:0] rresp;
    longint unsigned taken;
    int unsigned olds;
    int unsigned news;
    olds = 0;
    news = 0;
    lite_read(RF_REG_WEIGHTS, old_value);
    for (int i = 0; i < 300; i++) begin
      new_value = $urandom();
      u_lite.write_and_read_skewed(RF_REG_WEIGHTS, new_value, $urandom_range(3, 0), $urandom_range(3, 0),
                                   $urandom_range(5, 0), wresp, data, rresp);
      taken = (lite_aw_cycle > lite_w_cycle) ? lite_aw_cycle : lite_w_cycle;
      if (wresp != 2'b00 || rresp != 2'b00) fail("read beside a write not OKAY");
      if (lite_ar_cycle <= taken) begin
        olds++;
        if (data != old_value)
          fail($sformatf("read at %0d, write handshakes at %0d: %h, expected the old %h", lite_ar_cycle, taken,
                         data, old_value));
      end else begin
        news++;
        if (data != new_value)
          fail($sformatf("read at %0d, write handshakes at %0d: %h, expected the new %h", lite_ar_cycle, taken,
                         data, new_value));
      end
      old_value = new_value;
    end
    if (olds < 20 || news < 20) fail($sformatf("read-write order: %0d old and %0d new reads", olds, news));
    $display("read-write order: %0d old and %0d new reads", olds, news);
    lite_write(RF_REG_WEIGHTS, 32'h0101_0101);
  endtask

  // a descriptor that cannot be read completes DMA_ERROR without dispatch
  task automatic test_fetch_error();
    int unsigned seq;
    longint unsigned addr;
    consume_enabled = 1'b1;
    seq = posted[1];
    addr = RING_BASE + 64'h1000 + 64'(seq % 64) * 64;
    u_mem.add_error(addr + 16, addr + 31, 1'b0, 2'b10);
    rec[key(1, seq)].fetch_error = 1'b0;
    post(1, make_desc(RF_OP_SIGN, 10, RF_ST_OK));
    rec[key(1, seq)].fetch_error = 1'b1;
    post(1, make_desc(RF_OP_VERIFY, 10, RF_ST_OK));
    doorbell(1);
    drain(20000);
    u_mem.clear_injections();
  endtask

  // weighted round robin against the arbitration model, weights 3, 1, 2 and 1
  task automatic test_weighted();
    lite_write(RF_REG_CTRL, 0);
    drain(20000);
    lite_write(RF_REG_WEIGHTS, 32'h0102_0103);
    weight_of = '{8'd3, 8'd1, 8'd2, 8'd1};
    for (int q = 0; q < QUEUES; q++) next_seq[q] = posted[q];
    ready_pct = 100;
    for (int k = 0; k < 40; k++) begin
      for (int q = 0; q < 3; q++) post(q, make_desc((k % 3 == 0) ? RF_OP_SIGN : RF_OP_LOAD_KEY, $urandom_range(150, 80), RF_ST_OK));
      post(3, make_desc((k % 2 == 0) ? RF_OP_SIGN_DET : RF_OP_VERIFY, $urandom_range(60, 20), RF_ST_OK));
      if (k % 8 == 7) for (int q = 0; q < QUEUES; q++) doorbell(q);
    end
    weighted_mode = 1'b1;
    check_priority = 1'b1;
    picks_checked = 0;
    weight_holds = 0;
    dispatch_log_queue.delete();
    lite_write(RF_REG_CTRL, (1 << RF_CTRL_DISPATCH) | (1 << RF_CTRL_WEIGHTED));
    drain(100000);
    check_priority = 1'b0;
    weighted_mode = 1'b0;
    if (weight_holds == 0) fail("no weight ever kept the turn against a waiting queue");
    $display("weighted: %0d picks checked against the model, %0d kept by weight", picks_checked, weight_holds);
    lite_write(RF_REG_CTRL, 1 << RF_CTRL_DISPATCH);
    lite_write(RF_REG_WEIGHTS, 32'h0101_0101);
  endtask

  // a completion write that fails stops the ring with a sticky error
  task automatic test_cpl_error();
    logic [31:0] tail;
    consume_enabled = 1'b1;
    drain(20000);
    lite_read(RF_REG_CPL_TAIL, tail);
    u_mem.add_error(CPL_BASE + 64'(16 * tail), CPL_BASE + 64'(16 * tail + 15), 1'b1, 2'b11);
    post(2, make_desc(RF_OP_VERIFY, 10, RF_ST_OK));
    post(2, make_desc(RF_OP_VERIFY, 10, RF_ST_OK));
    doorbell(2);
    repeat (2000) @(negedge clk);
    lite_expect(RF_REG_STATUS, 1 << RF_STATUS_CPL_ERROR, 1 << RF_STATUS_CPL_ERROR);
    lite_expect(RF_REG_IRQ_STATUS, 1 << RF_IRQ_CPL_ERROR, 1 << RF_IRQ_CPL_ERROR);
    lite_expect(RF_REG_CPL_TAIL, tail);
    lite_expect(RF_REG_QUEUE_BASE + 2 * RF_REG_QUEUE_STRIDE + RF_REG_Q_HEAD, (posted[2] - 2) % 64);
    lite_write(RF_REG_IRQ_STATUS, 1 << RF_IRQ_CPL_ERROR);
    lite_expect(RF_REG_STATUS, 1 << RF_STATUS_CPL_ERROR, 1 << RF_STATUS_CPL_ERROR);
  endtask

  // a hung descriptor read is a bus fault with the queue, index and address
  task automatic test_fault();
    int unsigned seq;
    longint unsigned addr;
    logic [31:0] data;
    int unsigned jobs_before;
    consume_enabled = 1'b1;
    lite_write(RF_REG_DMA_TIMEOUT, 200);
    seq = posted[2];
    addr = RING_BASE + 64'h2000 + 64'(seq % 64) * 64;
    u_mem.add_hang(addr, addr + 63, 1);
    post(2, make_desc(RF_OP_VERIFY, 10, RF_ST_OK));
    doorbell(2);
    repeat (600) @(negedge clk);
    lite_expect(RF_REG_STATUS, 1 << RF_STATUS_FAULT, 1 << RF_STATUS_FAULT);
    lite_expect(RF_REG_FAULT, 32'h1 | (32'(RF_CH_R) << 4) | (32'd2 << 8) | (32'(seq % 64) << 16));
    lite_expect(RF_REG_FAULT_ADDR_LO, addr[31:0]);
    lite_expect(RF_REG_FAULT_ADDR_HI, addr[63:32]);
    lite_expect(RF_REG_IRQ_STATUS, 1 << RF_IRQ_FAULT, 1 << RF_IRQ_FAULT);
    if (!irq) fail("irq not raised by the fault");
    // dispatch has stopped and the window is closed
    jobs_before = dispatch_log_queue.size();
    post(0, make_desc(RF_OP_SIGN, 10, RF_ST_OK));
    doorbell(0);
    repeat (500) @(negedge clk);
    if (dispatch_log_queue.size() != jobs_before) fail("dispatch after a bus fault");
    lite_write(RF_REG_CTRL, 0);
    u_lite.write(16'h8000, 1, data[1:0]);
    if (data[1:0] != 2'b10) fail("window open after a bus fault");
    lite_write(RF_REG_IRQ_STATUS, 1 << RF_IRQ_FAULT);
    lite_expect(RF_REG_STATUS, 1 << RF_STATUS_FAULT, 1 << RF_STATUS_FAULT);
    lite_expect(RF_REG_IRQ_STATUS, 0, 1 << RF_IRQ_FAULT);
  endtask

  // client commands for the tests below
  localparam longint unsigned SCRATCH_BASE = 64'h0000_0030_0000_0000;

  task automatic client_read(int unsigned c, longint unsigned addr, int unsigned len);
    @(negedge clk);
    client_rd_cmd[c] = '{addr: addr, len: len};
    client_rd_valid[c] = 1'b1;
    while (!rd_cmd_ready[c]) @(negedge clk);
    @(negedge clk);
    client_rd_valid[c] = 1'b0;
  endtask

  function automatic logic [DATA_W-1:0] client_data(longint unsigned addr);
    return {addr[31:0] ^ 32'h5A5A_0000, ~addr[31:0], addr[31:0] + 32'd7, 32'hC0DE_0000 | 32'(addr[11:4])};
  endfunction

  task automatic client_write(int unsigned c, longint unsigned addr, int unsigned beats, int unsigned gap_max);
    @(negedge clk);
    client_wr_cmd[c] = '{addr: addr, len: 32'(16 * beats)};
    client_wr_valid[c] = 1'b1;
    while (!wr_cmd_ready[c]) @(negedge clk);
    @(negedge clk);
    client_wr_valid[c] = 1'b0;
    for (int b = 0; b < beats; b++) begin
      repeat ($urandom_range(gap_max, 0)) @(negedge clk);
      client_beat[c] = '{data: client_data(addr + 64'(16 * b)), last: (b == beats - 1)};
      client_beat_valid[c] = 1'b1;
      while (!wr_beat_ready[c]) @(negedge clk);
      @(negedge clk);
      client_beat_valid[c] = 1'b0;
    end
  endtask

  // completion beats held back by the write data of another client
  int unsigned cpl_beat_waits;
  int unsigned client_resps;

  always @(posedge clk) begin
    if (!rst_n) begin
      client_resps <= 0;
      cpl_beat_waits <= 0;
    end else begin
      if (wr_beat_valid[0] && !wr_beat_ready[0]) cpl_beat_waits <= cpl_beat_waits + 1;
      if (wr_resp_valid[RF_DMA_F]) begin
        client_resps <= client_resps + 1;
        if (wr_resp[RF_DMA_F].err) fail("write response error on the F client");
      end
    end
  end

  task automatic test_cpl_behind_client();
    int unsigned bursts;
    int unsigned waits_before;
    bit traffic_done;
    consume_enabled = 1'b1;
    ready_pct = 100;
    waits_before = cpl_beat_waits;
    bursts = 0;
    traffic_done = 1'b0;
    fork
      begin
        for (int k = 0; k < 40; k++) begin
          post(k % QUEUES, make_desc(RF_OP_VERIFY, $urandom_range(40, 5), RF_ST_OK));
          doorbell(k % QUEUES);
          repeat ($urandom_range(30, 0)) @(negedge clk);
        end
        drain(40000);
        traffic_done = 1'b1;
      end
      while (!traffic_done) begin
        client_write(RF_DMA_F, SCRATCH_BASE + 64'(256 * (bursts % 16)), 16, 10);
        bursts++;
      end
    join
    repeat (200) @(negedge clk);
    if (client_resps != bursts) fail($sformatf("%0d of %0d F client writes answered", client_resps, bursts));
    for (int b = 0; b < 16 * ((bursts < 16) ? bursts : 16); b++) begin
      logic [DATA_W-1:0] got;
      for (int i = 0; i < 16; i++) got[8*i+:8] = u_mem.read_byte(SCRATCH_BASE + 64'(16 * b + i));
      if (got != client_data(SCRATCH_BASE + 64'(16 * b))) fail($sformatf("F client beat %0d differs in memory", b));
    end
    if (cpl_beat_waits == waits_before) fail("no completion beat waited behind the F client's data");
    $display("completion beats behind client data: %0d wait cycles over %0d F bursts", cpl_beat_waits - waits_before,
             bursts);
  endtask

  // a bus fault names the job that owns the transfer, or the entry being written
  task automatic test_owner_fault(int unsigned client, int unsigned channel);
    int unsigned index;
    int unsigned q;
    longint unsigned addr;
    logic [31:0] tail;
    consume_enabled = 1'b1;
    ready_pct = 100;
    lite_write(RF_REG_DMA_TIMEOUT, 200);
    // a few entries first, so the ring index and the tail are not zero
    for (int k = 0; k < 3; k++) post(k + 1, make_desc(RF_OP_VERIFY, 10, RF_ST_OK));
    for (int k = 1; k < QUEUES; k++) doorbell(k);
    drain(20000);
    if (client == RF_DMA_HOST) begin
      q = 3;
      index = posted[q] % 64;
      lite_read(RF_REG_CPL_TAIL, tail);
      addr = CPL_BASE + 64'(16 * tail);
      u_mem.add_hang(addr, addr + 15, channel);
      post(q, make_desc(RF_OP_VERIFY, 10, RF_ST_OK));
      doorbell(q);
    end else begin
      // the other context holds a job too, so the record must pick the client's own
      post(1, make_desc(RF_OP_VERIFY, 100000, RF_ST_OK));
      post(2, make_desc(RF_OP_SIGN, 100000, RF_ST_OK));
      doorbell(1);
      doorbell(2);
      wait_dispatched(1, posted[1] - 1);
      wait_dispatched(2, posted[2] - 1);
      q = (client == RF_DMA_V) ? 1 : 2;
      index = (posted[q] - 1) % 64;
      addr = SCRATCH_BASE + 64'h1000;
      u_mem.add_hang(addr, addr + 255, channel);
      if (channel == 1) client_read(client, addr, 64);
      else client_write(client, addr, 4, 0);
    end
    repeat (600) @(negedge clk);
    lite_expect(RF_REG_STATUS, 1 << RF_STATUS_FAULT, 1 << RF_STATUS_FAULT);
    lite_expect(RF_REG_FAULT, 32'h1 | (32'(channel) << 4) | (32'(q) << 8) | (32'(index) << 16));
    lite_expect(RF_REG_FAULT_ADDR_LO, addr[31:0]);
    lite_expect(RF_REG_FAULT_ADDR_HI, addr[63:32]);
    if (client == RF_DMA_HOST) lite_expect(RF_REG_CPL_TAIL, tail);
  endtask

  bit stop_posting;

  // reset with every queue busy, then the engine starts over from its reset state
  task automatic test_reset_mid_traffic();
    consume_enabled = 1'b1;
    ready_pct = 60;
    stop_posting = 1'b0;
    fork
      for (int k = 0; k < 40 && !stop_posting; k++) begin
        for (int q = 0; q < QUEUES; q++) post(q, random_desc(200));
        for (int q = 0; q < QUEUES; q++) doorbell(q);
      end
    join_none
    repeat (3000) @(negedge clk);
    stop_posting = 1'b1;
    wait fork;
    if (outstanding() == 0) fail("nothing in flight at the reset");
    reset_all();
    // a register access in the first cycle out of reset
    u_lite.delay_max = 0;
    lite_expect(RF_REG_CPL_TAIL, 0);
    u_lite.delay_max = 2;
    lite_expect(RF_REG_STATUS, 32'h3);
    lite_expect(RF_REG_CTRL, 0);
    for (int q = 0; q < QUEUES; q++) begin
      lite_expect(RF_REG_QUEUE_BASE + 16'(q) * RF_REG_QUEUE_STRIDE + RF_REG_Q_HEAD, 0);
      lite_expect(RF_REG_QUEUE_BASE + 16'(q) * RF_REG_QUEUE_STRIDE + RF_REG_Q_TAIL, 0);
    end
    setup(1'b1);
    test_traffic(20, 100);
  endtask

  initial begin
    consume_enabled = 1'b0;
    check_priority = 1'b0;
    ready_pct = 50;
    model_stall = 1'b0;
    wipe_done = 1'b1;
    region_max_key = '0;
    zeroize_hold = '0;
    turnarounds = 0;
    turnarounds_behind_other = 0;
    turnaround_max = 0;
    behind_other_max = 0;
    local_completions = 0;
    dispatches_at_finish = 0;
    fetch_latency_min = UNSET;
    fetch_latency_max = 0;
    completions = 0;
    cycle_checks = 0;
    doorbells_in_fetch = 0;
    aborts_meeting_write = 0;
    max_cpl_backlog = 0;
    u_lite.delay_max = 2;
    u_mem.set_traffic(70, 0, 20);
    if (u_mem.write_order == u_mem.ORDER_W_FIRST) $display("AXI write order: W first");
    else $display("AXI write order: AW first");
    reset_all();

    // a read in the first cycle after reset
    u_lite.read_ok(RF_REG_ID, completions);
    if (completions != RF_ID_VALUE) fail("ID read right after reset");
    completions = 0;

    test_registers();
    test_read_write_order();
    reset_all();
    setup(1'b1);
    test_traffic(110, 300);
    $display("traffic: %0d completions checked", completions);
    test_aborts();
    test_abort_race();
    test_load_hold();
    test_load_hold_outside();
    test_fetch_error();
    test_weighted();
    test_full_ring();
    $display("after full ring: %0d completions, %0d cycle counts checked", completions, cycle_checks);
    test_cpl_error();

    reset_all();
    setup(1'b1);
    test_reset_mid_traffic();
    test_cpl_behind_client();
    test_fault();
    reset_all();
    setup(1'b1);
    test_owner_fault(RF_DMA_HOST, 4);
    reset_all();
    setup(1'b1);
    test_owner_fault(RF_DMA_V, 1);
    reset_all();
    setup(1'b1);
    test_owner_fault(RF_DMA_F, 4);
    reset_all();
    test_keygen_registers();

    if (completions < 700) fail($sformatf("only %0d completions", completions));
    if (doorbells_in_fetch == 0) fail("no doorbell arrived during a fetch of its queue");
    $display("coverage: %0d doorbells during a fetch, %0d aborts met their completion write",
             doorbells_in_fetch, aborts_meeting_write);
    if (u_mem.protocol_errors != 0) fail("memory model saw protocol errors");
    if (u_mem.write_order == u_mem.ORDER_W_FIRST) begin
      if (u_mem.beats_ahead == 0 || u_mem.aw_waits_for_w == 0)
        fail("the slave never took data ahead of its address or never held an address for its data");
      $display("W first: %0d beats ahead of their address, %0d cycles of AW held for W", u_mem.beats_ahead,
               u_mem.aw_waits_for_w);
    end
    $display("%0d completions, %0d cycle counts checked", completions, cycle_checks);
    $display("completion writer: %0d turnarounds, longest %0d cycles", turnarounds, turnaround_max);
    $display("completion writer: %0d turnarounds behind another client's address held on AW, longest %0d cycles",
             turnarounds_behind_other, behind_other_max);
    $display("%0d descriptors completed in their head buffer", local_completions);
    $display("%0d dispatches in the cycle the previous entry of their queue entered the FIFO", dispatches_at_finish);
    if (dispatches_at_finish == 0) fail("no queue dispatched in the cycle its previous entry entered the FIFO");
    $display("last R beat to descriptor complete: %0d to %0d cycles", fetch_latency_min + 1, fetch_latency_max + 1);
    if (local_completions == 0) fail("no descriptor was completed in its head buffer");
    if (turnarounds == 0) fail("no completion write followed another waiting in the FIFO");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
