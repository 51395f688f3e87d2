module tb_rf_dma;
  import rf_pkg::*;

  localparam int unsigned RD = RF_DMA_RD_CLIENTS;
  localparam int unsigned WR = RF_DMA_WR_CLIENTS;
  localparam int unsigned ID_W = RF_AXI_ID_W;
  localparam int unsigned DATA_W = RF_AXI_DATA_W;
  localparam longint unsigned READ_BASE = 64'h0000_0001_0000_0000;
  localparam int unsigned READ_SIZE = 128 * 1024;
  localparam longint unsigned WRITE_BASE[WR] = '{64'h0000_0002_0000_0000, 64'h0000_0003_0000_0ff0};
  localparam longint unsigned HANG_BASE = 64'h0000_0009_0000_0000;
  localparam longint unsigned READ_ERR_LO = READ_BASE + 64'h8010;
  localparam longint unsigned READ_ERR_HI = READ_BASE + 64'h80ff;
  localparam longint unsigned WRITE_ERR_LO = WRITE_BASE[0] + 64'h4000;
  localparam longint unsigned WRITE_ERR_HI = WRITE_BASE[0] + 64'h403f;
  localparam longint unsigned READ_DEC_LO = READ_BASE + 64'h1_2000;
  localparam longint unsigned READ_DEC_HI = READ_BASE + 64'h1_2fff;
  localparam longint unsigned WRITE_SLV_LO = WRITE_BASE[1] + 64'h2010;
  localparam longint unsigned WRITE_SLV_HI = WRITE_BASE[1] + 64'h201f;
  localparam int unsigned READS_PER_CLIENT = 160;
  localparam int unsigned WRITES_PER_CLIENT = 90;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [31:0] timeout;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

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
  logic [RD-1:0] rd_cancel = '0;
  logic [WR-1:0] wr_cancel = '0;
  logic [RD-1:0] rd_idle;
  logic [WR-1:0] wr_idle;
  logic [RD-1:0] rd_addr_issued;
  logic [WR-1:0] wr_addr_issued;
  logic fault_due;
  logic fault_valid;
  rf_axi_ch_e fault_channel;
  logic [63:0] fault_addr;
  logic [1:0] fault_client;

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

  rf_dma u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .timeout(timeout),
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
    .rd_cancel(rd_cancel),
    .wr_cancel(wr_cancel),
    .rd_idle(rd_idle),
    .wr_idle(wr_idle),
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

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // testbench copy of the read region
  logic [7:0] read_image[READ_SIZE];
  // expected contents of every written byte
  logic [7:0] write_shadow[longint unsigned];

  function automatic bit overlaps(longint unsigned addr, longint unsigned len, longint unsigned lo,
                                  longint unsigned hi);
    longint unsigned first;
    longint unsigned last;
    if (len == 0) return 1'b0;
    first = addr & ~64'hf;
    last = (addr + len - 1) | 64'hf;
    return last >= lo && first <= hi;
  endfunction

  // bus monitor: write bursts issued and not yet answered
  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
  } bus_burst_t;

  bus_burst_t aw_open[$];
  logic rst_held = 1'b0;

  always @(posedge clk) rst_held <= rst_n;

  // an address still waiting from the cycle before is not new
  logic ar_held;
  logic aw_held;

  always @(posedge clk) begin
    ar_held <= rst_n && arvalid && !arready;
    aw_held <= rst_n && awvalid && !awready;
  end

  int unsigned ar_count[RD];
  int unsigned r_last_count[RD];
  int unsigned aw_count[WR];
  int unsigned b_count[WR];
  int unsigned zero_beats[WR];
  int unsigned beats_after_fault;
  bit fault_seen;
  bit due_seen;

  // a beat first presented a cycle or more after its client's cancel rose carries zero
  logic w_waiting;
  logic [WR-1:0] cancel_before;
  int unsigned cancelled_beats;

  always @(posedge clk) begin
    w_waiting <= rst_n && wvalid && !wready;
    cancel_before <= wr_cancel;
    if (!rst_n) begin
      cancelled_beats <= 0;
    end else if (wvalid && !w_waiting && cancel_before[u_dut.w_id]) begin
      cancelled_beats <= cancelled_beats + 1;
      if (wdata != '0 || wstrb != '1) fail($sformatf("writer %0d: beat with data presented after its cancel", u_dut.w_id));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (rready || bready || arvalid || awvalid || wvalid) fail("master active in reset");
      aw_open.delete();
      foreach (ar_count[c]) ar_count[c] <= 0;
      foreach (r_last_count[c]) r_last_count[c] <= 0;
      foreach (aw_count[c]) aw_count[c] <= 0;
      foreach (b_count[c]) b_count[c] <= 0;
      foreach (zero_beats[c]) zero_beats[c] <= 0;
    end else begin
      if (awvalid && awready) aw_open.push_back('{id: awid, addr: awaddr});
      if (bvalid && bready) begin
        foreach (aw_open[i]) begin
          if (aw_open[i].id == bid) begin
            aw_open.delete(i);
            break;
          end
        end
      end
      if (arvalid && arready && arid < ID_W'(RD)) ar_count[arid] <= ar_count[arid] + 1;
      if (rvalid && rready && rlast && rid < ID_W'(RD)) r_last_count[rid] <= r_last_count[rid] + 1;
      if (awvalid && awready && awid < ID_W'(WR)) aw_count[awid] <= aw_count[awid] + 1;
      if (bvalid && bready && bid < ID_W'(WR)) b_count[bid] <= b_count[bid] + 1;
      if (wvalid && wready && wdata == '0 && wstrb == '1)
        zero_beats[u_dut.w_id] <= zero_beats[u_dut.w_id] + 1;
      for (int c = 0; c < RD; c++) begin
        if (rd_cancel[c] && rd_beat_valid[c]) fail($sformatf("reader %0d: beat while cancelled", c));
      end
      for (int c = 0; c < WR; c++) begin
        if (wr_cancel[c] && wr_resp_valid[c]) fail($sformatf("writer %0d: response while cancelled", c));
      end
      if (rst_held && !rready) fail("rready dropped");
      for (int c = 0; c < RD; c++) begin
        if (u_dut.u_rd.addr_sent[c] != (arvalid && arready && arid == ID_W'(c))) fail("rd_addr_sent wrong");
        if (rd_addr_issued[c] != (arvalid && !ar_held && arid == ID_W'(c))) fail("rd_addr_issued wrong");
      end
      for (int c = 0; c < WR; c++) begin
        if (u_dut.u_wr.addr_sent[c] != (awvalid && awready && awid == ID_W'(c))) fail("wr_addr_sent wrong");
        if (wr_addr_issued[c] != (awvalid && !aw_held && awid == ID_W'(c))) fail("wr_addr_issued wrong");
      end
    end
  end

  // read clients
  typedef struct {
    longint unsigned addr;
    int unsigned len;
    bit err;
    bit check_data;
  } rd_exp_t;

  for (genvar c = 0; c < RD; c++) begin : g_reader
    logic cmd_valid = 1'b0;
    rf_dma_cmd_t cmd = '0;
    logic beat_ready = 1'b0;
    rd_exp_t expect_q[$];
    int unsigned position = 0;
    int unsigned finished = 0;
    int unsigned error_commands = 0;
    int unsigned ready_pct = 70;

    assign rd_cmd_valid[c] = cmd_valid;
    assign rd_cmd[c] = cmd;
    assign rd_beat_ready[c] = beat_ready;

    task automatic issue(longint unsigned addr, int unsigned len, bit check_data);
      rd_exp_t entry;
      @(negedge clk);
      cmd_valid = 1'b1;
      cmd = '{addr: addr, len: len};
      do @(posedge clk); while (!rd_cmd_ready[c]);
      @(negedge clk);
      cmd_valid = 1'b0;
      // a cancelled client's command is taken and dropped
      if (rd_cancel[c]) return;
      entry.addr = addr;
      entry.len = len;
      entry.err = overlaps(addr, len, READ_ERR_LO, READ_ERR_HI) || overlaps(addr, len, READ_DEC_LO, READ_DEC_HI);
      entry.check_data = check_data;
      expect_q.push_back(entry);
    endtask

    task automatic run(int unsigned count);
      for (int k = 0; k < count; k++) begin
        int unsigned len;
        int unsigned offset;
        case ($urandom_range(9, 0))
          0, 1, 2: len = $urandom_range(64, 0);
          3, 4, 5, 6, 7: len = $urandom_range(1500, 0);
          default: len = $urandom_range(4000, 1500);
        endcase
        offset = $urandom_range(READ_SIZE - 4096, 0);
        if (k == 5) offset = 32'h8000 + 32'h20 * c;
        if (k == 9) offset = 32'h1_2100 + 32'h13 * c;
        repeat ($urandom_range(3, 0)) @(posedge clk);
        issue(READ_BASE + offset, len, 1'b1);
      end
    endtask

    always @(posedge clk) begin
      if (!rst_n || rd_cancel[c]) begin
        expect_q.delete();
        position = 0;
      end else if (rd_beat_valid[c] && rd_beat_ready[c]) begin
        if (expect_q.size() == 0) begin
          fail($sformatf("reader %0d: beat with no command", c));
        end else begin
          rd_exp_t head;
          int unsigned count;
          bit last;
          head = expect_q[0];
          count = (head.len - position > 16) ? 16 : head.len - position;
          last = (position + count >= head.len);
          if (rd_beat[c].bytes != 5'(count) || rd_beat[c].last != last)
            fail($sformatf("reader %0d: cmd %h+%0d at %0d: bytes %0d last %0b, expected %0d %0b", c,
                           head.addr, head.len, position, rd_beat[c].bytes, rd_beat[c].last, count, last));
          if (rd_beat[c].err != (last && head.err))
            fail($sformatf("reader %0d: cmd %h+%0d err %0b, expected %0b", c, head.addr, head.len,
                           rd_beat[c].err, last && head.err));
          if (head.check_data && !head.err) begin
            for (int b = 0; b < 16; b++) begin
              logic [7:0] want;
              want = (b < count) ? read_image[head.addr-READ_BASE+position+b] : 8'h00;
              if (rd_beat[c].data[8*b+:8] !== want) begin
                fail($sformatf("reader %0d: cmd %h+%0d byte %0d is %h, expected %h", c, head.addr,
                               head.len, position + b, rd_beat[c].data[8*b+:8], want));
                break;
              end
            end
          end
          position += count;
          if (last) begin
            if (head.err) error_commands++;
            void'(expect_q.pop_front());
            position = 0;
            finished++;
          end
        end
      end
      beat_ready <= ($urandom_range(99, 0) < ready_pct);
    end
  end

  // write clients
  typedef struct {
    longint unsigned addr;
    int unsigned len;
    bit err;
  } wr_exp_t;

  for (genvar c = 0; c < WR; c++) begin : g_writer
    logic cmd_valid = 1'b0;
    rf_dma_cmd_t cmd = '0;
    logic beat_valid = 1'b0;
    rf_dma_wbeat_t beat = '0;
    wr_exp_t data_q[$];
    wr_exp_t resp_q[$];
    int unsigned finished = 0;
    int unsigned error_commands = 0;
    int unsigned gap_pct = 20;
    int unsigned next_offset = 0;

    assign wr_cmd_valid[c] = cmd_valid;
    assign wr_cmd[c] = cmd;
    assign wr_beat_valid[c] = beat_valid;
    assign wr_beat[c] = beat;

    task automatic issue(longint unsigned addr, int unsigned len);
      wr_exp_t entry;
      entry.addr = addr;
      entry.len = len;
      entry.err = overlaps(addr, len, WRITE_ERR_LO, WRITE_ERR_HI) || overlaps(addr, len, WRITE_SLV_LO, WRITE_SLV_HI);
      @(negedge clk);
      cmd_valid = 1'b1;
      cmd = '{addr: addr, len: len};
      do @(posedge clk); while (!wr_cmd_ready[c]);
      @(negedge clk);
      cmd_valid = 1'b0;
      data_q.push_back(entry);
      if (!wr_cancel[c]) resp_q.push_back(entry);
    endtask

    task automatic run(int unsigned count);
      for (int k = 0; k < count; k++) begin
        int unsigned len;
        int unsigned offset;
        len = 16 * ((($urandom_range(3, 0) == 0) ? $urandom_range(160, 1) : $urandom_range(24, 1)));
        offset = next_offset + 16 * $urandom_range(3, 0);
        next_offset = offset + len;
        repeat ($urandom_range(3, 0)) @(posedge clk);
        issue(WRITE_BASE[c] + offset, len);
        while (data_q.size() > 3) @(posedge clk);
      end
    endtask

    // data for queued commands, in order, restarted by reset
    initial begin
      forever begin
        fork
          feed();
          @(negedge rst_n);
        join_any
        disable fork;
        data_q.delete();
        beat_valid = 1'b0;
        wait (rst_n);
      end
    end

    task automatic feed();
      forever begin
        wr_exp_t head;
        while (data_q.size() == 0) @(negedge clk);
        head = data_q[0];
        for (int unsigned beat_index = 0; beat_index < head.len / 16; beat_index++) begin
          logic [DATA_W-1:0] data;
          longint unsigned beat_addr;
          for (int w = 0; w < DATA_W / 32; w++) data[32*w+:32] = $urandom();
          while ($urandom_range(99, 0) < gap_pct) @(negedge clk);
          beat_valid = 1'b1;
          beat = '{data: data, last: (beat_index + 1 == head.len / 16)};
          do @(posedge clk); while (!wr_beat_ready[c]);
          @(negedge clk);
          beat_valid = 1'b0;
          beat_addr = head.addr + 16 * beat_index;
          if (!wr_cancel[c] && !overlaps(beat_addr, 16, WRITE_ERR_LO, WRITE_ERR_HI) && !overlaps(beat_addr, 16, WRITE_SLV_LO, WRITE_SLV_HI)) begin
            for (int b = 0; b < 16; b++) write_shadow[beat_addr+b] = data[8*b+:8];
          end
        end
        void'(data_q.pop_front());
      end
    endtask

    always @(posedge clk) begin
      if (!rst_n || wr_cancel[c]) begin
        resp_q.delete();
      end else if (wr_resp_valid[c]) begin
        if (resp_q.size() == 0) begin
          fail($sformatf("writer %0d: response with no command", c));
        end else begin
          wr_exp_t head;
          head = resp_q.pop_front();
          if (wr_resp[c].err != head.err)
            fail($sformatf("writer %0d: cmd %h+%0d err %0b, expected %0b", c, head.addr, head.len,
                           wr_resp[c].err, head.err));
          if (head.err) error_commands++;
          foreach (aw_open[i]) begin
            if (aw_open[i].id == ID_W'(c) && aw_open[i].addr >= head.addr &&
                aw_open[i].addr < head.addr + head.len)
              fail($sformatf("writer %0d: response for %h before burst %h answered", c, head.addr,
                             aw_open[i].addr));
          end
          finished++;
        end
      end
    end
  end

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    rd_cancel = '0;
    wr_cancel = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_idle(int unsigned reads, int unsigned writes, int unsigned limit);
    int unsigned waited = 0;
    while (g_reader[0].finished + g_reader[1].finished + g_reader[2].finished < reads ||
           g_writer[0].finished + g_writer[1].finished < writes) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("traffic did not finish");
        return;
      end
    end
  endtask

  // one hung channel: the fault names it, with the burst address, and issue stops
  task automatic hang_case(rf_axi_ch_e channel, bit cancel);
    longint unsigned addr;
    longint unsigned start;
    longint unsigned latency;
    int unsigned ar_before;
    bit seen;
    u_mem.clear_injections();
    u_mem.set_traffic(100, 0, 4);
    reset_all();
    timeout = 32'd100;
    addr = HANG_BASE + 64'h1230 + ((channel == RF_CH_R) ? 64'h5 : 64'h0);
    u_mem.add_hang(HANG_BASE, HANG_BASE + 64'hffff, int'(channel));
    @(posedge clk);
    start = cycle;
    if (channel inside {RF_CH_AR, RF_CH_R}) fork g_reader[1].issue(addr, 100, 1'b0); join_none
    else fork g_writer[1].issue(addr, 64); join_none

    // a cancel of the hung client leaves the timeout as it was
    if (cancel) begin
      repeat (20) @(negedge clk);
      if (channel inside {RF_CH_AR, RF_CH_R}) rd_cancel[1] = 1'b1;
      else wr_cancel[1] = 1'b1;
    end

    // traffic of another client on the same channel keeps the timeout from expiring
    if (channel inside {RF_CH_R, RF_CH_B}) begin
      for (int k = 0; k < 6; k++) begin
        if (channel == RF_CH_R) g_reader[0].issue(READ_BASE + 64'(k) * 64'h100, 256, 1'b1);
        else g_writer[0].issue(WRITE_BASE[0] + 64'(k) * 64'h100, 64);
        repeat (40) @(negedge clk);
        if (fault_seen_any) fail($sformatf("hang on %s: fault while the channel still moved", channel.name()));
      end
    end
    seen = 1'b0;
    for (int i = 0; i < 2000 && !seen; i++) begin
      @(posedge clk);
      if (fault_valid) seen = 1'b1;
    end
    // silence is counted from the last response on the channel
    if (channel == RF_CH_R && last_r > start) start = last_r;
    if (channel == RF_CH_B && last_b > start) start = last_b;
    latency = cycle - start;
    if (!seen) begin
      fail($sformatf("hang on %s: no fault", channel.name()));
      return;
    end
    if (fault_channel != channel || fault_addr != (addr & ~64'hf) || fault_client != 2'd1)
      fail($sformatf("hang on %s: fault %s addr %h client %0d", channel.name(), fault_channel.name(),
                     fault_addr, fault_client));
    if (latency < 100 || latency > 112)
      fail($sformatf("hang on %s: fault after %0d cycles, timeout 100", channel.name(), latency));
    @(posedge clk);
    if (fault_valid) fail("fault_valid held for more than one cycle");
    if (due_rise + 1 != fault_at)
      fail($sformatf("hang on %s: fault_due rose in cycle %0d, fault_valid in cycle %0d", channel.name(), due_rise,
                     fault_at));

    // nothing new goes out after the fault
    ar_before = ar_count[0];
    fork g_reader[0].issue(READ_BASE + 64'h40, 300, 1'b1); join_none
    repeat (300) @(posedge clk);
    if (ar_count[0] != ar_before) fail($sformatf("hang on %s: read issued after the fault", channel.name()));
    if (fault_valid) fail("second fault pulse");
    $display("hang on %s%s: fault after %0d cycles at %h", channel.name(), cancel ? " under cancel" : "",
             latency, fault_addr);
    disable fork;
  endtask

  // cancel of a long read: no new address, owed beats dropped, idle, then a clean read
  task automatic read_cancel_case();
    int unsigned ar_at_cancel;
    int unsigned reads;
    u_mem.clear_injections();
    u_mem.set_traffic(100, 0, 30);
    reset_all();
    timeout = 32'd5000;
    fork g_reader[1].issue(READ_BASE + 64'h2003, 16000, 1'b1); join_none
    fork g_reader[0].issue(READ_BASE + 64'h9000, 3000, 1'b1); join_none
    wait (ar_count[1] >= 4);
    @(negedge clk);
    rd_cancel[1] = 1'b1;
    ar_at_cancel = ar_count[1];
    if (r_last_count[1] == ar_count[1]) fail("read cancel: no burst outstanding at the cancel");
    g_reader[1].issue(READ_BASE + 64'h100, 500, 1'b1);
    for (int i = 0; i < 3000 && !rd_idle[1]; i++) @(negedge clk);
    if (!rd_idle[1]) fail("read cancel: client 1 not idle");
    repeat (50) @(negedge clk);
    if (ar_count[1] > ar_at_cancel + 2)
      fail($sformatf("read cancel: %0d addresses after the cancel", ar_count[1] - ar_at_cancel));
    if (r_last_count[1] != ar_count[1]) fail("read cancel: idle with a burst unanswered");
    if (!rd_idle[1]) fail("read cancel: idle dropped");
    $display("read cancel: %0d bursts, %0d addresses after the cancel", ar_count[1],
             ar_count[1] - ar_at_cancel);
    rd_cancel[1] = 1'b0;
    reads = g_reader[0].finished + g_reader[1].finished + g_reader[2].finished;
    g_reader[1].issue(READ_BASE + 64'h4321, 1000, 1'b1);
    wait_idle(reads + 2, 0, 20000);
    repeat (4) @(negedge clk);
    if (!rd_idle[0] || !rd_idle[1]) fail("read cancel: clients not idle after the traffic");
  endtask

  // cancel of a write whose issued bursts are short of data: zero beats fill them
  task automatic write_cancel_case();
    int unsigned writes;
    u_mem.clear_injections();
    u_mem.set_traffic(100, 0, 30);
    reset_all();
    timeout = 32'd5000;
    g_writer[1].gap_pct = 95;
    fork g_writer[1].issue(WRITE_BASE[1] + 64'h10, 4096); join_none
    wait (aw_count[1] >= 2);
    @(negedge clk);
    wr_cancel[1] = 1'b1;
    g_writer[1].issue(WRITE_BASE[1] + 64'h8000, 256);
    for (int i = 0; i < 3000 && !wr_idle[1]; i++) @(negedge clk);
    if (!wr_idle[1]) fail("write cancel: client 1 not idle");
    wait (g_writer[1].data_q.size() == 0);
    repeat (20) @(negedge clk);
    if (zero_beats[1] == 0) fail("write cancel: no zero beat filled a burst");
    if (b_count[1] != aw_count[1]) fail("write cancel: idle with a burst unanswered");
    if (u_mem.protocol_errors != 0) fail("write cancel: memory model saw protocol errors");
    $display("write cancel: %0d bursts, %0d zero beats", aw_count[1], zero_beats[1]);
    wr_cancel[1] = 1'b0;

    // beats left in the output buffer behind a stalled WREADY go out as zero
    g_writer[1].gap_pct = 0;
    u_mem.set_traffic(3, 0, 30);
    fork g_writer[1].issue(WRITE_BASE[1] + 64'h2_0000, 2048); join_none
    wait (aw_count[1] >= 2 && u_dut.u_wr.u_w_skid.spare_full);
    @(negedge clk);
    wr_cancel[1] = 1'b1;
    u_mem.set_traffic(100, 0, 30);
    for (int i = 0; i < 3000 && !wr_idle[1]; i++) @(negedge clk);
    if (!wr_idle[1]) fail("write cancel behind a stall: client 1 not idle");
    wait (g_writer[1].data_q.size() == 0);
    repeat (20) @(negedge clk);
    if (cancelled_beats < 2) fail("write cancel behind a stall: no buffered beat went out after the cancel");
    $display("write cancel: %0d beats presented after a cancel", cancelled_beats);
    g_writer[1].gap_pct = 20;
    wr_cancel[1] = 1'b0;
    writes = g_writer[0].finished + g_writer[1].finished;
    g_writer[1].issue(WRITE_BASE[1] + 64'h1_0000, 512);
    wait_idle(0, writes + 1, 20000);
    for (int b = 0; b < 512; b++) begin
      if (u_mem.read_byte(WRITE_BASE[1] + 64'h1_0000 + 64'(b)) !== write_shadow[WRITE_BASE[1] + 64'h1_0000 + 64'(b)]) begin
        fail("write cancel: the write after the cancel is wrong in memory");
        break;
      end
    end
  endtask

  initial begin
    int unsigned reads;
    int unsigned writes;
    timeout = 32'd0;
    if (u_mem.write_order == u_mem.ORDER_W_FIRST) $display("AXI write order: W first");
    else $display("AXI write order: AW first");
    for (int i = 0; i < READ_SIZE; i++) begin
      read_image[i] = 8'($urandom());
      u_mem.write_byte(READ_BASE + 64'(i), read_image[i]);
    end

    // random traffic on every client, with slave errors in two ranges
    // a slave that takes each address after its data needs slower responses to hold 8 write bursts
    if (u_mem.write_order == u_mem.ORDER_W_FIRST) u_mem.set_traffic(70, 0, 150);
    else u_mem.set_traffic(70, 0, 60);
    u_mem.add_error(READ_ERR_LO, READ_ERR_HI, 1'b0, 2'b10);
    u_mem.add_error(WRITE_ERR_LO, WRITE_ERR_HI, 1'b1, 2'b11);
    u_mem.add_error(READ_DEC_LO, READ_DEC_HI, 1'b0, 2'b11);
    u_mem.add_error(WRITE_SLV_LO, WRITE_SLV_HI, 1'b1, 2'b10);
    reset_all();
    timeout = 32'd5000;
    fault_seen = 1'b0;
    due_seen = 1'b0;
    fork
      g_reader[0].run(READS_PER_CLIENT);
      g_reader[1].run(READS_PER_CLIENT);
      g_reader[2].run(READS_PER_CLIENT);
      g_writer[0].run(WRITES_PER_CLIENT);
      g_writer[1].run(WRITES_PER_CLIENT);
    join
    wait_idle(RD * READS_PER_CLIENT, WR * WRITES_PER_CLIENT, 200000);
    repeat (20) @(posedge clk);
    if (fault_seen) fail("fault during error-free traffic");
    if (due_seen) fail("fault_due during error-free traffic");
    foreach (write_shadow[a]) begin
      if (u_mem.read_byte(a) !== write_shadow[a]) begin
        fail($sformatf("memory at %h is %h, expected %h", a, u_mem.read_byte(a), write_shadow[a]));
        break;
      end
    end
    if (u_mem.protocol_errors != 0) fail("memory model saw protocol errors");
    if (u_mem.max_writes_in_flight != 8) fail($sformatf("write bursts in flight peaked at %0d, not 8",
                                                   u_mem.max_writes_in_flight));
    if (u_mem.max_reads_in_flight < 6) fail($sformatf("read bursts in flight peaked at %0d",
                                                 u_mem.max_reads_in_flight));
    if (g_reader[0].error_commands + g_reader[1].error_commands + g_reader[2].error_commands == 0)
      fail("no read met the SLVERR range");
    if (g_writer[0].error_commands == 0) fail("no write met the DECERR range");
    if (g_writer[1].error_commands == 0) fail("no write met the SLVERR range");
    $display("traffic: %0d read and %0d write bursts, peak in flight %0d reads %0d writes",
             u_mem.read_bursts, u_mem.write_bursts, u_mem.max_reads_in_flight, u_mem.max_writes_in_flight);
    if (u_mem.write_order == u_mem.ORDER_W_FIRST) begin
      if (u_mem.beats_ahead == 0 || u_mem.aw_waits_for_w == 0)
        fail("the slave never took data ahead of its address or never held an address for its data");
      $display("W first: %0d beats ahead of their address, %0d cycles of AW held for W", u_mem.beats_ahead,
               u_mem.aw_waits_for_w);
    end

    // timeouts, each from reset
    hang_case(RF_CH_AR, 1'b0);
    hang_case(RF_CH_R, 1'b0);
    hang_case(RF_CH_AW, 1'b0);
    hang_case(RF_CH_W, 1'b0);
    hang_case(RF_CH_B, 1'b0);
    hang_case(RF_CH_AR, 1'b1);
    hang_case(RF_CH_R, 1'b1);
    hang_case(RF_CH_AW, 1'b1);
    hang_case(RF_CH_W, 1'b1);
    hang_case(RF_CH_B, 1'b1);

    read_cancel_case();
    write_cancel_case();

    // a read issued in the first cycle after reset
    u_mem.clear_injections();
    reset_all();
    reads = g_reader[2].finished;
    writes = g_writer[0].finished;
    fork
      g_reader[2].issue(READ_BASE + 64'h123, 777, 1'b1);
      g_writer[0].issue(WRITE_BASE[0] + 64'h100, 512);
    join
    wait_idle(g_reader[0].finished + g_reader[1].finished + reads + 1,
              g_writer[1].finished + writes + 1, 20000);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  bit fault_seen_any;
  longint unsigned last_r = 0;
  longint unsigned last_b = 0;

  always @(posedge clk) begin
    if (rvalid && rready) last_r <= cycle;
    if (bvalid && bready) last_b <= cycle;
  end

  always @(posedge clk) if (rst_n && fault_valid && timeout == 32'd5000) fault_seen <= 1'b1;
  always @(posedge clk) if (rst_n && fault_due && timeout == 32'd5000) due_seen <= 1'b1;

  // the fault warning rises in the expiry cycle at the latest and stays up until reset
  longint unsigned due_rise = 0;
  longint unsigned fault_at = 0;
  logic due_before;
  logic faulted;

  always @(posedge clk) begin
    if (!rst_n) begin
      due_before <= 1'b0;
      faulted <= 1'b0;
    end else begin
      due_before <= fault_due;
      if (fault_due && !due_before) due_rise <= cycle;
      if (fault_valid) begin
        fault_at <= cycle;
        faulted <= 1'b1;
        if (!due_before) fail("fault_valid without fault_due in the cycle before");
      end
      if ((faulted || fault_valid) && !fault_due) fail("fault_due dropped after the fault");
    end
  end
  always @(posedge clk) fault_seen_any <= rst_n && (fault_seen_any || fault_valid);

  initial begin
    #4000000;
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
