module tb_fft;

  import rf_pkg::*;

  parameter int unsigned PIPES = 2;
  localparam rf_cfg_t CFG = '{sampler_lanes: 2, fp_pipes: PIPES, key_slots: 2, max_logn: 10};
  localparam int unsigned REGION_ROWS = 8192;
  localparam int unsigned TIMEOUT = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  // inputs change at the falling edge, so they are settled at every rising edge
  always #5 clk = !clk;

  logic cmd_valid = 1'b0;
  logic cmd_ready;
  rf_pass_cmd_t cmd;
  logic done_valid;
  rf_pass_done_t done;
  logic [PIPES-1:0] pass_valid;
  logic [PIPES-1:0] pass_ready;
  rf_fpu_req_t pass_req[PIPES];
  logic [PIPES-1:0] rsp_valid;
  logic [PIPES-1:0] rsp_leaf;
  rf_fpu_rsp_t rsp[PIPES];
  logic div_valid;
  logic div_ready;
  rf_fdiv_req_t div_req;
  logic div_rsp_valid;
  rf_fdiv_rsp_t div_rsp;
  logic [PIPES-1:0] tw_req_valid;
  logic [10:0] tw_index[PIPES];
  rf_cplx_t tw_data[PIPES];
  logic region_req_valid;
  logic region_req_ready;
  rf_region_req_t region_req;
  logic region_rsp_valid;
  rf_region_rsp_t region_rsp;
  logic leaf_mem_valid = 1'b0;
  logic leaf_mem_ready;
  rf_leaf_mem_req_t leaf_mem_req;
  logic leaf_mem_rsp_valid;
  rf_cplx_t leaf_mem_rsp;
  logic coef_in_valid = 1'b0;
  logic coef_in_ready;
  rf_coef_beat_t coef_in = '0;
  logic coef_out_valid;
  logic coef_out_ready = 1'b0;
  rf_coef_beat_t coef_out;
  logic f64_in_valid = 1'b0;
  logic f64_in_ready;
  rf_f64_beat_t f64_in = '0;

  rf_fft #(
    .CFG(CFG)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd(cmd),
    .done_valid(done_valid),
    .done(done),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass_req(pass_req),
    .rsp_valid(rsp_valid),
    .rsp_leaf(rsp_leaf),
    .rsp(rsp),
    .div_valid(div_valid),
    .div_ready(div_ready),
    .div_req(div_req),
    .div_rsp_valid(div_rsp_valid),
    .div_rsp(div_rsp),
    .tw_req_valid(tw_req_valid),
    .tw_index(tw_index),
    .tw_data(tw_data),
    .region_req_valid(region_req_valid),
    .region_req_ready(region_req_ready),
    .region_req(region_req),
    .region_rsp_valid(region_rsp_valid),
    .region_rsp(region_rsp),
    .leaf_mem_valid(leaf_mem_valid),
    .leaf_mem_ready(leaf_mem_ready),
    .leaf_mem_req(leaf_mem_req),
    .leaf_mem_rsp_valid(leaf_mem_rsp_valid),
    .leaf_mem_rsp(leaf_mem_rsp),
    .coef_in_valid(coef_in_valid),
    .coef_in_ready(coef_in_ready),
    .coef_in(coef_in),
    .coef_out_valid(coef_out_valid),
    .coef_out_ready(coef_out_ready),
    .coef_out(coef_out),
    .f64_in_valid(f64_in_valid),
    .f64_in_ready(f64_in_ready),
    .f64_in(f64_in)
  );

  // the leaf engine side of the pipes takes a cycle now and then, which stalls the pass engine
  int unsigned leaf_issue_percent = 10;
  // stream beats offered and taken in this share of cycles, plusarg stream=100 for throughput runs
  int unsigned stream_valid_percent = 80;
  int unsigned stream_ready_percent = 75;
  logic [PIPES-1:0] fpu_leaf_valid;
  logic [PIPES-1:0] fpu_leaf_ready;
  rf_fpu_req_t fpu_leaf_req[PIPES];

  always @(negedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      fpu_leaf_valid[p] <= rst_n && ($urandom_range(99) < leaf_issue_percent);
      fpu_leaf_req[p] <= '{op: RF_FPU_PASS, tag: 16'hffff, default: '0};
    end
  end

  rf_fpu #(
    .CFG(CFG)
  ) u_fpu (
    .clk(clk),
    .rst_n(rst_n),
    .clear(1'b0),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass_req(pass_req),
    .leaf_valid(fpu_leaf_valid),
    .leaf_ready(fpu_leaf_ready),
    .leaf_req(fpu_leaf_req),
    .rsp_valid(rsp_valid),
    .rsp_leaf(rsp_leaf),
    .rsp(rsp),
    .div_valid(div_valid),
    .div_ready(div_ready),
    .div_req(div_req),
    .div_rsp_valid(div_rsp_valid),
    .div_rsp(div_rsp)
  );

  // rf_const twiddle port
  rf_cplx_t gm[1024];
  rf_cplx_t tw_pipe[PIPES][RF_TW_LATENCY];

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      tw_pipe[p][0] <= tw_req_valid[p] ? gm[tw_index[p][9:0]] : '1;
      for (int s = 1; s < RF_TW_LATENCY; s++) tw_pipe[p][s] <= tw_pipe[p][s-1];
    end
  end
  always_comb begin
    for (int p = 0; p < PIPES; p++) tw_data[p] = tw_pipe[p][RF_TW_LATENCY-1];
  end

  // key region with a random ready and a random in-order latency
  logic [255:0] region_mem[REGION_ROWS];
  logic [255:0] region_queue[$];
  int unsigned region_due[$];
  int unsigned now = 0;

  always_ff @(posedge clk) now <= now + 1;

  always_ff @(posedge clk) region_req_ready <= $urandom_range(99) < 70;

  always_ff @(posedge clk) begin
    region_rsp_valid <= 1'b0;
    if (region_req_valid && region_req_ready) begin
      if (region_req.write) begin
        region_mem[region_req.row] <= region_req.wdata;
      end else begin
        region_queue.push_back(region_mem[region_req.row]);
        region_due.push_back(now + $urandom_range(6, 1));
      end
    end
    if (region_due.size() != 0 && region_due[0] <= now) begin
      void'(region_due.pop_front());
      region_rsp_valid <= 1'b1;
      region_rsp.rdata <= region_queue.pop_front();
    end
  end

  // coefficient streams
  rf_coef_beat_t coef_in_queue[$];
  rf_coef_beat_t coef_out_queue[$];
  rf_f64_beat_t f64_in_queue[$];
  logic coef_in_fire = 1'b0;
  logic f64_in_fire = 1'b0;
  int errors = 0;
  int checks = 0;

  always @(negedge clk) begin
    if (coef_in_fire) void'(coef_in_queue.pop_front());
    if (coef_in_fire || !coef_in_valid) begin
      coef_in_valid <= ($urandom_range(99) < stream_valid_percent) && coef_in_queue.size() != 0;
    end
    coef_in <= (coef_in_queue.size() != 0) ? coef_in_queue[0] : '0;
    coef_out_ready <= $urandom_range(99) < stream_ready_percent;
    if (f64_in_fire) void'(f64_in_queue.pop_front());
    if (f64_in_fire || !f64_in_valid) begin
      f64_in_valid <= ($urandom_range(99) < stream_valid_percent) && f64_in_queue.size() != 0;
    end
    f64_in <= (f64_in_queue.size() != 0) ? f64_in_queue[0] : '0;
  end

  always_ff @(posedge clk) begin
    f64_in_fire <= f64_in_valid && f64_in_ready;
    coef_in_fire <= coef_in_valid && coef_in_ready;
    if (coef_out_valid && coef_out_ready) begin
      checks++;
      if (coef_out_queue.size() == 0) begin
        $display("ERROR unexpected coefficient %h", coef_out);
        errors++;
      end else begin
        if (coef_out !== coef_out_queue[0]) begin
          $display("ERROR coefficient seen %h last %b, expected %h last %b", coef_out.value,
                   coef_out.last, coef_out_queue[0].value, coef_out_queue[0].last);
          errors++;
        end
        void'(coef_out_queue.pop_front());
      end
    end
  end

  // leaf read responses in order
  typedef struct {
    int unsigned addr;
    rf_cplx_t value;
    bit region;
  } expect_t;
  expect_t leaf_expect[$];

  always_ff @(posedge clk) begin
    if (leaf_mem_rsp_valid) begin
      checks++;
      if (leaf_expect.size() == 0) begin
        $display("ERROR leaf response without a read");
        errors++;
      end else begin
        if (leaf_mem_rsp !== leaf_expect[0].value) begin
          $display("ERROR %s entry %0d seen %h %h expected %h %h", leaf_expect[0].region ? "region" : "work",
                   leaf_expect[0].addr, leaf_mem_rsp.re, leaf_mem_rsp.im, leaf_expect[0].value.re,
                   leaf_expect[0].value.im);
          errors++;
        end
        void'(leaf_expect.pop_front());
      end
    end
  end

  // completions in command order, each with the flag it must carry
  logic [7:0] tag_queue[$];
  bit flag_queue[$];
  bit next_flag = 1'b0;
  int flags_raised = 0;
  int flags_clear = 0;
  int unsigned start_time[$];
  int unsigned last_duration = 0;
  logic [7:0] tag_seen = '0;
  int commands = 0;
  bit verbose = $test$plusargs("durations");

  always_ff @(posedge clk) begin
    if (done_valid) begin
      if (tag_queue.size() == 0) begin
        $display("ERROR completion without a command");
        errors++;
      end else begin
        if (done.tag !== tag_queue[0]) begin
          $display("ERROR completion tag %0d expected %0d", done.tag, tag_queue[0]);
          errors++;
        end
        if (done.flag !== flag_queue[0]) begin
          $display("ERROR completion tag %0d flag %b expected %b", done.tag, done.flag, flag_queue[0]);
          errors++;
        end
        if (done.flag === 1'b1) flags_raised++;
        else flags_clear++;
        void'(flag_queue.pop_front());
        last_duration <= now - start_time[0];
        tag_seen <= done.tag;
        if (verbose) $display("pass tag %0d done after %0d cycles", done.tag, now - start_time[0]);
        void'(tag_queue.pop_front());
        void'(start_time.pop_front());
      end
    end
  end

  // events the vectors must reach, counted for the summary
  int leaf_during_pass = 0;
  int delayed_writes = 0;
  int overlapped = 0;
  int held_reads = 0;
  int held_leaf = 0;
  int dropped_region = 0;
  int urgent_leaf = 0;
  int leaf_wait_max = 0;
  always_ff @(posedge clk) begin
    if (leaf_mem_valid && leaf_mem_ready && (|pass_valid || dut.u_mem.wr_valid != '0)) leaf_during_pass++;
    if (dut.wr_valid[2]) delayed_writes++;
    if (cmd_valid && cmd_ready && dut.desc_count != '0) overlapped++;
    if ((dut.u_front.pend_work & dut.slot_hit) != '0) held_reads++;
    if (leaf_mem_valid && leaf_mem_req.src == RF_SRC_WORK && dut.leaf_block) held_leaf++;
    if (region_rsp_valid && dut.u_ports.drop != '0) dropped_region++;
    if (dut.u_mem.leaf_grant && dut.u_mem.leaf_urgent) urgent_leaf++;
    if (int'(dut.u_ports.leaf_wait) > leaf_wait_max) leaf_wait_max = int'(dut.u_ports.leaf_wait);
  end

  // every task starts and ends at a falling edge
  task automatic leaf_access(bit write, rf_src_e src, int unsigned addr, rf_cplx_t data);
    leaf_mem_req.write = write;
    leaf_mem_req.src = src;
    leaf_mem_req.addr = RF_WADDR_W'(addr);
    leaf_mem_req.data = data;
    leaf_mem_valid = 1'b1;
    #2;
    while (!leaf_mem_ready) begin
      @(negedge clk);
      #2;
    end
    @(negedge clk);
    leaf_mem_valid = 1'b0;
  endtask

  task automatic send(rf_pass_cmd_t value);
    cmd = value;
    cmd_valid = 1'b1;
    #2;
    while (!cmd_ready) begin
      @(negedge clk);
      #2;
    end
    tag_queue.push_back(value.tag);
    flag_queue.push_back(next_flag);
    next_flag = 1'b0;
    start_time.push_back(now + 1);
    @(negedge clk);
    cmd_valid = 1'b0;
    commands++;
  endtask

  task automatic drain();
    int unsigned limit;
    limit = now + TIMEOUT;
    while ((tag_queue.size() != 0 || cmd_valid || leaf_expect.size() != 0 ||
            coef_out_queue.size() != 0 || f64_in_queue.size() != 0) && now < limit) begin
      @(negedge clk);
    end
    if (now >= limit) begin
      $display("ERROR time-out with %0d passes, %0d reads, %0d coefficients and %0d binary64 beats outstanding",
               tag_queue.size(), leaf_expect.size(), coef_out_queue.size(), f64_in_queue.size());
      $fatal(1, "TEST FAILED");
    end
  endtask

  initial begin
    string path;
    string kind;
    int fd;
    int code;
    int unsigned addr;
    int unsigned value;
    int unsigned last;
    int unsigned fields[12];
    logic [63:0] scalar;
    logic [63:0] word_re;
    logic [63:0] word_im;
    logic [255:0] row;
    rf_cplx_t entry;
    rf_pass_cmd_t c;

    if (!$value$plusargs("vectors=%s", path)) path = "fft_script.txt";
    void'($value$plusargs("leaf_issue=%d", leaf_issue_percent));
    if ($value$plusargs("stream=%d", stream_valid_percent)) stream_ready_percent = stream_valid_percent;
    $readmemh("twiddles.hex", gm);
    if (gm[0] !== '{re: 64'h3ff0_0000_0000_0000, im: 64'h0} || $isunknown(gm[1023]))
      $fatal(1, "TEST FAILED: twiddle table twiddles.hex missing or short");
    leaf_mem_req = '0;
    cmd = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no vector file %s", path);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "TEST FAILED: vector file ends without END");
      if (kind == "END") break;
      case (kind)
        "#": void'($fgets(kind, fd));
        "W": begin
          code = $fscanf(fd, "%d %h %h", addr, word_re, word_im);
          entry = '{re: word_re, im: word_im};
          leaf_access(1'b1, RF_SRC_WORK, addr, entry);
        end
        "R", "E": begin
          code = $fscanf(fd, "%d %h %h", addr, word_re, word_im);
          entry = '{re: word_re, im: word_im};
          leaf_expect.push_back('{addr: addr, value: entry, region: kind == "E"});
          leaf_access(1'b0, (kind == "E") ? RF_SRC_REGION : RF_SRC_WORK, addr, '0);
        end
        "G": begin
          code = $fscanf(fd, "%d %h", addr, row);
          region_mem[addr] = row;
        end
        "Q": begin
          code = $fscanf(fd, "%d %h", addr, row);
          checks++;
          if (region_mem[addr] !== row) begin
            $display("ERROR region row %0d seen %h expected %h", addr, region_mem[addr], row);
            errors++;
          end
        end
        "I": begin
          code = $fscanf(fd, "%d %d", value, last);
          coef_in_queue.push_back('{value: value, last: last[0]});
        end
        "O": begin
          code = $fscanf(fd, "%d %d", value, last);
          coef_out_queue.push_back('{value: value, last: last[0]});
        end
        "L": begin
          code = $fscanf(fd, "%h %d", word_re, last);
          f64_in_queue.push_back('{value: word_re, last: last[0]});
        end
        "Z": begin
          code = $fscanf(fd, "%d", value);
          next_flag = value[0];
        end
        "C": begin
          for (int i = 0; i < 12; i++) code = $fscanf(fd, "%d", fields[i]);
          code = $fscanf(fd, "%h %d", scalar, value);
          c = '0;
          c.op = rf_pass_op_e'(fields[0]);
          c.logn = 4'(fields[1]);
          c.src_a = rf_src_e'(fields[2]);
          c.src_b = rf_src_e'(fields[3]);
          c.src_c = rf_src_e'(fields[4]);
          c.dst_sel = rf_src_e'(fields[5]);
          c.a = RF_WADDR_W'(fields[6]);
          c.b = RF_WADDR_W'(fields[7]);
          c.c = RF_WADDR_W'(fields[8]);
          c.d = RF_WADDR_W'(fields[9]);
          c.y0 = RF_WADDR_W'(fields[10]);
          c.y1 = RF_WADDR_W'(fields[11]);
          c.scalar = scalar;
          c.tag = 8'(value);
          send(c);
        end
        "X": drain();
        "F": begin
          code = $fscanf(fd, "%d", value);
          repeat (value) @(negedge clk);
          flush = 1'b1;
          tag_queue.delete();
          flag_queue.delete();
          start_time.delete();
          @(negedge clk);
          flush = 1'b0;
        end
        "T": begin
          code = $fscanf(fd, "%d %d", value, last);
          drain();
          checks++;
          $display("pass tag %0d took %0d cycles, limit %0d", tag_seen, last_duration,
                   value / PIPES + last);
          if (last_duration > value / PIPES + last) begin
            $display("ERROR pass tag %0d took %0d cycles, limit %0d", tag_seen, last_duration,
                     value / PIPES + last);
            errors++;
          end
        end
        default: $fatal(1, "TEST FAILED: unknown vector line %s", kind);
      endcase
    end
    drain();
    repeat (40) @(posedge clk);
    $display("%0d pipes: %0d passes, %0d checks, %0d errors, %0d cycles", PIPES, commands, checks,
             errors, now);
    $display("leaf accesses during passes %0d, delayed second writes %0d", leaf_during_pass,
             delayed_writes);
    $display("passes taken behind pending writes %0d, read cycles held %0d, leaf cycles held %0d",
             overlapped, held_reads, held_leaf);
    $display("region responses dropped after a flush %0d", dropped_region);
    $display("urgent leaf grants %0d, longest leaf wait %0d cycles", urgent_leaf, leaf_wait_max);
    $display("completions with the flag raised %0d, clear %0d", flags_raised, flags_clear);
    if (errors != 0 || checks == 0 || leaf_during_pass == 0 || delayed_writes == 0 ||
        overlapped == 0 || held_reads == 0 || held_leaf == 0 || dropped_region == 0 || urgent_leaf == 0 ||
        flags_raised == 0)
      $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
