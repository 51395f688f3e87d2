module tb_rf_falcon #(
  parameter int unsigned SAMPLER_LANES = 2,
  parameter int unsigned FP_PIPES = 2,
  parameter int unsigned KEY_SLOTS = 2,
  parameter int unsigned MAX_LOGN = 10
);
  import rf_pkg::*;

  localparam int unsigned MAX_JOBS = 320;
  localparam int unsigned QUEUES = 4;
  localparam int unsigned RING = 64;
  localparam int unsigned CPL_RING = 256;
  localparam int unsigned TRNG_BLOCK = 13;
  localparam int unsigned ID_COUNT = 16;
  localparam logic [63:0] RING_BASE = 64'h0000_0001_0000_0000;
  localparam logic [63:0] RING_STRIDE = 64'h0000_0000_0000_1000;
  localparam logic [63:0] CPL_BASE = 64'h0000_0001_0001_0000;
  localparam logic [31:0] BUILD_VALUE = {8'(MAX_LOGN), 8'(KEY_SLOTS), 8'(FP_PIPES), 8'(SAMPLER_LANES)};
  localparam int FLAG_UNDEFINED = 1;
  localparam int FLAG_ZERO_TAG = 2;
  localparam int OP_KEYGEN = 6;
  localparam int KEYGEN_MEMORY_SEED = 1;
  localparam int DESC_OWNER = 32'h0001_0000;
  localparam int NO_OWNER = -1;

  typedef logic [63:0] addr_t;

  // clock, reset and the cycle count used by every measurement
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic trng_valid;
  logic trng_ready;
  logic [63:0] trng_data;
  logic irq;

`ifdef RF_GATE_LEVEL
  // the synthesized netlist, whose build is fixed by the synthesis and checked against BUILD at boot
  rf_falcon_build u_dut (.*);
`else
  rf_falcon #(
    .CFG('{sampler_lanes: SAMPLER_LANES, fp_pipes: FP_PIPES, key_slots: KEY_SLOTS, max_logn: MAX_LOGN})
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arprot(s_axil_arprot),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .trng_valid(trng_valid),
    .trng_ready(trng_ready),
    .trng_data(trng_data),
    .irq(irq)
  );
