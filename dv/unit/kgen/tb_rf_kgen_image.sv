`timescale 1ns / 1ps

module tb_rf_kgen_image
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
  localparam int unsigned MAX_N = 1 << MAX_LOGN;
  localparam int unsigned TIMEOUT = 100000;
  // cycles from the start handshake to the handshake of the last beat, 4n plus this, with
  // no stall on any port
  localparam int unsigned IMAGE_EXTRA = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // candidate sampler
  logic sample_flush = 1'b0;
  logic sample_wipe = 1'b0;
  logic sample_wipe_done;
  logic sample_busy;
  rf_kg_cdt_t cdt;
  rf_kg_scalars_t scalars = '0;
  logic sample_start_valid = 1'b0;
  logic sample_start_ready;
  rf_kgen_sample_cmd_t sample_start = '0;
  logic stream_valid = 1'b0;
  logic stream_ready;
  rf_byte_beat_t stream = '0;
  logic sample_done_valid;
  rf_kgen_sample_done_t sample_done;
  logic read_valid;
  logic read_ready;
  logic sample_read_valid;
  logic sample_read_ready;
  rf_kgen_read_req_t read_req;
  logic read_rvalid;
  rf_kgen_read_rsp_t read_rsp;

  rf_kgen_sample #(
      .CFG(CFG)
  ) u_sample (
      .clk(clk),
      .rst_n(rst_n),
      .flush(sample_flush),
      .wipe(sample_wipe),
      .wipe_done(sample_wipe_done),
      .busy(sample_busy),
      .cdt(cdt),
      .scalars(scalars),
      .start_valid(sample_start_valid),
      .start_ready(sample_start_ready),
      .start(sample_start),
      .stream_valid(stream_valid),
      .stream_ready(stream_ready),
      .stream(stream),
      .done_valid(sample_done_valid),
      .done(sample_done),
      .read_valid(sample_read_valid),
      .read_ready(sample_read_ready),
      .read_req(read_req),
      .read_rvalid(read_rvalid),
      .read_rsp(read_rsp)
  );

  // stalls of the store read port, the solver and the consumer in the stalled runs
  bit   stall = 1'b0;
  logic read_gate = 1'b1;

  assign sample_read_valid = read_valid && read_gate;
  assign read_ready = sample_read_ready && read_gate;

  // unit under test
  logic flush = 1'b0;
  logic wipe = 1'b0;
  logic wipe_done;
  logic busy;
  logic start_valid = 1'b0;
  logic start_ready;
  rf_kgen_image_cmd_t start = '0;
  logic solve_read_valid;
  logic solve_read_ready = 1'b0;
  logic small_out_valid = 1'b0;
  logic small_out_ready;
  rf_small_beat_t small_out = '0;
  logic image_valid;
  logic image_ready = 1'b0;
  rf_kg_key_beat_t image;

  rf_kgen_image #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .wipe(wipe),
      .wipe_done(wipe_done),
      .busy(busy),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start(start),
      .read_valid(read_valid),
      .read_ready(read_ready),
      .read_req(read_req),
      .read_rvalid(read_rvalid),
      .read_rsp(read_rsp),
      .solve_read_valid(solve_read_valid),
      .solve_read_ready(solve_read_ready),
      .small_out_valid(small_out_valid),
      .small_out_ready(small_out_ready),
      .small_out(small_out),
      .image_valid(image_valid),
      .image_ready(image_ready),
      .image(image)
  );

  // the store is read only while the sampler is idle
  a_read_sampler_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_read_valid |-> sample_read_ready && u_sample.state == 0);

  // run data
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  longint unsigned words[KGEN_WORDS];
  logic [RF_COEF_W-1:0] solved[2*MAX_N];
  logic [RF_AXI_DATA_W-1:0] expect_beat[MAX_N/2];
  int unsigned fg_bits_of[11];
  int unsigned norm_bound_of[11];
  int unsigned key_logn;
  int unsigned feed_pos = 0;
  bit feed_on = 1'b0;
  int unsigned sample_done_count = 0;
  int unsigned wipe_done_count = 0;
  rf_kgen_reason_e last_sampled;

  // solver model, which serves F and G after a read handshake
  bit solver_on = 1'b0;
  int unsigned solver_pos = 0;
  int unsigned solver_reads = 0;

  // consumer
  int unsigned beat_pos = 0;
  int unsigned beats_seen = 0;
  int unsigned start_cycle = 0;
  int unsigned end_cycle = 0;
  bit image_end = 1'b0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic void feed_drive();
    if (stream_valid) return;
    if (!feed_on || feed_pos >= KGEN_WORDS) return;
    stream = '0;
    stream.data[63:0] = words[feed_pos];
    stream.data[127:64] = words[feed_pos+1];
    stream.bytes = 5'd16;
    stream_valid = 1'b1;
  endfunction

  function automatic bit chance(int unsigned percent);
    return !stall || ($urandom_range(99) < percent);
  endfunction

  function automatic void check_beat(rf_kg_key_beat_t beat);
    int unsigned beats;
    beats = 1 << (key_logn - 1);
    beats_seen++;
    if (beat_pos >= beats) begin
      fail($sformatf("logn %0d: beat %0d past the end of the image", key_logn, beat_pos));
      return;
    end
    check(beat.data == expect_beat[beat_pos], $sformatf(
          "logn %0d beat %0d: data %032x, expected %032x",
          key_logn,
          beat_pos,
          beat.data,
          expect_beat[beat_pos]
          ));
    check(beat.bytes == 5'd16 && !beat.err && beat.last == (beat_pos + 1 == beats), $sformatf(
          "logn %0d beat %0d: bytes %0d, last %0d, err %0d",
          key_logn,
          beat_pos,
          beat.bytes,
          beat.last,
          beat.err
          ));
    beat_pos++;
  endfunction

  task automatic tick();
    bit stream_fire;
    bit sample_start_fire;
    bit start_fire;
    bit solve_read_fire;
    bit small_fire;
    bit image_fire;
    rf_kg_key_beat_t beat;
    #0.1;
    stream_fire = stream_valid && stream_ready;
    sample_start_fire = sample_start_valid && sample_start_ready;
    start_fire = start_valid && start_ready;
    solve_read_fire = solve_read_valid && solve_read_ready;
    small_fire = small_out_valid && small_out_ready;
    image_fire = image_valid && image_ready;
    beat = image;
    @(negedge clk);
    if (start_fire) begin
      start_valid = 1'b0;
      start_cycle = cycle;
    end
    if (image_fire) begin
      check_beat(beat);
      if (beat.last) begin
        image_end = 1'b1;
        end_cycle = cycle;
      end
    end
    cycle++;
    if (stream_fire) begin
      feed_pos += 2;
      stream_valid = 1'b0;
    end
    if (sample_start_fire) sample_start_valid = 1'b0;
    if (sample_done_valid) begin
      sample_done_count++;
      last_sampled = sample_done.reason;
    end
    if (wipe_done) wipe_done_count++;
    feed_drive();

    // solver
    if (solve_read_fire) begin
      check(!solver_on, "a second solver read during a read");
      solver_on  = 1'b1;
      solver_pos = 0;
      solver_reads++;
    end
    if (small_fire) begin
      solver_pos++;
      small_out_valid = 1'b0;
      if (solver_pos == 2 << key_logn) solver_on = 1'b0;
    end
    if (!small_out_valid && solver_on && chance(70)) begin
      small_out = '0;
      small_out.value = solved[solver_pos];
      small_out.last = solver_pos + 1 == 2 << key_logn;
      small_out_valid = 1'b1;
    end
    solve_read_ready = !solver_on && chance(50);

    // consumer and the shared store port
    image_ready = chance(60);
    read_gate = chance(60);
  endtask

  // every register of the unit that held key bytes, and its counts
  function automatic bit registers_clear();
    bit clear;
    clear = dut.pack_data == '0 && dut.pack_count == '0 && dut.image == '0 && !dut.image_valid &&
      dut.issued == '0 && dut.small_taken == '0 && dut.beat_index == '0 && dut.index_mask == '0 &&
      dut.in_flight == '0 && !dut.solve_asked && dut.u_coefs.count == '0;
    for (int i = 0; i < $size(dut.u_coefs.store); i++) clear &= dut.u_coefs.store[i] == '0;
    return clear;
  endfunction

  task automatic settle(int unsigned count);
    repeat (count) tick();
  endtask

  task automatic sample_key();
    int unsigned earlier;
    int unsigned waited;
    feed_pos = 0;
    feed_on  = 1'b1;
    feed_drive();
    sample_start = '0;
    sample_start.logn = KGEN_LOGN_W'(key_logn);
    sample_start_valid = 1'b1;
    earlier = sample_done_count;
    waited = 0;
    while (sample_done_count == earlier) begin
      tick();
      if (++waited > TIMEOUT) begin
        fail("no done from the sampler");
        return;
      end
    end
    feed_on = 1'b0;
    check(last_sampled == KGEN_PASS, $sformatf(
          "logn %0d: the sampler rejects the accepted candidate (%0d)", key_logn, last_sampled));
    check(feed_pos == KGEN_WORDS && !stream_valid, "the sampler left words of the candidate");
  endtask

  // one image, whole, checked beat by beat
  task automatic image_run(bit stalled, string what);
    int unsigned waited;
    int unsigned cycles;
    int unsigned expected;
    int unsigned reads;
    stall = stalled;
    beat_pos = 0;
    beats_seen = 0;
    image_end = 1'b0;
    reads = solver_reads;
    start = '0;
    start.logn = KGEN_LOGN_W'(key_logn);
    start_valid = 1'b1;
    waited = 0;
    while (!image_end) begin
      tick();
      if (++waited > TIMEOUT) begin
        fail($sformatf("logn %0d %s: the image did not end", key_logn, what));
        stall = 1'b0;
        return;
      end
    end
    #0.05;
    check(!busy && start_ready && registers_clear(), $sformatf(
          "logn %0d %s: a register holds a value after the last beat", key_logn, what));
    cycles   = end_cycle - start_cycle;
    expected = (4 << key_logn) + IMAGE_EXTRA;
    if (!stalled) begin
      check(cycles == expected, $sformatf(
            "logn %0d %s: %0d cycles, stated %0d", key_logn, what, cycles, expected));
    end else begin
      check(cycles >= expected, $sformatf(
            "logn %0d %s: %0d cycles stalled, fewer than %0d", key_logn, what, cycles, expected));
    end
    stall = 1'b0;
    settle(20);
    check(beats_seen == 1 << (key_logn - 1) && solver_reads == reads + 1 && !solver_on, $sformatf(
          "logn %0d %s: %0d beats and %0d solver reads",
          key_logn,
          what,
          beats_seen,
          solver_reads - reads
          ));
    $display("logn %0d %s: %0d beats in %0d cycles", key_logn, what, beats_seen, cycles);
  endtask

  // the flow flushes the unit and the solver read together
  task automatic flush_at(int unsigned after);
    int unsigned waited;
    start = '0;
    start.logn = KGEN_LOGN_W'(key_logn);
    start_valid = 1'b1;
    beat_pos = 0;
    image_end = 1'b0;
    waited = 0;
    while (start_valid && waited < TIMEOUT) begin
      tick();
      waited++;
    end
    settle(after);
    flush = 1'b1;
    tick();
    flush = 1'b0;
    solver_on = 1'b0;
    small_out_valid = 1'b0;
    #0.05;
    check(!busy && start_ready, "not idle after the flush");
    check(!read_valid && !solve_read_valid && !small_out_ready && !image_valid,
          "a request or beat in the cycle after the flush");
    check(registers_clear(), "a register holds a value after the flush");
    beats_seen = 0;
    settle(20);
    check(beats_seen == 0, "a beat after the flush");
  endtask

  task automatic do_wipe();
    int unsigned wipe_cycle;
    int unsigned earlier;
    earlier = wipe_done_count;
    wipe = 1'b1;
    wipe_cycle = cycle;
    tick();
    wipe = 1'b0;
    while (wipe_done_count == earlier && cycle - wipe_cycle < 10) tick();
    check(cycle - wipe_cycle == 1, "wipe_done is not in the cycle after the wipe");
    check(registers_clear(), "a register holds a value after the wipe");
  endtask

  task automatic sample_wipe_store();
    int unsigned waited;
    sample_wipe = 1'b1;
    tick();
    sample_wipe = 1'b0;
    waited = 0;
    while (!sample_wipe_done && waited < TIMEOUT) begin
      tick();
      waited++;
    end
    tick();
  endtask

  task automatic load_constants(int fd);
    string tag;
    int count;
    if ($fscanf(
            fd, "%s %d", tag, count
        ) != 2 || tag != "rows" || count != int'(CFG.max_logn) - 1) begin
      fail("unparsed keygen rows");
      $finish;
    end
    for (int r = 0; r < count; r++) begin
      int unsigned logn;
      int unsigned fg_bits;
      int unsigned norm_bound;
      if ($fscanf(fd, "%d %d %d", logn, fg_bits, norm_bound) != 3 || logn > 10) begin
        fail("unparsed keygen row");
        $finish;
      end
      fg_bits_of[logn] = fg_bits;
      norm_bound_of[logn] = norm_bound;
    end
    if ($fscanf(
            fd, "%s %d", tag, count
        ) != 2 || tag != "table" || count != RF_CW_KG_CDT_ENTRIES) begin
      fail("unparsed table header");
      $finish;
    end
    for (int k = 0; k < RF_CW_KG_CDT_ENTRIES; k++) begin
      longint unsigned entry;
      if ($fscanf(fd, "%h", entry) != 1) begin
        fail("unparsed table entry");
        $finish;
      end
      cdt[k] = entry[62:0];
    end
  endtask

  task automatic load_key(int fd);
    string tag;
    int unsigned accepted;
    if ($fscanf(
            fd, "%s %d %d", tag, key_logn, accepted
        ) != 3 || tag != "key" || key_logn < RF_MIN_LOGN || key_logn > CFG.max_logn) begin
      fail("unparsed key header");
      $finish;
    end
    for (int unsigned i = 0; i < KGEN_WORDS; i++) begin
      if ($fscanf(fd, "%h", words[i]) != 1) begin
        fail("unparsed stream word");
        $finish;
      end
    end
    for (int unsigned i = 0; i < 2 << key_logn; i++) begin
      if ($fscanf(fd, "%h", solved[i]) != 1) begin
        fail("unparsed coefficient of F or G");
        $finish;
      end
    end
    for (int unsigned i = 0; i < 1 << (key_logn - 1); i++) begin
      if ($fscanf(fd, "%h", expect_beat[i]) != 1) begin
        fail("unparsed image beat");
        $finish;
      end
    end
  endtask

  initial begin
    string path;
    string tag;
    int fd;
    int keys;
    int unsigned last_logn = 0;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("ERROR no +cases");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", path);
      $finish;
    end
    load_constants(fd);
    if ($fscanf(fd, "%s %d", tag, keys) != 2 || tag != "keys") begin
      $display("ERROR unparsed case file");
      $finish;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    sample_wipe_store();
    do_wipe();

    for (int k = 0; k < keys; k++) begin
      load_key(fd);
      scalars.fg_bits = 4'(fg_bits_of[key_logn]);
      scalars.norm_bound = 32'(norm_bound_of[key_logn]);
      sample_key();
      settle(5);
      // the hand-over to rf_keyx, then the export write
      image_run(1'b0, "steady");
      image_run(1'b1, "stalled");
      // flushes in the store phase and the solver phase of the first key of a logn
      if (key_logn != last_logn) begin
        flush_at(5);
        flush_at((2 << key_logn) + 10);
        image_run(1'b0, "after flushes");
        do_wipe();
        image_run(1'b1, "after a wipe");
      end
      last_logn = key_logn;
    end

    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks, %0d keys)", checks, keys);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

endmodule
