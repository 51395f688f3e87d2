`timescale 1ns / 1ps

// every montgomery product of the unit is checked against its definition, y R = a b mod p
module tb_ntru_mont_check (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] p,
    input logic out_valid,
    input logic [31:0] y
);

  localparam int unsigned LATENCY = rf_ntru_pkg::MONT_LATENCY;

  logic [LATENCY-1:0] valid_q;
  logic [31:0] a_q[LATENCY];
  logic [31:0] b_q[LATENCY];
  logic [31:0] p_q[LATENCY];
  int unsigned products = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (out_valid !== valid_q[LATENCY-1]) begin
        errors++;
        $display("ERROR montgomery %m: valid out of step");
      end
      if (out_valid) begin
        longint unsigned left;
        longint unsigned right;
        left  = ({32'd0, y} << 32) % {32'd0, p_q[LATENCY-1]};
        right = ({32'd0, a_q[LATENCY-1]} * {32'd0, b_q[LATENCY-1]}) % {32'd0, p_q[LATENCY-1]};
        products++;
        if (y >= p_q[LATENCY-1] || left != right) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR montgomery %m: %0d * %0d mod %0d gave %0d", a_q[LATENCY-1],
                     b_q[LATENCY-1], p_q[LATENCY-1], y);
          end
        end
      end
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
    a_q[0] <= a;
    b_q[0] <= b;
    p_q[0] <= p;
    for (int s = 1; s < LATENCY; s++) begin
      a_q[s] <= a_q[s-1];
      b_q[s] <= b_q[s-1];
      p_q[s] <= p_q[s-1];
    end
  end

endmodule

bind rf_ntru_mont tb_ntru_mont_check u_check (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .a(a),
    .b(b),
    .p(p),
    .out_valid(out_valid),
    .y(y)
);

module tb_rf_ntru_core;

  import rf_ntru_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 4000000;
  localparam int unsigned OPS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  rf_ntru_cmd_t cmd = '0;
  logic done_valid;
  rf_ntru_done_t done;
  logic row_valid = 1'b0;
  logic row_ready;
  logic row_write = 1'b0;
  row_addr_t row_addr = '0;
  row_t row_wdata = '0;
  logic row_rvalid;
  row_t row_rdata;
  logic f64_valid;
  logic f64_ready = 1'b1;
  rf_pkg::rf_f64_beat_t f64;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned commands = 0;
  int unsigned cycles_seen[OPS][16];
  int unsigned conv_seen[string];
  bit lanes_done = 1'b0;

  always #1.5 clk = ~clk;

  rf_ntru_core dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .done_valid(done_valid),
      .done(done),
      .row_valid(row_valid),
      .row_ready(row_ready),
      .row_write(row_write),
      .row_addr(row_addr),
      .row_wdata(row_wdata),
      .row_rvalid(row_rvalid),
      .row_rdata(row_rdata),
      .f64_valid(f64_valid),
      .f64_ready(f64_ready),
      .f64(f64)
  );

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s", what);
  endtask

  // binary64 stream, checked against the values of the script, with ready held high or
  // dropped at random; a stream cut off by a flush is not checked

  localparam int unsigned STREAM_READY = 0;
  localparam int unsigned STREAM_STALL = 1;
  localparam int unsigned STREAM_CUT = 2;

  int unsigned stream_mode = STREAM_READY;
  logic [63:0] stream_expected[$];
  int unsigned stream_beats = 0;
  int unsigned stream_checked = 0;
  int unsigned stalled_ops = 0;

  // single cycles low at random, and bursts of up to 24 cycles that fill the row FIFO
  int unsigned stall_burst = 0;

  always @(negedge clk) begin
    if (stream_mode != STREAM_STALL) begin
      f64_ready <= 1'b1;
    end else if (stall_burst != 0) begin
      f64_ready <= 1'b0;
      stall_burst--;
    end else if ($urandom_range(15) == 0) begin
      f64_ready <= 1'b0;
      stall_burst = $urandom_range(24, 1);
    end else begin
      f64_ready <= $urandom_range(2) != 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && f64_valid && f64_ready && stream_mode != STREAM_CUT) begin
      stream_beats++;
      if (stream_expected.size() == 0) begin
        fail("stream beat without an expected value");
      end else begin
        logic [63:0] expected;
        expected = stream_expected.pop_front();
        stream_checked++;
        if (f64.value !== expected || f64.last !== (stream_expected.size() == 0)) begin
          fail($sformatf("stream beat %0d: got %016x last %0d, expected %016x last %0d",
                         stream_beats, f64.value, f64.last, expected, stream_expected.size() == 0));
        end
      end
    end
  end

  task automatic load_stream(int fd, int mode, int count);
    logic [63:0] value;
    stream_mode = mode;
    stream_expected.delete();
    for (int i = 0; i < count; i++) begin
      void'($fscanf(fd, "%h", value));
      stream_expected.push_back(value);
    end
  endtask

  // row port

  task automatic row_access(logic write, row_addr_t addr, row_t data);
    @(negedge clk);
    row_valid = 1'b1;
    row_write = write;
    row_addr  = addr;
    row_wdata = data;
    do @(posedge clk); while (!row_ready);
    @(negedge clk);
    row_valid = 1'b0;
  endtask

  task automatic read_rows(int fd, int first, int count, string what);
    row_t expected[$];
    row_t value;
    int got = 0;
    for (int r = 0; r < count; r++) begin
      for (int w = 0; w < ROW_WORDS; w++) void'($fscanf(fd, "%h", value[w]));
      expected.push_back(value);
    end
    fork
      for (int r = 0; r < count; r++) row_access(1'b0, row_addr_t'(first + r), '0);
      while (got < count) begin
        @(posedge clk);
        if (row_rvalid) begin
          value = expected.pop_front();
          checks++;
          if (row_rdata !== value) begin
            for (int w = 0; w < ROW_WORDS; w++) begin
              if (row_rdata[w] !== value[w]) begin
                fail($sformatf("%s: word %0d got %08x expected %08x", what, 4 * got + w,
                               row_rdata[w], value[w]));
              end
            end
          end
          got++;
        end
      end
    join
  endtask

  task automatic write_rows(int fd, int first, int count);
    row_t value;
    for (int r = 0; r < count; r++) begin
      for (int w = 0; w < ROW_WORDS; w++) void'($fscanf(fd, "%h", value[w]));
      row_access(1'b1, row_addr_t'(first + r), value);
    end
  endtask

  // a command cut off by a flush, and the command that follows it, offered in the cycle after
  // the flush
  int cut_after = -1;
  bit cut_pending = 1'b0;
  int unsigned follow_left = 0;

  task automatic cut_op(rf_ntru_cmd_t request, int after);
    @(negedge clk);
    cmd = request;
    cmd_valid = 1'b1;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
    repeat (after) @(negedge clk);
    flush = 1'b1;
    cut_pending = 1'b1;
    commands++;
  endtask

  // the registers that take read data hold nothing of the cut command while the reads of the
  // next one are still on their way
  always @(posedge clk) begin
    #0.1;
    if (follow_left != 0) begin
      follow_left--;
      if (dut.u_conv.u_read.stage != '0 || dut.u_conv.u_read.single_q != '0 ||
          dut.u_ntt.data_q != '0 || dut.u_msub.current_stage != '0 || dut.u_msub.next != '0 ||
          dut.u_msub.result_data != '0 || dut.u_approx.lanes != '0) begin
        fail($sformatf("op %0d holds read data of the command cut off before it", cmd.op));
      end
    end
  end

  task automatic run_op(rf_ntru_cmd_t request, logic size);
    int unsigned cycles = 0;
    int unsigned waited = 0;
    if (cut_after >= 0) begin
      cut_op(request, cut_after);
      cut_after = -1;
      return;
    end
    @(negedge clk);
    flush = 1'b0;
    cmd = request;
    cmd_valid = 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!cmd_ready);
    if (cut_pending && waited != 1) fail("not ready the cycle after a flush");
    @(negedge clk);
    cmd_valid = 1'b0;
    if (cut_pending) follow_left = 2;
    cut_pending = 1'b0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!done_valid);
    commands++;
    if (done.op !== request.op) fail($sformatf("done for op %0d, expected %0d", done.op, request.op));
    if (done.size !== size) begin
      fail($sformatf("op %0d at logn %0d: size flag %0d, expected %0d", request.op, request.logn,
                     done.size, size));
    end
    if (request.op == NTRU_APPROX && stream_expected.size() != 0) begin
      fail($sformatf("approximation at logn %0d words %0d: %0d beats missing", request.logn,
                     request.words, stream_expected.size()));
    end
    // conversions, approximations, the pairings and the multiply-subtract are checked against the
    // schedule command by command, the transforms by logn at the end; a stalled stream has no
    // fixed latency
    if (request.op == NTRU_APPROX && stream_mode == STREAM_STALL) begin
      stalled_ops++;
    end else if (conv_op(request.op) || msub_op(request.op) ||
                 request.op inside {NTRU_NORM, NTRU_LIFT, NTRU_APPROX, NTRU_CLEAR}) begin
      string key;
      int unsigned expected;
      key = $sformatf("op %0d logn %2d words %3d", request.op, request.logn, request.words);
      if (msub_op(request.op)) begin
        key = {key, $sformatf(" words2 %3d shift %4d", request.words2, request.shift)};
      end
      expected = op_cycles(request.op, request.logn, request.words, request.words2, request.shift);
      conv_seen[key] = cycles;
      if (cycles != expected) begin
        fail($sformatf("%s took %0d cycles, the schedule gives %0d", key, cycles, expected));
      end
    end else if (cycles_seen[request.op][request.logn] == 0) begin
      cycles_seen[request.op][request.logn] = cycles;
    end else if (cycles_seen[request.op][request.logn] != cycles) begin
      fail($sformatf("op %0d at logn %0d took %0d cycles, earlier %0d", request.op, request.logn,
                     cycles, cycles_seen[request.op][request.logn]));
    end
  endtask

  // a flush stops the operation at the next edge: no done, no write after it, and the
  // registers that held residues are clear once the engine is idle
  task automatic flush_op(rf_ntru_cmd_t request, int after);
    @(negedge clk);
    cmd = request;
    cmd_valid = 1'b1;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
    repeat (after) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    #0.1;
    if (!cmd_ready) fail("not ready the cycle after a flush");
    for (int c = 0; c < 40; c++) begin
      @(posedge clk);
      #0.1;
      if (done_valid) fail("done after a flush");
      if (c > 0 && (dut.u_ntt.wr_valid != '0 || dut.u_conv.wr_valid != '0 ||
                    dut.u_clear.wr_valid != '0 || dut.u_msub.wr_valid != '0)) begin
        fail("memory write after a flush");
      end
      if (c > 0 && (dut.u_approx.rd_valid != '0 || f64_valid)) begin
        fail("read or stream beat after a flush");
      end
      if (c > 0 && (dut.u_approx.lanes != '0 || dut.u_approx.buffer != '0 ||
                    dut.u_approx.lead != '0 || dut.u_approx.round_q != '0 ||
                    dut.u_approx.f64 != '0)) begin
        fail("approximation values held after a flush");
      end
      if (c > 1 && (dut.u_msub.current != '0 || dut.u_msub.next != '0 || dut.u_msub.factor_issue != '0 ||
                    dut.u_msub.factor_sign != '0 || dut.u_msub.u_digits.sum_low != '0 || dut.u_msub.shifted != '0 ||
                    dut.u_msub.write_data != '0 || dut.u_msub.u_digits.mul_a != '0 ||
                    dut.u_msub.u_digits.mul_b != '0)) begin
        fail("multiply-subtract values held after a flush");
      end
      if (c > 0 && (dut.u_ntt.hold_data != '0 || dut.u_ntt.hold_second != '0 || dut.u_ntt.data_q != '0 ||
                    dut.u_ntt.out_buf != '0 || dut.u_ntt.write_q != '0)) begin
        fail("residues held after a flush");
      end
      if (c > 1 && (dut.u_conv.hold_group != '0 || dut.u_conv.hold_single != '0 ||
                    dut.u_conv.u_read.single_q != '0 || dut.u_conv.u_read.stage != '0 ||
                    dut.u_conv.out_buf != '0 || dut.u_conv.write_q != '0 || dut.u_conv.fold_weights != '0 ||
                    dut.u_conv.mixed != '0 || dut.u_conv.powers != '0 || dut.u_conv.product_row != '0 ||
                    dut.u_conv.g_word[0].u_word.carry != '0 || dut.u_conv.g_word[1].u_word.carry != '0)) begin
        fail("conversion values held after a flush");
      end
    end
    commands++;
  endtask

  task automatic run_script(string path);
    int fd;
    string word;
    rf_ntru_prime_t prime = '0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    forever begin
      if ($fscanf(fd, "%s", word) != 1) begin
        fail("script ended without end");
        break;
      end
      if (cut_pending && word != "op" && word != "msub") begin
        fail({"a cut command is followed by ", word});
        break;
      end
      if (word == "end") break;
      if (word == "prime") begin
        longint unsigned p;
        longint unsigned p0i;
        longint unsigned rinv;
        void'($fscanf(fd, "%d %d %d", p, p0i, rinv));
        prime.p   = word_t'(p);
        prime.p0i = word_t'(p0i);
      end else if (word == "load") begin
        int first;
        int count;
        void'($fscanf(fd, "%d %d", first, count));
        write_rows(fd, first, count);
      end else if (word == "check") begin
        int first;
        int count;
        string what;
        void'($fscanf(fd, "%d %d %s", first, count, what));
        read_rows(fd, first, count, what);
      end else if (word == "op") begin
        int op;
        int logn;
        int a;
        int b;
        int y;
        int tw;
        int words;
        int bits;
        int size;
        longint unsigned scale;
        longint unsigned radix;
        rf_ntru_cmd_t request;
        void'($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d", op, logn, a, b, y, tw, scale, words, bits,
                      radix, size));
        request = '0;
        request.words = WORDS_W'(words);
        request.bits = BITS_W'(bits);
        request.radix = word_t'(radix);
        request.op = rf_ntru_op_e'(op);
        request.logn = 4'(logn);
        request.a = row_addr_t'(a);
        request.b = row_addr_t'(b);
        request.y = row_addr_t'(y);
        request.tw = row_addr_t'(tw);
        request.scale = word_t'(scale);
        request.prime = prime;
        run_op(request, size[0]);
      end else if (word == "banks") begin
        // the read registers of the four banks, once a read requested in the done cycle is in
        repeat (3) @(posedge clk);
        #0.1;
        checks++;
        if (dut.u_mem.g_bank[0].u_bank.rdata != '0 ||
            dut.u_mem.g_bank[1].u_bank.rdata != '0 ||
            dut.u_mem.g_bank[2].u_bank.rdata != '0 ||
            dut.u_mem.g_bank[3].u_bank.rdata != '0) begin
          fail("a bank read register holds a row after the clear");
        end
      end else if (word == "cut") begin
        void'($fscanf(fd, "%d", cut_after));
      end else if (word == "stream") begin
        int mode;
        int count;
        void'($fscanf(fd, "%d %d", mode, count));
        load_stream(fd, mode, count);
      end else if (word == "flush") begin
        int op;
        int logn;
        int a;
        int b;
        int y;
        int tw;
        int after;
        int words;
        int bits;
        longint unsigned scale;
        longint unsigned radix;
        rf_ntru_cmd_t request;
        void'($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d", op, logn, a, b, y, tw, scale, words, bits,
                      radix, after));
        request = '0;
        request.words = WORDS_W'(words);
        request.bits = BITS_W'(bits);
        request.radix = word_t'(radix);
        request.op = rf_ntru_op_e'(op);
        request.logn = 4'(logn);
        request.a = row_addr_t'(a);
        request.b = row_addr_t'(b);
        request.y = row_addr_t'(y);
        request.tw = row_addr_t'(tw);
        request.scale = word_t'(scale);
        request.prime = prime;
        flush_op(request, after);
      end else if (word == "msub") begin
        int op;
        int logn;
        int a;
        int b;
        int y;
        int words;
        int words2;
        int bits;
        int shift;
        int size;
        int after;
        rf_ntru_cmd_t request;
        void'($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d", op, logn, a, b, y, words, words2, bits,
                      shift, size, after));
        request = '0;
        request.op = rf_ntru_op_e'(op);
        request.logn = 4'(logn);
        request.a = row_addr_t'(a);
        request.b = row_addr_t'(b);
        request.y = row_addr_t'(y);
        request.words = WORDS_W'(words);
        request.words2 = WORDS_W'(words2);
        request.bits = BITS_W'(bits);
        request.shift = BITS_W'(shift);
        if (after != 0) flush_op(request, after);
        else run_op(request, size[0]);
      end else begin
        fail({"unknown script word ", word});
        break;
      end
    end
    $fclose(fd);
  endtask

  // stand-alone lane on random modes, operands and primes

  logic lane_in_valid = 1'b0;
  lane_mode_e lane_mode = LANE_CT;
  word_t lane_u = '0;
  word_t lane_v = '0;
  word_t lane_w = '0;
  word_t lane_p = 32'd12289;
  word_t lane_p0i = 32'd4143984639;
  logic lane_out_valid;
  word_t lane_out0;
  word_t lane_out1;
  word_t lane_expect0[$];
  word_t lane_expect1[$];
  logic lane_check1[$];
  int unsigned lane_checked = 0;

  rf_ntru_lane u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lane_in_valid),
      .mode(lane_mode),
      .u(lane_u),
      .v(lane_v),
      .w(lane_w),
      .p(lane_p),
      .p0i(lane_p0i),
      .out_valid(lane_out_valid),
      .out0(lane_out0),
      .out1(lane_out1)
  );

  function automatic word_t mont_of(word_t a, word_t b, word_t p, word_t rinv);
    longint unsigned product;
    product = ({32'd0, a} * {32'd0, b}) % {32'd0, p};
    return word_t'((product * {32'd0, rinv}) % {32'd0, p});
  endfunction

  task automatic run_lane(string path);
    int fd;
    int mode;
    word_t u;
    word_t v;
    word_t w;
    word_t p;
    word_t p0i;
    word_t rinv;
    word_t product;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      lanes_done = 1'b1;
      return;
    end
    while ($fscanf(fd, "%d %h %h %h %h %h %h", mode, u, v, w, p, p0i, rinv) == 7) begin
      @(negedge clk);
      while ($urandom_range(7) == 0) begin
        lane_in_valid = 1'b0;
        @(negedge clk);
      end
      lane_in_valid = 1'b1;
      lane_mode = lane_mode_e'(mode);
      lane_u = u;
      lane_v = v;
      lane_w = w;
      lane_p = p;
      lane_p0i = p0i;
      unique case (lane_mode_e'(mode))
        LANE_CT: begin
          product = mont_of(v, w, p, rinv);
          lane_expect0.push_back(word_t'((64'(u) + 64'(product)) % 64'(p)));
          lane_expect1.push_back(word_t'((64'(u) + 64'(p) - 64'(product)) % 64'(p)));
          lane_check1.push_back(1'b1);
        end
        LANE_GS: begin
          product = mont_of(word_t'((64'(u) + 64'(p) - 64'(v)) % 64'(p)), w, p, rinv);
          lane_expect0.push_back(word_t'((64'(u) + 64'(v)) % 64'(p)));
          lane_expect1.push_back(product);
          lane_check1.push_back(1'b1);
        end
        LANE_MUL: begin
          lane_expect0.push_back(mont_of(u, w, p, rinv));
          lane_expect1.push_back('0);
          lane_check1.push_back(1'b0);
        end
        default: begin
          product = mont_of(u, w, p, rinv);
          lane_expect0.push_back(word_t'((64'(product) + 64'(v)) % 64'(p)));
          lane_expect1.push_back('0);
          lane_check1.push_back(1'b0);
        end
      endcase
    end
    $fclose(fd);
    @(negedge clk);
    lane_in_valid = 1'b0;
    wait (lane_expect0.size() == 0);
    lanes_done = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && lane_out_valid) begin
      if (lane_expect0.size() == 0) begin
        fail("lane result without an operation");
      end else begin
        word_t expect0;
        word_t expect1;
        logic check1;
        expect0 = lane_expect0.pop_front();
        expect1 = lane_expect1.pop_front();
        check1  = lane_check1.pop_front();
        lane_checked++;
        if (lane_out0 !== expect0 || (check1 && lane_out1 !== expect1)) begin
          fail($sformatf("lane result %0d: got %08x %08x expected %08x %08x", lane_checked,
                         lane_out0, lane_out1, expect0, expect1));
        end
      end
    end
  end

  function automatic int unsigned products_checked();
    return dut.g_lane[0].u_lane.u_mont.u_check.products +
      dut.g_lane[1].u_lane.u_mont.u_check.products + u_lane.u_mont.u_check.products;
  endfunction

  function automatic int unsigned product_errors();
    return dut.g_lane[0].u_lane.u_mont.u_check.errors +
      dut.g_lane[1].u_lane.u_mont.u_check.errors + u_lane.u_mont.u_check.errors;
  endfunction

  initial begin
    string dir;
    string names[OPS] = '{"FWD", "INV", "PMUL", "PSCALE", "TWIDDLE", "RESIDUE", "CRT", "CENTER"};
    if (!$value$plusargs("cases=%s", dir)) dir = "cases";
    void'($urandom(5));
    for (int o = 0; o < OPS; o++) for (int l = 0; l < 16; l++) cycles_seen[o][l] = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    fork
      run_script({dir, "/script.txt"});
      run_lane({dir, "/lane.txt"});
    join
    repeat (4) @(posedge clk);
    foreach (conv_seen[key]) $display("cycles %s: %0d", key, conv_seen[key]);
    for (int o = 0; o < OPS; o++) begin
      for (int l = 0; l < 16; l++) begin
        if (cycles_seen[o][l] != 0) begin
          $display("cycles %-6s logn %2d: %0d", names[o], l, cycles_seen[o][l]);
          if (cycles_seen[o][l] != op_cycles(rf_ntru_op_e'(o), l)) begin
            fail($sformatf("%s at logn %0d took %0d cycles, the schedule gives %0d", names[o], l,
                           cycles_seen[o][l], op_cycles(rf_ntru_op_e'(o), l)));
          end
        end
      end
    end
    $display("montgomery products checked: %0d, lane results checked: %0d", products_checked(),
             lane_checked);
    $display("stream beats checked: %0d, approximations with stalls: %0d", stream_checked,
             stalled_ops);
    errors += product_errors();
    if (errors != 0 || commands == 0 || checks == 0 || lane_checked == 0) begin
      $fatal(1, "TEST FAILED rf_ntru_core: %0d errors over %0d operations and %0d rows", errors,
             commands, checks);
    end
    $display("TEST PASSED rf_ntru_core: %0d operations, %0d rows checked", commands, checks);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED rf_ntru_core: watchdog after %0d cycles", TIMEOUT_CYCLES);
  end

endmodule