`endif

  // the memory model takes the engine reset, as the interconnect port would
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

  rf_tb_axil_master u_lite (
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

  // test state
  string test_name;
  string case_dir;
  string step = "start";
  int errors = 0;
  longint watchdog_limit = 4_000_000;

  function automatic void fail(string text);
    errors++;
    $display("ERROR [%0d] %s: %s: %s", cycle, test_name, step, text);
    if (errors >= 30) begin
      $display("TEST FAILED %s: too many errors", test_name);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void dump_live();
    for (int id = 0; id < job_count; id++) begin
      if (job_live(id)) begin
        $display("  job %0d %s queue %0d index %0d: fetched %0d, descriptor in at %0d, entry written %0d", id,
                 op_name(j_op[id]), j_queue[id], j_index[id], j_fetched[id], j_rlast_cycle[id], j_entry_seen[id]);
      end
    end
    $display("  bursts in flight: %0d reads, %0d writes", u_mem.reads_in_flight, u_mem.writes_in_flight);
  endfunction

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("ERROR [%0d] %s: watchdog expired at cycle %0d in step '%s'", cycle, test_name,
               watchdog_limit, step);
      dump_live();
      $display("TEST FAILED %s: watchdog", test_name);
      $fatal(1, "watchdog");
    end
  end

  // expected jobs, loaded from the case file
  int job_count = 0;
  int j_queue[MAX_JOBS];
  int j_op[MAX_JOBS];
  int j_logn[MAX_JOBS];
  int j_slot[MAX_JOBS];
  int j_half[MAX_JOBS];
  logic [31:0] j_tag[MAX_JOBS];
  addr_t j_msg_addr[MAX_JOBS];
  logic [31:0] j_msg_len[MAX_JOBS];
  addr_t j_key_addr[MAX_JOBS];
  addr_t j_sig_addr[MAX_JOBS];
  int j_sig_len[MAX_JOBS];
  int j_status[MAX_JOBS];
  int j_alt[MAX_JOBS];
  int j_restarts[MAX_JOBS];
  int j_flags[MAX_JOBS];
  int j_key_logn[MAX_JOBS];
  logic [7:0] j_desc_flags[MAX_JOBS];
  addr_t j_export_addr[MAX_JOBS];
  int j_out_first[MAX_JOBS];
  int j_out_len[MAX_JOBS];
  int j_alt_first[MAX_JOBS];
  int j_alt_len[MAX_JOBS];
  int j_alt_restarts[MAX_JOBS];
  string j_compare[MAX_JOBS];
  logic [7:0] out_bytes[$];

  // bytes expected in memory when a job completes OK (E), or whatever its status (K)
  int image_job[$];
  addr_t image_addr[$];
  int image_first[$];
  int image_len[$];
  bit image_always[$];
  addr_t range_lo[$];
  int range_len[$];
  int range_job[$];
  bit range_write[$];
  logic [63:0] trng_words[$];
  longint params[string];

  // run-time record of each job
  bit j_posted[MAX_JOBS];
  bit j_fetched[MAX_JOBS];
  bit j_entry_seen[MAX_JOBS];
  bit j_done[MAX_JOBS];
  bit j_dropped[MAX_JOBS];
  bit j_waited[MAX_JOBS];
  bit j_wrote[MAX_JOBS];
  int j_index[MAX_JOBS];
  longint j_ar_cycle[MAX_JOBS];
  longint j_rlast_cycle[MAX_JOBS];
  longint j_aw_cycle[MAX_JOBS];
  longint j_cycles_seen[MAX_JOBS];
  int j_cpl_slot[MAX_JOBS];
  int j_status_seen[MAX_JOBS];
  int j_msg_beats[MAX_JOBS];
  int j_data_reads[MAX_JOBS];
  bit j_alt_used[MAX_JOBS];
  int completion_order[$];

  // rings as firmware keeps them
  int ring_job[QUEUES][RING];
  int q_tail[QUEUES];
  int q_next[QUEUES];
  int q_open[QUEUES];
  int q_busy[QUEUES];
  int ctx_busy[3];
  int signs_live = 0;
  int cpl_read;
  bit cpl_hold = 1'b0;
  bit service_on = 1'b0;
  bit service_busy = 1'b0;
  bit hold_dispatch = 1'b1;
  longint cpl_aw_cycle[CPL_RING];
  longint cpl_b_cycle[CPL_RING];

  // bus observation
  int rd_owner[ID_COUNT][$];
  int b_cpl_slot[ID_COUNT][$];
  longint lite_aw_cycle = 0;
  longint lite_w_cycle = 0;
  longint lite_ar_cycle = 0;
  longint lite_b_rise = 0;
  logic lite_bvalid_q = 1'b0;
  addr_t aw_addr_q[$];
  int aw_len_q[$];
  int aw_beat = 0;
  int ar_count = 0;
  int aw_count = 0;
  longint last_b_cycle = 0;
  longint last_w_cycle = 0;
  longint irq_rise_cycle = 0;
  longint fault_cycle = 0;
  bit fault_seen = 1'b0;
  logic irq_q = 1'b0;
  logic arvalid_q = 1'b0;
  logic awvalid_q = 1'b0;

  // cycle summary per opcode and logn
  longint sum_min[string];
  longint sum_max[string];
  int sum_count[string];

  function automatic int context_of(int op);
    if (op == 4) return 1;
    if (op == 5) return 2;
    return 0;
  endfunction

  function automatic bit takes_trng(int id);
    return j_op[id] == 2 || (j_op[id] == OP_KEYGEN && (j_desc_flags[id] & KEYGEN_MEMORY_SEED) == 0);
  endfunction

  function automatic string op_name(int op);
    case (op)
      1: return "LOAD_KEY";
      2: return "SIGN";
      3: return "SIGN_DET";
      4: return "VERIFY";
      5: return "ZEROIZE";
      6: return "KEYGEN";
      default: return $sformatf("OP%02x", op);
    endcase
  endfunction

  function automatic string status_name(int status);
    case (status)
      0: return "OK";
      1: return "VERIFY_FAIL";
      2: return "DMA_ERROR";
      3: return "ABORTED";
      4: return "INVALID";
      5: return "LIMIT";
      default: return $sformatf("ST%0d", status);
    endcase
  endfunction

  function automatic longint param(string name);
    if (!params.exists(name)) begin
      $display("TEST FAILED %s: case file has no parameter %s", test_name, name);
      $fatal(1, "missing parameter");
    end
    return params[name];
  endfunction

  // case files

  function automatic int nibble(byte c);
    if (c >= "0" && c <= "9") return int'(c) - "0";
    if (c >= "a" && c <= "f") return int'(c) - "a" + 10;
    if (c >= "A" && c <= "F") return int'(c) - "A" + 10;
    return -1;
  endfunction

  function automatic void hex_bytes(string text, ref logic [7:0] data[$]);
    data.delete();
    for (int k = 0; k + 1 < text.len(); k += 2) begin
      data.push_back(8'(nibble(text[k]) * 16 + nibble(text[k+1])));
    end
  endfunction

  task automatic read_cases();
    int fd;
    string kind;
    string text;
    logic [7:0] data[$];
    addr_t addr;
    longint value;
    int id;
    fd = $fopen({case_dir, "/", test_name, ".txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED %s: no case file %s/%s.txt", test_name, case_dir, test_name);
      $fatal(1, "missing case file");
    end
    while ($fscanf(fd, "%s", kind) == 1) begin
      if (kind == "M") begin
        void'($fscanf(fd, "%h %s", addr, text));
        hex_bytes(text, data);
        foreach (data[k]) u_mem.write_byte(addr + addr_t'(k), data[k]);
      end else if (kind == "J") begin
        longint wide[19];
        for (int k = 0; k < 19; k++) void'($fscanf(fd, "%h", wide[k]));
        id = int'(wide[0]);
        if (id != job_count || id >= MAX_JOBS) $fatal(1, "job records out of order");
        j_queue[id] = int'(wide[1]);
        j_op[id] = int'(wide[2]);
        j_logn[id] = int'(wide[3]);
        j_slot[id] = int'(wide[4]);
        j_half[id] = int'(wide[5]);
        j_tag[id] = wide[6][31:0];
        j_msg_addr[id] = wide[7];
        j_msg_len[id] = wide[8][31:0];
        j_key_addr[id] = wide[9];
        j_sig_addr[id] = wide[10];
        j_sig_len[id] = int'(wide[11]);
        j_status[id] = int'(wide[12]);
        j_alt[id] = int'(wide[13]);
        j_restarts[id] = int'(wide[14]);
        j_flags[id] = int'(wide[15]);
        j_key_logn[id] = int'(wide[16]);
        j_desc_flags[id] = wide[17][7:0];
        j_export_addr[id] = wide[18];
        j_out_first[id] = 0;
        j_out_len[id] = 0;
        j_alt_first[id] = 0;
        j_alt_len[id] = 0;
        j_alt_restarts[id] = -1;
        j_compare[id] = "";
        job_count++;
      end else if (kind == "O") begin
        void'($fscanf(fd, "%h %s", id, text));
        hex_bytes(text, data);
        j_out_first[id] = out_bytes.size();
        j_out_len[id] = data.size();
        foreach (data[k]) out_bytes.push_back(data[k]);
      end else if (kind == "A") begin
        void'($fscanf(fd, "%h %h %s", id, value, text));
        hex_bytes(text, data);
        j_alt_restarts[id] = int'(value);
        j_alt_first[id] = out_bytes.size();
        j_alt_len[id] = data.size();
        foreach (data[k]) out_bytes.push_back(data[k]);
      end else if (kind == "E" || kind == "K") begin
        void'($fscanf(fd, "%h %h %s", id, addr, text));
        hex_bytes(text, data);
        image_job.push_back(id);
        image_addr.push_back(addr);
        image_first.push_back(out_bytes.size());
        image_len.push_back(data.size());
        image_always.push_back(kind == "K");
        foreach (data[k]) out_bytes.push_back(data[k]);
      end else if (kind == "S") begin
        void'($fscanf(fd, "%h %s", id, text));
        j_compare[id] = text;
      end else if (kind == "R" || kind == "W") begin
        int length;
        void'($fscanf(fd, "%h %h %h", id, addr, length));
        range_lo.push_back(addr);
        range_len.push_back(length);
        range_job.push_back(id);
        range_write.push_back(kind == "W");
      end else if (kind == "T") begin
        void'($fscanf(fd, "%h", value));
        trng_words.push_back(value);
      end else if (kind == "P") begin
        void'($fscanf(fd, "%s %h", text, value));
        params[text] = value;
      end else begin
        $fatal(1, "unknown record %s in the case file", kind);
      end
    end
    $fclose(fd);
    if (param("build") != longint'(BUILD_VALUE)) begin
      $display("TEST FAILED %s: case file written for build %h, the testbench is build %h", test_name,
               param("build"), BUILD_VALUE);
      $fatal(1, "case file of another build");
    end
  endtask

  // TRNG: a fixed stream that stalls at random
  int trng_pos = 0;
  int trng_taken = 0;
  int trng_stall_pct = 30;
  longint trng_cycles[$];

  function automatic logic [63:0] trng_word(int pos);
    if (pos < trng_words.size()) return trng_words[pos];
    return 64'hA5A5_0000_0000_0000 | 64'(pos);
  endfunction

  // a probe offers the word at trng_probe_pos from the release of reset until it is taken
  logic trng_offer;
  bit trng_probe = 1'b0;
  int trng_probe_pos = 0;

  assign trng_data = trng_word(trng_pos);
  assign trng_valid = trng_offer || (trng_probe && rst_n && trng_pos == trng_probe_pos);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trng_offer <= 1'b0;
    end else begin
      if (trng_valid && trng_ready) begin
        trng_pos <= trng_pos + 1;
        trng_taken <= trng_taken + 1;
        trng_cycles.push_back(cycle);
      end
      if (!(trng_valid && !trng_ready)) trng_offer <= $urandom_range(99, 0) >= trng_stall_pct;
    end
  end

  // bus monitors

  function automatic int ring_queue_of(addr_t addr);
    for (int q = 0; q < QUEUES; q++) begin
      if (addr >= RING_BASE + RING_STRIDE * q && addr < RING_BASE + RING_STRIDE * (q + 1)) return q;
    end
    return -1;
  endfunction

  function automatic bit in_cpl_ring(addr_t addr);
    return addr >= CPL_BASE && addr < CPL_BASE + CPL_RING * 16;
  endfunction

  function automatic bit job_live(int id);
    return j_posted[id] && !j_done[id] && !j_dropped[id];
  endfunction

  // the job whose range holds a whole burst, or NO_OWNER
  function automatic int range_owner(addr_t addr, int bytes, bit write, output int range);
    range = -1;
    foreach (range_lo[k]) begin
      if (range_write[k] == write && job_live(range_job[k]) && addr >= range_lo[k] &&
          addr + addr_t'(bytes) <= range_lo[k] + addr_t'(range_len[k])) begin
        range = k;
        return range_job[k];
      end
    end
    return NO_OWNER;
  endfunction

  // context F also holds its next descriptor while it wipes after a job
`ifdef RF_GATE_LEVEL
  // the netlist does not show the wipe, so every F job may have waited and its cycle count is checked
  // against the bounds of a job that waited
  function automatic bit f_wiping();
    return 1'b1;
  endfunction
