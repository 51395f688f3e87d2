module tb_rf_falcon_smoke;

  import rf_pkg::*;

  localparam int unsigned ID_W = RF_AXI_ID_W;
  localparam int unsigned ADDR_W = RF_AXI_ADDR_W;
  localparam int unsigned DATA_W = RF_AXI_DATA_W;
  localparam logic [63:0] RING_BASE = 64'h0010_0000;
  localparam logic [63:0] RING_STRIDE = 64'h1000;
  localparam logic [63:0] CPL_BASE = 64'h0020_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // AXI4-Lite
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  // AXI4 master
  logic [ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [DATA_W/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic trng_valid;
  logic trng_ready;
  logic [63:0] trng_data;
  logic irq;

  rf_falcon u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arprot(s_axil_arprot),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .trng_valid(trng_valid),
    .trng_ready(trng_ready),
    .trng_data(trng_data),
    .irq(irq)
  );

  rf_tb_axil_master u_host (
    .clk(clk),
    .rst_n(rst_n),
    .m_axil_awaddr(s_axil_awaddr),
    .m_axil_awprot(s_axil_awprot),
    .m_axil_awvalid(s_axil_awvalid),
    .m_axil_awready(s_axil_awready),
    .m_axil_wdata(s_axil_wdata),
    .m_axil_wstrb(s_axil_wstrb),
    .m_axil_wvalid(s_axil_wvalid),
    .m_axil_wready(s_axil_wready),
    .m_axil_bresp(s_axil_bresp),
    .m_axil_bvalid(s_axil_bvalid),
    .m_axil_bready(s_axil_bready),
    .m_axil_araddr(s_axil_araddr),
    .m_axil_arprot(s_axil_arprot),
    .m_axil_arvalid(s_axil_arvalid),
    .m_axil_arready(s_axil_arready),
    .m_axil_rdata(s_axil_rdata),
    .m_axil_rresp(s_axil_rresp),
    .m_axil_rvalid(s_axil_rvalid),
    .m_axil_rready(s_axil_rready)
  );

  rf_tb_axi_mem u_mem (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awid(m_axi_awid),
    .s_axi_awaddr(m_axi_awaddr),
    .s_axi_awlen(m_axi_awlen),
    .s_axi_awsize(m_axi_awsize),
    .s_axi_awburst(m_axi_awburst),
    .s_axi_awlock(1'b0),
    .s_axi_awcache(m_axi_awcache),
    .s_axi_awprot(m_axi_awprot),
    .s_axi_awvalid(m_axi_awvalid),
    .s_axi_awready(m_axi_awready),
    .s_axi_wdata(m_axi_wdata),
    .s_axi_wstrb(m_axi_wstrb),
    .s_axi_wlast(m_axi_wlast),
    .s_axi_wvalid(m_axi_wvalid),
    .s_axi_wready(m_axi_wready),
    .s_axi_bid(m_axi_bid),
    .s_axi_bresp(m_axi_bresp),
    .s_axi_bvalid(m_axi_bvalid),
    .s_axi_bready(m_axi_bready),
    .s_axi_arid(m_axi_arid),
    .s_axi_araddr(m_axi_araddr),
    .s_axi_arlen(m_axi_arlen),
    .s_axi_arsize(m_axi_arsize),
    .s_axi_arburst(m_axi_arburst),
    .s_axi_arlock(1'b0),
    .s_axi_arcache(m_axi_arcache),
    .s_axi_arprot(m_axi_arprot),
    .s_axi_arvalid(m_axi_arvalid),
    .s_axi_arready(m_axi_arready),
    .s_axi_rid(m_axi_rid),
    .s_axi_rdata(m_axi_rdata),
    .s_axi_rresp(m_axi_rresp),
    .s_axi_rlast(m_axi_rlast),
    .s_axi_rvalid(m_axi_rvalid),
    .s_axi_rready(m_axi_rready)
  );

  // no opcode of this test draws on the TRNG
  assign trng_valid = 1'b1;
  assign trng_data = 64'h0123_4567_89ab_cdef;

  always @(posedge clk) begin
    if (rst_n && trng_ready) fail("trng_ready raised without a SIGN");
  end

  // every port quiet while rst_n is low
  always @(posedge clk) begin
    if (!rst_n && (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
                   s_axil_rvalid || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid ||
                   m_axi_rready || m_axi_bready || trng_ready || irq))
      fail("a port is active during reset");
  end

  // first valid cycle of each read and write address, for the cycle count
  longint ar_cycle[logic [63:0]];
  longint aw_cycle[logic [63:0]];
  logic ar_held;
  logic aw_held;

  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && !ar_held) ar_cycle[m_axi_araddr] = cycle;
    if (rst_n && m_axi_awvalid && !aw_held) aw_cycle[m_axi_awaddr] = cycle;
    ar_held <= rst_n && m_axi_arvalid && !m_axi_arready;
    aw_held <= rst_n && m_axi_awvalid && !m_axi_awready;
  end

  // optional trace of the VERIFY flow
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_dut.u_seq.v_spg_absorb_valid && u_dut.u_seq.v_spg_absorb_ready)
        $display("absorb %0d %h last %0d", u_dut.u_seq.v_spg_absorb.bytes,
          u_dut.u_seq.v_spg_absorb.data, u_dut.u_seq.v_spg_absorb.last);
      if (u_dut.u_seq.v_spg_cmd_valid && u_dut.u_seq.v_spg_cmd_ready)
        $display("spg cmd %0d count %0d q %0d kq %0d", u_dut.u_seq.v_spg_cmd.op,
          u_dut.u_seq.v_spg_cmd.count, u_dut.u_seq.v_spg_cmd.q, u_dut.u_seq.v_spg_cmd.kq);
      if (u_dut.u_seq.v_ntt_load_valid && u_dut.u_seq.v_ntt_load_ready)
        $display("load %0d", u_dut.u_seq.v_ntt_load);
      if (u_dut.u_seq.v_ntt_cmd_valid && u_dut.u_seq.v_ntt_cmd_ready)
        $display("ntt cmd %0d logn %0d a %0d b %0d y %0d s %0d", u_dut.u_seq.v_ntt_cmd.op,
          u_dut.u_seq.v_ntt_cmd.logn, u_dut.u_seq.v_ntt_cmd.a, u_dut.u_seq.v_ntt_cmd.b,
          u_dut.u_seq.v_ntt_cmd.y, u_dut.u_seq.v_ntt_cmd.signed_load);
      for (int k = 0; k < 3; k++) begin
        if (u_dut.spg_cmd_valid[k] && u_dut.spg_cmd_ready[k])
          $display("keccak %0d cmd %0d", k, u_dut.spg_cmd[k].op);
        if (u_dut.spg_flush[k]) $display("keccak %0d flush", k);
        if (u_dut.spg_absorb_valid[k] && u_dut.spg_absorb_ready[k] && k != 1)
          $display("keccak %0d absorb", k);
      end
      if (u_dut.spg_coef_valid[1] && u_dut.spg_coef_ready[1]) $display("coef1 %0d", u_dut.spg_coef[1]);
      if (u_dut.u_seq.v_ntt_done_valid)
        $display("ntt done flag %0d norm %0d bound %0d", u_dut.u_seq.v_ntt_done.flag,
          u_dut.u_seq.v_ntt_done.norm, u_dut.scalars_v.bound);
    end
  end

  // firmware
  logic [5:0] tail[4];
  logic [7:0] cpl_head;
  int next_queue = 0;

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    u_host.write_ok(addr, data);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    u_host.read_ok(addr, data);
  endtask

  task automatic wait_status(input int bit_index, input int limit);
    logic [31:0] value;
    int polls = 0;
    do begin
      reg_read(RF_REG_STATUS, value);
      polls++;
      if (polls > limit) begin
        fail($sformatf("STATUS bit %0d never set", bit_index));
        return;
      end
    end while (!value[bit_index]);
  endtask

  function automatic logic [15:0] queue_reg(int queue, logic [15:0] offset);
    return RF_REG_QUEUE_BASE + 16'(queue) * RF_REG_QUEUE_STRIDE + offset;
  endfunction

  task automatic bring_up(input bit load_constants);
    logic [31:0] value;
    reg_read(RF_REG_ID, value);
    if (value != RF_ID_VALUE) fail($sformatf("ID %h", value));
    reg_read(RF_REG_BUILD, value);
    if (value != 32'h0A02_0202) fail($sformatf("BUILD %h", value));
    wait_status(RF_STATUS_WIPE_DONE, 2000);
    if (load_constants) begin
      write_constants();

      // every window write restarts the wipe of the key regions
      reg_read(RF_REG_STATUS, value);
      if (value[RF_STATUS_WIPE_DONE]) fail("WIPE_DONE set right after a constant write");
      reg_read(RF_REG_CONST_VALID, value);
      if (value[0]) fail("CONST_VALID set after a constant write");
      wait_status(RF_STATUS_WIPE_DONE, 2000);
    end
    reg_write(RF_REG_CONST_VALID, 32'h1);
    for (int q = 0; q < 4; q++) begin
      reg_write(queue_reg(q, RF_REG_Q_BASE_LO), 32'(RING_BASE + RING_STRIDE * 64'(q)));
      reg_write(queue_reg(q, RF_REG_Q_BASE_HI), 32'h0);
      reg_write(queue_reg(q, RF_REG_Q_ENABLE), 32'h1);
      tail[q] = '0;
    end
    reg_write(RF_REG_CPL_BASE_LO, CPL_BASE[31:0]);
    reg_write(RF_REG_CPL_BASE_HI, CPL_BASE[63:32]);
    cpl_head = '0;
    reg_write(RF_REG_IRQ_ENABLE, 32'h1 << RF_IRQ_CPL);
    reg_write(RF_REG_CTRL, 32'h1 << RF_CTRL_DISPATCH);
  endtask

  // test script
  int fd;
  string constant_lines[$];

  task automatic write_constants();
    int word;
    int value;
    foreach (constant_lines[i]) begin
      void'($sscanf(constant_lines[i], "const %h %h", word, value));
      reg_write(RF_REG_CONST_WINDOW + 16'(4 * word), 32'(value));
    end
    $display("constant image written, %0d words", constant_lines.size());
  endtask

  typedef struct {
    string name;
    rf_desc_t desc;
    int status;
  } job_entry_t;

  job_entry_t jobs[string];

  function automatic logic [511:0] desc_bytes(rf_desc_t desc);
    return 512'(desc);
  endfunction

  task automatic post(input job_entry_t entry, output int queue, output logic [5:0] index);
    logic [63:0] slot_addr;
    logic [511:0] image;
    queue = next_queue;
    next_queue = (next_queue + 1) % 4;
    index = tail[queue];
    slot_addr = RING_BASE + RING_STRIDE * 64'(queue) + 64'(index) * 64;
    image = desc_bytes(entry.desc);
    for (int b = 0; b < 64; b++) u_mem.write_byte(slot_addr + 64'(b), image[8*b+:8]);
    tail[queue] = tail[queue] + 1'b1;
    reg_write(queue_reg(queue, RF_REG_Q_TAIL), 32'(tail[queue]));
  endtask

  // waits for the entry at cpl_head and checks every field of it
  task automatic complete(input job_entry_t entry, input int queue, input logic [5:0] index);
    logic [31:0] value;
    logic [63:0] ring_addr;
    logic [63:0] entry_addr;
    logic [127:0] raw;
    rf_cpl_t cpl;
    int polls = 0;
    do begin
      reg_read(RF_REG_CPL_TAIL, value);
      polls++;
      if (polls > 5000) begin
        logic [31:0] status;
        logic [31:0] head;
        logic [31:0] valid;
        reg_read(RF_REG_STATUS, status);
        reg_read(queue_reg(queue, RF_REG_Q_HEAD), head);
        reg_read(RF_REG_CONST_VALID, valid);
        $display("contexts busy %b, job_valid %b, verify run %0d sponge step %0d ntt step %0d",
          u_dut.ctx_busy, u_dut.job_valid, u_dut.u_seq.u_vctx.u_verify.run, u_dut.u_seq.u_vctx.u_verify.k_step,
          u_dut.u_seq.u_vctx.u_verify.n_step);
        fail($sformatf("%s: no completion, STATUS %h HEAD %0d CONST_VALID %0d CPL_TAIL %0d",
          entry.name, status, head, valid, value));
        return;
      end
    end while (value[7:0] == cpl_head);
    if (!irq) fail($sformatf("%s: irq low after a completion", entry.name));
    entry_addr = CPL_BASE + 64'(cpl_head) * 16;
    for (int b = 0; b < 16; b++) raw[8*b+:8] = u_mem.read_byte(entry_addr + 64'(b));
    cpl = rf_cpl_t'(raw);
    ring_addr = RING_BASE + RING_STRIDE * 64'(queue) + 64'(index) * 64;
    if (int'(cpl.status) != entry.status)
      fail($sformatf("%s: status %0d, want %0d", entry.name, cpl.status, entry.status));
    if (cpl.queue_id != 8'(queue)) fail($sformatf("%s: queue %0d", entry.name, cpl.queue_id));
    if (cpl.index != 8'(index)) fail($sformatf("%s: index %0d", entry.name, cpl.index));
    if (cpl.tag != entry.desc.tag) fail($sformatf("%s: tag %h", entry.name, cpl.tag));
    if (cpl.restarts != '0) fail($sformatf("%s: restarts %0d", entry.name, cpl.restarts));
    if (cpl.reserved_st != '0 || cpl.reserved_lo != '0 || cpl.reserved_hi != '0)
      fail($sformatf("%s: reserved bytes not zero", entry.name));
    if (!ar_cycle.exists(ring_addr) || !aw_cycle.exists(entry_addr)) begin
      fail($sformatf("%s: descriptor read or completion write not seen", entry.name));
    end else if (64'(cpl.cycles) != 64'(aw_cycle[entry_addr] - ar_cycle[ring_addr])) begin
      fail($sformatf("%s: cycles %0d, measured %0d", entry.name, cpl.cycles,
        aw_cycle[entry_addr] - ar_cycle[ring_addr]));
    end
    $display("%s: status %0d in %0d cycles", entry.name, cpl.status, cpl.cycles);
    ar_cycle.delete(ring_addr);
    aw_cycle.delete(entry_addr);
    cpl_head = cpl_head + 1'b1;
    reg_write(RF_REG_CPL_HEAD, 32'(cpl_head));
    reg_write(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_CPL);
  endtask

  task automatic run(input job_entry_t entry);
    int queue;
    logic [5:0] index;
    post(entry, queue, index);
    complete(entry, queue, index);
  endtask

  // reset in the middle of a job, an access in the first cycle after it
  task automatic reset_during(input job_entry_t entry);
    int queue;
    logic [5:0] index;
    logic [31:0] value;
    logic [1:0] resp;
    post(entry, queue, index);
    repeat (1500) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    u_host.delay_max = 0;
    rst_n = 1'b1;
    u_host.read(RF_REG_ID, value, resp);
    if (resp != 2'b00 || value != RF_ID_VALUE)
      fail($sformatf("first read after reset: %h response %0d", value, resp));
    u_host.delay_max = 3;
    ar_cycle.delete();
    aw_cycle.delete();
    next_queue = 0;
    bring_up(1'b0);
    $display("reset during %s done", entry.name);
  endtask

  initial begin
    string line;
    string word;
    string name;
    int opcode;
    int logn;
    int slot;
    int half;
    int tag;
    longint key_addr;
    longint sig_addr;
    longint msg_addr;
    longint msg_len;
    int status;
    string path;
    job_entry_t entry;
    bit brought_up = 1'b0;

    if (!$value$plusargs("script=%s", path)) $fatal(1, "no +script given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    while ($fgets(line, fd)) begin
      void'($sscanf(line, "%s", word));
      if (word == "const") begin
        constant_lines.push_back(line);
      end else if (word == "mem") begin
        longint addr;
        string hex;
        void'($sscanf(line, "mem %h %s", addr, hex));
        for (int b = 0; b < hex.len() / 2; b++)
          u_mem.write_byte(64'(addr) + 64'(b), 8'(hex.substr(2 * b, 2 * b + 1).atohex()));
      end else if (word == "job") begin
        if (!brought_up) begin
          bring_up(1'b1);
          brought_up = 1'b1;
        end
        void'($sscanf(line, "job %s %h %d %d %d %h %h %h %h %h %d", name, opcode, logn, slot, half,
          tag, key_addr, sig_addr, msg_addr, msg_len, status));
        entry.name = name;
        entry.desc = '0;
        entry.desc.opcode = rf_opcode_e'(8'(opcode));
        entry.desc.logn = 8'(logn);
        entry.desc.slot = 8'(slot);
        entry.desc.half = 8'(half);
        entry.desc.tag = 32'(tag);
        entry.desc.key_addr = 64'(key_addr);
        entry.desc.sig_addr = 64'(sig_addr);
        entry.desc.msg_addr = 64'(msg_addr);
        entry.desc.msg_len = 32'(msg_len);
        entry.status = status;
        jobs[name] = entry;
        run(entry);
      end else if (word == "reset_during") begin
        void'($sscanf(line, "reset_during %s", name));
        reset_during(jobs[name]);
      end else if (word == "end") begin
        break;
      end else begin
        fail($sformatf("unparsed script line: %s", line));
      end
    end
    if (word != "end") fail("script ended without its end line");

    if (u_mem.protocol_errors != 0) fail($sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: time-out");
    $fatal(1, "time-out");
  end

endmodule
