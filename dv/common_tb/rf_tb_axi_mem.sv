module rf_tb_axi_mem #(
  parameter int unsigned ADDR_W = 64,
  parameter int unsigned DATA_W = 128,
  parameter int unsigned ID_W = 4,
  parameter int unsigned RANGES = 8
) (
  input  logic clk,
  input  logic rst_n,
  input  logic [ID_W-1:0] s_axi_awid,
  input  logic [ADDR_W-1:0] s_axi_awaddr,
  input  logic [7:0] s_axi_awlen,
  input  logic [2:0] s_axi_awsize,
  input  logic [1:0] s_axi_awburst,
  // verilator lint_off UNUSEDSIGNAL
  // lock, cache and protection attributes do not change how the memory answers
  input  logic s_axi_awlock,
  input  logic [3:0] s_axi_awcache,
  input  logic [2:0] s_axi_awprot,
  input  logic s_axi_arlock,
  input  logic [3:0] s_axi_arcache,
  input  logic [2:0] s_axi_arprot,
  // verilator lint_on UNUSEDSIGNAL
  input  logic s_axi_awvalid,
  output logic s_axi_awready,
  input  logic [DATA_W-1:0] s_axi_wdata,
  input  logic [DATA_W/8-1:0] s_axi_wstrb,
  input  logic s_axi_wlast,
  input  logic s_axi_wvalid,
  output logic s_axi_wready,
  output logic [ID_W-1:0] s_axi_bid,
  output logic [1:0] s_axi_bresp,
  output logic s_axi_bvalid,
  input  logic s_axi_bready,
  input  logic [ID_W-1:0] s_axi_arid,
  input  logic [ADDR_W-1:0] s_axi_araddr,
  input  logic [7:0] s_axi_arlen,
  input  logic [2:0] s_axi_arsize,
  input  logic [1:0] s_axi_arburst,
  input  logic s_axi_arvalid,
  output logic s_axi_arready,
  output logic [ID_W-1:0] s_axi_rid,
  output logic [DATA_W-1:0] s_axi_rdata,
  output logic [1:0] s_axi_rresp,
  output logic s_axi_rlast,
  output logic s_axi_rvalid,
  input  logic s_axi_rready
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam logic [2:0] SIZE = 3'($clog2(BYTES));
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // channel numbers follow rf_pkg::rf_axi_ch_e
  localparam int CH_AR = 0;
  localparam int CH_R = 1;
  localparam int CH_AW = 2;
  localparam int CH_W = 3;
  localparam int CH_B = 4;

  // write channel order from +axi_write_order: aw_first, the default, holds WREADY until the
  // burst's address is accepted, and w_first holds AWREADY until WVALID of that burst has been
  // seen and may take the data before the address
  localparam int ORDER_AW_FIRST = 0;
  localparam int ORDER_W_FIRST = 1;

  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t addr;
    int unsigned len;
    int unsigned beat;
    longint ready_at;
    bit hang;
    logic [1:0] resp;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [DATA_W/8-1:0] strb;
    logic last;
  } w_beat_t;

  // knobs, changed at any time through the functions below
  int unsigned ready_pct[5];
  int unsigned latency_min;
  int unsigned latency_max;
  bit interleave;
  int write_order;

  // injected ranges: slave errors per direction, hangs per channel
  bit error_used[RANGES];
  addr_t error_lo[RANGES];
  addr_t error_hi[RANGES];
  bit error_write[RANGES];
  logic [1:0] error_resp[RANGES];
  bit hang_used[RANGES];
  addr_t hang_lo[RANGES];
  addr_t hang_hi[RANGES];
  int hang_channel[RANGES];

  // statistics for the testbench
  int unsigned read_bursts;
  int unsigned write_bursts;
  int unsigned reads_in_flight;
  int unsigned writes_in_flight;
  int unsigned max_reads_in_flight;
  int unsigned max_writes_in_flight;
  int unsigned protocol_errors;
  int unsigned beats_ahead;
  int unsigned aw_waits_for_w;

  logic [7:0] mem[addr_t];
  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  w_beat_t w_early[$];
  longint now;
  logic [ID_W-1:0] r_id;
  logic [ID_W-1:0] b_id;
  bit ar_coin;
  bit aw_coin;
  bit w_coin;
  bit w_open;
  bit ar_blocked;
  bit aw_blocked;
  bit w_blocked;
  bit w_ahead;
  int unsigned w_ahead_beat;
  bit aw_data_seen;
  bit w_counted;
  longint unsigned aw_bursts;
  longint unsigned w_seen_bursts;

  string order_name;

  initial begin
    for (int i = 0; i < 5; i++) ready_pct[i] = 100;
    latency_min = 0;
    latency_max = 0;
    interleave = 1'b1;
    write_order = ORDER_AW_FIRST;
    clear_injections();
    read_bursts = 0;
    write_bursts = 0;
    max_reads_in_flight = 0;
    max_writes_in_flight = 0;
    protocol_errors = 0;
    beats_ahead = 0;
    aw_waits_for_w = 0;
    if ($value$plusargs("axi_write_order=%s", order_name)) begin
      if (order_name == "aw_first") write_order = ORDER_AW_FIRST;
      else if (order_name == "w_first") write_order = ORDER_W_FIRST;
      else $fatal(1, "rf_tb_axi_mem: unknown write order %s", order_name);
    end
  end

  function automatic void set_traffic(int unsigned pct, int unsigned lat_min, int unsigned lat_max);
    for (int i = 0; i < 5; i++) ready_pct[i] = pct;
    latency_min = lat_min;
    latency_max = lat_max;
  endfunction

  function automatic void clear_injections();
    for (int i = 0; i < RANGES; i++) begin
      error_used[i] = 1'b0;
      hang_used[i] = 1'b0;
    end
  endfunction

  function automatic void add_error(addr_t lo, addr_t hi, bit write, logic [1:0] resp);
    for (int i = 0; i < RANGES; i++) begin
      if (!error_used[i]) begin
        error_used[i] = 1'b1;
        error_lo[i] = lo;
        error_hi[i] = hi;
        error_write[i] = write;
        error_resp[i] = resp;
        return;
      end
    end
    $fatal(1, "rf_tb_axi_mem: no free error range");
  endfunction

  function automatic void add_hang(addr_t lo, addr_t hi, int channel);
    for (int i = 0; i < RANGES; i++) begin
      if (!hang_used[i]) begin
        hang_used[i] = 1'b1;
        hang_lo[i] = lo;
        hang_hi[i] = hi;
        hang_channel[i] = channel;
        return;
      end
    end
    $fatal(1, "rf_tb_axi_mem: no free hang range");
  endfunction

  function automatic void write_byte(addr_t addr, logic [7:0] data);
    mem[addr] = data;
  endfunction

  function automatic logic [7:0] read_byte(addr_t addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic logic [1:0] error_at(addr_t beat_addr, bit write);
    for (int i = 0; i < RANGES; i++) begin
      if (error_used[i] && error_write[i] == write && beat_addr + addr_t'(BYTES) - 1 >= error_lo[i] &&
          beat_addr <= error_hi[i]) begin
        return error_resp[i];
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic bit hang_at(addr_t addr, int channel);
    for (int i = 0; i < RANGES; i++) begin
      if (hang_used[i] && hang_channel[i] == channel && addr >= hang_lo[i] && addr <= hang_hi[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic longint draw_latency();
    return longint'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic bit coin(int channel);
    return $urandom_range(99, 0) < ready_pct[channel % 5];
  endfunction

  function automatic logic [1:0] worse(logic [1:0] a, logic [1:0] b);
    return (a == 2'b11 || b == 2'b11) ? 2'b11 : (a | b);
  endfunction

  // oldest burst of each ID that may answer now
  function automatic int pick(ref burst_t q[$], input logic [ID_W-1:0] current, input bit current_open);
    int choices[$];
    bit seen[logic [ID_W-1:0]];
    if (current_open && !interleave) begin
      foreach (q[i]) if (q[i].id == current) return i;
    end
    foreach (q[i]) begin
      if (!seen.exists(q[i].id)) begin
        seen[q[i].id] = 1'b1;
        if (!q[i].hang && q[i].ready_at <= now) choices.push_back(i);
      end
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1, 0)];
  endfunction

  function automatic int first_of(ref burst_t q[$], input logic [ID_W-1:0] id);
    foreach (q[i]) if (q[i].id == id) return i;
    return -1;
  endfunction

  function automatic void check_request(addr_t addr, logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    if (size != SIZE || burst != 2'b01) begin
      protocol_errors++;
      $error("rf_tb_axi_mem: unsupported size %0d or burst %0d at %h", size, burst, addr);
    end
    if ((addr & (addr_t'(BYTES) - 1)) != '0) begin
      protocol_errors++;
      $error("rf_tb_axi_mem: unaligned burst at %h", addr);
    end
    if ((addr & 64'hfff) + (64'(len) + 1) * BYTES > 64'h1000) begin
      protocol_errors++;
      $error("rf_tb_axi_mem: burst at %h of %0d beats crosses 4 KB", addr, len + 1);
    end
  endfunction

  // one write beat into the oldest burst whose address has been accepted
  function automatic void take_beat(logic [DATA_W-1:0] data, logic [DATA_W/8-1:0] strb, logic last);
    addr_t beat_addr;
    logic [1:0] resp;
    burst_t entry;
    if (aw_q.size() == 0) begin
      protocol_errors++;
      $error("rf_tb_axi_mem: write beat with no burst to take it");
      return;
    end
    beat_addr = aw_q[0].addr + addr_t'(aw_q[0].beat * BYTES);
    resp = error_at(beat_addr, 1'b1);
    if (resp == RESP_OKAY) begin
      for (int b = 0; b < BYTES; b++) begin
        if (strb[b]) mem[beat_addr+addr_t'(b)] = data[8*b+:8];
      end
    end
    aw_q[0].resp = worse(aw_q[0].resp, resp);
    if (last != (aw_q[0].beat == aw_q[0].len)) begin
      protocol_errors++;
      $error("rf_tb_axi_mem: wlast wrong on beat %0d of burst at %h", aw_q[0].beat, aw_q[0].addr);
    end
    aw_q[0].beat++;
    if (aw_q[0].beat > aw_q[0].len) begin
      entry = aw_q.pop_front();
      entry.ready_at = now + draw_latency();
      entry.hang = hang_at(entry.addr, CH_B);
      b_q.push_back(entry);
    end
  endfunction

  // address channels stall on a hang range while the address is presented, and a beat taken
  // ahead of its address finds its place from the address on AW
  always_comb begin
    ar_blocked = hang_at(s_axi_araddr, CH_AR);
    aw_blocked = hang_at(s_axi_awaddr, CH_AW);
    w_blocked = hang_at(s_axi_awaddr + addr_t'(w_ahead_beat * BYTES), CH_W);
  end

  assign s_axi_arready = ar_coin && !ar_blocked;
  assign s_axi_awready = aw_coin && !aw_blocked && (write_order != ORDER_W_FIRST || aw_data_seen);
  assign s_axi_wready = w_coin && (w_ahead ? (s_axi_awvalid && !w_blocked) : w_open);

  // the queues are model state, updated in place once per clock
  // verilator lint_off BLKSEQ
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      w_early.delete();
      w_ahead <= 1'b0;
      w_ahead_beat <= 0;
      aw_data_seen <= 1'b0;
      w_counted = 1'b0;
      aw_bursts = 0;
      w_seen_bursts = 0;
      now <= 0;
      ar_coin <= 1'b0;
      aw_coin <= 1'b0;
      w_coin <= 1'b0;
      w_open <= 1'b0;
      reads_in_flight = 0;
      writes_in_flight = 0;
      s_axi_rvalid <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= '0;
      r_id <= '0;
      b_id <= '0;
    end else begin
      burst_t entry;
      int index;
      bit r_busy;
      bit b_busy;

      now <= now + 1;

      // read address
      if (s_axi_arvalid && s_axi_arready) begin
        check_request(s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst);
        entry.id = s_axi_arid;
        entry.addr = s_axi_araddr;
        entry.len = int'(s_axi_arlen);
        entry.beat = 0;
        entry.ready_at = now + draw_latency();
        entry.hang = hang_at(s_axi_araddr, CH_R);
        entry.resp = RESP_OKAY;
        rd_q.push_back(entry);
        read_bursts++;
        reads_in_flight++;
        if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
      end

      // read data
      r_busy = s_axi_rvalid;
      if (s_axi_rvalid && s_axi_rready) begin
        index = first_of(rd_q, r_id);
        rd_q[index].beat++;
        if (rd_q[index].beat > rd_q[index].len) begin
          rd_q.delete(index);
          reads_in_flight--;
        end
        r_busy = 1'b0;
      end
      if (!r_busy) begin
        index = pick(rd_q, r_id, rd_q.size() != 0 && first_of(rd_q, r_id) >= 0 &&
                     rd_q[first_of(rd_q, r_id)].beat != 0);
        if (index >= 0 && coin(CH_R)) begin
          addr_t beat_addr;
          logic [1:0] resp;
          beat_addr = rd_q[index].addr + addr_t'(rd_q[index].beat * BYTES);
          resp = error_at(beat_addr, 1'b0);
          for (int b = 0; b < BYTES; b++) begin
            s_axi_rdata[8*b+:8] <= (resp == RESP_OKAY) ? read_byte(beat_addr + addr_t'(b)) : 8'h00;
          end
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= rd_q[index].id;
          s_axi_rresp <= resp;
          s_axi_rlast <= (rd_q[index].beat == rd_q[index].len);
          r_id <= rd_q[index].id;
        end else begin
          s_axi_rvalid <= 1'b0;
        end
      end

      // write address
      if (s_axi_awvalid && s_axi_awready) begin
        check_request(s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
        entry.id = s_axi_awid;
        entry.addr = s_axi_awaddr;
        entry.len = int'(s_axi_awlen);
        entry.beat = 0;
        entry.ready_at = 0;
        entry.hang = 1'b0;
        entry.resp = RESP_OKAY;
        aw_q.push_back(entry);
        aw_bursts++;
        write_bursts++;
        writes_in_flight++;
        if (writes_in_flight > max_writes_in_flight) max_writes_in_flight = writes_in_flight;
        while (w_early.size() != 0) begin
          w_beat_t early;
          early = w_early.pop_front();
          take_beat(early.data, early.strb, early.last);
        end
      end

      if (s_axi_awvalid && aw_coin && !aw_blocked && !s_axi_awready) aw_waits_for_w++;

      // write data, in address order, held back when it comes ahead of its address
      if (s_axi_wvalid && !w_counted) begin
        w_seen_bursts++;
        w_counted = 1'b1;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        if (aw_q.size() != 0) take_beat(s_axi_wdata, s_axi_wstrb, s_axi_wlast);
        else begin
          w_early.push_back('{data: s_axi_wdata, strb: s_axi_wstrb, last: s_axi_wlast});
          beats_ahead++;
        end
        if (s_axi_wlast) w_counted = 1'b0;
      end

      // write response
      b_busy = s_axi_bvalid;
      if (s_axi_bvalid && s_axi_bready) begin
        index = first_of(b_q, b_id);
        b_q.delete(index);
        writes_in_flight--;
        b_busy = 1'b0;
      end
      if (!b_busy) begin
        index = pick(b_q, b_id, 1'b0);
        if (index >= 0 && coin(CH_B)) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= b_q[index].id;
          s_axi_bresp <= b_q[index].resp;
          b_id <= b_q[index].id;
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end

      // readiness for the next cycle
      ar_coin <= coin(CH_AR);
      aw_coin <= coin(CH_AW);
      w_coin <= coin(CH_W);
      w_open <= (aw_q.size() != 0) &&
        !hang_at(aw_q[0].addr + addr_t'(aw_q[0].beat * BYTES), CH_W);
      w_ahead <= (write_order == ORDER_W_FIRST) && (aw_q.size() == 0) &&
        !(w_early.size() != 0 && w_early[$].last);
      w_ahead_beat <= w_early.size();
      aw_data_seen <= (w_seen_bursts > aw_bursts);
    end
  end
  // verilator lint_on BLKSEQ

endmodule
