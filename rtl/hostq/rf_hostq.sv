module rf_hostq #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type job_t = rf_pkg::rf_job_t,
    parameter type done_t = rf_pkg::rf_job_done_t,
    parameter type cmd_t = rf_pkg::rf_dma_cmd_t,
    parameter type rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type wbeat_t = rf_pkg::rf_dma_wbeat_t,
    parameter type wresp_t = rf_pkg::rf_dma_wresp_t,
    localparam int unsigned QUEUES = rf_pkg::RF_QUEUES,
    localparam int unsigned CONTEXTS = 3,
    localparam int unsigned LITE_ADDR_W = rf_pkg::RF_LITE_ADDR_W,
    localparam int unsigned LITE_DATA_W = rf_pkg::RF_LITE_DATA_W,
    localparam int unsigned CONST_ADDR_W = rf_pkg::RF_CONST_ADDR_W,
    localparam int unsigned REGIONS = rf_pkg::rf_regions(CFG)
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input logic [LITE_ADDR_W-1:0] s_axil_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    // protection bits and strobes are ignored, every access is a whole word
    input logic [2:0] s_axil_awprot,
    input logic [LITE_DATA_W/8-1:0] s_axil_wstrb,
    input logic [2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [LITE_DATA_W-1:0] s_axil_wdata,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [LITE_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [LITE_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,

    // constant store window
    output logic const_wr_valid,
    input logic const_wr_ready,
    output logic [CONST_ADDR_W-1:0] const_wr_addr,
    output logic [31:0] const_wr_data,
    input logic const_wr_err,
    output logic const_rd_valid,
    input logic const_rd_ready,
    output logic [CONST_ADDR_W-1:0] const_rd_addr,
    input logic [31:0] const_rd_data,
    input logic const_rd_err,
    output logic const_set,
    input logic const_valid,
    output logic const_lock,

    // sequencer
    output logic [CONTEXTS-1:0] job_valid,
    input logic [CONTEXTS-1:0] job_ready,
    output job_t job[CONTEXTS],
    output logic abort_valid,
    output logic [1:0] abort_queue,
    output logic [5:0] abort_index,
    input logic done_valid,
    output logic done_ready,
    input done_t done,
    input logic [CONTEXTS-1:0] ctx_busy,
    input logic engine_idle,
    input logic wipe_done,
    input logic [REGIONS-1:0] region_max_key,
    input logic [REGIONS-1:0] zeroize_hold,
    output logic [15:0] restart_limit,
    output logic [15:0] keygen_limit,
    output logic [31:0] dma_timeout,
    output logic dispatch_enable,
    output logic fault,

    // DMA read client, descriptor fetch
    output logic   rd_cmd_valid,
    input  logic   rd_cmd_ready,
    output cmd_t   rd_cmd,
    input  logic   rd_beat_valid,
    output logic   rd_beat_ready,
    input  rbeat_t rd_beat,
    input  logic   fetch_addr_issued,

    // DMA write client, completion ring
    output logic   wr_cmd_valid,
    input  logic   wr_cmd_ready,
    output cmd_t   wr_cmd,
    output logic   wr_beat_valid,
    input  logic   wr_beat_ready,
    output wbeat_t wr_beat,
    input  logic   wr_resp_valid,
    input  wresp_t wr_resp,
    input  logic   cpl_addr_issued,

    // bus fault from the DMA
    input logic fault_valid,
    input rf_pkg::rf_axi_ch_e fault_channel,
    input logic [rf_pkg::RF_AXI_ADDR_W-1:0] fault_addr,
    input logic [1:0] fault_client,

    output logic irq
);

  import rf_pkg::*;

  localparam int unsigned INDEX_W = $clog2(RF_RING_ENTRIES);
  localparam int unsigned RING_W = $clog2(RF_CPL_ENTRIES);
  localparam int unsigned QSEL_W = $clog2(QUEUES);
  localparam int unsigned DESC_BEATS = $bits(rf_desc_t) / RF_AXI_DATA_W;
  localparam int unsigned STAMP_W = 48;
  localparam int unsigned CTX_F = 0;
  localparam int unsigned CTX_V = 1;
  localparam int unsigned CTX_Z = 2;
  typedef logic [INDEX_W-1:0] index_t;

  // register values
  logic ctrl_dispatch;
  logic ctrl_weighted;
  logic [QUEUES-1:0][7:0] weights;
  logic fault_seen;
  logic [QUEUES-1:0][RF_AXI_ADDR_W-1:6] q_base;
  logic [QUEUES-1:0][INDEX_W-1:0] q_head;
  logic [QUEUES-1:0][INDEX_W-1:0] q_tail;
  logic [QUEUES-1:0] q_enable;
  logic [RF_AXI_ADDR_W-1:4] cpl_base;
  logic [RING_W-1:0] cpl_head;
  logic [RING_W-1:0] cpl_tail;
  logic [RF_CONST_PAGE_W-1:0] const_page;

  // queue state
  logic [RF_RING_ENTRIES-1:0] pending[QUEUES];
  logic [$bits(rf_desc_t)-1:0] head_desc[QUEUES];
  logic [QUEUES-1:0] head_full;
  logic [QUEUES-1:0] head_err;
  index_t head_index[QUEUES];
  index_t fetch_index[QUEUES];
  logic [QUEUES-1:0] running;
  logic [QUEUES-1:0] in_flight;
  logic [QUEUES-1:0] finishing;
  index_t job_index[QUEUES];
  logic [2:0] unwritten[QUEUES];
  logic [STAMP_W-1:0] now;
  logic [STAMP_W-1:0] head_origin[QUEUES];
  logic [STAMP_W-1:0] job_origin[QUEUES];
  logic [STAMP_W-1:0] cpl_origin;

  // completion writer results
  logic cpl_written;
  logic cpl_failed;
  logic cpl_active;
  logic cpl_empty;
  // verilator lint_off UNUSEDSIGNAL
  // only the queue and index of these entries are needed here
  done_t cpl_written_entry;
  done_t cpl_current;
  // verilator lint_on UNUSEDSIGNAL

  // AXI4-Lite port and constant window
  logic reg_write;
  logic [LITE_ADDR_W-1:2] aw_addr;
  logic [LITE_DATA_W-1:0] w_data;
  logic [LITE_ADDR_W-1:2] ar_addr;
  logic [31:0] rd_value;
  logic rd_hit;
  logic wr_hit;

  rf_hostq_lite u_lite (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .const_page(const_page),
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
      .reg_write(reg_write),
      .reg_write_addr(aw_addr),
      .reg_write_data(w_data),
      .reg_write_hit(wr_hit),
      .reg_read_addr(ar_addr),
      .reg_read_data(rd_value),
      .reg_read_hit(rd_hit)
  );

  // register file and abort requests
  logic status_idle;
  logic fetch_idle;
  logic abort_accept;
  logic [QSEL_W-1:0] abort_write_queue;
  index_t abort_write_index;
  logic [1:0] fault_queue;
  index_t fault_index;

  rf_hostq_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .reg_write(reg_write),
      .reg_write_addr(aw_addr),
      .reg_write_data(w_data),
      .reg_write_hit(wr_hit),
      .reg_read_addr(ar_addr),
      .reg_read_data(rd_value),
      .reg_read_hit(rd_hit),
      .ctrl_dispatch(ctrl_dispatch),
      .ctrl_weighted(ctrl_weighted),
      .weights(weights),
      .restart_limit(restart_limit),
      .keygen_limit(keygen_limit),
      .const_page(const_page),
      .dma_timeout(dma_timeout),
      .q_base(q_base),
      .q_tail(q_tail),
      .q_enable(q_enable),
      .cpl_base(cpl_base),
      .cpl_head(cpl_head),
      .const_set(const_set),
      .fault_seen(fault_seen),
      .q_head(q_head),
      .cpl_tail(cpl_tail),
      .status_idle(status_idle),
      .wipe_done(wipe_done),
      .const_valid(const_valid),
      .cpl_written(cpl_written),
      .cpl_written_queue(cpl_written_entry.queue_id),
      .cpl_written_index(cpl_written_entry.index),
      .abort_accept(abort_accept),
      .abort_write_queue(abort_write_queue),
      .abort_write_index(abort_write_index),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .abort_index(abort_index),
      .cpl_failed(cpl_failed),
      .fault_valid(fault_valid),
      .fault_channel(fault_channel),
      .fault_addr(fault_addr),
      .fault_queue(fault_queue),
      .fault_index(fault_index),
      .irq(irq)
  );

  // descriptor fetch, one read of four beats at a time
  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_CMD,
    FETCH_DATA
  } fetch_state_e;

  fetch_state_e fetch_state;
  logic [QUEUES-1:0] fetch_want;
  logic [QUEUES-1:0] fetch_grant;
  logic [QSEL_W-1:0] fetch_pick;
  logic [QSEL_W-1:0] fetch_queue;
  logic [RF_AXI_ADDR_W-1:0] fetch_addr;
  logic [$clog2(DESC_BEATS)-1:0] fetch_beat;
  logic fetch_start;
  logic fetch_done;

  for (genvar q = 0; q < QUEUES; q++) begin : g_fetch_want
    assign fetch_want[q] = q_enable[q] && !head_full[q] && (fetch_index[q] != q_tail[q]) && !fault_seen &&
      !(fetch_state != FETCH_IDLE && fetch_queue == QSEL_W'(q));
  end

  rf_rr_arb #(
      .N(QUEUES)
  ) u_fetch_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(fetch_want),
      .advance(fetch_idle),
      .grant(fetch_grant)
  );

  always_comb begin
    fetch_pick = '0;
    for (int q = 0; q < QUEUES; q++) if (fetch_grant[q]) fetch_pick = QSEL_W'(q);
  end

  assign fetch_idle = (fetch_state == FETCH_IDLE);
  assign fetch_start = fetch_idle && (fetch_grant != '0);
  assign fetch_done = (fetch_state == FETCH_DATA) && rd_beat_valid && rd_beat.last;
  assign rd_cmd_valid = (fetch_state == FETCH_CMD);
  assign rd_cmd = '{addr: fetch_addr, len: 32'($bits(rf_desc_t) / 8)};
  assign rd_beat_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state <= FETCH_IDLE;
      fetch_queue <= '0;
      fetch_addr  <= '0;
      fetch_beat  <= '0;
    end else begin
      unique case (fetch_state)
        FETCH_IDLE: begin
          if (fetch_start) begin
            fetch_queue <= fetch_pick;
            fetch_addr <= {
              q_base[fetch_pick] + (RF_AXI_ADDR_W - 6)'(fetch_index[fetch_pick]), 6'b0
            };
            fetch_state <= FETCH_CMD;
          end
        end
        // a bus fault ends the fetch, the master takes its command and drops it
        FETCH_CMD: begin
          if (rd_cmd_ready) begin
            fetch_beat  <= '0;
            fetch_state <= fault_seen ? FETCH_IDLE : FETCH_DATA;
          end
        end
        FETCH_DATA: begin
          if (fault_seen) begin
            fetch_state <= FETCH_IDLE;
          end else if (rd_beat_valid) begin
            fetch_beat <= fetch_beat + 1'b1;
            if (rd_beat.last) fetch_state <= FETCH_IDLE;
          end
        end
        default: fetch_state <= FETCH_IDLE;
      endcase
    end
  end

  // head buffers and dispatch
  logic gate;
  logic [QUEUES-1:0] local_kind;
  logic [QUEUES-1:0] head_ready;
  logic [QUEUES-1:0] local_want;
  logic [CONTEXTS-1:0][QUEUES-1:0] candidate;
  logic [CONTEXTS-1:0][QUEUES-1:0] ctx_grant;
  logic [QSEL_W-1:0] ctx_pick[CONTEXTS];
  logic [CONTEXTS-1:0] job_fire;
  logic [QUEUES-1:0] dispatched;
  logic local_valid;
  logic local_fire;
  logic [QSEL_W-1:0] local_pick;
  logic [QUEUES-1:0] leaves;
  logic [QUEUES-1:0] waiting;
  logic cpl_in_valid;
  logic cpl_in_ready;
  done_t cpl_in;
  done_t local_entry;

  assign gate = ctrl_dispatch && const_valid && wipe_done && !fault_seen;

  // the queue may dispatch to another context in the cycle its entry enters the completion FIFO
  for (genvar q = 0; q < QUEUES; q++) begin : g_in_flight
    assign finishing[q] = done_valid && done_ready && done.queue_id == QSEL_W'(q);
    assign in_flight[q] = running[q] && !finishing[q];
  end

  // LOAD_KEY and KEYGEN held while a ZEROIZE holds one of the regions they overwrite
  typedef logic [REGIONS-1:0] region_mask_t;

  logic [QUEUES-1:0] load_held;

  for (genvar q = 0; q < QUEUES; q++) begin : g_load_hold
    rf_desc_t held_desc;
    logic held_builds_key;
    assign held_desc = rf_desc_t'(head_desc[q]);
    assign held_builds_key = rf_builds_key(held_desc.opcode);
    assign load_held[q] = held_builds_key &&
      (region_mask_t'(rf_job_regions(CFG, held_desc, rf_region_mask_t'(region_max_key))) &
        zeroize_hold) != '0;
  end

  function automatic int unsigned context_of(rf_opcode_e opcode);
    unique case (opcode)
      RF_OP_VERIFY: return CTX_V;
      RF_OP_ZEROIZE: return CTX_Z;
      default: return CTX_F;
    endcase
  endfunction

  for (genvar q = 0; q < QUEUES; q++) begin : g_head
    // verilator lint_off UNUSEDSIGNAL
    // dispatch looks at the opcode only
    rf_desc_t desc;
    // verilator lint_on UNUSEDSIGNAL

    assign desc = rf_desc_t'(head_desc[q]);

    // a fetch error or a pending abort completes here, except that ZEROIZE ignores abort
    assign local_kind[q] = head_err[q] || (pending[q][head_index[q]] && desc.opcode != RF_OP_ZEROIZE);
    assign head_ready[q] = head_full[q] && !in_flight[q] && !fault_seen;

    // a local completion waits for the registered state, because done_ready depends on local_valid
    assign local_want[q] = head_full[q] && !running[q] && !fault_seen && local_kind[q];

    for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
      assign candidate[c][q] = head_ready[q] && !local_kind[q] && gate && (context_of(
          desc.opcode
      ) == c) && !(c == CTX_F && load_held[q]);
    end

    always_comb begin
      dispatched[q] = 1'b0;
      for (int c = 0; c < CONTEXTS; c++) if (job_fire[c] && ctx_grant[c][q]) dispatched[q] = 1'b1;
    end

    assign leaves[q]  = dispatched[q] || (local_fire && local_pick == QSEL_W'(q));
    assign waiting[q] = head_full[q] && (running[q] || !local_kind[q]);
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_dispatch
    rf_hostq_arb #(
        .N(QUEUES)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(candidate[c]),
        .weighted(ctrl_weighted),
        .weights(weights),
        .advance(job_fire[c]),
        .grant(ctx_grant[c]),
        .grant_index(ctx_pick[c])
    );

    assign job_valid[c] = (ctx_grant[c] != '0);
    assign job_fire[c]  = job_valid[c] && job_ready[c];

    always_comb begin
      job[c] = '0;
      job[c].desc = rf_desc_t'(head_desc[ctx_pick[c]]);
      job[c].queue_id = ctx_pick[c];
      job[c].index = head_index[ctx_pick[c]];
      job[c].aborted = 1'b0;
    end
  end

  // local completions go ahead of the sequencer into the completion FIFO
  always_comb begin
    local_pick = '0;
    for (int q = QUEUES - 1; q >= 0; q--) if (local_want[q]) local_pick = QSEL_W'(q);
  end

  assign local_valid = (local_want != '0);
  assign local_fire  = local_valid && cpl_in_ready;

  // verilator lint_off UNUSEDSIGNAL
  // a local completion copies the tag only
  rf_desc_t local_desc;
  // verilator lint_on UNUSEDSIGNAL

  assign local_desc = rf_desc_t'(head_desc[local_pick]);

  always_comb begin
    local_entry = '0;
    local_entry.status = head_err[local_pick] ? RF_ST_DMA_ERROR : RF_ST_ABORTED;
    local_entry.restarts = '0;
    local_entry.queue_id = local_pick;
    local_entry.index = head_index[local_pick];
    local_entry.tag = head_err[local_pick] ? '0 : local_desc.tag;
  end

  // a job's count starts as its read address is issued and moves on by every waiting cycle
  assign cpl_in_valid = local_valid || done_valid;
  assign cpl_in = local_valid ? local_entry : done;
  assign cpl_origin = local_valid ? head_origin[local_pick] : job_origin[done.queue_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end
  assign done_ready = cpl_in_ready && !local_valid;

  // queue state
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    logic fetching;
    logic written_here;
    logic queued_here;

    assign fetching = (fetch_state != FETCH_IDLE) && fetch_queue == QSEL_W'(q);
    assign written_here = cpl_written && cpl_written_entry.queue_id == QSEL_W'(q);
    assign queued_here = cpl_in_valid && cpl_in_ready && cpl_in.queue_id == QSEL_W'(q);

    always_ff @(posedge clk) begin
      if (fetching && rd_beat_valid)
        head_desc[q][fetch_beat*RF_AXI_DATA_W+:RF_AXI_DATA_W] <= rd_beat.data;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_full[q] <= 1'b0;
        head_err[q] <= 1'b0;
        head_index[q] <= '0;
        fetch_index[q] <= '0;
        running[q] <= 1'b0;
        job_index[q] <= '0;
        unwritten[q] <= '0;
        q_head[q] <= '0;
        pending[q] <= '0;
        head_origin[q] <= '0;
        job_origin[q] <= '0;
      end else begin
        if (fetching && fetch_done) begin
          head_full[q] <= 1'b1;
          head_err[q] <= rd_beat.err;
          head_index[q] <= fetch_index[q];
          fetch_index[q] <= fetch_index[q] + 1'b1;
        end

        if (leaves[q]) begin
          head_full[q] <= 1'b0;
          job_index[q] <= head_index[q];
        end
        if (finishing[q]) running[q] <= 1'b0;
        if (dispatched[q]) running[q] <= 1'b1;
        unwritten[q] <= unwritten[q] + 3'(queued_here) - 3'(written_here);
        if (written_here) begin
          q_head[q] <= q_head[q] + 1'b1;
          pending[q][cpl_written_entry.index] <= 1'b0;
        end
        if (abort_accept && abort_write_queue == QSEL_W'(q)) pending[q][abort_write_index] <= 1'b1;

        if (fetching && fetch_addr_issued) head_origin[q] <= now;
        else if (waiting[q]) head_origin[q] <= head_origin[q] + 1'b1;
        if (leaves[q]) job_origin[q] <= head_origin[q];
      end
    end
  end

  // completion ring
  rf_hostq_cpl #(
      .done_t (done_t),
      .cmd_t  (cmd_t),
      .wbeat_t(wbeat_t),
      .wresp_t(wresp_t)
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpl_in_valid),
      .in_ready(cpl_in_ready),
      .in_data(cpl_in),
      .in_origin(cpl_origin),
      .now(now),
      .ring_base(cpl_base),
      .ring_head(cpl_head),
      .ring_tail(cpl_tail),
      .stop(fault_seen),
      .wr_cmd_valid(wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_cmd(wr_cmd),
      .aw_issued(cpl_addr_issued),
      .wr_beat_valid(wr_beat_valid),
      .wr_beat_ready(wr_beat_ready),
      .wr_beat(wr_beat),
      .wr_resp_valid(wr_resp_valid),
      .wr_resp(wr_resp),
      .written(cpl_written),
      .written_entry(cpl_written_entry),
      .failed(cpl_failed),
      .active(cpl_active),
      .empty(cpl_empty),
      .current(cpl_current)
  );

  // owners of the contexts, for the fault record
  logic [1:0] owner_queue[CONTEXTS];
  index_t owner_index[CONTEXTS];

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_owner
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_queue[c] <= '0;
        owner_index[c] <= '0;
      end else if (job_fire[c]) begin
        owner_queue[c] <= ctx_pick[c];
        owner_index[c] <= head_index[ctx_pick[c]];
      end
    end
  end

  always_comb begin
    if (fault_client == 2'(RF_DMA_HOST)) begin
      if (fault_channel inside {RF_CH_AR, RF_CH_R}) begin
        fault_queue = fetch_queue;
        fault_index = fetch_index[fetch_queue];
      end else begin
        fault_queue = cpl_current.queue_id;
        fault_index = cpl_current.index;
      end
    end else if (fault_client == 2'(RF_DMA_F)) begin
      fault_queue = owner_queue[CTX_F];
      fault_index = owner_index[CTX_F];
    end else begin
      fault_queue = owner_queue[CTX_V];
      fault_index = owner_index[CTX_V];
    end
  end

  assign const_lock = ctrl_dispatch || (ctx_busy != '0) || fault_seen;
  assign dispatch_enable = ctrl_dispatch;
  assign fault = fault_seen;
  // after a bus fault only the fault wipes of the contexts are waited for
  assign status_idle = fault_seen ? engine_idle : engine_idle && fetch_idle && !cpl_active && cpl_empty;

`ifndef SYNTHESIS
  // completions per queue in descriptor order, each exactly once
  a_cpl_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cpl_written || cpl_written_entry.index == q_head[cpl_written_entry.queue_id]);
  a_cpl_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cpl_written || unwritten[cpl_written_entry.queue_id] != '0);
  a_done_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(done_valid && done_ready) || (running[done.queue_id] && done.index == job_index[done.queue_id]));
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (leaves & in_flight) == '0);
  a_local_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n) local_fire |-> !running[local_pick]);
  a_leave_full :
  assert property (@(posedge clk) disable iff (!rst_n) (leaves & ~head_full) == '0);
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_rules
    a_head_is_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      !head_full[q] || head_index[q] == q_head[q] + index_t'(unwritten[q]) + index_t'(running[q]));
    a_fetch_is_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      fetch_index[q] == q_head[q] + index_t'(unwritten[q]) + index_t'(running[q]) + index_t'(head_full[q]));
    a_unwritten_room :
    assert property (@(posedge clk) disable iff (!rst_n) unwritten[q] != '1);
    a_fetch_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      index_t'(fetch_index[q] - q_head[q]) <= index_t'(q_tail[q] - q_head[q]));
  end
  a_held_load_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_fire[CTX_F] |-> !load_held[ctx_pick[CTX_F]]);

  // an aborted head enters the completion FIFO within QUEUES - 1 cycles in which there is room
  logic [1:0] local_delay[QUEUES];
  for (genvar q = 0; q < QUEUES; q++) begin : g_local_bound
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) local_delay[q] <= '0;
      else if (!local_want[q] || (local_fire && local_pick == QSEL_W'(q))) local_delay[q] <= '0;
      else if (cpl_in_ready) local_delay[q] <= local_delay[q] + 1'b1;
    end
    a_local_prompt :
    assert property (@(posedge clk) disable iff (!rst_n)
      local_want[q] && cpl_in_ready && 32'(local_delay[q]) == QUEUES - 1 |->
        local_fire && local_pick == QSEL_W'(q));
  end

  a_zeroize_only_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) (dispatched & local_kind) == '0);

  // handshakes
  a_ar_in_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_addr_issued |-> fetch_state == FETCH_DATA);
  a_beat_in_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_beat_valid && !fault_seen |-> fetch_state == FETCH_DATA && rd_beat.bytes == 5'd16);
  a_fetch_ends_on_fault :
  assert property (@(posedge clk) disable iff (!rst_n) fault_seen && !rd_cmd_valid |=> fetch_idle);
  a_rd_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid && $stable(
      rd_cmd
  ));
`endif

endmodule