`else
  function automatic bit f_wiping();
    return u_dut.f_busy;
  endfunction
`endif

  function automatic void note_alone(int id);
    if (q_busy[j_queue[id]] > 1 || ctx_busy[context_of(j_op[id])] > 1 || hold_dispatch ||
        (context_of(j_op[id]) == 0 && f_wiping())) begin
      j_waited[id] = 1'b1;
    end
  endfunction

  function automatic void check_fixed(string channel, logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                      logic [2:0] prot, logic [7:0] len, addr_t addr);
    if (size != 3'd4 || burst != 2'd1 || cache != 4'b0011 || prot != 3'b000) begin
      fail($sformatf("%s at %h: size %0d burst %0d cache %b prot %b", channel, addr, size, burst, cache, prot));
    end
    if (len > 8'd15) fail($sformatf("%s at %h: %0d beats", channel, addr, len + 1));
    if (addr[3:0] != 4'h0) fail($sformatf("%s at %h is not 16-byte aligned", channel, addr));
  endfunction

  // the cycle count runs from the first ARVALID cycle of the descriptor read to the first AWVALID cycle of the
  // completion write, so the monitor remembers when the address now on each channel was first presented
  longint unsigned ar_first_cycle;
  longint unsigned aw_first_cycle;
  bit ar_waiting;
  bit aw_waiting;

  // address cycles refused by the slave (VALID high, READY low) before the current cycle, and before the
  // presentation of the address now on each channel
  longint ar_stalls = 0;
  longint aw_stalls = 0;
  longint ar_first_stalls = 0;
  longint aw_first_stalls = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
    end else begin
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      ar_stalls <= ar_stalls + longint'(m_axi_arvalid && !m_axi_arready);
      aw_stalls <= aw_stalls + longint'(m_axi_awvalid && !m_axi_awready);
      if (m_axi_arvalid && !ar_waiting) begin
        ar_first_cycle <= cycle;
        ar_first_stalls <= ar_stalls;
      end
      if (m_axi_awvalid && !aw_waiting) begin
        aw_first_cycle <= cycle;
        aw_first_stalls <= aw_stalls;
      end
    end
  end

  function automatic longint unsigned ar_issue_cycle();
    return ar_waiting ? ar_first_cycle : cycle;
  endfunction

  function automatic longint unsigned aw_issue_cycle();
    return aw_waiting ? aw_first_cycle : cycle;
  endfunction

  function automatic longint ar_issue_stalls();
    return ar_waiting ? ar_first_stalls : ar_stalls;
  endfunction

  function automatic longint aw_issue_stalls();
    return aw_waiting ? aw_first_stalls : aw_stalls;
  endfunction

  // refused cycles up to and including the current one, for a count that starts after it
  function automatic longint ar_stalls_through();
    return ar_stalls + longint'(m_axi_arvalid && !m_axi_arready);
  endfunction

  function automatic longint aw_stalls_through();
    return aw_stalls + longint'(m_axi_awvalid && !m_axi_awready);
  endfunction

  // write beats in address order
  int w_ahead_beats = 0;
  bit w_ahead_done = 1'b0;
  int w_ahead_count = 0;
  logic [127:0] w_early_data[$];
  logic [15:0] w_early_strb[$];

  function automatic void take_w_beat(addr_t beat_addr, logic [127:0] data, logic [15:0] strb);
    int range;
    int owner;
    if (strb != 16'hFFFF) fail($sformatf("W beat at %h with strobes %h", beat_addr, strb));
    if (in_cpl_ring(beat_addr)) begin
      int q;
      int index;
      q = int'(data[15:8]);
      index = int'(data[23:16]);
      if (q < QUEUES && index < RING && ring_job[q][index] >= 0) j_entry_seen[ring_job[q][index]] = 1'b1;
    end else begin
      owner = range_owner(beat_addr, 16, 1'b1, range);
      if (owner != NO_OWNER) j_wrote[owner] = 1'b1;
    end
  endfunction

  function automatic void next_w_beat();
    if (aw_beat == aw_len_q[0]) begin
      void'(aw_addr_q.pop_front());
      void'(aw_len_q.pop_front());
      aw_beat = 0;
    end else begin
      aw_beat++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // read address
      if (m_axi_arvalid && m_axi_arready) begin
        int owner;
        int range;
        int q;
        ar_count++;
        check_fixed("AR", m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot, m_axi_arlen, m_axi_araddr);
        q = ring_queue_of(m_axi_araddr);
        owner = NO_OWNER;
        if (q >= 0) begin
          int index;
          index = int'((m_axi_araddr - (RING_BASE + RING_STRIDE * q)) >> 6);
          if (m_axi_araddr[5:0] != 6'd0 || m_axi_arlen != 8'd3) begin
            fail($sformatf("descriptor read at %h of %0d beats", m_axi_araddr, m_axi_arlen + 1));
          end else if (ring_job[q][index] < 0 || !job_live(ring_job[q][index])) begin
            fail($sformatf("queue %0d fetched ring entry %0d, which is not posted", q, index));
          end else if (j_fetched[ring_job[q][index]]) begin
            fail($sformatf("queue %0d fetched ring entry %0d twice", q, index));
          end else begin
            owner = DESC_OWNER + ring_job[q][index];
            j_fetched[ring_job[q][index]] = 1'b1;
            j_ar_cycle[ring_job[q][index]] = ar_issue_cycle();
            note_alone(ring_job[q][index]);
          end
        end else begin
          owner = range_owner(m_axi_araddr, (int'(m_axi_arlen) + 1) * 16, 1'b0, range);
          if (owner == NO_OWNER) begin
            fail($sformatf("read of %0d beats at %h outside every buffer of a running job", m_axi_arlen + 1,
                           m_axi_araddr));
          end else begin
            j_data_reads[owner]++;
            if (range_lo[range] == (j_msg_addr[owner] & ~addr_t'(15)) && (j_op[owner] == 2 || j_op[owner] == 3)) begin
              j_msg_beats[owner] += int'(m_axi_arlen) + 1;
            end
          end
        end
        rd_owner[m_axi_arid].push_back(owner);
      end

      // read data
      if (m_axi_rvalid && m_axi_rready) begin
        if (rd_owner[m_axi_rid].size() == 0) begin
          fail($sformatf("R beat of ID %0d with no burst outstanding", m_axi_rid));
        end else if (m_axi_rlast) begin
          int owner;
          owner = rd_owner[m_axi_rid].pop_front();
          if (owner >= DESC_OWNER) begin
            j_rlast_cycle[owner - DESC_OWNER] = cycle;
            note_alone(owner - DESC_OWNER);
          end
        end
      end

      // write address
      if (m_axi_awvalid && m_axi_awready) begin
        int range;
        aw_count++;
        check_fixed("AW", m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot, m_axi_awlen, m_axi_awaddr);
        if (in_cpl_ring(m_axi_awaddr)) begin
          for (int k = 0; k <= int'(m_axi_awlen); k++) begin
            cpl_aw_cycle[(int'((m_axi_awaddr - CPL_BASE) >> 4) + k) % CPL_RING] = aw_issue_cycle();
          end
        end else if (range_owner(m_axi_awaddr, (int'(m_axi_awlen) + 1) * 16, 1'b1, range) == NO_OWNER) begin
          fail($sformatf("write of %0d beats at %h outside every output buffer of a running job",
                         m_axi_awlen + 1, m_axi_awaddr));
        end
        b_cpl_slot[m_axi_awid].push_back(in_cpl_ring(m_axi_awaddr) ? int'((m_axi_awaddr - CPL_BASE) >> 4) : -1);
        aw_addr_q.push_back(m_axi_awaddr);
        aw_len_q.push_back(int'(m_axi_awlen));
        if (aw_addr_q.size() == 1 && w_ahead_beats != 0) begin
          aw_beat = w_ahead_beats - 1;
          next_w_beat();
        end
        w_ahead_beats = 0;
        w_ahead_done = 1'b0;
        while (w_early_data.size() != 0 && aw_addr_q.size() != 0) begin
          take_w_beat(aw_addr_q[0] + addr_t'(aw_beat * 16), w_early_data.pop_front(), w_early_strb.pop_front());
          next_w_beat();
        end
      end

      // write data, where a beat taken ahead of its address belongs to the address now presented on AW
      if (m_axi_wvalid && m_axi_wready) begin
        last_w_cycle = cycle;
        if (aw_addr_q.size() != 0) begin
          take_w_beat(aw_addr_q[0] + addr_t'(aw_beat * 16), m_axi_wdata, m_axi_wstrb);
          next_w_beat();
        end else if (m_axi_awvalid && !m_axi_awready && w_early_data.size() == 0 && !w_ahead_done) begin
          take_w_beat(m_axi_awaddr + addr_t'(w_ahead_beats * 16), m_axi_wdata, m_axi_wstrb);
          w_ahead_beats++;
          w_ahead_done = m_axi_wlast;
          w_ahead_count++;
        end else begin
          w_early_data.push_back(m_axi_wdata);
          w_early_strb.push_back(m_axi_wstrb);
          w_ahead_count++;
        end
      end

      if (m_axi_bvalid && m_axi_bready) begin
        last_b_cycle = cycle;
        if (b_cpl_slot[m_axi_bid].size() != 0) begin
          int slot;
          slot = b_cpl_slot[m_axi_bid].pop_front();
          if (slot >= 0) cpl_b_cycle[slot] = cycle;
        end
      end

      if (s_axil_awvalid && s_axil_awready) lite_aw_cycle = cycle;
      if (s_axil_wvalid && s_axil_wready) lite_w_cycle = cycle;
      if (s_axil_arvalid && s_axil_arready) lite_ar_cycle = cycle;
      if (s_axil_bvalid && !lite_bvalid_q) lite_b_rise = cycle;

      if (irq && !irq_q) irq_rise_cycle = cycle;
      if (fault_seen && cycle > fault_cycle + 8) begin
        if (m_axi_arvalid && !arvalid_q) fail($sformatf("new read address %h after the bus fault", m_axi_araddr));
        if (m_axi_awvalid && !awvalid_q) fail($sformatf("new write address %h after the bus fault", m_axi_awaddr));
        if (!m_axi_rready || !m_axi_bready) fail("rready or bready low after the bus fault");
      end
      if (hold_dispatch) begin
        for (int id = 0; id < job_count; id++) if (job_live(id)) j_waited[id] = 1'b1;
      end
    end
    irq_q <= irq;
    lite_bvalid_q <= s_axil_bvalid;
    arvalid_q <= m_axi_arvalid;
    awvalid_q <= m_axi_awvalid;
  end

  // bus timeout counts as doc/interface.rst defines them, one per channel (AR, R, AW, W, B), from the ports alone;
  // port_expiry holds the first cycle in which a count reached port_timeout since port_arm, and
  // port_expired the channels whose counts reached it in that cycle
  localparam longint DMA_TIMEOUT_RESET = 64'h0001_0000;
  longint port_timeout = DMA_TIMEOUT_RESET;
  longint port_count[5];
  bit port_waiting[5];
  longint port_run_start[5];
  longint port_expiry = 0;
  logic [4:0] port_expired = '0;
  longint port_reads_open = 0;
  longint port_aw_taken = 0;
  longint port_wlast_taken = 0;
  longint port_b_taken = 0;
  bit port_r_wait_next = 1'b0;
  bit port_b_wait_next = 1'b0;

  function automatic void port_arm();
    port_expiry = 0;
    port_expired = '0;
  endfunction

  task automatic set_dma_timeout(longint value);
    reg_write(RF_REG_DMA_TIMEOUT, 32'(value));
    port_timeout = value;
  endtask

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    bit waiting[5];
    if (!rst_n) begin
      port_timeout = DMA_TIMEOUT_RESET;
      port_reads_open = 0;
      port_aw_taken = 0;
      port_wlast_taken = 0;
      port_b_taken = 0;
      port_r_wait_next = 1'b0;
      port_b_wait_next = 1'b0;
      for (int c = 0; c < 5; c++) begin
        port_count[c] = 0;
        port_waiting[c] = 1'b0;
      end
    end else begin
      waiting[0] = m_axi_arvalid && !m_axi_arready;
      waiting[1] = port_r_wait_next;
      waiting[2] = m_axi_awvalid && !m_axi_awready;
      waiting[3] = m_axi_wvalid && !m_axi_wready;
      waiting[4] = port_b_wait_next;
      for (int c = 0; c < 5; c++) begin
        if (waiting[c]) begin
          if (!port_waiting[c]) port_run_start[c] = cycle;
          port_count[c] = port_waiting[c] ? port_count[c] + 1 : 0;
          if (port_timeout != 0 && port_count[c] == port_timeout && (port_expiry == 0 || port_expiry == cycle)) begin
            port_expiry = cycle;
            port_expired[c] = 1'b1;
          end
        end else begin
          port_count[c] = 0;
        end
        port_waiting[c] = waiting[c];
      end

      // R and B wait in the next cycle on the bursts left open at the end of this one
      port_reads_open += longint'(m_axi_arvalid && m_axi_arready) - longint'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      port_aw_taken += longint'(m_axi_awvalid && m_axi_awready);
      port_wlast_taken += longint'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
      port_b_taken += longint'(m_axi_bvalid && m_axi_bready);
      port_r_wait_next = port_reads_open > 0 && !(m_axi_rvalid && m_axi_rready);
      port_b_wait_next = (port_aw_taken < port_wlast_taken ? port_aw_taken : port_wlast_taken) > port_b_taken &&
                         !(m_axi_bvalid && m_axi_bready);
    end
  end
  // verilator lint_on BLKSEQ

  // port rules outside reset and in it; the engine releases its reset a few cycles after rst_n rises
  int since_reset = 0;
  always @(posedge clk) begin
    since_reset <= rst_n ? since_reset + 1 : 0;
    if (rst_n && since_reset > 8 && !m_axi_rready) fail("m_axi_rready low outside reset");
    if (rst_n && since_reset > 8 && trng_ready && signs_live == 0) begin
      fail("trng_ready high with no SIGN or TRNG-seeded KEYGEN posted");
    end
    if (!rst_n) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid || m_axi_arvalid ||
          m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready || trng_ready || irq) begin
        fail("a ready, valid or irq output is high during reset");
      end
    end
  end

`ifndef RF_GATE_LEVEL
  // F-context wipe state as every reset ends; the engine is still in reset when rst_n rises
  always @(posedge rst_n) begin
    if (u_dut.u_fctx.u_job.wipe_pass_sent || u_dut.u_fctx.u_job.wipe_pass_done ||
        u_dut.u_fctx.u_job.wipe_ntt_sent || u_dut.u_fctx.u_job.wipe_ntt_done ||
        u_dut.u_fctx.u_job.wipe_tape_full || u_dut.u_fctx.u_job.wipe_part != '0) begin
      fail("F-context wipe state not cleared by reset");
    end
  end

  // the SIGN front marks a sponge 2 command sent only after the sponge has taken it
  logic front_s_sent = 1'b1;
  logic front_s_taken = 1'b0;
  always @(posedge clk) begin
    if (u_dut.rst_n_sync && u_dut.u_fctx.u_sign.u_front.s_sent && !front_s_sent && !front_s_taken) begin
      fail("SIGN front set its sponge 2 sent flag with no command taken");
    end
    front_s_sent <= u_dut.u_fctx.u_sign.u_front.s_sent;
    front_s_taken <= u_dut.u_fctx.u_sign.u_front.s_cmd_valid && u_dut.u_fctx.u_sign.u_front.s_cmd_ready;
  end
`endif

`ifndef SYNTHESIS
  a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arlen) &&
      $stable(m_axi_arid));
  a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen) &&
      $stable(m_axi_awid));
  a_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast));
  a_lite_b_hold: assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_lite_r_hold: assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));
`endif


  // register access

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    u_lite.write_ok(addr, data);
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    u_lite.read_ok(addr, data);
  endtask

  task automatic reg_expect(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (value & mask)) fail($sformatf("%s: register %h reads %h, expected %h under mask %h",
                                                        what, addr, data, value, mask));
  endtask

  task automatic reg_write_resp(logic [15:0] addr, logic [31:0] data, logic [1:0] want, string what);
    logic [1:0] resp;
    u_lite.write(addr, data, resp);
    if (resp != want) fail($sformatf("%s: write of %h got response %0d, expected %0d", what, addr, resp, want));
  endtask

  task automatic reg_read_resp(logic [15:0] addr, logic [1:0] want, string what, output logic [31:0] data);
    logic [1:0] resp;
    u_lite.read(addr, data, resp);
    if (resp != want) fail($sformatf("%s: read of %h got response %0d, expected %0d", what, addr, resp, want));
  endtask

  function automatic logic [15:0] qreg(int q, logic [15:0] offset);
    return RF_REG_QUEUE_BASE + RF_REG_QUEUE_STRIDE * 16'(q) + offset;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // the wipe after an F job is not seen at the ports, and its clear pass has no stated length, so a test that
  // needs context F free waits four times the NTT clear of about 2^MAX_LOGN cycles
  localparam int F_WIPE_SETTLE = 4 << MAX_LOGN;

  task automatic wait_f_wipe();
    wait_cycles(F_WIPE_SETTLE);
  endtask

  task automatic poll(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, int limit, string what);
    logic [31:0] data;
    longint start;
    start = cycle;
    forever begin
      reg_read(addr, data);
      if ((data & mask) == (value & mask)) return;
      if (cycle - start > limit) begin
        fail($sformatf("%s: register %h still %h after %0d cycles", what, addr, data, limit));
        return;
      end
      wait_cycles(20);
    end
  endtask

  // firmware

  task automatic load_constants();
    int fd;
    int word;
    logic [31:0] value;
    int saved;
    int page = 0;
    fd = $fopen({case_dir, "/const.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED %s: no constant image %s/const.txt", test_name, case_dir);
      $fatal(1, "missing constant image");
    end
    saved = u_lite.delay_max;
    u_lite.delay_max = 0;
    // words from 8192 on are page 1, the keygen items
    while ($fscanf(fd, "%h %h", word, value) == 2) begin
      if (word >= 8192 && page == 0) begin
        reg_write(RF_REG_CONST_PAGE, 32'h1);
        page = 1;
      end
      reg_write(RF_REG_CONST_WINDOW + 16'((word % 8192) * 4), value);
    end
    if (page != 0) reg_write(RF_REG_CONST_PAGE, 32'h0);
    u_lite.delay_max = saved;
    $fclose(fd);
  endtask

  task automatic clear_run_state();
    for (int q = 0; q < QUEUES; q++) begin
      for (int k = 0; k < RING; k++) ring_job[q][k] = -1;
      q_tail[q] = 0;
      q_next[q] = 0;
      q_open[q] = 0;
      q_busy[q] = 0;
    end
    for (int c = 0; c < 3; c++) ctx_busy[c] = 0;
    signs_live = 0;
    for (int id = 0; id < job_count; id++) begin
      if (j_posted[id] && !j_done[id]) j_dropped[id] = 1'b1;
    end
    for (int k = 0; k < ID_COUNT; k++) begin
      rd_owner[k].delete();
      b_cpl_slot[k].delete();
    end
    aw_addr_q.delete();
    aw_len_q.delete();
    aw_beat = 0;
    w_ahead_beats = 0;
    w_ahead_done = 1'b0;
    w_early_data.delete();
    w_early_strb.delete();
    cpl_read = 0;
    fault_seen = 1'b0;
    for (int k = 0; k < CPL_RING * 16; k++) u_mem.write_byte(CPL_BASE + addr_t'(k), 8'h00);
  endtask

  task automatic quiet_service();
    service_on = 1'b0;
    while (service_busy) @(negedge clk);
  endtask

  // reset with the AXI4-Lite master idle, then a transfer presented in the first cycle after release
  localparam int PROBE_NONE = 0;
  localparam int PROBE_READ = 1;
  localparam int PROBE_WRITE = 2;
  localparam int PROBE_BOTH = 3;
  localparam int PROBE_TRNG = 4;
  int trng_restart = -1;

  task automatic reset_with_probe(int cycles, int kind, logic [15:0] write_addr, logic [31:0] write_value,
                                  logic [15:0] read_addr, logic [31:0] read_value);
    logic [31:0] data;
    logic [1:0] resp;
    logic [1:0] write_resp;
    int saved;
    quiet_service();
    #3 rst_n = 1'b0;
    hold_dispatch = 1'b1;
    trng_probe = 1'b0;
    clear_run_state();
    repeat (cycles) @(negedge clk);
    if (trng_restart >= 0) trng_pos = trng_restart;
    trng_restart = -1;
    saved = u_lite.delay_max;
    u_lite.delay_max = 0;
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
        if (kind == PROBE_TRNG) begin
          trng_probe_pos = trng_pos;
          trng_probe = 1'b1;
        end
      end
      begin
        case (kind)
          PROBE_READ: u_lite.read(read_addr, data, resp);
          PROBE_WRITE: u_lite.write(write_addr, write_value, write_resp);
          PROBE_BOTH: u_lite.write_and_read(write_addr, write_value, read_addr, write_resp, data, resp);
          default: ;
        endcase
      end
    join
    u_lite.delay_max = saved;
    if ((kind == PROBE_READ || kind == PROBE_BOTH) && (resp != 2'b00 || data != read_value)) begin
      fail($sformatf("read of %h in the first cycle after reset returned %h (response %0d), expected %h",
                     read_addr, data, resp, read_value));
    end
    if ((kind == PROBE_WRITE || kind == PROBE_BOTH) && write_resp != 2'b00) begin
      fail($sformatf("write of %h in the first cycle after reset got response %0d", write_addr, write_resp));
    end
    wait_cycles(2);
  endtask

  task automatic apply_reset(int cycles, bit probe, logic [15:0] probe_addr, logic [31:0] probe_value);
    reset_with_probe(cycles, probe ? PROBE_READ : PROBE_NONE, '0, '0, probe_addr, probe_value);
  endtask

  task automatic check_reset_values();
    reg_expect(RF_REG_ID, '1, RF_ID_VALUE, "ID");
    reg_expect(RF_REG_BUILD, '1, BUILD_VALUE, "BUILD");
    reg_expect(RF_REG_CTRL, '1, 32'h0, "CTRL reset");
    reg_expect(RF_REG_CONST_VALID, '1, 32'h0, "CONST_VALID reset");
    reg_expect(RF_REG_RESTART_LIMIT, '1, 32'hFFFF, "RESTART_LIMIT reset");
    reg_expect(RF_REG_DMA_TIMEOUT, '1, 32'h0001_0000, "DMA_TIMEOUT reset");
    reg_expect(RF_REG_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS reset");
    reg_expect(RF_REG_IRQ_ENABLE, '1, 32'h0, "IRQ_ENABLE reset");
    reg_expect(RF_REG_WEIGHTS, '1, 32'h0101_0101, "WEIGHTS reset");
    reg_expect(RF_REG_FAULT, '1, 32'h0, "FAULT reset");
    reg_expect(RF_REG_CPL_TAIL, '1, 32'h0, "CPL_TAIL reset");
    reg_expect(RF_REG_CPL_HEAD, '1, 32'h0, "CPL_HEAD reset");
    for (int q = 0; q < QUEUES; q++) begin
      reg_expect(qreg(q, RF_REG_Q_HEAD), '1, 32'h0, "queue HEAD reset");
      reg_expect(qreg(q, RF_REG_Q_TAIL), '1, 32'h0, "queue TAIL reset");
      reg_expect(qreg(q, RF_REG_Q_ENABLE), '1, 32'h0, "queue ENABLE reset");
    end
    reg_expect(RF_REG_STATUS, 32'h1C, 32'h0, "STATUS sticky flags reset");
  endtask

  task automatic setup_rings();
    for (int q = 0; q < QUEUES; q++) begin
      addr_t base;
      base = RING_BASE + RING_STRIDE * q;
      reg_write(qreg(q, RF_REG_Q_BASE_LO), base[31:0]);
      reg_write(qreg(q, RF_REG_Q_BASE_HI), base[63:32]);
      reg_write(qreg(q, RF_REG_Q_ENABLE), 32'h1);
    end
    reg_write(RF_REG_CPL_BASE_LO, CPL_BASE[31:0]);
    reg_write(RF_REG_CPL_BASE_HI, CPL_BASE[63:32]);
    reg_write(RF_REG_IRQ_ENABLE, 32'h1 << RF_IRQ_CPL);
  endtask

  task automatic enable_dispatch();
    reg_write(RF_REG_CONST_VALID, 32'h1);
    reg_write(RF_REG_CTRL, 32'h1 << RF_CTRL_DISPATCH);
    hold_dispatch = 1'b0;
  endtask

  task automatic hold_off();
    hold_dispatch = 1'b1;
    reg_write(RF_REG_CTRL, 32'h0);
  endtask

  task automatic boot();
    step = "boot";
    apply_reset(8, 1'b0, '0, '0);
    check_reset_values();
    poll(RF_REG_STATUS, 32'h1 << RF_STATUS_WIPE_DONE, 32'h1 << RF_STATUS_WIPE_DONE, 200_000, "wipe after reset");
    step = "constant image";
    load_constants();
    // every window write restarts the key-region wipe, and a job posted before it ends would wait
    poll(RF_REG_STATUS, 32'h1 << RF_STATUS_WIPE_DONE, 32'h1 << RF_STATUS_WIPE_DONE, 200_000, "wipe after the image");
    setup_rings();
    enable_dispatch();
    service_on = 1'b1;
  endtask

  // descriptors

  function automatic void put_descriptor(int id);
    logic [511:0] desc;
    addr_t at;
    desc = '0;
    desc[7:0] = 8'(j_op[id]);
    desc[15:8] = 8'(j_logn[id]);
    desc[23:16] = 8'(j_slot[id]);
    desc[31:24] = 8'(j_half[id]);
    desc[63:32] = j_tag[id];
    desc[127:64] = j_msg_addr[id];
    desc[191:128] = j_key_addr[id];
    desc[255:192] = j_sig_addr[id];
    desc[319:288] = j_msg_len[id];
    // reserved bytes carry a pattern, which the engine must ignore, and so do the KEYGEN fields of the other
    // opcodes
    desc[287:256] = 32'hC0DE_0000 | 32'(id);
    desc[511:320] = {6{32'h5A5A_0000 | 32'(id)}};
    if (j_op[id] == OP_KEYGEN) begin
      desc[263:256] = j_desc_flags[id];
      desc[511:448] = j_export_addr[id];
    end
    at = RING_BASE + RING_STRIDE * j_queue[id] + addr_t'(64 * q_tail[j_queue[id]]);
    for (int k = 0; k < 64; k++) u_mem.write_byte(at + addr_t'(k), desc[8*k+:8]);
  endfunction

  // write the descriptors, then one tail write per queue; a full ring waits for completions
  task automatic post_group(int ids[$]);
    bit pending[QUEUES];
    for (int q = 0; q < QUEUES; q++) pending[q] = 1'b0;
    foreach (ids[k]) begin
      int id;
      int q;
      id = ids[k];
      q = j_queue[id];
      if (q_open[q] >= RING - 1) begin
        for (int p = 0; p < QUEUES; p++) begin
          if (pending[p]) reg_write(qreg(p, RF_REG_Q_TAIL), 32'(q_tail[p]));
          pending[p] = 1'b0;
        end
        while (q_open[q] >= RING - 1) @(negedge clk);
      end
      put_descriptor(id);
      ring_job[q][q_tail[q]] = id;
      j_index[id] = q_tail[q];
      j_posted[id] = 1'b1;
      q_tail[q] = (q_tail[q] + 1) % RING;
      q_open[q]++;
      q_busy[q]++;
      ctx_busy[context_of(j_op[id])]++;
      if (takes_trng(id)) signs_live++;
      pending[q] = 1'b1;
    end
    for (int q = 0; q < QUEUES; q++) if (pending[q]) reg_write(qreg(q, RF_REG_Q_TAIL), 32'(q_tail[q]));
  endtask

  task automatic post(int id);
    int ids[$];
    ids.push_back(id);
    post_group(ids);
  endtask

  task automatic wait_done(int id, longint limit = 1_500_000);
    longint start;
    start = cycle;
    while (!j_done[id]) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("job %0d (%s, queue %0d, index %0d) has no completion after %0d cycles (fetched %0d)",
                       id, op_name(j_op[id]), j_queue[id], j_index[id], limit, j_fetched[id]));
        dump_live();
        $display("TEST FAILED %s: hang", test_name);
        $fatal(1, "hang");
      end
    end
  endtask

  task automatic run_serial(int first, int last);
    for (int id = first; id < last; id++) begin
      step = $sformatf("job %0d %s", id, op_name(j_op[id]));
      post(id);
      wait_done(id);
    end
  endtask

  task automatic run_group(int first, int last);
    int ids[$];
    for (int id = first; id < last; id++) ids.push_back(id);
    step = $sformatf("jobs %0d to %0d together", first, last - 1);
    post_group(ids);
    foreach (ids[k]) wait_done(ids[k]);
  endtask

  task automatic check_heads();
    for (int q = 0; q < QUEUES; q++) reg_expect(qreg(q, RF_REG_Q_HEAD), 32'h3F, 32'(q_tail[q]), "queue HEAD");
  endtask

  // completion entries

  // the completion bound of a stopped job grows by every entry written ahead of its own, each by its time from
  // the rise of AWVALID to its B handshake and the writer's turnaround
  localparam longint CPL_TURNAROUND = 6;

  // a descriptor completed in its head buffer after an abort: ta is the latest of t0, the cycle it is complete
  // there (up to 6 cycles after its last R beat, not seen at the ports) and the cycle after its queue's previous
  // entry entered the completion FIFO; it waits from complete to ta, enters the FIFO within 3 cycles
  // of ta, and an idle writer raises AWVALID 4 cycles later
  localparam longint HEAD_COMPLETE_LATEST = 6;
  localparam longint HEAD_QUEUE_AFTER_FIFO = 1;
  localparam longint HEAD_FIFO_LATEST = 3;
  localparam longint WRITER_START = 4;

  // a ZEROIZE dispatched at once is dispatched by t0 + 6, t0 being the last R beat of its fetch
  localparam longint ZEROIZE_DISPATCH_LATEST = 6;

  // a stopped job presents its last burst address by t0 + 2, or by t0 + 9 when a ZEROIZE dispatched at once
  // stops it, and later only by the address cycles the slave refused on that channel from t0 + 1 (t0 + 8) on
  localparam longint STOP_ADDRESS_LATEST = 2;
  localparam longint STOP_ADDRESS_LATEST_ZEROIZE = 9;

  // prev_low and prev_high bound the cycle in which the queue's previous entry entered the FIFO, which the
  // ports do not show; 0 for a queue that was idle
  function automatic void check_head_abort(int id, longint t0, longint prev_low, longint prev_high);
    longint late_min;
    longint late_max;
    longint wait_min;
    longint wait_max;
    longint ta_min;
    longint ta_max;
    longint interval;
    longint ahead;
    late_min = t0;
    late_max = t0;
    if (prev_low != 0 && prev_low + HEAD_QUEUE_AFTER_FIFO > late_min) late_min = prev_low + HEAD_QUEUE_AFTER_FIFO;
    if (prev_high != 0 && prev_high + HEAD_QUEUE_AFTER_FIFO > late_max) late_max = prev_high + HEAD_QUEUE_AFTER_FIFO;
    wait_max = late_max > j_rlast_cycle[id] ? late_max - j_rlast_cycle[id] : 0;
    wait_min = late_min > j_rlast_cycle[id] + HEAD_COMPLETE_LATEST ?
      late_min - j_rlast_cycle[id] - HEAD_COMPLETE_LATEST : 0;
    interval = j_aw_cycle[id] - j_ar_cycle[id];
    if (j_cycles_seen[id] < interval - wait_max || j_cycles_seen[id] > interval - wait_min) begin
      fail($sformatf("job %0d (%s) completed in its head buffer with cycles %0d, expected %0d to %0d", id,
                     op_name(j_op[id]), j_cycles_seen[id], interval - wait_max, interval - wait_min));
    end
    ta_min = late_min > j_rlast_cycle[id] ? late_min : j_rlast_cycle[id];
    ta_max = late_max > j_rlast_cycle[id] + HEAD_COMPLETE_LATEST ? late_max : j_rlast_cycle[id] + HEAD_COMPLETE_LATEST;
    ahead = cpl_ahead_time(j_cpl_slot[id], ta_min);
    if (j_aw_cycle[id] < ta_min + WRITER_START ||
        j_aw_cycle[id] > ta_max + HEAD_FIFO_LATEST + WRITER_START + ahead) begin
      fail($sformatf("job %0d (%s) completed in its head buffer with its entry write at ta + %0d to ta + %0d, expected %0d to %0d and %0d for the entries ahead",
                     id, op_name(j_op[id]), j_aw_cycle[id] - ta_max, j_aw_cycle[id] - ta_min, WRITER_START,
                     HEAD_FIFO_LATEST + WRITER_START, ahead));
    end
  endfunction

  function automatic longint cpl_ahead_time(int slot, longint from);
    longint total;
    total = 0;
    for (int back = 1; back < CPL_RING; back++) begin
      int other;
      other = (slot + CPL_RING - back) % CPL_RING;
      if (cpl_aw_cycle[other] >= cpl_aw_cycle[slot] || cpl_b_cycle[other] + CPL_TURNAROUND < from) break;
      total += cpl_b_cycle[other] - cpl_aw_cycle[other] + CPL_TURNAROUND;
    end
    return total;
  endfunction

  function automatic bit bytes_match(int id, int first, int length, output string detail);
    detail = "";
    for (int k = 0; k < length; k++) begin
      logic [7:0] seen;
      seen = u_mem.read_byte(j_sig_addr[id] + addr_t'(k));
      if (seen !== out_bytes[first + k]) begin
        detail = $sformatf("byte %0d is %h, expected %h", k, seen, out_bytes[first + k]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // the E records of a job, or with kept set its K records
  function automatic bit images_match(int id, bit kept, output string detail);
    bit found;
    detail = "";
    found = 1'b0;
    foreach (image_job[r]) begin
      if (image_job[r] != id || image_always[r] != kept) continue;
      found = 1'b1;
      for (int k = 0; k < image_len[r]; k++) begin
        logic [7:0] seen;
        seen = u_mem.read_byte(image_addr[r] + addr_t'(k));
        if (seen !== out_bytes[image_first[r] + k]) begin
          detail = $sformatf("byte %0d of the buffer at %h is %h, expected %h%s", k, image_addr[r], seen,
                             out_bytes[image_first[r] + k], kept ? " as preloaded" : "");
          return 1'b0;
        end
      end
    end
    if (!found && !kept) detail = "the model gives no output for it";
    return found || kept;
  endfunction

  function automatic bit buffer_matches(int id, output string detail);
    return bytes_match(id, j_out_first[id], j_out_len[id], detail);
  endfunction

  // signature bytes as the engine wrote them, written to <test>.sig when the test passes and compared
  // across builds after the run
  string signature_lines[$];

  function automatic void dump_signature(int id);
    string line;
    line = $sformatf("%s slot %0d half %0d queue %0d ", j_compare[id], j_slot[id], j_half[id], j_queue[id]);
    for (int k = 0; k < j_out_len[id]; k++) begin
      line = {line, $sformatf("%h", u_mem.read_byte(j_sig_addr[id] + addr_t'(k)))};
    end
    // a KEYGEN gives its public key and key source image
    foreach (image_job[r]) begin
      if (image_job[r] != id || image_always[r]) continue;
      for (int k = 0; k < image_len[r]; k++) line = {line, $sformatf("%h", u_mem.read_byte(image_addr[r] + addr_t'(k)))};
    end
    signature_lines.push_back(line);
  endfunction

  function automatic void record_cycles(int id, longint count);
    string key;
    key = $sformatf("%s/%0d", op_name(j_op[id]), j_key_logn[id]);
    if (!sum_count.exists(key)) begin
      sum_count[key] = 0;
      sum_min[key] = count;
      sum_max[key] = count;
    end
    sum_count[key]++;
    if (count < sum_min[key]) sum_min[key] = count;
    if (count > sum_max[key]) sum_max[key] = count;
  endfunction

  function automatic void process_entry(int slot);
    logic [127:0] entry;
    int q;
    int index;
    int id;
    int status;
    longint seen_cycles;
    longint interval;
    int blocks;
    string detail;
    bit use_alt;
    for (int k = 0; k < 16; k++) entry[8*k+:8] = u_mem.read_byte(CPL_BASE + addr_t'(16 * slot + k));
    status = int'(entry[3:0]);
    q = int'(entry[15:8]);
    index = int'(entry[23:16]);
    seen_cycles = longint'(entry[95:64]);
    if (entry[7:4] != 0 || entry[31:24] != 0 || entry[63:48] != 0) begin
      fail($sformatf("completion slot %0d has reserved bits set: %h", slot, entry));
    end
    if (q >= QUEUES || index >= RING || ring_job[q][index] < 0) begin
      fail($sformatf("completion slot %0d names queue %0d index %0d, which was never posted: %h", slot, q, index,
                     entry));
      return;
    end
    id = ring_job[q][index];
    if (j_done[id]) begin
      fail($sformatf("job %0d completed twice (slot %0d)", id, slot));
      return;
    end
    if (index != q_next[q]) fail($sformatf("queue %0d completed index %0d before index %0d", q, index, q_next[q]));
    j_done[id] = 1'b1;
    completion_order.push_back(id);
    q_next[q] = (index + 1) % RING;
    q_open[q]--;
    ring_job[q][index] = -1;
    // a job counts as busy until firmware has its entry, which errs towards a bounded cycle check
    q_busy[q]--;
    ctx_busy[context_of(j_op[id])]--;
    if (!j_entry_seen[id]) fail($sformatf("job %0d: entry in memory but its write was not seen on the bus", id));
    j_status_seen[id] = status;
    j_cycles_seen[id] = seen_cycles;
    j_cpl_slot[id] = slot;
    if (takes_trng(id)) signs_live--;

    if (status != j_status[id] && status != j_alt[id] && !(status == 0 && j_alt_len[id] != 0)) begin
      fail($sformatf("job %0d (%s): status %s, expected %s", id, op_name(j_op[id]), status_name(status),
                     status_name(j_status[id])));
    end
    if ((j_flags[id] & FLAG_ZERO_TAG) != 0) begin
      if (entry[127:96] != 0) fail($sformatf("job %0d: tag %h, expected zero", id, entry[127:96]));
    end else if (entry[127:96] != j_tag[id]) begin
      fail($sformatf("job %0d: tag %h, expected %h", id, entry[127:96], j_tag[id]));
    end

    // an alternate outcome is judged on its own restart count and bytes
    use_alt = 1'b0;
    if (status == 0 && j_alt_len[id] != 0 && !(j_status[id] == 0 && buffer_matches(id, detail))) use_alt = 1'b1;
    j_alt_used[id] = use_alt;

    // restarts are defined for a SIGN that ran to a verdict, and zero elsewhere
    if (j_op[id] == 2 || j_op[id] == 3) begin
      if (use_alt) begin
        if (int'(entry[47:32]) != j_alt_restarts[id]) begin
          fail($sformatf("job %0d: restarts %0d, expected %0d", id, entry[47:32], j_alt_restarts[id]));
        end
      end else if ((status == 0 || status == 1 || status == 5) && int'(entry[47:32]) != j_restarts[id]) begin
        fail($sformatf("job %0d: restarts %0d, expected %0d", id, entry[47:32], j_restarts[id]));
      end
      if (status == 4 && entry[47:32] != 0) fail($sformatf("job %0d: INVALID with restarts %0d", id, entry[47:32]));
    end else if (j_op[id] == OP_KEYGEN) begin
      // rejected candidates, which a stopped job leaves undefined
      if ((status == 0 || status == 4 || status == 5) && int'(entry[47:32]) != j_restarts[id]) begin
        fail($sformatf("job %0d (KEYGEN): restarts %0d, expected %0d", id, entry[47:32], j_restarts[id]));
      end
    end else if (entry[47:32] != 0) begin
      fail($sformatf("job %0d (%s): restarts %0d, expected 0", id, op_name(j_op[id]), entry[47:32]));
    end

    // output buffer
    if ((j_op[id] == 2 || j_op[id] == 3) && status == 0) begin
      if (use_alt) begin
        if (!bytes_match(id, j_alt_first[id], j_alt_len[id], detail)) begin
          fail($sformatf("job %0d (%s): signature matches neither model outcome, %s", id, op_name(j_op[id]),
                         detail));
        end
      end else if (j_out_len[id] == 0) begin
        fail($sformatf("job %0d: completed OK but the model has no signature for it", id));
      end else if (!buffer_matches(id, detail)) begin
        fail($sformatf("job %0d (%s): signature differs from the model, %s", id, op_name(j_op[id]), detail));
      end
      if (j_compare[id] != "") dump_signature(id);
      // each message block is read once, also across norm restarts
      blocks = j_msg_len[id] == 0 ? 0 : int'(((j_msg_addr[id] & 64'hF) + 64'(j_msg_len[id]) + 15) >> 4);
      if (j_msg_beats[id] != blocks) begin
        fail($sformatf("job %0d: read %0d message beats, the message spans %0d blocks", id, j_msg_beats[id],
                       blocks));
      end
    end else if (j_op[id] == OP_KEYGEN && status == 0) begin
      if (!images_match(id, 1'b0, detail)) fail($sformatf("job %0d (KEYGEN): %s", id, detail));
      if (j_compare[id] != "") dump_signature(id);
    end else if (status != 2 && status != 3 && (j_flags[id] & FLAG_UNDEFINED) == 0 && j_wrote[id]) begin
      fail($sformatf("job %0d (%s) wrote its output buffer and completed %s", id, op_name(j_op[id]),
                     status_name(status)));
    end

    if (!images_match(id, 1'b1, detail)) fail($sformatf("job %0d (%s) completed %s: %s", id, op_name(j_op[id]),
                                                       status_name(status), detail));

    // cycle count against the ports
    if (!j_fetched[id]) begin
      fail($sformatf("job %0d completed without a descriptor read", id));
    end else begin
      interval = cpl_aw_cycle[slot] - j_ar_cycle[id];
      j_aw_cycle[id] = cpl_aw_cycle[slot];
      if (!j_waited[id]) begin
        if (seen_cycles != interval) begin
          fail($sformatf("job %0d (%s): cycles %0d, measured %0d at the ports (no head-buffer wait)", id,
                         op_name(j_op[id]), seen_cycles, interval));
        end
      end else if (seen_cycles > interval || seen_cycles < j_rlast_cycle[id] - j_ar_cycle[id]) begin
        fail($sformatf("job %0d (%s): cycles %0d outside [%0d, %0d] measured at the ports", id, op_name(j_op[id]),
                       seen_cycles, j_rlast_cycle[id] - j_ar_cycle[id], interval));
      end
      if (status == 0) record_cycles(id, seen_cycles);
    end
  endfunction

  task automatic service_round();
    logic [31:0] status;
    logic [31:0] tail;
    reg_read(RF_REG_IRQ_STATUS, status);
    if (status[RF_IRQ_CPL]) reg_write(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_CPL);
    reg_read(RF_REG_CPL_TAIL, tail);
    while (cpl_read != int'(tail[7:0])) begin
      process_entry(cpl_read);
      cpl_read = (cpl_read + 1) % CPL_RING;
    end
    if (!cpl_hold) reg_write(RF_REG_CPL_HEAD, 32'(cpl_read));
    if (!status[RF_IRQ_CPL]) wait_cycles(50);
  endtask

  // firmware completion handler, woken by irq
  initial begin
    forever begin
      @(posedge clk);
      if (service_on && irq && rst_n) begin
        service_busy = 1'b1;
        service_round();
        service_busy = 1'b0;
      end
    end
  end

  // tests

  `include "group_tests.svh"
  `include "top_tests.svh"
`ifndef RF_GATE_LEVEL
  `include "keygen_tests.svh"
  `include "cutoff_tests.svh"
`endif

  task automatic finish_test();
    string line;
    step = "finish";
    for (int id = 0; id < job_count; id++) begin
      if (j_posted[id] && !j_done[id] && !j_dropped[id]) fail($sformatf("job %0d never completed", id));
    end
    if (u_mem.protocol_errors != 0) fail($sformatf("memory model counted %0d protocol errors", u_mem.protocol_errors));
    if (u_mem.max_reads_in_flight > 8) fail($sformatf("%0d read bursts in flight", u_mem.max_reads_in_flight));
    if (u_mem.max_writes_in_flight > 8) fail($sformatf("%0d write bursts in flight", u_mem.max_writes_in_flight));
    line = $sformatf("CYCLES %s", test_name);
    foreach (sum_count[key]) begin
      line = {line, $sformatf(" %s n=%0d min=%0d max=%0d", key, sum_count[key], sum_min[key], sum_max[key])};
    end
    if (sum_count.num() == 0) line = {line, " none"};
    $display("%s", line);
    if (errors != 0) begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    if (signature_lines.size() != 0) begin
      int fd;
      fd = $fopen({test_name, ".sig"}, "w");
      foreach (signature_lines[k]) $fdisplay(fd, "%s", signature_lines[k]);
      $fclose(fd);
    end
    $display("TEST PASSED %s (%0d jobs, %0d cycles)", test_name, job_count, cycle);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=<name>");
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "cases";
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    for (int id = 0; id < MAX_JOBS; id++) begin
      j_posted[id] = 1'b0;
      j_fetched[id] = 1'b0;
      j_entry_seen[id] = 1'b0;
      j_done[id] = 1'b0;
      j_dropped[id] = 1'b0;
      j_waited[id] = 1'b0;
      j_wrote[id] = 1'b0;
      j_msg_beats[id] = 0;
      j_data_reads[id] = 0;
      j_alt_used[id] = 1'b0;
      j_index[id] = -1;
      j_ar_cycle[id] = 0;
      j_rlast_cycle[id] = 0;
    end
    read_cases();
    u_mem.set_traffic(75, 2, 40);
    u_lite.delay_max = 2;
    boot();
`ifndef RF_GATE_LEVEL
    if (keygen_test_known(test_name)) run_keygen_test();
    else if (cutoff_test_known(test_name)) fork run_cutoff_test(); join
    else run_test();
`else
    run_test();
`endif
    finish_test();
  end


endmodule

`ifndef RF_GATE_LEVEL
bind rf_falcon rf_wipe_probe #(.CFG(CFG)) u_wipe_probe (.clk(clk));
`endif

`ifndef RF_GATE_LEVEL
bind rf_kgen rf_kgen_phases u_kgen_phases (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .logn(job.logn)
);
`endif
