`timescale 1ns / 1ps

module tb_rf_kgen_check
  import rf_pkg::*;
  import rf_kgen_pkg::*;
  import rf_kgen_sample_pkg::*;
#(
    parameter int unsigned MAX_LOGN = RF_CFG_DEFAULT.max_logn,
    parameter int unsigned PIPES = RF_CFG_DEFAULT.fp_pipes
);

  localparam rf_cfg_t CFG = '{
      sampler_lanes: RF_CFG_DEFAULT.sampler_lanes,
      fp_pipes: PIPES,
      key_slots: RF_CFG_DEFAULT.key_slots,
      max_logn: MAX_LOGN
  };
  localparam int unsigned P = CFG.fp_pipes;
  localparam int unsigned MAX_CANDIDATES = 8;
  localparam int unsigned MAX_WORDS = MAX_CANDIDATES * KGEN_WORDS;
  localparam int unsigned TIMEOUT = 200000;
  // idle time after a flush, above the FLUSH_CYCLES of rf_fft
  localparam int unsigned SETTLE_CYCLES = 80;

  // cycles from the start handshake to done_valid on an idle engine, by FP_PIPES and logn, for
  // a Gram-Schmidt failure and for a candidate that reaches the NTT (pass or invertible)
  localparam int unsigned GS_CYCLES[2][11] = '{
      '{0, 0, 264, 384, 583, 953, 1638, 3050, 5971, 11936, 24110},
      '{0, 0, 263, 378, 568, 903, 1545, 2776, 5306, 10467, 20912}
  };
  localparam int unsigned NTT_CYCLES[2][11] = '{
      '{0, 0, 317, 460, 696, 1133, 1949, 3628, 7104, 14232, 28849},
      '{0, 0, 316, 454, 681, 1083, 1856, 3354, 6439, 12763, 25651}
  };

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

  // the read port and context V of rf_ntt are shared in the contended runs
  bit   contend = 1'b0;
  logic read_gate = 1'b1;

  always @(negedge clk) read_gate <= !contend || ($urandom_range(99) < 60);

  assign sample_read_valid = read_valid && read_gate;
  assign read_ready = sample_read_ready && read_gate;

  // checks under test
  logic flush = 1'b0;
  logic wipe = 1'b0;
  logic wipe_done;
  logic busy;
  logic start_valid = 1'b0;
  logic start_ready;
  rf_kgen_check_cmd_t start = '0;
  logic done_valid;
  rf_kgen_check_done_t done;
  logic pass_valid;
  logic pass_ready;
  rf_pass_cmd_t pass_cmd;
  logic pass_done_valid;
  rf_pass_done_t pass_done;
  logic coef_valid;
  logic coef_ready;
  rf_coef_beat_t coef;
  logic ntt_cmd_valid;
  logic ntt_cmd_ready;
  rf_ntt_cmd_t ntt_cmd;
  logic ntt_done_valid;
  rf_ntt_done_t ntt_done;
  logic ntt_load_valid;
  logic ntt_load_ready;
  logic [RF_COEF_W-1:0] ntt_load;
  logic ntt_store_valid;
  logic ntt_store_ready;
  logic [RF_COEF_W-1:0] ntt_store;

  rf_kgen_check #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .wipe(wipe),
      .wipe_done(wipe_done),
      .busy(busy),
      .scalars(scalars),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start(start),
      .done_valid(done_valid),
      .done(done),
      .read_valid(read_valid),
      .read_ready(read_ready),
      .read_req(read_req),
      .read_rvalid(read_rvalid),
      .read_rsp(read_rsp),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_cmd(pass_cmd),
      .pass_done_valid(pass_done_valid),
      .pass_done(pass_done),
      .coef_valid(coef_valid),
      .coef_ready(coef_ready),
      .coef(coef),
      .ntt_cmd_valid(ntt_cmd_valid),
      .ntt_cmd_ready(ntt_cmd_ready),
      .ntt_cmd(ntt_cmd),
      .ntt_done_valid(ntt_done_valid),
      .ntt_done(ntt_done),
      .ntt_load_valid(ntt_load_valid),
      .ntt_load_ready(ntt_load_ready),
      .ntt_load(ntt_load),
      .ntt_store_valid(ntt_store_valid),
      .ntt_store_ready(ntt_store_ready),
      .ntt_store(ntt_store)
  );

  // pass engine and pipes, with the leaf, region, output and binary64 ports unused
  logic [P-1:0] fpu_pass_valid;
  logic [P-1:0] fpu_pass_ready;
  rf_fpu_req_t fpu_pass_req[P];
  logic [P-1:0] fpu_rsp_valid;
  logic [P-1:0] fpu_rsp_leaf;
  rf_fpu_rsp_t fpu_rsp[P];
  logic div_valid;
  logic div_ready;
  rf_fdiv_req_t div_req;
  logic div_rsp_valid;
  rf_fdiv_rsp_t div_rsp;
  logic [P-1:0] fft_tw_valid;
  logic [10:0] fft_tw_index[P];
  rf_cplx_t fft_tw_data[P];
  logic region_req_valid;
  rf_region_req_t region_req;
  logic leaf_mem_ready;
  logic leaf_mem_rsp_valid;
  rf_cplx_t leaf_mem_rsp;
  logic coef_out_valid;
  rf_coef_beat_t coef_out;
  logic f64_in_ready;
  logic [P-1:0] leaf_ready;
  rf_fpu_req_t leaf_req[P];

  always_comb begin
    for (int p = 0; p < P; p++) leaf_req[p] = '0;
  end

  rf_fft #(
      .CFG(CFG)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .cmd_valid(pass_valid),
      .cmd_ready(pass_ready),
      .cmd(pass_cmd),
      .done_valid(pass_done_valid),
      .done(pass_done),
      .pass_valid(fpu_pass_valid),
      .pass_ready(fpu_pass_ready),
      .pass_req(fpu_pass_req),
      .rsp_valid(fpu_rsp_valid),
      .rsp_leaf(fpu_rsp_leaf),
      .rsp(fpu_rsp),
      .div_valid(div_valid),
      .div_ready(div_ready),
      .div_req(div_req),
      .div_rsp_valid(div_rsp_valid),
      .div_rsp(div_rsp),
      .tw_req_valid(fft_tw_valid),
      .tw_index(fft_tw_index),
      .tw_data(fft_tw_data),
      .region_req_valid(region_req_valid),
      .region_req_ready(1'b1),
      .region_req(region_req),
      .region_rsp_valid(1'b0),
      .region_rsp('0),
      .leaf_mem_valid(1'b0),
      .leaf_mem_ready(leaf_mem_ready),
      .leaf_mem_req('0),
      .leaf_mem_rsp_valid(leaf_mem_rsp_valid),
      .leaf_mem_rsp(leaf_mem_rsp),
      .coef_in_valid(coef_valid),
      .coef_in_ready(coef_ready),
      .coef_in(coef),
      .coef_out_valid(coef_out_valid),
      .coef_out_ready(1'b0),
      .coef_out(coef_out),
      .f64_in_valid(1'b0),
      .f64_in_ready(f64_in_ready),
      .f64_in('0)
  );

  rf_fpu #(
      .CFG(CFG)
  ) u_fpu (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .pass_valid(fpu_pass_valid),
      .pass_ready(fpu_pass_ready),
      .pass_req(fpu_pass_req),
      .leaf_valid('0),
      .leaf_ready(leaf_ready),
      .leaf_req(leaf_req),
      .rsp_valid(fpu_rsp_valid),
      .rsp_leaf(fpu_rsp_leaf),
      .rsp(fpu_rsp),
      .div_valid(div_valid),
      .div_ready(div_ready),
      .div_req(div_req),
      .div_rsp_valid(div_rsp_valid),
      .div_rsp(div_rsp)
  );

  // NTT unit, context F driven by the checks and context V idle
  logic [1:0] ntt_flush;
  logic [1:0] ntt_cmd_valid_all;
  logic [1:0] ntt_cmd_ready_all;
  rf_ntt_cmd_t [1:0] ntt_cmd_all;
  logic [1:0] ntt_done_valid_all;
  rf_ntt_done_t [1:0] ntt_done_all;
  logic [1:0] ntt_in_valid;
  logic [1:0] ntt_in_ready;
  logic [1:0][RF_COEF_W-1:0] ntt_in;
  logic [1:0] ntt_out_valid;
  logic [1:0] ntt_out_ready;
  logic [1:0][RF_COEF_W-1:0] ntt_out;
  rf_scalars_t [1:0] ntt_scalars = '0;
  logic [1:0] ntt_tw_valid;
  logic [1:0] ntt_tw_inverse;
  logic [1:0][9:0] ntt_tw_index;
  logic [1:0][15:0] ntt_tw_data;

  // context V runs transforms of the largest degree on its own partition while contended
  logic v_cmd_valid = 1'b0;
  rf_ntt_cmd_t v_cmd;

  bit v_cleared = 1'b0;

  always_comb begin
    v_cmd = '0;
    v_cmd.op = v_cleared ? RF_NTT_FWD : RF_NTT_CLEAR;
    v_cmd.logn = 4'(CFG.max_logn);
  end

  logic v_fire = 1'b0;

  always @(posedge clk) v_fire <= v_cmd_valid && ntt_cmd_ready_all[1];

  always @(negedge clk) begin
    if (v_fire) begin
      v_cmd_valid <= 1'b0;
      v_cleared   <= 1'b1;
    end else if (contend && !v_cmd_valid && !u_ntt.busy[1]) begin
      v_cmd_valid <= 1'b1;
    end
  end

  assign ntt_flush = {1'b0, flush};
  assign ntt_cmd_valid_all = {v_cmd_valid, ntt_cmd_valid};
  assign ntt_cmd_all = {v_cmd, ntt_cmd};
  assign ntt_cmd_ready = ntt_cmd_ready_all[0];
  assign ntt_done_valid = ntt_done_valid_all[0];
  assign ntt_done = ntt_done_all[0];
  assign ntt_in_valid = {1'b0, ntt_load_valid};
  assign ntt_in = {16'h0, ntt_load};
  assign ntt_load_ready = ntt_in_ready[0];
  assign ntt_store_valid = ntt_out_valid[0];
  assign ntt_out_ready = {1'b0, ntt_store_ready};
  assign ntt_store = ntt_out[0];

  rf_ntt #(
      .CFG(CFG)
  ) u_ntt (
      .clk(clk),
      .rst_n(rst_n),
      .flush(ntt_flush),
      .cmd_valid(ntt_cmd_valid_all),
      .cmd_ready(ntt_cmd_ready_all),
      .cmd(ntt_cmd_all),
      .done_valid(ntt_done_valid_all),
      .done(ntt_done_all),
      .coef_in_valid(ntt_in_valid),
      .coef_in_ready(ntt_in_ready),
      .coef_in(ntt_in),
      .coef_out_valid(ntt_out_valid),
      .coef_out_ready(ntt_out_ready),
      .coef_out(ntt_out),
      .scalars(ntt_scalars),
      .tw_req_valid(ntt_tw_valid),
      .tw_inverse(ntt_tw_inverse),
      .tw_index(ntt_tw_index),
      .tw_data(ntt_tw_data)
  );

  // constant store ports from the model's constant image
  rf_cplx_t gm[1024];
  rf_cplx_t fft_tw_pipe[P][RF_TW_LATENCY];
  logic [15:0] ntt_forward[1024];
  logic [15:0] ntt_inverse[1024];
  logic [1:0][15:0] ntt_tw_stage;
  rf_f64_t gs_bound_of[11];

  always_ff @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      fft_tw_pipe[p][0] <= fft_tw_valid[p] ? gm[fft_tw_index[p][9:0]] : '1;
      for (int s = 1; s < RF_TW_LATENCY; s++) fft_tw_pipe[p][s] <= fft_tw_pipe[p][s-1];
    end
    for (int l = 0; l < 2; l++) begin
      if (ntt_tw_valid[l]) begin
        ntt_tw_stage[l] <= ntt_tw_inverse[l] ? ntt_inverse[ntt_tw_index[l]] :
            ntt_forward[ntt_tw_index[l]];
      end else begin
        ntt_tw_stage[l] <= '1;
      end
    end
    ntt_tw_data <= ntt_tw_stage;
  end

  always_comb begin
    for (int p = 0; p < P; p++) fft_tw_data[p] = fft_tw_pipe[p][RF_TW_LATENCY-1];
  end

  // the checks use no key region, leaf access, output stream or V context
  a_unused_ports_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !region_req_valid && !coef_out_valid && !leaf_mem_rsp_valid && !ntt_out_valid[1]);
  // the store is read only between candidates of the sampler
  a_read_sampler_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> sample_read_ready && u_sample.state == 0);
  a_sampler_idle :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !sample_start_valid);

  // run data
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  longint unsigned words[MAX_WORDS];
  int expect_reason[MAX_CANDIDATES];
  int expect_sampled[MAX_CANDIDATES];
  int unsigned run_logn;
  int unsigned run_count;
  int unsigned run_words;
  int unsigned fg_bits_of[11];
  int unsigned norm_bound_of[11];
  int unsigned reason_seen[3];
  int unsigned cycles_seen[11][3][2];
  bit start_odd;
  int unsigned feed_pos = 0;
  bit feed_on = 1'b0;
  int unsigned beat_words = 0;
  int unsigned sample_done_count = 0;
  int unsigned done_count = 0;
  int unsigned wipe_done_count = 0;
  rf_kgen_check_reason_e last_reason;
  rf_kgen_reason_e last_sampled;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // the stream runs ahead, two words a beat
  function automatic void feed_drive();
    if (stream_valid) return;
    if (!feed_on || feed_pos >= run_words) return;
    beat_words = (feed_pos + 2 <= run_words) ? 2 : 1;
    stream = '0;
    stream.data[63:0] = words[feed_pos];
    if (beat_words == 2) stream.data[127:64] = words[feed_pos+1];
    stream.bytes = 5'(8 * beat_words);
    stream_valid = 1'b1;
  endfunction

  task automatic tick();
    bit stream_fire;
    bit start_fire;
    bit sample_start_fire;
    bit start_parity;
    #0.1;
    stream_fire = stream_valid && stream_ready;
    start_fire = start_valid && start_ready;
    start_parity = u_fft.cycle_odd;
    sample_start_fire = sample_start_valid && sample_start_ready;
    @(negedge clk);
    cycle++;
    if (stream_fire) begin
      feed_pos += beat_words;
      stream_valid = 1'b0;
    end
    if (start_fire) begin
      start_valid = 1'b0;
      start_odd   = start_parity;
    end
    if (sample_start_fire) sample_start_valid = 1'b0;
    if (sample_done_valid) begin
      sample_done_count++;
      last_sampled = sample_done.reason;
    end
    if (done_valid) begin
      done_count++;
      last_reason = done.reason;
    end
    if (wipe_done) wipe_done_count++;
    feed_drive();
  endtask

  // the registers of the checks that carry a coefficient or a result
  function automatic bit registers_clear();
    bit clear;
    clear = dut.zero_seen == 1'b0 && dut.stored == '0 && dut.feed_taken == '0 &&
      dut.feed_issued == '0 && dut.u_feed.count == '0 && dut.logn == '0;
    for (int i = 0; i < $size(dut.u_feed.store); i++) clear &= dut.u_feed.store[i] == '0;
    return clear;
  endfunction

  task automatic sample_candidate(int unsigned index);
    int unsigned earlier;
    int unsigned waited;
    sample_start = '0;
    sample_start.logn = KGEN_LOGN_W'(run_logn);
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
    check(last_sampled == rf_kgen_reason_e'(expect_sampled[index]), $sformatf(
          "logn %0d candidate %0d: sampler result %0d, expected %0d",
          run_logn,
          index,
          last_sampled,
          expect_sampled[index]
          ));
  endtask

  // one check, timed from its start handshake
  // the start is offered in a cycle of the given parity of rf_fft, or at once for -1
  task automatic check_candidate(int unsigned index, int parity, output int unsigned cycles);
    int unsigned start_cycle;
    int unsigned earlier;
    string what;
    check(!sample_busy, "the sampler is busy at the start of the checks");
    while (parity >= 0 && u_fft.cycle_odd != 1'(parity)) tick();
    start = '0;
    start.logn = KGEN_LOGN_W'(run_logn);
    start_valid = 1'b1;
    cycles = 0;
    while (start_valid) begin
      tick();
      if (++cycles > TIMEOUT) begin
        fail("start not taken");
        return;
      end
    end
    start_cycle = cycle - 1;
    earlier = done_count;
    while (done_count == earlier) begin
      tick();
      if (cycle - start_cycle > TIMEOUT) begin
        fail("no done from the checks");
        return;
      end
    end
    cycles = cycle - 1 - start_cycle;
    what = $sformatf(
        "logn %0d candidate %0d: result %0d, expected %0d",
        run_logn,
        index,
        last_reason,
        expect_reason[index]
    );
    check(last_reason == rf_kgen_check_reason_e'(expect_reason[index]), what);
    check(registers_clear(), "a register of the checks holds a value after the done");
    tick();
    check(done_count == earlier + 1 && !busy, "done is not a single pulse at the end");
    check(dut.done == '0, "the result is held after the done");
  endtask

  // one count per logn, result and parity of the start cycle in rf_fft, and the stated count
  function automatic void record(int unsigned index, int unsigned cycles);
    int unsigned expected;
    string what;
    expected = (last_reason == KGEN_CHECK_GRAM_SCHMIDT) ? GS_CYCLES[PIPES-1][run_logn] :
        NTT_CYCLES[PIPES-1][run_logn];
    expected += 32'(start_odd);
    what = $sformatf(
        "logn %0d candidate %0d: %0d cycles from a start of parity %0d, stated %0d",
        run_logn,
        index,
        cycles,
        start_odd,
        expected
    );
    check(cycles == expected, what);
    if (cycles_seen[run_logn][last_reason][start_odd] == 0) begin
      cycles_seen[run_logn][last_reason][start_odd] = cycles;
    end
  endfunction

  task automatic settle(int unsigned count);
    repeat (count) tick();
  endtask

  // the flow flushes the checks, rf_fft and the F partition of rf_ntt together
  task automatic flush_at(int unsigned after, bit in_ntt);
    int unsigned waited;
    int unsigned earlier;
    start = '0;
    start.logn = KGEN_LOGN_W'(run_logn);
    start_valid = 1'b1;
    waited = 0;
    while (start_valid && waited < TIMEOUT) begin
      tick();
      waited++;
    end
    if (in_ntt) begin
      while (dut.ntt_feed_start == 1'b0 && waited < TIMEOUT) begin
        tick();
        waited++;
      end
    end
    settle(after);
    earlier = done_count;
    flush   = 1'b1;
    tick();
    flush = 1'b0;
    #0.05;
    check(!busy && start_ready, "not idle after the flush");
    check(!read_valid && !pass_valid && !ntt_cmd_valid && !coef_valid && !ntt_load_valid,
          "a request in the cycle after the flush");
    check(registers_clear() && dut.done == '0,
          "a register of the checks holds a value after the flush");
    settle(SETTLE_CYCLES);
    check(done_count == earlier, "done after a flush");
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
    check(registers_clear() && dut.done == '0,
          "a register of the checks holds a value after the wipe");
  endtask

  task automatic sample_wipe_store();
    int unsigned earlier;
    int unsigned waited;
    earlier = sample_done_count;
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

  task automatic load_run(int fd);
    string tag;
    if ($fscanf(
            fd, "%s %d %d %d", tag, run_logn, run_count, run_words
        ) != 4 || tag != "run" || run_logn > CFG.max_logn || run_count > MAX_CANDIDATES ||
            run_words > MAX_WORDS) begin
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
      longint unsigned gs;
      if ($fscanf(
              fd, "%s %d %d %h", tag, expect_reason[c], expect_sampled[c], gs
          ) != 4 || tag != "cand") begin
        fail("unparsed candidate");
        $finish;
      end
    end
  endtask

  task automatic load_constants(int fd);
    string tag;
    int count;
    int unsigned q_value;
    int unsigned barrett_value;
    longint unsigned q_squared;
    if ($fscanf(fd, "%s %d", tag, count) != 2 || tag != "fftw" || count != 1024) begin
      fail("unparsed FFT twiddles");
      $finish;
    end
    for (int k = 0; k < 1024; k++) begin
      longint unsigned re;
      longint unsigned im;
      if ($fscanf(fd, "%h %h", re, im) != 2) begin
        fail("unparsed FFT twiddle");
        $finish;
      end
      gm[k] = '{re: re, im: im};
    end
    if ($fscanf(fd, "%s %d", tag, count) != 2 || tag != "nttw" || count != 1024) begin
      fail("unparsed NTT twiddles");
      $finish;
    end
    for (int k = 0; k < 1024; k++) begin
      int unsigned forward;
      int unsigned inverse;
      if ($fscanf(fd, "%h %h", forward, inverse) != 2) begin
        fail("unparsed NTT twiddle");
        $finish;
      end
      ntt_forward[k] = 16'(forward);
      ntt_inverse[k] = 16'(inverse);
    end
    if ($fscanf(fd, "%s %d %d", tag, q_value, barrett_value) != 3 || tag != "q") begin
      fail("unparsed q");
      $finish;
    end
    ntt_scalars[0].q = RF_Q_W'(q_value);
    ntt_scalars[0].barrett = barrett_value;
    if ($fscanf(
            fd, "%s %d %h", tag, count, q_squared
        ) != 3 || tag != "rows" || count != int'(CFG.max_logn) - 1) begin
      fail("unparsed keygen rows");
      $finish;
    end
    scalars.q_squared = q_squared;
    for (int r = 0; r < count; r++) begin
      int unsigned logn;
      int unsigned fg_bits;
      int unsigned norm_bound;
      longint unsigned gs_bound;
      if ($fscanf(fd, "%d %d %d %h", logn, fg_bits, norm_bound, gs_bound) != 4 || logn > 10) begin
        fail("unparsed keygen row");
        $finish;
      end
      fg_bits_of[logn] = fg_bits;
      norm_bound_of[logn] = norm_bound;
      gs_bound_of[logn] = gs_bound;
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

  initial begin
    string path;
    string tag;
    int fd;
    int runs;
    int unsigned candidates = 0;
    int unsigned cycles;
    int unsigned expected;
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
    if ($fscanf(fd, "%s %d", tag, runs) != 2 || tag != "runs") begin
      $display("ERROR unparsed case file");
      $finish;
    end
    for (int r = 0; r < 3; r++) reason_seen[r] = 0;
    for (int l = 0; l < 11; l++) for (int r = 0; r < 3; r++) cycles_seen[l][r] = '{0, 0};

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    sample_wipe_store();
    do_wipe();

    for (int run = 0; run < runs; run++) begin
      load_run(fd);
      scalars.fg_bits = 4'(fg_bits_of[run_logn]);
      scalars.norm_bound = 32'(norm_bound_of[run_logn]);
      scalars.gs_bound = gs_bound_of[run_logn];
      feed_pos = 0;
      feed_on = 1'b1;
      for (int unsigned c = 0; c < run_count; c++) begin
        sample_candidate(c);
        settle(SETTLE_CYCLES);
        check_candidate(c, c % 2, cycles);
        reason_seen[last_reason]++;
        record(c, cycles);
        // a flush in each phase, then the same check again on the idle engine
        if (c == 0) begin
          flush_at(20, 1'b0);
          flush_at(3, last_reason != KGEN_CHECK_GRAM_SCHMIDT);
          check_candidate(c, 1, cycles);
          record(c, cycles);
          do_wipe();
        end
        // the last candidate again with gaps on the read port and context V at work
        if (c + 1 == run_count) begin
          contend  = 1'b1;
          expected = cycles;
          check_candidate(c, -1, cycles);
          check(cycles >= expected, $sformatf(
                "logn %0d: %0d cycles contended, %0d alone", run_logn, cycles, expected));
          $display("logn %0d candidate %0d contended: %0d cycles, %0d alone", run_logn, c, cycles,
                   expected);
          contend = 1'b0;
          while (v_cmd_valid || u_ntt.busy[1]) tick();
        end
        candidates++;
        settle(SETTLE_CYCLES);
      end
      // the stream of the run ends here, so sponge 0 and the sampler would be flushed
      feed_on = 1'b0;
      stream_valid = 1'b0;
      sample_flush = 1'b1;
      tick();
      sample_flush = 1'b0;
      $display("run %0d: logn %0d, %0d candidates", run, run_logn, run_count);
    end

    for (int l = 2; l <= 10; l++) begin
      for (int odd = 0; odd < 2; odd++) begin
        $display("logn %0d, start parity %0d: cycles pass %0d, gram-schmidt %0d, invertible %0d",
                 l, odd, cycles_seen[l][0][odd], cycles_seen[l][1][odd], cycles_seen[l][2][odd]);
      end
    end
    $display("candidates %0d: pass %0d, gram-schmidt %0d, invertible %0d", candidates,
             reason_seen[KGEN_CHECK_PASS], reason_seen[KGEN_CHECK_GRAM_SCHMIDT],
             reason_seen[KGEN_CHECK_INVERTIBLE]);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

endmodule
