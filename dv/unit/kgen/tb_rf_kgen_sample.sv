`timescale 1ns / 1ps

module tb_rf_kgen_sample
  import rf_pkg::*;
  import rf_kgen_pkg::*;
  import rf_kgen_sample_pkg::*;
#(
    parameter int unsigned MAX_LOGN = RF_CFG_DEFAULT.max_logn
);

  localparam rf_cfg_t CFG = '{
      sampler_lanes: RF_CFG_DEFAULT.sampler_lanes,
      fp_pipes: RF_CFG_DEFAULT.fp_pipes,
      key_slots: RF_CFG_DEFAULT.key_slots,
      max_logn: MAX_LOGN
  };
  localparam int unsigned MAX_N = 1 << CFG.max_logn;
  localparam int unsigned MAX_CANDIDATES = 8;
  localparam int unsigned MAX_WORDS = MAX_CANDIDATES * KGEN_WORDS + 2;
  localparam int unsigned TIMEOUT = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic wipe = 1'b0;
  logic wipe_done;
  logic busy;
  rf_kg_cdt_t cdt;
  rf_kg_scalars_t scalars;
  logic start_valid = 1'b0;
  logic start_ready;
  rf_kgen_sample_cmd_t start;
  logic stream_valid = 1'b0;
  logic stream_ready;
  rf_byte_beat_t stream;
  logic done_valid;
  rf_kgen_sample_done_t done;
  logic read_valid = 1'b0;
  logic read_ready;
  rf_kgen_read_req_t read_req;
  logic read_rvalid;
  rf_kgen_read_rsp_t read_rsp;

  always #1.5 clk = ~clk;

  rf_kgen_sample #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .wipe(wipe),
      .wipe_done(wipe_done),
      .busy(busy),
      .cdt(cdt),
      .scalars(scalars),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start(start),
      .stream_valid(stream_valid),
      .stream_ready(stream_ready),
      .stream(stream),
      .done_valid(done_valid),
      .done(done),
      .read_valid(read_valid),
      .read_ready(read_ready),
      .read_req(read_req),
      .read_rvalid(read_rvalid),
      .read_rsp(read_rsp)
  );

  // run data
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  longint unsigned words[MAX_WORDS];
  int expect_reason[MAX_CANDIDATES];
  int expect_coef[MAX_CANDIDATES][2*MAX_N];
  int unsigned run_logn;
  int unsigned run_count;
  int unsigned run_stall;
  int unsigned run_mixed;
  int unsigned run_flush;
  int unsigned run_fg_bits;
  int unsigned run_bound;
  int unsigned run_words;
  int unsigned reason_seen[4];

  // stream feeder and read requester state
  int unsigned feed_pos = 0;
  bit feed_on = 1'b0;
  int unsigned beat_words = 0;
  bit stream_fire;
  bit start_fire;
  bit read_fire;
  int unsigned read_next = 0;
  int unsigned read_total = 0;
  int unsigned read_got = 0;
  int unsigned read_gap = 0;
  int read_expect[$];
  int unsigned done_count = 0;
  int unsigned wipe_done_count = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // drive one beat of one or two words, never past the words of the run
  function automatic void feed_drive();
    if (stream_valid) return;
    if (!feed_on || feed_pos >= run_words) return;
    if ($urandom_range(99) < run_stall) return;
    beat_words = 2;
    if (run_mixed != 0 && $urandom_range(3) == 0) beat_words = 1;
    if (feed_pos + beat_words > run_words) beat_words = 1;
    stream = '0;
    stream.data[63:0] = words[feed_pos];
    if (beat_words == 2) stream.data[127:64] = words[feed_pos+1];
    stream.bytes = 5'(8 * beat_words);
    stream_valid = 1'b1;
  endfunction

  function automatic void read_drive();
    if (read_valid && !read_fire) return;
    read_valid = 1'b0;
    read_req   = '0;
    if (read_next >= read_total) return;
    if (read_gap != 0 && $urandom_range(99) < read_gap) return;
    read_req.g = read_next >= (1 << run_logn);
    read_req.index = RF_LOGN_LIMIT'(read_next % (1 << run_logn));
    read_valid = 1'b1;
    read_next++;
  endfunction

  // one clock: sample the handshakes of the coming edge, pass it, update the drives
  task automatic tick();
    #0.1;
    stream_fire = stream_valid && stream_ready;
    start_fire  = start_valid && start_ready;
    read_fire   = read_valid && read_ready;
    @(negedge clk);
    cycle++;
    if (stream_fire) begin
      feed_pos += beat_words;
      stream_valid = 1'b0;
    end
    if (start_fire) start_valid = 1'b0;
    if (done_valid) done_count++;
    if (wipe_done) wipe_done_count++;
    if (read_rvalid) begin
      if (read_expect.size() == 0) begin
        fail("read response without a request");
      end else begin
        int want;
        string what;
        want = read_expect.pop_front();
        what = $sformatf("read %0d: %0d, expected %0d", read_got, $signed(read_rsp.value), want);
        check(read_rsp.value == RF_COEF_W'(want), what);
      end
      read_got++;
    end
    if (read_fire && read_valid) read_valid = 1'b0;
    feed_drive();
    read_drive();
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) tick();
  endtask

  // back to back: the store is read through the RAM arrays in the done cycle and the next
  // candidate starts at once
  task automatic run_candidate(int unsigned index, bit timed, bit back_to_back);
    int unsigned start_cycle;
    int unsigned earlier;
    int unsigned waited;
    int unsigned n;
    int unsigned wrong;
    string what;
    n = 1 << run_logn;
    start = '0;
    start.logn = KGEN_LOGN_W'(run_logn);
    start_valid = 1'b1;
    waited = 0;
    while (start_valid) begin
      tick();
      if (++waited > TIMEOUT) begin
        fail("start not taken");
        return;
      end
    end
    start_cycle = cycle;
    earlier = done_count;
    waited = 0;
    while (done_count == earlier) begin
      tick();
      if (++waited > TIMEOUT) begin
        fail("no done");
        return;
      end
    end
    what = $sformatf(
        "logn %0d candidate %0d: reason %0d, expected %0d",
        run_logn,
        index,
        done.reason,
        expect_reason[index]
    );
    check(done.reason == rf_kgen_reason_e'(expect_reason[index]), what);
    reason_seen[done.reason]++;
    // a stream that is always ahead gives the fixed latency from the start
    if (timed) begin
      what = $sformatf(
          "logn %0d candidate %0d: done %0d cycles after the start",
          run_logn,
          index,
          cycle - start_cycle
      );
      check(cycle - start_cycle == KGEN_SAMPLE_LATENCY, what);
    end
    check(pipeline_clear(), "a sampling register holds a value after the done");
    if (back_to_back) begin
      wrong = 0;
      for (int unsigned i = 0; i < n; i++) begin
        if (stored(1'b0, i) != RF_COEF_W'(expect_coef[index][i])) wrong++;
        if (stored(1'b1, i) != RF_COEF_W'(expect_coef[index][n+i])) wrong++;
      end
      what = $sformatf("logn %0d candidate %0d: %0d coefficients wrong", run_logn, index, wrong);
      check(wrong == 0, what);
      return;
    end
    tick();
    check(done_count == earlier + 1, "done is not a single pulse");

    // every coefficient of f and g through the read port
    read_expect.delete();
    for (int unsigned i = 0; i < 2 * n; i++) read_expect.push_back(expect_coef[index][i]);
    read_next = 0;
    read_got = 0;
    read_total = 2 * n;
    read_gap = timed ? 0 : 40;
    waited = 0;
    while (read_got < read_total) begin
      tick();
      if (++waited > TIMEOUT) begin
        fail("read responses missing");
        break;
      end
    end
    read_total = 0;
  endtask

  // the sponge drops its beats on the same flush
  task automatic do_flush();
    flush = 1'b1;
    stream_valid = 1'b0;
    tick();
    flush = 1'b0;
  endtask

  // coefficient i of f or g in the store RAM, two to a row
  function automatic logic [RF_COEF_W-1:0] stored(bit g, int unsigned i);
    logic [2*RF_COEF_W-1:0] row;
    int unsigned base;
    base = g ? MAX_N / 2 : 0;
    row  = dut.u_store.g_flops.array[base+i/2];
    return row[RF_COEF_W*(i%2)+:RF_COEF_W];
  endfunction

  // registers that carry a sample or a stream word
  // the RAM outputs are cleared by the wipe only
  function automatic bit sample_registers_clear(bit with_ram);
    return dut.held == '0 && dut.held_word[0] == '0 && dut.held_word[1] == '0 &&
      pipeline_clear() && dut.read_rsp == '0 && dut.done == '0 &&
      (!with_ram || dut.u_store.rdata == '0);
  endfunction

  // the sampling pipeline and the check accumulators, zero once a candidate has ended
  function automatic bit pipeline_clear();
    return dut.word == '0 && dut.below == '0 && dut.negative == 1'b0 && dut.sample == '0 &&
      dut.coef == '0 && dut.coef_mag == '0 && dut.coef_odd == 1'b0 && dut.square == '0 &&
      dut.norm == '0 && dut.odd_total == 1'b0 && dut.out_of_range == 1'b0 && dut.pair_low == '0 &&
      dut.ram_wdata == '0;
  endfunction

  task automatic do_wipe();
    int unsigned wipe_cycle;
    int unsigned earlier;
    int unsigned waited;
    int unsigned dirty;
    string what;
    wait_idle();
    wipe = 1'b1;
    wipe_cycle = cycle;
    tick();
    wipe = 1'b0;
    earlier = wipe_done_count;
    waited = 0;
    while (wipe_done_count == earlier) begin
      tick();
      if (++waited > TIMEOUT) begin
        fail("no wipe_done");
        return;
      end
    end
    what = $sformatf("wipe_done %0d cycles after the wipe", cycle - wipe_cycle);
    check(cycle - wipe_cycle == kgen_wipe_latency(CFG.max_logn), what);
    check(sample_registers_clear(1'b1), "a register holds a sample after the wipe");
    dirty = 0;
    for (int unsigned i = 0; i < MAX_N; i++) begin
      if (stored(1'b0, i) != '0) dirty++;
      if (stored(1'b1, i) != '0) dirty++;
    end
    what = $sformatf("%0d store words not zero after the wipe", dirty);
    check(dirty == 0, what);
  endtask

  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while (busy) begin
      tick();
      if (++waited > TIMEOUT) begin
        fail("busy does not fall");
        return;
      end
    end
  endtask

  // a flush partway through a candidate: no done, idle the cycle after, nothing written later
  task automatic flush_candidate();
    int unsigned earlier;
    int unsigned waited;
    start = '0;
    start.logn = KGEN_LOGN_W'(run_logn);
    start_valid = 1'b1;
    waited = 0;
    while (start_valid && waited < TIMEOUT) begin
      tick();
      waited++;
    end
    idle_cycles(run_flush);
    earlier = done_count;
    feed_on = 1'b0;
    do_flush();
    #0.05;
    check(!busy && start_ready, "not idle after the flush");
    check(dut.ram_enable == '0, "store access in the cycle after the flush");
    check(sample_registers_clear(1'b0), "a register holds a sample after the flush");
    idle_cycles(2 * KGEN_DONE_DELAY);
    check(done_count == earlier, "done after a flush");
    check(dut.ram_enable == '0, "store access after the flush");
  endtask

  task automatic load_run(int fd);
    string tag;
    int code;
    code = $fscanf(fd, "%s %d %d %d %d", tag, run_logn, run_count, run_stall, run_mixed);
    code += $fscanf(fd, "%d %d %d %d", run_flush, run_fg_bits, run_bound, run_words);
    if (code != 9 || run_logn > CFG.max_logn || tag != "run" || run_words > MAX_WORDS || run_count > MAX_CANDIDATES) begin
      fail("unparsed run header");
      $finish;
    end
    for (int unsigned i = 0; i < run_words; i++) begin
      if ($fscanf(fd, "%h", words[i]) != 1) begin
        fail("unparsed stream word");
        $finish;
      end
    end
    for (int unsigned c = 0; c < run_count; c++) begin
      if ($fscanf(fd, "%s %d", tag, expect_reason[c]) != 2 || tag != "cand") begin
        fail("unparsed candidate");
        $finish;
      end
      for (int unsigned i = 0; i < 2 * (1 << run_logn); i++) begin
        if ($fscanf(fd, "%d", expect_coef[c][i]) != 1) begin
          fail("unparsed coefficient");
          $finish;
        end
      end
    end
  endtask

  initial begin
    string path;
    int fd;
    int runs;
    string tag;
    int unsigned candidates = 0;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("ERROR no +cases");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", path);
      $finish;
    end
    if ($fscanf(
            fd, "%s %d", tag, runs
        ) != 2 || tag != "table" || runs != RF_CW_KG_CDT_ENTRIES) begin
      $display("ERROR unparsed table header");
      $finish;
    end
    for (int unsigned k = 0; k < RF_CW_KG_CDT_ENTRIES; k++) begin
      longint unsigned entry;
      if ($fscanf(fd, "%h", entry) != 1) begin
        $display("ERROR unparsed table entry");
        $finish;
      end
      cdt[k] = entry[62:0];
    end
    if ($fscanf(fd, "%s %d", tag, runs) != 2 || tag != "runs") begin
      $display("ERROR unparsed case file");
      $finish;
    end
    scalars = '0;
    start = '0;
    stream = '0;
    read_req = '0;
    for (int r = 0; r < 4; r++) reason_seen[r] = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // the store comes out of reset with undefined contents
    do_wipe();

    for (int run = 0; run < runs; run++) begin
      load_run(fd);
      scalars.fg_bits = 4'(run_fg_bits);
      scalars.norm_bound = 32'(run_bound);
      feed_pos = 0;
      feed_on = 1'b1;
      if (run_flush != 0) begin
        flush_candidate();
        feed_pos = 0;
        feed_on  = 1'b1;
      end
      for (int unsigned c = 0; c < run_count; c++) begin
        run_candidate(c, run_stall == 0, run_stall == 0 && c % 2 == 1 && c + 1 < run_count);
        candidates++;
      end
      // the stream of the run ends here, so its sponge would be flushed
      wait_idle();
      feed_on = 1'b0;
      do_flush();
      do_wipe();
      $display("run %0d: logn %0d, %0d candidates, stall %0d%%, mixed beats %0d, flush %0d", run,
               run_logn, run_count, run_stall, run_mixed, run_flush);
    end

    $display("candidates %0d: pass %0d, range %0d, parity %0d, norm %0d", candidates,
             reason_seen[KGEN_PASS], reason_seen[KGEN_RANGE], reason_seen[KGEN_PARITY],
             reason_seen[KGEN_NORM]);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

endmodule
