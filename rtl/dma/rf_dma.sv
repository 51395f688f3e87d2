module rf_dma #(
    // verilator lint_off UNUSEDPARAM
    // the build options do not change the master, the port is kept for uniform instancing
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter type cmd_t = rf_pkg::rf_dma_cmd_t,
    parameter type rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type wbeat_t = rf_pkg::rf_dma_wbeat_t,
    parameter type wresp_t = rf_pkg::rf_dma_wresp_t,
    localparam int unsigned RD = rf_pkg::RF_DMA_RD_CLIENTS,
    localparam int unsigned WR = rf_pkg::RF_DMA_WR_CLIENTS,
    localparam int unsigned ADDR_W = rf_pkg::RF_AXI_ADDR_W,
    localparam int unsigned DATA_W = rf_pkg::RF_AXI_DATA_W,
    localparam int unsigned ID_W = rf_pkg::RF_AXI_ID_W
) (
    input logic clk,
    input logic rst_n,
    input logic [31:0] timeout,

    // read clients
    input logic [RD-1:0] rd_cmd_valid,
    output logic [RD-1:0] rd_cmd_ready,
    input cmd_t rd_cmd[RD],
    output logic [RD-1:0] rd_beat_valid,
    input logic [RD-1:0] rd_beat_ready,
    output rbeat_t rd_beat[RD],

    // write clients
    input logic [WR-1:0] wr_cmd_valid,
    output logic [WR-1:0] wr_cmd_ready,
    input cmd_t wr_cmd[WR],
    input logic [WR-1:0] wr_beat_valid,
    output logic [WR-1:0] wr_beat_ready,
    input wbeat_t wr_beat[WR],
    output logic [WR-1:0] wr_resp_valid,
    output wresp_t wr_resp[WR],

    // first valid cycle of each address per client, for cycle counts
    output logic [RD-1:0] rd_addr_issued,
    output logic [WR-1:0] wr_addr_issued,

    // bus fault
    output logic fault_valid,
    output rf_pkg::rf_axi_ch_e fault_channel,
    output logic [ADDR_W-1:0] fault_addr,
    output logic [1:0] fault_client,

    // AXI4 master
    output logic [ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [DATA_W-1:0] m_axi_wdata,
    output logic [DATA_W/8-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic [DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready
);

  import rf_pkg::*;

  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned BUFFER_BEATS = 32;
  localparam int unsigned FREE_W = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned BEAT_W = ADDR_W - 4;
  localparam int unsigned COUNT_W = 29;
  localparam logic [2:0] SIZE_16 = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
  } ar_req_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
    logic final_burst;
  } aw_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic last;
    logic [ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
  } w_req_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } r_rsp_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [1:0] resp;
  } b_rsp_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [3:0] len;
    logic [ADDR_W-1:0] addr;
    logic final_burst;
  } w_order_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic final_burst;
  } wr_pending_t;

  logic alive;
  logic halted;
  logic [OUT_W-1:0] rd_issued;
  logic [OUT_W-1:0] wr_issued;
  logic [RD-1:0] rd_addr_sent;
  logic [WR-1:0] wr_addr_sent;
  logic ar_fresh;
  logic aw_fresh;

  // no port takes anything until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alive <= 1'b0;
    else alive <= 1'b1;
  end

  // an address is new at the port in its first valid cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_fresh <= 1'b1;
      aw_fresh <= 1'b1;
    end else begin
      ar_fresh <= !m_axi_arvalid || m_axi_arready;
      aw_fresh <= !m_axi_awvalid || m_axi_awready;
    end
  end

  // read command split and buffers
  logic [RD-1:0] rsplit_start_ready;
  logic [RD-1:0] rbuf_cmd_ready;
  logic [RD-1:0] rsplit_valid;
  logic [RD-1:0] rsplit_ready;
  // verilator lint_off UNUSEDSIGNAL
  // reads need no end-of-command marker, the buffer counts bytes
  logic [RD-1:0] rsplit_last;
  // verilator lint_on UNUSEDSIGNAL
  logic [BEAT_W-1:0] rsplit_beat[RD];
  logic [3:0] rsplit_len[RD];
  logic [FREE_W-1:0] rbuf_free[RD];
  logic [RD-1:0] ar_request;
  logic [RD-1:0] ar_grant;
  logic [RD-1:0] raw_valid;
  logic [RD-1:0] rd_pending_valid;
  logic [RD-1:0] rd_pending_ready;
  logic [ADDR_W-1:0] rd_pending_addr[RD];
  logic [$clog2(MAX_OUTSTANDING+1)-1:0] rd_pending_count[RD];
  logic ar_in_valid;
  logic ar_in_ready;
  ar_req_t ar_in;
  ar_req_t ar_out;
  logic r_out_valid;
  r_rsp_t r_in;
  r_rsp_t r_out;

  for (genvar c = 0; c < RD; c++) begin : g_rd
    logic [32:0] span;

    // an empty read fetches nothing but still returns one empty last beat
    assign span = (rd_cmd[c].len == '0) ? '0 : 33'(rd_cmd[c].addr[3:0]) + 33'(rd_cmd[c].len) + 33'd15;
    assign rd_cmd_ready[c] = alive && rsplit_start_ready[c] && rbuf_cmd_ready[c];
    assign ar_request[c] = rsplit_valid[c] && !halted &&
      (rbuf_free[c] >= FREE_W'(rsplit_len[c]) + 1'b1) && (32'(rd_issued) < MAX_OUTSTANDING);
    assign rsplit_ready[c] = ar_grant[c] && ar_in_ready;
    assign raw_valid[c] = r_out_valid && (r_out.id == ID_W'(c));
    assign rd_addr_sent[c] = m_axi_arvalid && m_axi_arready && (m_axi_arid == ID_W'(c));
    assign rd_addr_issued[c] = m_axi_arvalid && ar_fresh && (m_axi_arid == ID_W'(c));

    rf_dma_split #(
        .BEAT_W (BEAT_W),
        .COUNT_W(COUNT_W)
    ) u_split (
        .clk(clk),
        .rst_n(rst_n),
        .start_valid(rd_cmd_valid[c] && rd_cmd_ready[c]),
        .start_ready(rsplit_start_ready[c]),
        .start_beat(rd_cmd[c].addr[ADDR_W-1:4]),
        .start_count(COUNT_W'(span >> 4)),
        .burst_valid(rsplit_valid[c]),
        .burst_ready(rsplit_ready[c]),
        .burst_beat(rsplit_beat[c]),
        .burst_len(rsplit_len[c]),
        .burst_last(rsplit_last[c])
    );

    rf_dma_rd_buffer #(
        .rbeat_t(rbeat_t),
        .DEPTH  (BUFFER_BEATS)
    ) u_buffer (
        .clk(clk),
        .rst_n(rst_n),
        .cmd_valid(rd_cmd_valid[c] && rd_cmd_ready[c]),
        .cmd_ready(rbuf_cmd_ready[c]),
        .cmd_offset(rd_cmd[c].addr[3:0]),
        .cmd_len(rd_cmd[c].len),
        .reserve_valid(rsplit_ready[c]),
        .reserve_beats(5'(rsplit_len[c]) + 5'd1),
        .free_beats(rbuf_free[c]),
        .raw_valid(raw_valid[c]),
        .raw_data(r_out.data),
        .raw_err(r_out.resp[1]),
        .beat_valid(rd_beat_valid[c]),
        .beat_ready(rd_beat_ready[c]),
        .beat(rd_beat[c])
    );

    // bursts on the bus, oldest first, for response timing and fault address
    rf_fifo #(
        .data_t(logic [ADDR_W-1:0]),
        .DEPTH (MAX_OUTSTANDING)
    ) u_pending (
        .clk(clk),
        .rst_n(rst_n),
        .flush(1'b0),
        .in_valid(rd_addr_sent[c]),
        .in_ready(rd_pending_ready[c]),
        .in_data(m_axi_araddr),
        .out_valid(rd_pending_valid[c]),
        .out_ready(raw_valid[c] && r_out.last),
        .out_data(rd_pending_addr[c]),
        .count(rd_pending_count[c])
    );
  end

  // read address channel
  rf_rr_arb #(
      .N(RD)
  ) u_ar_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(ar_request),
      .advance(ar_in_ready),
      .grant(ar_grant)
  );

  assign ar_in_valid = |ar_grant;

  always_comb begin
    ar_in = '0;
    for (int c = 0; c < RD; c++) begin
      if (ar_grant[c]) begin
        ar_in.id   = ID_W'(c);
        ar_in.addr = {rsplit_beat[c], 4'b0000};
        ar_in.len  = 8'(rsplit_len[c]);
      end
    end
  end

  rf_skid #(
      .data_t(ar_req_t)
  ) u_ar_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_in_valid),
      .in_ready(ar_in_ready),
      .in_data(ar_in),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data(ar_out)
  );

  assign m_axi_arid = ar_out.id;
  assign m_axi_araddr = ar_out.addr;
  assign m_axi_arlen = ar_out.len;
  assign m_axi_arsize = SIZE_16;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;

  // read data channel, never back-pressured
  assign r_in = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};

  logic r_in_ready;
  logic b_in_ready;

  assign m_axi_rready = alive && r_in_ready;
  assign m_axi_bready = alive && b_in_ready;

  rf_skid #(
      .data_t(r_rsp_t)
  ) u_r_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(m_axi_rvalid && alive),
      .in_ready(r_in_ready),
      .in_data(r_in),
      .out_valid(r_out_valid),
      .out_ready(1'b1),
      .out_data(r_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_issued <= '0;
    else
      rd_issued <= rd_issued + OUT_W'(ar_in_valid && ar_in_ready) - OUT_W'(r_out_valid && r_out.last);
  end

  // write command split
  logic [WR-1:0] wsplit_valid;
  logic [WR-1:0] wsplit_ready;
  logic [WR-1:0] wsplit_last;
  logic [BEAT_W-1:0] wsplit_beat[WR];
  logic [3:0] wsplit_len[WR];
  logic [WR-1:0] aw_request;
  logic [WR-1:0] aw_grant;
  logic aw_in_valid;
  logic aw_in_ready;
  aw_req_t aw_in;
  aw_req_t aw_out;
  logic order_in_ready;
  logic order_valid;
  logic order_pop;
  w_order_t order_in;
  w_order_t order_head;
  logic [$clog2(MAX_OUTSTANDING+1)-1:0] order_count;
  logic w_in_valid;
  logic w_in_ready;
  w_req_t w_in;
  w_req_t w_out;
  logic [3:0] w_beat_count;
  logic b_out_valid;
  b_rsp_t b_in;
  b_rsp_t b_out;
  logic [WR-1:0] wr_pending_valid;
  logic [WR-1:0] wr_pending_ready;
  wr_pending_t wr_pending_head[WR];
  logic [$clog2(MAX_OUTSTANDING+1)-1:0] wr_pending_count[WR];
  logic [OUT_W-1:0] w_done[WR];
  logic [WR-1:0] b_seen;
  logic [WR-1:0] wr_err;

  logic [WR-1:0] wsplit_start_ready;

  for (genvar c = 0; c < WR; c++) begin : g_wr
    assign wr_cmd_ready[c] = alive && wsplit_start_ready[c];
    assign aw_request[c] = wsplit_valid[c] && !halted && order_in_ready &&
      (32'(wr_issued) < MAX_OUTSTANDING);
    assign wsplit_ready[c] = aw_grant[c] && aw_in_ready;
    assign b_seen[c] = b_out_valid && (b_out.id == ID_W'(c));
    assign wr_addr_sent[c] = m_axi_awvalid && m_axi_awready && (m_axi_awid == ID_W'(c));
    assign wr_addr_issued[c] = m_axi_awvalid && aw_fresh && (m_axi_awid == ID_W'(c));

    rf_dma_split #(
        .BEAT_W (BEAT_W),
        .COUNT_W(COUNT_W)
    ) u_split (
        .clk(clk),
        .rst_n(rst_n),
        .start_valid(wr_cmd_valid[c] && alive),
        .start_ready(wsplit_start_ready[c]),
        .start_beat(wr_cmd[c].addr[ADDR_W-1:4]),
        .start_count(COUNT_W'(wr_cmd[c].len[31:4])),
        .burst_valid(wsplit_valid[c]),
        .burst_ready(wsplit_ready[c]),
        .burst_beat(wsplit_beat[c]),
        .burst_len(wsplit_len[c]),
        .burst_last(wsplit_last[c])
    );

    rf_fifo #(
        .data_t(wr_pending_t),
        .DEPTH (MAX_OUTSTANDING)
    ) u_pending (
        .clk(clk),
        .rst_n(rst_n),
        .flush(1'b0),
        .in_valid(wr_addr_sent[c]),
        .in_ready(wr_pending_ready[c]),
        .in_data('{addr: m_axi_awaddr, final_burst: aw_out.final_burst}),
        .out_valid(wr_pending_valid[c]),
        .out_ready(b_seen[c]),
        .out_data(wr_pending_head[c]),
        .count(wr_pending_count[c])
    );

    // bursts whose data has gone out and whose response is owed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        w_done[c] <= '0;
      end else begin
        w_done[c] <= w_done[c] +
          OUT_W'(m_axi_wvalid && m_axi_wready && m_axi_wlast && (w_out.id == ID_W'(c))) -
          OUT_W'(b_seen[c]);
      end
    end

    // one response per command, after its last burst
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_err[c] <= 1'b0;
        wr_resp_valid[c] <= 1'b0;
        wr_resp[c] <= '0;
      end else begin
        wr_resp_valid[c] <= b_seen[c] && wr_pending_head[c].final_burst;
        if (b_seen[c]) begin
          if (wr_pending_head[c].final_burst) begin
            wr_err[c] <= 1'b0;
            wr_resp[c].err <= wr_err[c] || (b_out.resp != 2'b00);
          end else begin
            wr_err[c] <= wr_err[c] || (b_out.resp != 2'b00);
          end
        end
      end
    end
  end

  // write address channel
  rf_rr_arb #(
      .N(WR)
  ) u_aw_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(aw_request),
      .advance(aw_in_ready),
      .grant(aw_grant)
  );

  assign aw_in_valid = |aw_grant;

  always_comb begin
    aw_in = '0;
    for (int c = 0; c < WR; c++) begin
      if (aw_grant[c]) begin
        aw_in.id = ID_W'(c);
        aw_in.addr = {wsplit_beat[c], 4'b0000};
        aw_in.len = 8'(wsplit_len[c]);
        aw_in.final_burst = wsplit_last[c];
      end
    end
  end

  rf_skid #(
      .data_t(aw_req_t)
  ) u_aw_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_in_valid),
      .in_ready(aw_in_ready),
      .in_data(aw_in),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data(aw_out)
  );

  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = aw_out.addr;
  assign m_axi_awlen = aw_out.len;
  assign m_axi_awsize = SIZE_16;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;

  // write data follows address order
  // the order entry is written as the address enters its skid buffer, so W never waits for
  // AWREADY and a slave may hold AWREADY until it sees WVALID
  assign order_in = '{
          id: aw_in.id,
          len: aw_in.len[3:0],
          addr: aw_in.addr,
          final_burst: aw_in.final_burst
      };

  rf_fifo #(
      .data_t(w_order_t),
      .DEPTH (MAX_OUTSTANDING)
  ) u_w_order (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(aw_in_valid && aw_in_ready),
      .in_ready(order_in_ready),
      .in_data(order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data(order_head),
      .count(order_count)
  );

  always_comb begin
    w_in_valid = 1'b0;
    w_in = '0;
    for (int c = 0; c < WR; c++) begin
      wr_beat_ready[c] = order_valid && (order_head.id == ID_W'(c)) && w_in_ready;
      if (order_head.id == ID_W'(c)) begin
        w_in_valid = order_valid && wr_beat_valid[c];
        w_in.data  = wr_beat[c].data;
      end
    end
    w_in.last = (w_beat_count == order_head.len);
    w_in.id   = order_head.id;
    w_in.addr = order_head.addr;
  end

  assign order_pop = w_in_valid && w_in_ready && w_in.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_beat_count <= '0;
    else if (order_pop) w_beat_count <= '0;
    else if (w_in_valid && w_in_ready) w_beat_count <= w_beat_count + 1'b1;
  end

  rf_skid #(
      .data_t(w_req_t)
  ) u_w_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_in_valid),
      .in_ready(w_in_ready),
      .in_data(w_in),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data(w_out)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = w_out.last;

  // write response channel, never back-pressured
  assign b_in = '{id: m_axi_bid, resp: m_axi_bresp};

  rf_skid #(
      .data_t(b_rsp_t)
  ) u_b_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(m_axi_bvalid && alive),
      .in_ready(b_in_ready),
      .in_data(b_in),
      .out_valid(b_out_valid),
      .out_ready(1'b1),
      .out_data(b_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_issued <= '0;
    else wr_issued <= wr_issued + OUT_W'(aw_in_valid && aw_in_ready) - OUT_W'(b_out_valid);
  end

  // timeouts
  logic ar_expired;
  logic aw_expired;
  logic w_expired;
  logic [RD-1:0] r_expired;
  logic [WR-1:0] b_expired;
  logic r_all_expired;
  logic b_all_expired;
  logic [WR-1:0] b_owed;

  rf_dma_timer u_ar_timer (
      .clk(clk),
      .rst_n(rst_n),
      .stall(m_axi_arvalid && !m_axi_arready),
      .limit(timeout),
      .expired(ar_expired)
  );

  rf_dma_timer u_aw_timer (
      .clk(clk),
      .rst_n(rst_n),
      .stall(m_axi_awvalid && !m_axi_awready),
      .limit(timeout),
      .expired(aw_expired)
  );

  rf_dma_timer u_w_timer (
      .clk(clk),
      .rst_n(rst_n),
      .stall(m_axi_wvalid && !m_axi_wready),
      .limit(timeout),
      .expired(w_expired)
  );

  // a response fault needs silence on the whole channel, the client timers then name the burst
  rf_dma_timer u_r_timer (
      .clk(clk),
      .rst_n(rst_n),
      .stall((rd_pending_valid != '0) && !r_out_valid),
      .limit(timeout),
      .expired(r_all_expired)
  );

  rf_dma_timer u_b_timer (
      .clk(clk),
      .rst_n(rst_n),
      .stall((b_owed != '0) && !b_out_valid),
      .limit(timeout),
      .expired(b_all_expired)
  );

  for (genvar c = 0; c < RD; c++) begin : g_r_timer
    rf_dma_timer u_timer (
        .clk(clk),
        .rst_n(rst_n),
        .stall(rd_pending_valid[c] && !raw_valid[c]),
        .limit(timeout),
        .expired(r_expired[c])
    );
  end

  for (genvar c = 0; c < WR; c++) begin : g_b_timer
    assign b_owed[c] = (w_done[c] != '0) && wr_pending_valid[c];

    rf_dma_timer u_timer (
        .clk(clk),
        .rst_n(rst_n),
        .stall(b_owed[c] && !b_seen[c]),
        .limit(timeout),
        .expired(b_expired[c])
    );
  end

  // first fault wins and stops issue
  logic fault_found;
  rf_axi_ch_e found_channel;
  logic [ADDR_W-1:0] found_addr;
  logic [1:0] found_client;

  always_comb begin
    fault_found = 1'b1;
    found_channel = RF_CH_AR;
    found_addr = m_axi_araddr;
    found_client = 2'(m_axi_arid);
    if (ar_expired) begin
      found_channel = RF_CH_AR;
    end else if (aw_expired) begin
      found_channel = RF_CH_AW;
      found_addr = m_axi_awaddr;
      found_client = 2'(m_axi_awid);
    end else if (w_expired) begin
      found_channel = RF_CH_W;
      found_addr = w_out.addr;
      found_client = 2'(w_out.id);
    end else begin
      fault_found = 1'b0;
      for (int c = RD - 1; c >= 0; c--) begin
        if (r_all_expired && r_expired[c]) begin
          fault_found = 1'b1;
          found_channel = RF_CH_R;
          found_addr = rd_pending_addr[c];
          found_client = 2'(c);
        end
      end
      if (!fault_found) begin
        for (int c = WR - 1; c >= 0; c--) begin
          if (b_all_expired && b_expired[c]) begin
            fault_found = 1'b1;
            found_channel = RF_CH_B;
            found_addr = wr_pending_head[c].addr;
            found_client = 2'(c);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted <= 1'b0;
      fault_valid <= 1'b0;
      fault_channel <= RF_CH_AR;
      fault_addr <= '0;
      fault_client <= '0;
    end else begin
      fault_valid <= fault_found && !halted;
      if (fault_found && !halted) begin
        halted <= 1'b1;
        fault_channel <= found_channel;
        fault_addr <= found_addr;
        fault_client <= found_client;
      end
    end
  end

`ifndef SYNTHESIS
  // AXI handshake rules
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arid
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen <= 8'd15);
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen <= 8'd15);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> 9'(m_axi_araddr[11:4]) + 9'(m_axi_arlen) < 9'd256);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> 9'(m_axi_awaddr[11:4]) + 9'(m_axi_awlen) < 9'd256);
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[3:0] == 4'd0);
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[3:0] == 4'd0);
  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rd_issued) <= MAX_OUTSTANDING);
  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wr_issued) <= MAX_OUTSTANDING);
  a_ar_issued_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> rd_addr_issued == '0);
  a_aw_issued_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> wr_addr_issued == '0);
  a_ar_issued_new :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      m_axi_arvalid
  ) |-> $onehot(
      rd_addr_issued
  ));
  a_aw_issued_new :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      m_axi_awvalid
  ) |-> $onehot(
      wr_addr_issued
  ));
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) alive |-> m_axi_rready);
  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) alive |-> m_axi_bready);

  // responses match what was issued
  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_out_valid |-> (32'(r_out.id) < RD) && rd_pending_valid[r_out.id[1:0]]);
  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_out_valid |-> (32'(b_out.id) < WR) && wr_pending_valid[b_out.id[0]]);
  a_rd_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && m_axi_arready |-> rd_pending_ready[m_axi_arid[1:0]]);
  a_wr_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && m_axi_awready |-> wr_pending_ready[m_axi_awid[0]]);
  a_rd_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(rd_pending_count[0]) + 32'(rd_pending_count[1]) + 32'(rd_pending_count[2]) <= 32'(rd_issued));
  a_wr_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(wr_pending_count[0]) + 32'(wr_pending_count[1]) <= 32'(wr_issued));
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count) <= 32'(wr_issued));
  a_r_fault_named :
  assert property (@(posedge clk) disable iff (!rst_n) r_all_expired |-> r_expired != '0);
  a_b_fault_named :
  assert property (@(posedge clk) disable iff (!rst_n) b_all_expired |-> b_expired != '0);
  a_no_issue_halted :
  assert property (@(posedge clk) disable iff (!rst_n) halted |-> !(ar_in_valid || aw_in_valid));

  // client rules
  for (genvar c = 0; c < WR; c++) begin : g_wr_rules
    a_wr_cmd_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid[c] |-> (wr_cmd[c].len != '0) && (wr_cmd[c].len[3:0] == 4'd0) &&
        (wr_cmd[c].addr[3:0] == 4'd0));
    a_wr_last_match :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_beat_valid[c] && wr_beat_ready[c] |->
        wr_beat[c].last == (w_in.last && order_head.final_burst));
  end
`endif

endmodule
