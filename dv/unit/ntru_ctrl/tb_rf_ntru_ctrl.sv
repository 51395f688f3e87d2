`timescale 1ns / 1ps

// the controller against stand-ins of the core, the gcd unit and the reduction that keep their
// documented timing and log every command, row write, start and trace for replay_check.py
module tb_rf_ntru_ctrl #(
    parameter int unsigned MAX_LOGN = 10
);

  import rf_ntru_pkg::*;

  localparam rf_pkg::rf_cfg_t CFG = '{
      sampler_lanes: 2,
      fp_pipes: 2,
      key_slots: 2,
      max_logn: MAX_LOGN
  };
  localparam int unsigned PRIMES = rf_pkg::RF_KG_PRIME_LIMIT;
  localparam int unsigned REDUCE_CYCLES = 17;
  localparam longint unsigned TIMEOUT_CYCLES = 64'd400000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic wipe = 1'b0;
  logic wipe_done;
  logic busy;
  logic solve_valid = 1'b0;
  logic solve_ready;
  rf_pkg::rf_solve_cmd_t solve_cmd = '0;
  logic small_in_valid = 1'b0;
  logic small_in_ready;
  rf_pkg::rf_small_beat_t small_in = '0;
  logic solve_done_valid;
  rf_pkg::rf_solve_done_t solve_done;
  logic read_valid = 1'b0;
  logic read_ready;
  logic small_out_valid;
  logic small_out_ready = 1'b0;
  rf_pkg::rf_small_beat_t small_out;
  logic prime_req_valid;
  rf_pkg::rf_prime_req_t prime_req;
  rf_pkg::rf_prime_t prime;
  logic sched_req_valid;
  rf_pkg::rf_sched_req_t sched_req;
  rf_pkg::rf_sched_t sched;

  logic core_cmd_valid;
  logic core_cmd_ready;
  rf_ntru_cmd_t core_cmd;
  logic core_done_valid = 1'b0;
  rf_ntru_done_t core_done = '0;
  logic core_row_valid;
  logic core_row_ready;
  logic core_row_write;
  row_addr_t core_row_addr;
  row_t core_row_wdata;
  logic core_row_rvalid;
  row_t core_row_rdata;

  logic gcd_start;
  logic [3:0] gcd_logn;
  logic gcd_wipe;
  logic gcd_busy = 1'b0;
  logic gcd_done = 1'b0;
  logic gcd_req_valid = 1'b0;
  rf_ntru_gcd_pkg::gcd_req_t gcd_req = '0;
  logic gcd_rsp_valid;
  rf_ntru_gcd_pkg::gcd_rsp_t gcd_rsp;

  logic reduce_valid;
  logic reduce_ready = 1'b1;
  rf_ntru_reduce_t reduce;
  logic reduce_done_valid = 1'b0;
  rf_ntru_reduce_done_t reduce_done = '0;
  logic reduce_cmd_ready;
  logic reduce_cmd_done_valid;
  rf_ntru_done_t reduce_cmd_done;
  logic reduce_row_ready;
  logic reduce_row_rvalid;
  row_t reduce_row_rdata;
  logic trace_valid;
  rf_ntru_trace_t trace;

  logic [31:0] prime_rom[PRIMES*8];
  int log_fd;
  int errors = 0;
  longint unsigned cycle = 0;
  logic [3:0] logn_now = '0;

  always #1.5 clk = ~clk;

  rf_ntru_ctrl #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .wipe(wipe),
      .wipe_done(wipe_done),
      .busy(busy),
      .solve_valid(solve_valid),
      .solve_ready(solve_ready),
      .solve_cmd(solve_cmd),
      .small_in_valid(small_in_valid),
      .small_in_ready(small_in_ready),
      .small_in(small_in),
      .solve_done_valid(solve_done_valid),
      .solve_done(solve_done),
      .read_valid(read_valid),
      .read_ready(read_ready),
      .small_out_valid(small_out_valid),
      .small_out_ready(small_out_ready),
      .small_out(small_out),
      .prime_req_valid(prime_req_valid),
      .prime_req(prime_req),
      .prime(prime),
      .sched_req_valid(sched_req_valid),
      .sched_req(sched_req),
      .sched(sched),
      .core_cmd_valid(core_cmd_valid),
      .core_cmd_ready(core_cmd_ready),
      .core_cmd(core_cmd),
      .core_done_valid(core_done_valid),
      .core_done(core_done),
      .core_row_valid(core_row_valid),
      .core_row_ready(core_row_ready),
      .core_row_write(core_row_write),
      .core_row_addr(core_row_addr),
      .core_row_wdata(core_row_wdata),
      .core_row_rvalid(core_row_rvalid),
      .core_row_rdata(core_row_rdata),
      .gcd_start(gcd_start),
      .gcd_logn(gcd_logn),
      .gcd_wipe(gcd_wipe),
      .gcd_busy(gcd_busy),
      .gcd_done(gcd_done),
      .gcd_ok(1'b1),
      .gcd_req_valid(gcd_req_valid),
      .gcd_req(gcd_req),
      .gcd_rsp_valid(gcd_rsp_valid),
      .gcd_rsp(gcd_rsp),
      .reduce_valid(reduce_valid),
      .reduce_ready(reduce_ready),
      .reduce(reduce),
      .reduce_done_valid(reduce_done_valid),
      .reduce_done(reduce_done),
      .reduce_cmd_valid(1'b0),
      .reduce_cmd_ready(reduce_cmd_ready),
      .reduce_cmd('0),
      .reduce_cmd_done_valid(reduce_cmd_done_valid),
      .reduce_cmd_done(reduce_cmd_done),
      .reduce_row_valid(1'b0),
      .reduce_row_ready(reduce_row_ready),
      .reduce_row_write(1'b0),
      .reduce_row_addr('0),
      .reduce_row_wdata('0),
      .reduce_row_rvalid(reduce_row_rvalid),
      .reduce_row_rdata(reduce_row_rdata),
      .reduce_trace_valid(1'b0),
      .reduce_trace('0),
      .trace_valid(trace_valid),
      .trace(trace)
  );

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s", what);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  longint unsigned deadline = 0;
  always @(posedge clk) begin
    if (deadline != 0 && cycle > deadline) begin
      $display("TEST FAILED by the case watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // constant store: prime and schedule two cycles after the request
  rf_pkg::rf_prime_req_t prime_req_q[2];
  logic [3:0] sched_depth_q[2];
  logic [3:0] sched_logn_q[2];

  // the schedule row is addressed with the logn of the job at the request, as in rf_const, so a
  // row requested before a flush still belongs to the solve cut off
  always @(posedge clk) begin
    prime_req_q[0]   <= prime_req;
    prime_req_q[1]   <= prime_req_q[0];
    sched_depth_q[0] <= sched_req.depth;
    sched_depth_q[1] <= sched_depth_q[0];
    sched_logn_q[0]  <= logn_now;
    sched_logn_q[1]  <= sched_logn_q[0];
  end

  always_comb begin
    for (int w = 0; w < 8; w++) prime[32*w+:32] = prime_rom[8*int'(prime_req_q[1].index)+w];
    sched = rf_ntru_map_pkg::sched_of(32'(sched_logn_q[1]), 32'(sched_depth_q[1]));
  end

  // core: fixed latency per command, rows read back as zero
  int unsigned core_left = 0;
  logic [1:0] row_read_q = '0;

  // as in rf_ntru_core, no command is taken in a flush cycle
  assign core_cmd_ready  = core_left == 0 && !core_done_valid && !flush;
  assign core_row_ready  = core_left == 0 && !core_cmd_valid;
  assign core_row_rvalid = row_read_q[1];
  assign core_row_rdata  = '0;

  always @(posedge clk) begin
    core_done_valid <= 1'b0;
    row_read_q <= {row_read_q[0], core_row_valid && core_row_ready && !core_row_write};
    if (core_left > 0) begin
      core_left <= core_left - 1;
      if (core_left == 1) core_done_valid <= 1'b1;
    end
    if (core_cmd_valid && core_cmd_ready) begin
      core_left <= op_cycles(
          core_cmd.op,
          32'(core_cmd.logn),
          32'(core_cmd.words),
          32'(core_cmd.words2),
          32'(core_cmd.shift)
      ) - 1;
      core_done.op <= core_cmd.op;
      if (op_cycles(
              core_cmd.op,
              32'(core_cmd.logn),
              32'(core_cmd.words),
              32'(core_cmd.words2),
              32'(core_cmd.shift)
          ) == 1)
        core_done_valid <= 1'b1;
      $fdisplay(log_fd, "CMD %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                core_cmd.op, core_cmd.logn, core_cmd.a, core_cmd.b, core_cmd.y, core_cmd.tw,
                core_cmd.words, core_cmd.words2, core_cmd.bits, core_cmd.shift, core_cmd.scale,
                core_cmd.radix, core_cmd.prime.p, core_cmd.prime.p0i);
    end
    if (core_row_valid && core_row_ready && core_row_write) begin
      $fdisplay(log_fd, "ROW %0d %0d %0d %0d %0d", core_row_addr, core_row_wdata[0],
                core_row_wdata[1], core_row_wdata[2], core_row_wdata[3]);
    end
    if (core_row_valid && !core_row_ready) fail("row request while the core is busy");
    if (flush) begin
      core_left <= 0;
      core_done_valid <= 1'b0;
      row_read_q <= '0;
    end
  end

  // gcd unit: done after its latency
  int unsigned gcd_left = 0;

  always @(posedge clk) begin
    gcd_done <= 1'b0;
    if (gcd_left > 0) begin
      gcd_left <= gcd_left - 1;
      if (gcd_left == 1) begin
        gcd_done <= 1'b1;
        gcd_busy <= 1'b0;
      end
    end
    if (gcd_start) begin
      gcd_left <= rf_ntru_gcd_pkg::gcd_latency(rf_ntru_gcd_pkg::gcd_words(32'(gcd_logn)), 2) - 1;
      gcd_busy <= 1'b1;
      $fdisplay(log_fd, "GCD %0d", cycle);
    end
    if (gcd_wipe) begin
      gcd_left <= rf_ntru_gcd_pkg::gcd_wipe_latency(rf_ntru_gcd_pkg::gcd_words(CFG.max_logn)) - 1;
      gcd_busy <= 1'b1;
    end
    if (flush) begin
      gcd_left <= 0;
      gcd_busy <= 1'b0;
      gcd_done <= 1'b0;
    end
  end

  // reduction: logged, then done with the word count of the depth
  int unsigned reduce_left = 0;

  always @(posedge clk) begin
    reduce_done_valid <= 1'b0;
    if (reduce_left > 0) begin
      reduce_left <= reduce_left - 1;
      if (reduce_left == 1) begin
        reduce_done_valid <= 1'b1;
        reduce_done.result <= rf_pkg::RF_SOLVE_OK;
        reduce_done.words <= WORDS_W'(rf_ntru_map_pkg::sched_of(
            32'(logn_now), 32'(reduce.depth)
        ).fg_big_words);
      end
    end
    if (reduce_valid && reduce_ready) begin
      reduce_left <= REDUCE_CYCLES;
      $fdisplay(log_fd, "REDUCE %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", reduce.depth,
                reduce.base_f, reduce.base_g, reduce.fg_words, reduce.base_F, reduce.base_G,
                reduce.base_k, reduce.lift_bits, reduce.lo, reduce.hi, reduce.steps, reduce.logn);
    end
    if (flush) begin
      reduce_left <= 0;
      reduce_done_valid <= 1'b0;
    end
  end

  // row jobs, so that the replay can copy rows that this stand-in reads back as zero
  always @(posedge clk) begin
    if (dut.job_valid)
      $fdisplay(
          log_fd,
          "JOB %0d %0d %0d %0d %0d %0d",
          dut.job_kind,
          dut.job_base0,
          dut.job_base1,
          dut.job_dest0,
          dut.job_dest1,
          dut.job_rows
      );
  end

  always @(posedge clk) begin
    if (trace_valid)
      $fdisplay(
          log_fd,
          "TRACE %0d %0d %0d %0d %0d",
          trace.kind,
          trace.depth,
          trace.base_f,
          trace.base_g,
          trace.words
      );
  end

  function automatic int other_logn(int logn);
    return (logn < int'(MAX_LOGN)) ? logn + 1 : logn - 1;
  endfunction

  // solve command and intake of one key
  task automatic start_solve(int key[$], int logn, int stall);
    int n;
    n = 1 << logn;
    logn_now = 4'(logn);
    // every case ends within twice its solve, its intake, two reads and a wipe
    deadline = cycle + 2 * longint'(rf_ntru_solve_pkg::solve_cycles(logn)) +
      longint'(logn) * (REDUCE_CYCLES + 8) + 16 * longint'(n) + 20000;
    @(negedge clk);
    solve_valid = 1'b1;
    solve_cmd.logn = 4'(logn);
    solve_cmd.tag = 8'(logn);
    do @(posedge clk); while (!solve_ready);
    @(negedge clk);
    solve_valid = 1'b0;
    $fdisplay(log_fd, "SOLVE %0d", logn);
    for (int i = 0; i < 2 * n; i++) begin
      while (stall != 0 && $urandom_range(3) == 0) @(negedge clk);
      small_in_valid = 1'b1;
      small_in.value = 16'(key[i]);
      small_in.last  = i == 2 * n - 1;
      $fdisplay(log_fd, "IN %0d", key[i]);
      do @(posedge clk); while (!small_in_ready);
      @(negedge clk);
      small_in_valid = 1'b0;
    end
  endtask

  // a whole wipe of the controller
  task automatic wipe_solver();
    wipe = 1'b1;
    @(negedge clk);
    wipe = 1'b0;
    while (!wipe_done) @(posedge clk);
    @(negedge clk);
  endtask

  // flush in this cycle, check that everything stops, then wipe
  task automatic flush_and_wipe();
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    $fdisplay(log_fd, "FLUSH %0d", cycle);
    if (busy || core_cmd_valid || core_row_valid || gcd_start || reduce_valid)
      fail("controller active in the cycle after a flush");
    repeat (20) begin
      @(negedge clk);
      if (busy || core_cmd_valid || core_row_valid || solve_done_valid)
        fail("controller active after a flush");
    end
    wipe_solver();
  endtask

  // a solve cut off by a flush in the cycle of its first scale product issued in step, or
  // offset cycles later while the product is in flight
  task automatic cut_case(int key[$], int logn, rf_ntru_solve_pkg::step_e step, int offset);
    start_solve(key, logn, 0);
    while (!(dut.u_op.u_mont.in_valid && dut.step_q == step)) begin
      @(negedge clk);
      if (solve_done_valid) begin
        fail($sformatf("no scale product issued in step %s", step.name()));
        break;
      end
    end
    repeat (offset) @(negedge clk);
    flush_and_wipe();
  endtask

  // a solve cut off by a flush offset cycles after the first schedule request of step, and a
  // solve of logn other taken in the cycle after the flush while the rows are still due
  task automatic sched_cut_case(int key[$], int logn, rf_ntru_solve_pkg::step_e step, int offset,
                                int other);
    start_solve(key, logn, 0);
    while (!(sched_req_valid && dut.step_q == step)) begin
      @(negedge clk);
      if (solve_done_valid) begin
        fail($sformatf("no schedule request in step %s", step.name()));
        break;
      end
    end
    repeat (offset) @(negedge clk);

    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    $fdisplay(log_fd, "FLUSH %0d", cycle);
    logn_now = 4'(other);
    solve_valid = 1'b1;
    solve_cmd.logn = 4'(other);
    solve_cmd.tag = 8'(other);
    @(posedge clk);
    if (!solve_ready) fail("solve not taken in the cycle after a flush");
    @(negedge clk);
    solve_valid = 1'b0;
    $fdisplay(log_fd, "SOLVE %0d", other);

    repeat (4) @(negedge clk);
    flush_and_wipe();
  endtask

  // a wipe cut off by a flush offset cycles after it starts, then a whole wipe
  task automatic wipe_cut_case(int offset);
    wipe = 1'b1;
    @(negedge clk);
    wipe = 1'b0;
    repeat (offset) @(negedge clk);
    flush_and_wipe();
  endtask

  // a solve cut off by a flush in the issue cycle of each of its commands in turn, or in the
  // cycle after it, then run in full
  task automatic command_cut_case(int key[$], int logn);
    int seen;
    for (int index = 0;; index++) begin
      for (int offset = 0; offset < 2; offset++) begin
        start_solve(key, logn, 0);
        seen = 0;
        while (!solve_done_valid && !(core_cmd_valid && seen == index)) begin
          if (core_cmd_valid) seen++;
          @(negedge clk);
        end
        if (solve_done_valid) begin
          if (index == 0) fail("no command in the solve");
          @(negedge clk);
          wipe_solver();
          return;
        end
        repeat (offset) @(negedge clk);
        flush_and_wipe();
      end
    end
  endtask

  // one case: logn then 2n coefficients, f first
  task automatic run_case(int fd, int logn, int stall);
    int n;
    int key[$];
    int value;
    int count;
    longint unsigned start;
    n = 1 << logn;
    for (int i = 0; i < 2 * n; i++) begin
      void'($fscanf(fd, "%d", value));
      key.push_back(value);
    end
    if (stall == 3) begin
      // the scale runs of the descent and of the lift, cut off over the product latency
      for (int offset = 0; offset <= int'(MONT_LATENCY); offset++) begin
        cut_case(key, logn, rf_ntru_solve_pkg::ST_D_TWID, offset);
        cut_case(key, logn, rf_ntru_solve_pkg::ST_L_TWID, offset);
      end
      return;
    end
    if (stall == 4) begin
      // the schedule fetches of the descent, the gcd and the ascent, cut off in each cycle from
      // the first request to the second row, then wipes cut off early and halfway
      for (int offset = 0; offset < 4; offset++) begin
        sched_cut_case(key, logn, rf_ntru_solve_pkg::ST_D_SCHED, offset, other_logn(logn));
        sched_cut_case(key, logn, rf_ntru_solve_pkg::ST_G_SCHED, offset, other_logn(logn));
        sched_cut_case(key, logn, rf_ntru_solve_pkg::ST_A_SCHED, offset, other_logn(logn));
      end
      wipe_cut_case(0);
      wipe_cut_case(1);
      wipe_cut_case(rf_ntru_solve_pkg::wipe_cycles(CFG.max_logn) / 2);
      return;
    end
    if (stall == 5) begin
      command_cut_case(key, logn);
      return;
    end
    start_solve(key, logn, stall);
    start = cycle;
    if (stall == 2) begin
      // abandon the solve at a random cycle, then check that everything stops
      repeat ($urandom_range(
          4000, 1
      )) begin
        @(negedge clk);
        if (solve_done_valid) break;
      end
      @(negedge clk);
      flush_and_wipe();
      return;
    end
    // a solve that runs past twice its stated length has hung
    while (!solve_done_valid) begin
      @(posedge clk);
      if (cycle - start > 2 * longint'(rf_ntru_solve_pkg::solve_cycles(logn)) +
          longint'(logn) * (REDUCE_CYCLES + 8) + 1000) begin
        $display("TEST FAILED by the solve watchdog at logn %0d", logn);
        $finish;
      end
    end
    $fdisplay(log_fd, "DONE %0d %0d", solve_done.result, cycle - start);
    if (solve_done.tag != 8'(logn)) fail("tag of the completion");
    @(negedge clk);
    if (solve_done.result == rf_pkg::RF_SOLVE_OK) begin
      for (int pass = 0; pass < 2; pass++) begin
        read_valid = 1'b1;
        do @(posedge clk); while (!read_ready);
        @(negedge clk);
        read_valid = 1'b0;
        count = 0;
        while (count < 2 * n) begin
          small_out_ready = $urandom_range(1) == 1;
          @(posedge clk);
          if (small_out_valid && small_out_ready) begin
            count++;
            if (small_out.last != (count == 2 * n)) fail("last flag of the output stream");
          end
          @(negedge clk);
        end
        small_out_ready = 1'b0;
        while (busy) @(negedge clk);
      end
    end
    wipe_solver();
  endtask

  initial begin
    string cases;
    string log_name;
    int fd;
    int logn;
    int stall;
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "no +cases");
    if (!$value$plusargs("log=%s", log_name)) $fatal(1, "no +log");
    $readmemh({cases, ".primes"}, prime_rom);
    fd = $fopen(cases, "r");
    log_fd = $fopen(log_name, "w");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    while ($fscanf(fd, "%d %d", logn, stall) == 2) run_case(fd, logn, stall);
    $fclose(log_fd);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(TIMEOUT_CYCLES * 3);
    $display("TEST FAILED by timeout");
    $finish;
  end

endmodule
