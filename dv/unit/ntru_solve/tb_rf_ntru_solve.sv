`timescale 1ns / 1ps

module tb_rf_ntru_solve;

  import rf_pkg::*;
  import rf_ntru_pkg::*;

  localparam rf_cfg_t CFG = RF_CFG_DEFAULT;
  localparam int unsigned PIPES = CFG.fp_pipes;
  localparam int unsigned MEM_ROWS = 2 << CFG.max_logn;
  localparam int unsigned PRIMES = RF_KG_PRIME_LIMIT;
  localparam int unsigned SCHED_ROWS = 16 * (RF_LOGN_LIMIT - RF_MIN_LOGN + 1);
  localparam longint unsigned TRACE_DELAY = 3;
  localparam longint unsigned WIPE_TIMEOUT = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #1.5 clk = ~clk;

  // solver ports
  logic wipe = 1'b0;
  logic wipe_done;
  logic busy;
  logic solve_valid = 1'b0;
  logic solve_ready;
  rf_solve_cmd_t solve_cmd = '0;
  logic small_in_valid = 1'b0;
  logic small_in_ready;
  rf_small_beat_t small_in = '0;
  logic solve_done_valid;
  rf_solve_done_t solve_done;
  logic read_valid = 1'b0;
  logic read_ready;
  logic small_out_valid;
  logic small_out_ready = 1'b0;
  rf_small_beat_t small_out;
  logic prime_req_valid;
  rf_prime_req_t prime_req;
  rf_prime_t prime;
  logic sched_req_valid;
  rf_sched_req_t sched_req;
  rf_sched_t sched;
  logic pass_valid;
  logic pass_ready;
  rf_pass_cmd_t pass_cmd;
  logic pass_done_valid;
  rf_pass_done_t pass_done;
  logic f64_valid;
  logic f64_ready;
  rf_f64_beat_t f64;
  logic k_valid;
  logic k_ready;
  rf_coef_beat_t k;
  logic trace_valid;
  rf_ntru_trace_t trace;

  rf_ntru #(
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
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_cmd(pass_cmd),
      .pass_done_valid(pass_done_valid),
      .pass_done(pass_done),
      .f64_valid(f64_valid),
      .f64_ready(f64_ready),
      .f64(f64),
      .k_valid(k_valid),
      .k_ready(k_ready),
      .k(k),
      .trace_valid(trace_valid),
      .trace(trace)
  );

  // rf_fft and rf_fpu on the pass port, as the F pass arbitration connects them
  logic [PIPES-1:0] fpu_valid;
  logic [PIPES-1:0] fpu_ready;
  rf_fpu_req_t fpu_req[PIPES];
  logic [PIPES-1:0] fpu_rsp_valid;
  logic [PIPES-1:0] fpu_rsp_leaf;
  rf_fpu_rsp_t fpu_rsp[PIPES];
  logic div_valid;
  logic div_ready;
  rf_fdiv_req_t div_req;
  logic div_rsp_valid;
  rf_fdiv_rsp_t div_rsp;
  logic [PIPES-1:0] tw_req_valid;
  logic [10:0] tw_index[PIPES];
  rf_cplx_t tw_data[PIPES];
  logic region_req_valid;
  rf_region_req_t region_req;
  logic leaf_mem_ready;
  logic leaf_mem_rsp_valid;
  rf_cplx_t leaf_mem_rsp;
  logic coef_in_ready;
  logic [PIPES-1:0] leaf_ready;
  rf_fpu_req_t leaf_req[PIPES];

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
      .pass_valid(fpu_valid),
      .pass_ready(fpu_ready),
      .pass_req(fpu_req),
      .rsp_valid(fpu_rsp_valid),
      .rsp_leaf(fpu_rsp_leaf),
      .rsp(fpu_rsp),
      .div_valid(div_valid),
      .div_ready(div_ready),
      .div_req(div_req),
      .div_rsp_valid(div_rsp_valid),
      .div_rsp(div_rsp),
      .tw_req_valid(tw_req_valid),
      .tw_index(tw_index),
      .tw_data(tw_data),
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
      .coef_in_valid(1'b0),
      .coef_in_ready(coef_in_ready),
      .coef_in('0),
      .coef_out_valid(k_valid),
      .coef_out_ready(k_ready),
      .coef_out(k),
      .f64_in_valid(f64_valid),
      .f64_in_ready(f64_ready),
      .f64_in(f64)
  );

  always_comb begin
    for (int p = 0; p < PIPES; p++) leaf_req[p] = '{op: RF_FPU_PASS, tag: 16'hffff, default: '0};
  end

  rf_fpu #(
      .CFG(CFG)
  ) u_fpu (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .pass_valid(fpu_valid),
      .pass_ready(fpu_ready),
      .pass_req(fpu_req),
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

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned now = 0;

  always_ff @(posedge clk) now <= now + 1;

  int unsigned error_lines = 40;

  function automatic void fail(string what);
    errors++;
    if (errors <= error_lines) $display("ERROR %s", what);
  endfunction

  // rf_const model: every read returns its row two cycles after the request, and
  // nothing is defined in the cycles between reads
  rf_prime_t prime_table[PRIMES];
  rf_sched_t sched_table[SCHED_ROWS];
  rf_cplx_t twiddle_table[1024];
  int unsigned solve_logn = RF_MIN_LOGN;
  rf_prime_t prime_q;
  rf_sched_t sched_q;
  rf_cplx_t tw_q[PIPES];
  int unsigned prime_reads = 0;
  int unsigned sched_reads = 0;

  always @(posedge clk) begin
    prime_q <= '1;
    sched_q <= '1;
    if (prime_req_valid) begin
      prime_reads++;
      if (int'(prime_req.index) >= PRIMES) fail($sformatf("prime %0d requested", prime_req.index));
      else prime_q <= prime_table[prime_req.index];
    end
    if (sched_req_valid) begin
      sched_reads++;
      if (int'(sched_req.depth) > solve_logn) begin
        fail($sformatf("schedule depth %0d requested at logn %0d", sched_req.depth, solve_logn));
      end else begin
        sched_q <= sched_table[16*(solve_logn-RF_MIN_LOGN)+int'(sched_req.depth)];
      end
    end
    prime <= prime_q;
    sched <= sched_q;
  end

  always @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      tw_q[p] <= tw_req_valid[p] ? twiddle_table[tw_index[p][9:0]] : '1;
      tw_data[p] <= tw_q[p];
    end
  end

  always @(posedge clk) begin
    if (rst_n && region_req_valid) fail("rf_fft reached for the key region during a solve");
  end

  // backdoor read of the solver memory
  function automatic row_t mem_row(int unsigned row);
    int unsigned odd = 0;
    int unsigned even = 0;
    int unsigned index;
    for (int unsigned bit_index = 0; bit_index < ROW_ADDR_W; bit_index++) begin
      if (row[bit_index]) begin
        if (bit_index % 2 == 1) odd ^= 1;
        else even ^= 1;
      end
    end
    index = (row % MEM_ROWS) >> 2;
    unique case (2 * odd + even)
      0: return row_t'(dut.u_core.u_mem.g_bank[0].u_bank.g_flops.array[index]);
      1: return row_t'(dut.u_core.u_mem.g_bank[1].u_bank.g_flops.array[index]);
      2: return row_t'(dut.u_core.u_mem.g_bank[2].u_bank.g_flops.array[index]);
      default: return row_t'(dut.u_core.u_mem.g_bank[3].u_bank.g_flops.array[index]);
    endcase
  endfunction

  // word of plane i of a polynomial of degree m based at a row, in the data layout
  function automatic word_t mem_word(int unsigned base, int unsigned plane, int unsigned coef,
                                     int unsigned degree);
    int unsigned plane_rows;
    row_t value;
    plane_rows = (degree >= 4) ? degree / 4 : 1;
    value = mem_row(base + plane * plane_rows + coef / 4);
    return value[coef%4];
  endfunction

  // expected values of one solve
  class expect_c;
    int kind;
    int depth;
    int step;
    int words;
    int degree;
    bit centered;
    int optional;
    word_t values[];
  endclass

  int case_logn;
  int case_result;
  int case_tag;
  string case_label;
  int f_in[];
  int g_in[];
  int key_out[];
  bit key_given;
  expect_c fg_expect[RF_LOGN_LIMIT+1];
  expect_c events[$];
  bit fg_seen[RF_LOGN_LIMIT+1];
  int unsigned traces_checked = 0;
  int unsigned traces_case = 0;
  bit solving = 1'b0;
  bit verbose = 1'b0;

  function automatic string kind_name(int kind);
    unique case (kind)
      int'(TRACE_FG): return "FG";
      int'(TRACE_FG_TOP): return "FG_TOP";
      int'(TRACE_LIFT): return "LIFT";
      int'(TRACE_K): return "K";
      default: return "STEP";
    endcase
  endfunction

  function automatic string poly_name(int kind, int unsigned poly);
    if (kind == int'(TRACE_K)) return "k";
    if (kind == int'(TRACE_FG)) return (poly == 0) ? "f" : "g";
    return (poly == 0) ? "F" : "G";
  endfunction

  function automatic void compare(expect_c expected, rf_ntru_trace_t seen);
    int unsigned bad = 0;
    int unsigned polys;
    int unsigned index = 0;
    word_t mask;
    word_t value;
    string where;
    where = $sformatf("case %0d logn %0d %s depth %0d step %0d", traces_case, case_logn,
                      kind_name(expected.kind), expected.depth, expected.step);
    checks++;
    if (int'(seen.words) != expected.words) begin
      fail($sformatf("%s: %0d words traced, expected %0d", where, seen.words, expected.words));
      return;
    end
    if (expected.kind == int'(TRACE_K) && seen.base_f != seen.base_g) begin
      fail($sformatf("%s: base_f %0d and base_g %0d differ", where, seen.base_f, seen.base_g));
    end
    polys = (expected.kind == int'(TRACE_K)) ? 1 : 2;
    mask  = expected.centered ? 32'hffff_ffff : 32'h7fff_ffff;
    for (int unsigned poly = 0; poly < polys; poly++) begin
      for (int unsigned plane = 0; plane < expected.words; plane++) begin
        for (int unsigned coef = 0; coef < expected.degree; coef++) begin
          value = mem_word((poly == 0) ? seen.base_f : seen.base_g, plane, coef, expected.degree);
          if (((value ^ expected.values[index]) & mask) != 0) begin
            bad++;
            if (bad <= 4) begin
              fail($sformatf("%s: %s word %0d of coefficient %0d is %08x, expected %08x", where,
                             poly_name(expected.kind, poly), plane, coef, value, expected.values[index]));
            end
          end
          index++;
        end
      end
    end
    if (bad > 4) fail($sformatf("%s: %0d words differ", where, bad));
  endfunction

  // solve phases, timed from the trace
  longint unsigned intake_end;
  longint unsigned last_mark;
  string phase_names[$];
  longint unsigned phase_cycles[$];

  function automatic void phase(string name, longint unsigned at);
    phase_names.push_back(name);
    phase_cycles.push_back(at - last_mark);
    last_mark = at;
  endfunction

  function automatic void check_trace(rf_ntru_trace_t seen, longint unsigned at);
    expect_c expected;
    traces_checked++;
    if (verbose) begin
      $display("%0d: trace %s depth %0d step %0d words %0d at rows %0d and %0d", at - intake_end,
               kind_name(int'(seen.kind)), seen.depth, seen.step, seen.words, seen.base_f, seen.base_g);
    end
    if (!solving) begin
      fail($sformatf("trace pulse of kind %0d outside a solve", seen.kind));
      return;
    end
    if (seen.kind == TRACE_FG) begin
      if (int'(seen.depth) > case_logn || fg_expect[seen.depth] == null) begin
        fail($sformatf("case %0d: f, g traced at depth %0d, which the model does not form", traces_case,
                       seen.depth));
        return;
      end
      compare(fg_expect[seen.depth], seen);
      if (int'(seen.depth) == case_logn && !fg_seen[case_logn]) phase("descent", at);
      fg_seen[seen.depth] = 1'b1;
      return;
    end
    if (events.size() == 0) begin
      fail($sformatf("case %0d: %s of depth %0d step %0d traced after the last value of the model",
                     traces_case, kind_name(int'(seen.kind)), seen.depth, seen.step));
      return;
    end
    expected = events.pop_front();
    if (int'(seen.kind) != expected.kind || int'(seen.depth) != expected.depth ||
        int'(seen.step) != expected.step) begin
      fail($sformatf("case %0d: %s depth %0d step %0d traced where the model forms %s depth %0d step %0d",
                     traces_case, kind_name(int'(seen.kind)), seen.depth, seen.step,
                     kind_name(expected.kind), expected.depth, expected.step));
      events.delete();
      return;
    end
    if (expected.optional == 2) return;
    compare(expected, seen);
    unique case (expected.kind)
      int'(TRACE_FG_TOP): begin
        for (int d = 1; d <= case_logn; d++) begin
          if (!fg_seen[d]) fail($sformatf("case %0d: F, G of depth logn before f, g of depth %0d",
                                          traces_case, d));
        end
        phase("gcd", at);
      end
      int'(TRACE_LIFT): phase($sformatf("lift_%0d", expected.depth), at);
      int'(TRACE_STEP): begin
        if (expected.step + 1 == int'(sched_table[16*(case_logn-RF_MIN_LOGN)+expected.depth].steps)) begin
          phase($sformatf("reduce_%0d", expected.depth), at);
        end
      end
      default: ;
    endcase
  endfunction

  // read the memory a few cycles after each pulse, once the writes are in the array
  rf_ntru_trace_t trace_queue[$];
  longint unsigned trace_due[$];

  always @(posedge clk) begin
    if (rst_n && trace_valid) begin
      trace_queue.push_back(trace);
      trace_due.push_back(now + TRACE_DELAY);
    end
    while (trace_due.size() != 0 && trace_due[0] <= now) begin
      check_trace(trace_queue.pop_front(), trace_due.pop_front() - TRACE_DELAY);
    end
  end

  // protocol monitors
  int unsigned done_pulses = 0;
  int unsigned wipe_pulses = 0;
  longint unsigned wipe_done_at;
  rf_solve_done_t done_seen;
  longint unsigned done_at;
  logic out_held = 1'b0;
  rf_small_beat_t out_last;

  always @(posedge clk) begin
    if (rst_n && solve_done_valid) begin
      done_pulses++;
      done_seen <= solve_done;
      done_at <= now;
      if (!solving) fail("solve done outside a solve");
    end
    if (rst_n && wipe_done) begin
      wipe_pulses++;
      wipe_done_at = now;
    end
    if (rst_n && solve_ready && busy) fail("solve ready while busy");
    if (rst_n && out_held && small_out != out_last) fail("small_out changed while held");
    out_held <= rst_n && small_out_valid && !small_out_ready;
    out_last <= small_out;
  end

  // stimulus, driven between the edges
  int unsigned stall_percent = 20;

  task automatic send_solve(int logn, int tag);
    @(negedge clk);
    solve_cmd.logn = 4'(logn);
    solve_cmd.tag = 8'(tag);
    solve_valid = 1'b1;
    do @(posedge clk); while (!solve_ready);
    @(negedge clk);
    solve_valid = 1'b0;
  endtask

  task automatic send_small();
    int total;
    int n;
    n = f_in.size();
    total = 2 * n;
    for (int i = 0; i < total; i++) begin
      @(negedge clk);
      while ($urandom_range(99) < stall_percent) begin
        small_in_valid = 1'b0;
        @(negedge clk);
      end
      small_in.value = RF_COEF_W'((i < n) ? f_in[i] : g_in[i-n]);
      small_in.last = (i == total - 1);
      small_in_valid = 1'b1;
      do @(posedge clk); while (!small_in_ready);
    end
    intake_end = now;
    last_mark = now;
    @(negedge clk);
    small_in_valid = 1'b0;
  endtask

  task automatic read_key(int pass);
    int got = 0;
    int total;
    longint unsigned limit;
    total = key_out.size();
    @(negedge clk);
    read_valid = 1'b1;
    do @(posedge clk); while (!read_ready);
    @(negedge clk);
    read_valid = 1'b0;
    limit = now + 100 * total + 1000;
    while (got < total && now < limit) begin
      small_out_ready = $urandom_range(99) >= stall_percent;
      @(posedge clk);
      if (small_out_valid && small_out_ready) begin
        checks++;
        if (small_out.value !== RF_COEF_W'(key_out[got]) || small_out.last !== (got == total - 1)) begin
          fail($sformatf("case %0d read %0d: %s[%0d] is %0d last %0b, expected %0d", traces_case, pass,
                         (got < total / 2) ? "F" : "G", got % (total / 2), $signed(small_out.value),
                         small_out.last, key_out[got]));
        end
        got++;
      end
      @(negedge clk);
    end
    small_out_ready = 1'b0;
    if (got < total) fail($sformatf("case %0d read %0d: %0d of %0d coefficients", traces_case, pass, got, total));
    repeat (20) begin
      @(posedge clk);
      if (small_out_valid) begin
        fail($sformatf("case %0d read %0d: coefficient beyond G", traces_case, pass));
        break;
      end
    end
  endtask

  // every row of the solver memory reads zero once wipe_done has pulsed
  longint unsigned wipe_cycles[$];

  task automatic run_wipe();
    longint unsigned start;
    int unsigned pulses_before;
    int unsigned nonzero = 0;
    pulses_before = wipe_pulses;
    @(negedge clk);
    wipe  = 1'b1;
    start = now;
    @(negedge clk);
    wipe = 1'b0;
    while (wipe_pulses == pulses_before && now < start + WIPE_TIMEOUT) @(negedge clk);
    if (wipe_pulses == pulses_before) begin
      fail("no wipe_done");
      return;
    end
    wipe_cycles.push_back(wipe_done_at - start);
    repeat (TRACE_DELAY) @(posedge clk);
    for (int unsigned r = 0; r < MEM_ROWS; r++) if (mem_row(r) != '0) nonzero++;
    checks++;
    if (nonzero != 0) fail($sformatf("%0d rows of the solver memory hold a value after the wipe", nonzero));
  endtask

  // case file
  int fd;

  function automatic expect_c read_values(int words, int degree, int polys);
    expect_c e;
    e = new;
    e.words  = words;
    e.degree = degree;
    e.values = new[words * degree * polys];
    foreach (e.values[i]) void'($fscanf(fd, "%h", e.values[i]));
    return e;
  endfunction

  function automatic bit read_case();
    string word;
    int number;
    int depth;
    int words;
    int degree;
    int optional;
    int kind;
    int step;
    int centered;
    expect_c e;
    events.delete();
    foreach (fg_expect[d]) fg_expect[d] = null;
    key_given = 1'b0;
    if ($fscanf(fd, "%s", word) != 1 || word == "end") return 1'b0;
    if (word != "case") begin
      fail({"case file: ", word, " where a case starts"});
      return 1'b0;
    end
    void'($fscanf(fd, "%d %d %d %d %s", number, case_logn, case_result, case_tag, case_label));
    traces_case = number;
    forever begin
      if ($fscanf(fd, "%s", word) != 1) begin
        fail("case file ends inside a case");
        return 1'b0;
      end
      if (word == "endcase") break;
      if (word == "f" || word == "g") begin
        int values[];
        values = new[1 << case_logn];
        foreach (values[i]) void'($fscanf(fd, "%d", values[i]));
        if (word == "f") f_in = values;
        else g_in = values;
      end else if (word == "fg") begin
        void'($fscanf(fd, "%d %d %d %d", depth, words, degree, optional));
        e = read_values(words, degree, 2);
        e.kind = int'(TRACE_FG);
        e.depth = depth;
        e.step = 0;
        e.centered = 1'b1;
        e.optional = optional;
        fg_expect[depth] = e;
      end else if (word == "event") begin
        void'($fscanf(fd, "%d %d %d %d %d %d %d", kind, depth, step, words, degree, centered, optional));
        e = read_values(words, degree, (kind == int'(TRACE_K)) ? 1 : 2);
        e.kind = kind;
        e.depth = depth;
        e.step = step;
        e.centered = centered[0];
        e.optional = optional;
        events.push_back(e);
      end else if (word == "key") begin
        key_out = new[2 << case_logn];
        foreach (key_out[i]) void'($fscanf(fd, "%d", key_out[i]));
        key_given = 1'b1;
      end else begin
        fail({"case file: unknown word ", word});
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // documented cycle counts and the counts seen, per logn and phase
  longint unsigned documented[string];
  longint unsigned seen_first[string];
  longint unsigned seen_min[string];
  longint unsigned seen_max[string];
  int unsigned seen_count[string];
  string seen_order[$];
  int seen_order_logn[$];
  string seen_order_name[$];
  int unsigned solves[RF_LOGN_LIMIT+1];
  bit flushed[RF_LOGN_LIMIT+1];

  task automatic read_cycles(string path);
    int cycles_fd;
    int logn;
    string name;
    longint unsigned cycles;
    cycles_fd = $fopen(path, "r");
    if (cycles_fd == 0) begin
      fail({"no cycle file ", path});
      return;
    end
    forever begin
      if ($fscanf(cycles_fd, "%s", name) != 1) begin
        fail("cycle file ends without end");
        break;
      end
      if (name == "end") break;
      logn = name.atoi();
      void'($fscanf(cycles_fd, "%s %d", name, cycles));
      documented[$sformatf("%0d %s", logn, name)] = cycles;
    end
    $fclose(cycles_fd);
  endtask

  // a lift below the first runs from the last step of the depth above, and the controller
  // gives its count as a sum of its own cycle functions
  function automatic bit formula_lift(string name, output longint unsigned cycles);
    int depth;
    if (name.substr(0, 4) != "lift_") return 1'b0;
    depth = name.substr(5, name.len() - 1).atoi();
    if (depth >= case_logn - 1) return 1'b0;
    cycles = 4 + rf_ntru_solve_pkg::move_cycles(case_logn, depth) +
        rf_ntru_solve_pkg::descent_cycles(case_logn, depth) +
        rf_ntru_solve_pkg::lift_cycles(case_logn, depth);
    return 1'b1;
  endfunction

  // the descent and a solve that ends at the gcd carry 1 or 2 alignment cycles beyond their
  // documented counts, and the whole solve is compared without them
  longint unsigned alignment;

  function automatic bit aligned(string name);
    return name == "descent" || name == "gcd_end";
  endfunction

  function automatic void record(string name, longint unsigned cycles);
    string key;
    longint unsigned formula;
    longint unsigned compared;
    key = $sformatf("%0d %s", case_logn, name);
    if (!documented.exists(key) && formula_lift(name, formula)) documented[key] = formula;
    if (name == "descent" || name == "gcd_end") alignment = 0;
    if (aligned(name) && documented.exists(key) && cycles > documented[key]) begin
      alignment = cycles - documented[key];
    end
    compared = (name == "solve") ? cycles - alignment : cycles;
    if (!seen_count.exists(key)) begin
      seen_count[key] = 0;
      seen_first[key] = compared;
      seen_min[key] = cycles;
      seen_max[key] = cycles;
      seen_order.push_back(key);
      seen_order_logn.push_back(case_logn);
      seen_order_name.push_back(name);
    end
    seen_count[key]++;
    if (cycles < seen_min[key]) seen_min[key] = cycles;
    if (cycles > seen_max[key]) seen_max[key] = cycles;
    if (!aligned(name) && compared != seen_first[key]) begin
      fail($sformatf("case %0d: %s took %0d cycles, %0d in an earlier solve of logn %0d%s", traces_case,
                     name, compared, seen_first[key], case_logn,
                     (name == "solve") ? " (without the alignment)" : ""));
    end
    checks++;
    if (!documented.exists(key)) begin
      // rf_ntru_babai states no count for a whole depth, so only its repeat is checked
      if (name.substr(0, 5) != "reduce" && name != "solve") begin
        fail($sformatf("logn %0d %s: no documented cycle count", case_logn, name));
      end
    end else if (aligned(name)) begin
      if (cycles < documented[key] + 1 || cycles > documented[key] + 2) begin
        fail($sformatf("case %0d: %s took %0d cycles, documented %0d and 1 or 2 alignment cycles", traces_case,
                       name, cycles, documented[key]));
      end
    end else if (documented[key] != cycles) begin
      fail($sformatf("case %0d: %s took %0d cycles, documented %0d", traces_case, name, cycles,
                     documented[key]));
    end
  endfunction

  // a flush abandons the solve: the solver is idle in the next cycle and raises no done,
  // request, stream beat or trace pulse after the flush cycle
  task automatic run_flushed(int unsigned delay);
    int unsigned pulses_before;
    expect_c kept[$];
    kept = events;
    pulses_before = done_pulses;
    solve_logn = case_logn;
    solving = 1'b1;
    send_solve(case_logn, case_tag);
    send_small();
    repeat (delay) @(negedge clk);
    checks++;
    if (done_pulses != pulses_before) begin
      fail($sformatf("case %0d: solve done within %0d cycles, before the flush", traces_case, delay));
    end
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    if (busy || !solve_ready) fail($sformatf("case %0d: not idle in the cycle after a flush", traces_case));
    for (int c = 0; c < 40; c++) begin
      if (solve_done_valid || prime_req_valid || sched_req_valid || pass_valid || f64_valid ||
          trace_valid || small_out_valid || wipe_done) begin
        fail($sformatf("case %0d: output %0d cycles after a flush", traces_case, c + 1));
        break;
      end
      @(negedge clk);
    end
    repeat (2 * TRACE_DELAY) @(negedge clk);
    trace_queue.delete();
    trace_due.delete();
    events = kept;
    solving = 1'b0;
    $display("case %0d logn %0d: flushed %0d cycles after the last beat of g", traces_case, case_logn,
             delay);
    run_wipe();
  endtask

  task automatic run_case(longint unsigned timeout);
    longint unsigned limit;
    int unsigned pulses_before;
    bit missing;
    phase_names.delete();
    phase_cycles.delete();
    foreach (fg_seen[d]) fg_seen[d] = 1'b0;
    pulses_before = done_pulses;
    solve_logn = case_logn;
    solving = 1'b1;
    send_solve(case_logn, case_tag);
    send_small();
    limit = now + timeout;
    while (done_pulses == pulses_before && now < limit) @(negedge clk);
    if (done_pulses == pulses_before) begin
      fail($sformatf("case %0d %s: no solve done in %0d cycles", traces_case, case_label, timeout));
      solving = 1'b0;
      return;
    end
    repeat (2 * TRACE_DELAY) @(negedge clk);
    solving = 1'b0;
    if (done_pulses != pulses_before + 1) fail($sformatf("case %0d: %0d done pulses", traces_case, done_pulses - pulses_before));
    checks++;
    if (int'(done_seen.result) != case_result || int'(done_seen.tag) != case_tag) begin
      fail($sformatf("case %0d %s: result %0d tag %0d, expected result %0d tag %0d", traces_case,
                     case_label, done_seen.result, done_seen.tag, case_result, case_tag));
    end
    for (int d = 1; d <= case_logn; d++) begin
      if (fg_expect[d] != null && !fg_seen[d] && fg_expect[d].optional == 0) begin
        fail($sformatf("case %0d: f, g of depth %0d never traced", traces_case, d));
      end
    end
    missing = 1'b0;
    foreach (events[i]) begin
      if (events[i].optional == 0 && !missing) begin
        fail($sformatf("case %0d: %0d values of the model never traced, the first %s depth %0d step %0d",
                       traces_case, events.size(), kind_name(events[i].kind), events[i].depth,
                       events[i].step));
        missing = 1'b1;
      end
    end
    events.delete();

    // phases are fixed only while the solve goes on, so the one cut short by a rejection is left out
    if (case_result == int'(RF_SOLVE_OK) || case_result == int'(RF_SOLVE_RANGE)) begin
      phase("final", done_at);
      phase_names.push_back("solve");
      phase_cycles.push_back(done_at - intake_end);
    end else if (case_result == int'(RF_SOLVE_GCD)) begin
      phase_names.push_back("gcd_end");
      phase_cycles.push_back(done_at - intake_end);
    end
    solves[case_logn]++;
    foreach (phase_names[i]) record(phase_names[i], phase_cycles[i]);
    $display("case %0d logn %0d %s: result %0d after %0d cycles", traces_case, case_logn, case_label,
             done_seen.result, done_at - intake_end);

    if (case_result == int'(RF_SOLVE_OK)) begin
      if (!key_given) fail($sformatf("case %0d: no key in the case file", traces_case));
      else begin
        read_key(1);
        read_key(2);
      end
    end
    run_wipe();
  endtask

  initial begin
    string dir;
    longint unsigned timeout;
    int cases;
    int only_logn;
    timeout = 20_000_000;
    cases = 0;
    if (!$value$plusargs("cases=%s", dir)) dir = ".";
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("stall=%d", stall_percent));
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("errors=%d", error_lines));
    // +logn=d runs only the cases of that logn
    if (!$value$plusargs("logn=%d", only_logn)) only_logn = 0;
    $readmemh({dir, "/primes.hex"}, prime_table);
    $readmemh({dir, "/sched.hex"}, sched_table);
    $readmemh({dir, "/twiddles.hex"}, twiddle_table);
    if ($isunknown(prime_table[PRIMES-1]) || $isunknown(sched_table[SCHED_ROWS-1]) ||
        twiddle_table[0] !== '{re: 64'h3ff0_0000_0000_0000, im: 64'h0} || $isunknown(twiddle_table[1023])) begin
      $fatal(1, "TEST FAILED: constant files missing or short in %s", dir);
    end
    read_cycles({dir, "/cycles.txt"});
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no case file in %s", dir);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    run_wipe();
    while (read_case()) begin
      if (only_logn != 0 && case_logn != only_logn) continue;
      if (!flushed[case_logn]) begin
        run_flushed($urandom_range(400, 1));
        flushed[case_logn] = 1'b1;
      end
      run_case(timeout);
      cases++;
    end
    $fclose(fd);

    $display("per logn: solves, then cycles of each phase (min and max over the solves)");
    for (int logn = RF_MIN_LOGN; logn <= RF_LOGN_LIMIT; logn++) begin
      string line;
      if (solves[logn] == 0) continue;
      line = $sformatf("logn %0d: %0d solves", logn, solves[logn]);
      foreach (seen_order[i]) begin
        if (seen_order_logn[i] != logn) continue;
        line = {line, $sformatf(", %s %0d", seen_order_name[i], seen_min[seen_order[i]])};
        if (seen_max[seen_order[i]] != seen_min[seen_order[i]]) begin
          line = {line, $sformatf("-%0d", seen_max[seen_order[i]])};
        end
      end
      $display("%s", line);
    end
    foreach (wipe_cycles[i]) begin
      if (wipe_cycles[i] != wipe_cycles[0]) fail($sformatf("wipe %0d took %0d cycles, the first %0d", i,
                                                           wipe_cycles[i], wipe_cycles[0]));
    end
    if (wipe_cycles.size() != 0) begin
      $display("wipe: %0d cycles from the wipe cycle to wipe_done", wipe_cycles[0]);
      checks++;
      if (!documented.exists("0 wipe")) fail("wipe: no documented cycle count");
      else if (wipe_cycles[0] != documented["0 wipe"]) begin
        fail($sformatf("wipe took %0d cycles, documented %0d", wipe_cycles[0], documented["0 wipe"]));
      end
    end
    $display("%0d cases, %0d trace pulses, %0d checks, %0d prime and %0d schedule reads, %0d errors", cases,
             traces_checked, checks, prime_reads, sched_reads, errors);
    if (errors != 0 || cases == 0 || checks == 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
