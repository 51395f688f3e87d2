module tb_rf_ntru_babai;

  import rf_pkg::*;
  import rf_ntru_pkg::*;

  localparam rf_cfg_t CFG = RF_CFG_DEFAULT;
  localparam int unsigned ROWS = 2 << CFG.max_logn;
  localparam int unsigned TIMEOUT = 20_000_000;
  localparam int unsigned APPROX_TAIL = 4;
  localparam int unsigned LOAD_TAIL = 6;
  localparam int unsigned STORE_TAIL = 4;
  localparam int unsigned PIPE_PASS = 20;
  localparam int unsigned PASS_QUEUE = 3;
  localparam int unsigned STEP_OWN = 13;
  localparam int unsigned PROLOGUE_OWN = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = !clk;

  int unsigned now = 0;
  always_ff @(posedge clk) now <= now + 1;

  int errors = 0;
  int checks = 0;
  // percent of cycles in which a stand-in holds back: pass_ready, row_ready and the factor beats
  int unsigned stall_percent = 0;
  logic stall_pass = 1'b0;
  logic stall_row = 1'b0;
  logic stall_k = 1'b0;

  always @(negedge clk) begin
    stall_pass <= $urandom_range(99) < stall_percent;
    stall_row <= $urandom_range(99) < stall_percent;
    stall_k <= $urandom_range(99) < stall_percent;
  end

  // expected exchanges of one case, read from its script

  class rows_c;
    int unsigned base;
    row_t rows[$];
    row_t mask = '1;
  endclass

  class core_op_c;
    rf_ntru_op_e op;
    int unsigned logm;
    int unsigned y;
    int unsigned a;
    int unsigned b;
    int unsigned words;
    int unsigned words2;
    int unsigned shift;
    int unsigned bits;
    bit size;
    logic [63:0] values[$];
    rows_c result;
  endclass

  class pass_c;
    rf_pass_op_e op;
    int unsigned logm;
    int unsigned a;
    int unsigned b;
    int unsigned y;
    logic [63:0] scalar;
    bit flag;
    logic [31:0] k[$];
  endclass

  class trace_c;
    rf_ntru_trace_e kind;
    int unsigned depth;
    int unsigned step;
    int unsigned base_f;
    int unsigned base_g;
    int unsigned words;
    rows_c check[$];
  endclass

  core_op_c core_expect[$];
  pass_c pass_expect[$];
  trace_c trace_expect[$];
  rows_c loads[$];
  rows_c pending_checks[$];
  rf_ntru_reduce_t start_cmd;
  int unsigned done_result;
  int unsigned done_words;

  // device under test

  logic start_valid = 1'b0;
  logic start_ready;
  rf_ntru_reduce_t start;
  logic done_valid;
  rf_ntru_reduce_done_t done;
  logic core_cmd_valid;
  logic core_cmd_ready;
  rf_ntru_cmd_t core_cmd;
  logic core_done_valid;
  rf_ntru_done_t core_done;
  logic row_valid;
  logic row_ready;
  logic row_write;
  row_addr_t row_addr;
  row_t row_wdata;
  logic row_rvalid;
  row_t row_rdata;
  logic pass_valid;
  logic pass_ready;
  rf_pass_cmd_t pass_cmd;
  logic pass_done_valid;
  rf_pass_done_t pass_done;
  logic k_valid;
  logic k_ready;
  rf_coef_beat_t k;
  logic trace_valid;
  rf_ntru_trace_t trace;

  rf_ntru_babai #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start(start),
      .done_valid(done_valid),
      .done(done),
      .core_cmd_valid(core_cmd_valid),
      .core_cmd_ready(core_cmd_ready),
      .core_cmd(core_cmd),
      .core_done_valid(core_done_valid),
      .core_done(core_done),
      .row_valid(row_valid),
      .row_ready(row_ready),
      .row_write(row_write),
      .row_addr(row_addr),
      .row_wdata(row_wdata),
      .row_rvalid(row_rvalid),
      .row_rdata(row_rdata),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_cmd(pass_cmd),
      .pass_done_valid(pass_done_valid),
      .pass_done(pass_done),
      .k_valid(k_valid),
      .k_ready(k_ready),
      .k(k),
      .trace_valid(trace_valid),
      .trace(trace)
  );

  // observers of the exchanges, against the script

  core_op_c core_inflight[$];
  pass_c pass_inflight[$];
  logic [31:0] k_values[$];
  logic [63:0] load_values[$];
  int unsigned beat_count = 0;
  int unsigned prologue_end;
  logic f64_valid;
  logic f64_ready;
  rf_f64_beat_t f64;

  function automatic void check_core(core_op_c e, rf_ntru_cmd_t c);
    checks++;
    if (c.op !== e.op || 32'(c.logn) != e.logm || 32'(c.a) != e.a ||
        32'(c.words) != e.words ||
        (e.op == NTRU_MSUB && (32'(c.y) != e.y || 32'(c.b) != e.b || 32'(c.words2) != e.words2 ||
                               32'(c.shift) != e.shift || 32'(c.bits) != e.bits))) begin
      $display(
          "ERROR core command %s logn %0d a %0d b %0d y %0d words %0d words2 %0d shift %0d bits %0d",
          c.op.name(), c.logn, c.a, c.b, c.y, c.words, c.words2, c.shift, c.bits);
      $display(
          "      expected %s logn %0d a %0d b %0d y %0d words %0d words2 %0d shift %0d bits %0d",
          e.op.name(), e.logm, e.a, e.b, e.y, e.words, e.words2, e.shift, e.bits);
      errors++;
    end
  endfunction

  function automatic void check_pass(pass_c e, rf_pass_cmd_t c);
    checks++;
    if (c.op !== e.op || 32'(c.logn) != e.logm || 32'(c.a) != e.a || 32'(c.y0) != e.y ||
        ((e.op inside {RF_PASS_NORM2, RF_PASS_CMULJ, RF_PASS_ADD, RF_PASS_VSCALE}) &&
         32'(c.b) != e.b) ||
        ((e.op inside {RF_PASS_RDIV, RF_PASS_STORE_K}) && c.scalar !== e.scalar) ||
        c.src_a != RF_SRC_WORK || c.src_b != RF_SRC_WORK || c.dst_sel != RF_SRC_WORK) begin
      $display("ERROR pass %s logn %0d a %0d b %0d y0 %0d scalar %h", c.op.name(), c.logn, c.a,
               c.b, c.y0, c.scalar);
      $display("      expected %s logn %0d a %0d b %0d y0 %0d scalar %h", e.op.name(), e.logm, e.a,
               e.b, e.y, e.scalar);
      errors++;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (core_cmd_valid && core_cmd_ready) begin
      core_op_c e;
      if (core_expect.size() == 0) begin
        $display("ERROR core command %s without an expected one", core_cmd.op.name());
        errors++;
        e = new();
        e.op = core_cmd.op;
      end else begin
        e = core_expect.pop_front();
        check_core(e, core_cmd);
      end
      core_inflight.push_back(e);
    end
    if (pass_valid && pass_ready) begin
      pass_c e;
      if (pass_expect.size() == 0) begin
        $display("ERROR pass %s without an expected one", pass_cmd.op.name());
        errors++;
        e = new();
        e.op = pass_cmd.op;
        e.logm = 32'(pass_cmd.logn);
      end else begin
        e = pass_expect.pop_front();
        check_pass(e, pass_cmd);
      end
      pass_inflight.push_back(e);
      foreach (e.k[i]) k_values.push_back(e.k[i]);
    end
    if (pass_done_valid) begin
      checks++;
      if (pass_inflight.size() == 0) begin
        $display("ERROR pass completion without a pass");
        errors++;
      end else begin
        pass_c e;
        e = pass_inflight.pop_front();
        if (pass_done.flag !== e.flag) begin
          $display("ERROR pass %s flag %b, expected %b", e.op.name(), pass_done.flag, e.flag);
          errors++;
        end
        if (e.op == RF_PASS_RDIV) begin
          prologue_end = now;
          step_start <= now;
        end
      end
    end
    if (f64_valid && f64_ready) begin
      checks++;
      if (load_values.size() == 0 || f64.value !== load_values[0]) begin
        if (errors < 20) begin
          $display("ERROR approximation %0d seen %h expected %h", beat_count, f64.value,
                   (load_values.size() != 0) ? load_values[0] : 64'hx);
        end
        errors++;
      end
      if (load_values.size() != 0) void'(load_values.pop_front());
      beat_count <= beat_count + 1;
    end
    if (k_valid && k_ready) begin
      checks++;
      if (k_values.size() == 0 || k.value !== k_values[0]) begin
        if (errors < 20) begin
          $display("ERROR factor seen %h expected %h", k.value,
                   (k_values.size() != 0) ? k_values[0] : 32'hx);
        end
        errors++;
      end
      if (k_values.size() != 0) void'(k_values.pop_front());
    end
  end

  row_t mem[ROWS];
  logic loading = 1'b0;
  logic load_valid = 1'b0;
  row_addr_t load_addr;
  row_t load_data;

`ifndef BABAI_UNITS
  // stand-in of the op engine: its memory and row port, and APPROX and MSUB from the script

  logic core_busy = 1'b0;
  core_op_c core_now;
  int unsigned core_elapsed;
  int unsigned core_latency;
  int unsigned beat_index;

  assign core_cmd_ready = !core_busy;
  assign row_ready = !core_busy && !core_cmd_valid && !stall_row;
  assign row_rvalid = 1'b0;
  assign row_rdata = '0;

  function automatic row_t read_row(int unsigned r);
    return mem[r];
  endfunction

  always_ff @(posedge clk) begin
    core_done_valid <= 1'b0;
    if (row_valid && row_ready && row_write) mem[row_addr] <= row_wdata;
    if (flush) begin
      core_busy <= 1'b0;
    end else if (core_cmd_valid && core_cmd_ready) begin
      core_now = core_inflight[$];
      core_latency <= op_cycles(
          core_cmd.op,
          32'(core_cmd.logn),
          32'(core_cmd.words),
          32'(core_cmd.words2),
          32'(core_cmd.shift)
      );
      core_elapsed <= 1;
      beat_index <= 0;
      core_busy <= 1'b1;
    end else if (core_busy) begin
      core_elapsed <= core_elapsed + 1;
      if (core_elapsed + 1 == core_latency) begin
        core_busy <= 1'b0;
        core_done_valid <= 1'b1;
        core_done.op <= core_now.op;
        core_done.size <= 1'b0;
        if (core_now.op == NTRU_APPROX && beat_index != core_now.values.size()) begin
          $display("ERROR approximation stream stalled, %0d of %0d beats at the end", beat_index,
                   core_now.values.size());
          errors++;
        end
        if (core_now.op == NTRU_MSUB) begin
          core_done.size <= core_now.size;
          if (core_now.result != null) begin
            for (int r = 0; r < core_now.result.rows.size(); r++) begin
              mem[core_now.result.base+r] <= core_now.result.rows[r];
            end
          end
        end
        void'(core_inflight.pop_front());
      end
    end
    if (f64_valid && f64_ready) beat_index <= beat_index + 1;
  end

  // beats spread over the latency of the operation, the last one a fixed tail before its end
  int unsigned beat_gap;
  int unsigned beat_first;
  int unsigned beats;
  assign beats = (core_now != null) ? core_now.values.size() : 0;
  assign beat_gap = (beats != 0 && core_latency > 2 * APPROX_TAIL + beats) ?
      (core_latency - 2 * APPROX_TAIL) / beats : 1;
  assign beat_first = core_latency - APPROX_TAIL - beat_gap * (beats - 1);
  assign f64_valid = core_busy && core_now != null && core_now.op == NTRU_APPROX &&
      beat_index < beats && core_elapsed >= beat_first + beat_gap * beat_index;
  assign f64.value = f64_valid ? core_now.values[beat_index] : '0;
  assign f64.last = f64_valid && beat_index + 1 == core_now.values.size();

  // stand-in of rf_fft: LOAD_F64 takes the stream and STORE_K returns the factors of the script

  pass_c pass_queue[$];
  logic [7:0] tag_queue[$];
  pass_c pass_now;
  logic [7:0] tag_now;
  bit pass_busy = 1'b0;
  int unsigned pass_elapsed;
  int unsigned pass_beats;
  int unsigned pass_end;
  bit pass_stream_done;

  assign pass_ready = pass_queue.size() + (pass_busy ? 1 : 0) < PASS_QUEUE && !stall_pass;
  assign f64_ready = pass_busy && pass_now != null && pass_now.op == RF_PASS_LOAD_F64 &&
      !pass_stream_done;
  // a beat once offered stays until it is taken
  logic k_held = 1'b0;
  always_ff @(posedge clk) k_held <= k_valid && !k_ready;
  assign k_valid = pass_busy && pass_now != null && pass_now.op == RF_PASS_STORE_K &&
      !pass_stream_done && pass_elapsed >= 2 && (!stall_k || k_held);
  assign k.value = k_valid ? pass_now.k[pass_beats] : '0;
  assign k.last = k_valid && pass_beats + 1 == pass_now.k.size();

  always_ff @(posedge clk) begin
    pass_done_valid <= 1'b0;
    if (flush) begin
      pass_queue = {};
      tag_queue  = {};
      pass_busy <= 1'b0;
    end else if (pass_valid && pass_ready) begin
      pass_queue.push_back(pass_inflight[$]);
      tag_queue.push_back(pass_cmd.tag);
    end
    if (flush) begin
    end else if (!pass_busy && pass_queue.size() != 0) begin
      pass_now = pass_queue.pop_front();
      tag_now <= tag_queue.pop_front();
      pass_busy <= 1'b1;
      pass_elapsed <= 0;
      pass_beats <= 0;
      pass_stream_done <= !(pass_now.op inside {RF_PASS_LOAD_F64, RF_PASS_STORE_K});
      pass_end <= PIPE_PASS + ((1 << pass_now.logm) >> 2);
    end else if (pass_busy) begin
      pass_elapsed <= pass_elapsed + 1;
      if (f64_valid && f64_ready) begin
        if (f64.last != (pass_beats + 1 == (1 << pass_now.logm))) begin
          $display("ERROR approximation beat %0d last %b", pass_beats, f64.last);
          errors++;
        end
        pass_beats <= pass_beats + 1;
        if (pass_beats + 1 == (1 << pass_now.logm)) begin
          pass_stream_done <= 1'b1;
          pass_end <= pass_elapsed + 1 + LOAD_TAIL;
        end
      end
      if (k_valid && k_ready) begin
        pass_beats <= pass_beats + 1;
        if (pass_beats + 1 == pass_now.k.size()) begin
          pass_stream_done <= 1'b1;
          pass_end <= pass_elapsed + 1 + STORE_TAIL;
        end
      end
      if (pass_stream_done && pass_elapsed >= pass_end) begin
        pass_busy <= 1'b0;
        pass_done_valid <= 1'b1;
        pass_done.tag <= tag_now;
        pass_done.flag <= pass_now.flag;
      end
    end
  end

`else
  // the op engine, rf_fft, rf_fpu and the twiddle table

  logic unit_cmd_valid;
  logic unit_cmd_ready;
  logic unit_done_valid;
  rf_ntru_done_t unit_done;
  logic unit_row_valid;
  logic unit_row_ready;
  logic unit_row_write;
  row_addr_t unit_row_addr;
  row_t unit_row_wdata;

  assign unit_cmd_valid = core_cmd_valid;
  assign core_cmd_ready = unit_cmd_ready;

  always_ff @(posedge clk) begin
    if (unit_done_valid) void'(core_inflight.pop_front());
  end

  assign core_done_valid = unit_done_valid;
  assign core_done = unit_done;

  // row port: the loader before a case, then the reduction
  always_comb begin
    unit_row_valid = row_valid;
    unit_row_write = row_write;
    unit_row_addr  = row_addr;
    unit_row_wdata = row_wdata;
    if (loading) begin
      unit_row_valid = load_valid;
      unit_row_write = 1'b1;
      unit_row_addr  = load_addr;
      unit_row_wdata = load_data;
    end
  end
  assign row_ready = unit_row_ready && !loading;

  rf_ntru_core #(
      .CFG(CFG)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .cmd_valid(unit_cmd_valid),
      .cmd_ready(unit_cmd_ready),
      .cmd(core_cmd),
      .done_valid(unit_done_valid),
      .done(unit_done),
      .row_valid(unit_row_valid),
      .row_ready(unit_row_ready),
      .row_write(unit_row_write),
      .row_addr(unit_row_addr),
      .row_wdata(unit_row_wdata),
      .row_rvalid(row_rvalid),
      .row_rdata(row_rdata),
      .f64_valid(f64_valid),
      .f64_ready(f64_ready),
      .f64(f64)
  );

  // the solver memory by the backdoor: bank {odd, even} parity of the row bits, row r >> 2
  function automatic row_t read_row(int unsigned r);
    logic odd;
    logic even;
    odd  = ^(r & 32'h2aa);
    even = ^(r & 32'h555);
    unique case ({
      odd, even
    })
      2'd0: return u_core.u_mem.g_bank[0].u_bank.g_flops.array[r>>2];
      2'd1: return u_core.u_mem.g_bank[1].u_bank.g_flops.array[r>>2];
      2'd2: return u_core.u_mem.g_bank[2].u_bank.g_flops.array[r>>2];
      default: return u_core.u_mem.g_bank[3].u_bank.g_flops.array[r>>2];
    endcase
  endfunction

  localparam int unsigned PIPES = CFG.fp_pipes;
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
  rf_fpu_req_t leaf_req[PIPES];
  logic [PIPES-1:0] leaf_ready;

  always_comb begin
    for (int p = 0; p < PIPES; p++) leaf_req[p] = '0;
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

  initial begin
    $readmemh("twiddles.hex", gm);
    if (gm[0] !== '{re: 64'h3ff0_0000_0000_0000, im: 64'h0} || $isunknown(gm[1023]))
      $fatal(1, "TEST FAILED: twiddle table twiddles.hex missing or short");
  end
`endif

  function automatic void check_rows(rows_c want, string what);
    for (int r = 0; r < want.rows.size(); r++) begin
      checks++;
      if ((read_row(want.base + r) & want.mask) !== (want.rows[r] & want.mask)) begin
        if (errors < 20) begin
          $display("ERROR %s row %0d seen %h expected %h", what, want.base + r, read_row(
                   want.base + r), want.rows[r]);
        end
        errors++;
      end
    end
  endfunction

  // trace and completion

  trace_c trace_due[$];
  int unsigned trace_at[$];
  int unsigned step_start;
  int unsigned step_cycles[$];
  int unsigned step_passes[$];
  int unsigned core_open_cycles = 0;
  int unsigned prologue_core = 0;
  int unsigned aligned_count[string];
  logic start_parity[string];
  bit core_open = 1'b0;
  bit case_done = 1'b0;

  // cycles an approximation takes beyond op_cycles, by logm
  int unsigned op_start;
  int unsigned op_expected;
  int unsigned op_logm;
  bit approx_hold[string];

  always_ff @(posedge clk) begin
    if (core_cmd_valid && core_cmd_ready) begin
      op_start <= now;
      op_logm <= 32'(core_cmd.logn);
      op_expected <= (core_cmd.op == NTRU_APPROX) ? op_cycles(
          NTRU_APPROX, 32'(core_cmd.logn), 32'(core_cmd.words)
      ) : 0;
    end
    if (core_done_valid && !flush && core_done.op == NTRU_APPROX) begin
      approx_hold[$sformatf("logm %2d: %0d", op_logm, now-op_start-op_expected)] = 1'b1;
    end
  end

  // cycles of a step with a core operation open, the rest being passes and the sequencer's own
  always_ff @(posedge clk) begin
    if (core_cmd_valid && core_cmd_ready) core_open <= 1'b1;
    else if (core_done_valid) core_open <= 1'b0;
    if (core_open) core_open_cycles <= core_open_cycles + 1;
    if ((trace_valid && trace.kind == TRACE_STEP) || (start_valid && start_ready)) begin
      core_open_cycles <= 0;
    end

    if (pass_done_valid && pass_inflight.size() != 0 && pass_inflight[0].op == RF_PASS_RDIV) begin
      prologue_core = core_open_cycles;
      core_open_cycles <= 0;
    end
  end

  always_ff @(posedge clk) begin
    if (trace_valid) begin
      checks++;
      if (trace_expect.size() == 0) begin
        $display("ERROR trace %s step %0d without an expected one", trace.kind.name(), trace.step);
        errors++;
      end else begin
        trace_c e;
        e = trace_expect.pop_front();
        if (trace.kind !== e.kind || 32'(trace.depth) != e.depth || 32'(trace.step) != e.step ||
            32'(trace.base_f) != e.base_f || 32'(trace.base_g) != e.base_g ||
            32'(trace.words) != e.words) begin
          $display("ERROR trace %s depth %0d step %0d bases %0d %0d words %0d", trace.kind.name(),
                   trace.depth, trace.step, trace.base_f, trace.base_g, trace.words);
          $display("      expected %s depth %0d step %0d bases %0d %0d words %0d", e.kind.name(),
                   e.depth, e.step, e.base_f, e.base_g, e.words);
          errors++;
        end
        trace_due.push_back(e);
        trace_at.push_back(now + 3);
      end
      if (trace.kind == TRACE_STEP) begin
        step_cycles.push_back(now - step_start);
        step_passes.push_back(now - step_start - core_open_cycles - STEP_OWN);
        step_start <= now;
      end
    end
    if (trace_due.size() != 0 && trace_at[0] <= now) begin
      trace_c e;
      e = trace_due.pop_front();
      void'(trace_at.pop_front());
      foreach (e.check[i]) check_rows(e.check[i], (e.kind == TRACE_K) ? "k" : "F or G");
    end
    if (done_valid) begin
      checks++;
      if (32'(done.result) != done_result || (done_result == 0 && 32'(done.words) != done_words)) begin
        $display("ERROR done result %0d words %0d, expected %0d words %0d", done.result,
                 done.words, done_result, done_words);
        errors++;
      end
      case_done <= 1'b1;
    end
  end

  // script reader

  function automatic rows_c read_rows(int fd, int unsigned base, int unsigned count);
    rows_c r;
    int code;
    r = new();
    r.base = base;
    for (int i = 0; i < count; i++) begin
      logic [31:0] w3, w2, w1, w0;
      code = $fscanf(fd, "%h %h %h %h", w3, w2, w1, w0);
      r.rows.push_back({w3, w2, w1, w0});
    end
    return r;
  endfunction

  task automatic read_case(string path);
    int fd;
    int code;
    string kind;
    int unsigned v[12];
    logic [63:0] scalar;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no case file %s", path);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "TEST FAILED: case file %s ends without end", path);
      if (kind == "end") break;
      case (kind)
        "#": void'($fgets(kind, fd));
        "start": begin
          for (int i = 0; i < 12; i++) code = $fscanf(fd, "%d", v[i]);
          start_cmd = '0;
          start_cmd.logn = 4'(v[0]);
          start_cmd.depth = 4'(v[1]);
          start_cmd.base_f = row_addr_t'(v[2]);
          start_cmd.base_g = row_addr_t'(v[3]);
          start_cmd.fg_words = WORDS_W'(v[4]);
          start_cmd.base_F = row_addr_t'(v[5]);
          start_cmd.base_G = row_addr_t'(v[6]);
          start_cmd.base_k = row_addr_t'(v[7]);
          start_cmd.lift_bits = BITS_W'(v[8]);
          start_cmd.lo = BITS_W'(v[9]);
          start_cmd.hi = BITS_W'(v[10]);
          start_cmd.steps = REDUCE_STEP_W'(v[11]);
        end
        "load": begin
          code = $fscanf(fd, "%d %d", v[0], v[1]);
          loads.push_back(read_rows(fd, v[0], v[1]));
        end
        "approx": begin
          core_op_c e;
          code = $fscanf(fd, "%d %d %d %d", v[0], v[1], v[2], v[3]);
          e = new();
          e.op = NTRU_APPROX;
          e.logm = v[0];
          e.a = v[1];
          e.words = v[2];
          for (int i = 0; i < v[3]; i++) begin
            code = $fscanf(fd, "%h", scalar);
            e.values.push_back(scalar);
            load_values.push_back(scalar);
          end
          core_expect.push_back(e);
        end
        "msub": begin
          core_op_c e;
          for (int i = 0; i < 9; i++) code = $fscanf(fd, "%d", v[i]);
          e = new();
          e.op = NTRU_MSUB;
          e.logm = v[0];
          e.y = v[1];
          e.a = v[2];
          e.b = v[3];
          e.words = v[4];
          e.words2 = v[5];
          e.shift = v[6];
          e.bits = v[7];
          e.size = v[8][0];
          code = $fscanf(fd, "%s %d %d", kind, v[0], v[1]);
          if (kind != "result") $fatal(1, "TEST FAILED: msub without result rows in %s", path);
          e.result = read_rows(fd, v[0], v[1]);
          core_expect.push_back(e);
        end
        "pass": begin
          pass_c e;
          for (int i = 0; i < 5; i++) code = $fscanf(fd, "%d", v[i]);
          code = $fscanf(fd, "%h %d %d", scalar, v[5], v[6]);
          e = new();
          e.op = rf_pass_op_e'(v[0]);
          e.logm = v[1];
          e.a = v[2];
          e.b = v[3];
          e.y = v[4];
          e.scalar = scalar;
          e.flag = v[5][0];
          for (int i = 0; i < v[6]; i++) begin
            logic [31:0] word;
            code = $fscanf(fd, "%h", word);
            e.k.push_back(word);
          end
          pass_expect.push_back(e);
        end
        "trace_k", "trace_f", "trace_g": begin
          rows_c r;
          code = $fscanf(fd, "%d %d", v[0], v[1]);
          r = read_rows(fd, v[0], v[1]);
          // bit 31 of a word below the top one of the W_t planes is not part of the value
          if (kind != "trace_k") r.mask = {ROW_WORDS{32'h7fff_ffff}};
          pending_checks.push_back(r);
        end
        "trace": begin
          trace_c e;
          for (int i = 0; i < 6; i++) code = $fscanf(fd, "%d", v[i]);
          e = new();
          e.kind = rf_ntru_trace_e'(v[0]);
          e.depth = v[1];
          e.step = v[2];
          e.base_f = v[3];
          e.base_g = v[4];
          e.words = v[5];
          e.check = pending_checks;
          pending_checks = {};
          trace_expect.push_back(e);
        end
        "done": code = $fscanf(fd, "%d %d", done_result, done_words);
        default: $fatal(1, "TEST FAILED: unknown line %s in %s", kind, path);
      endcase
    end
    $fclose(fd);
  endtask

  // the solver memory of a case: zero, then the rows of the script
  task automatic load_case();
`ifndef BABAI_UNITS
    foreach (mem[r]) mem[r] = '0;
    foreach (loads[i]) begin
      foreach (loads[i].rows[r]) mem[loads[i].base+r] = loads[i].rows[r];
    end
`else
    @(negedge clk);
    loading = 1'b1;
    foreach (loads[i]) begin
      foreach (loads[i].rows[r]) begin
        load_addr  = row_addr_t'(loads[i].base + r);
        load_data  = loads[i].rows[r];
        load_valid = 1'b1;
        #2;
        while (!unit_row_ready) begin
          @(negedge clk);
          #2;
        end
        @(negedge clk);
      end
    end
    load_valid = 1'b0;
    loading = 1'b0;
`endif
    loads = {};
  endtask

  task automatic run_case(string name, string dir, bit at_once = 1'b0);
    int unsigned started;
    int unsigned limit;
    read_case({dir, "/", name, ".txt"});
    load_case();
`ifndef BABAI_UNITS
    if (!at_once) @(negedge clk);
`else
    @(negedge clk);
    // a run again of a case starts on the other parity of the cycle count
    if (start_parity.exists(name) && start_parity[name] == now[0]) @(negedge clk);
    start_parity[name] = now[0];
`endif
    start = start_cmd;
    start_valid = 1'b1;
    #2;
    while (!start_ready) begin
      @(negedge clk);
      #2;
    end
    @(negedge clk);
    start_valid = 1'b0;
    started = now;
    step_start = now;
    step_cycles = {};
    step_passes = {};
    limit = now + TIMEOUT;
    while (!case_done && now < limit) @(negedge clk);
    if (!case_done) begin
      $display("ERROR %s: time-out, %0d core operations, %0d passes, %0d traces outstanding", name,
               core_expect.size(), pass_expect.size(), trace_expect.size());
      $fatal(1, "TEST FAILED");
    end
    case_done = 1'b0;
    repeat (6) @(negedge clk);
    if (core_expect.size() != 0 || pass_expect.size() != 0 || trace_expect.size() != 0 ||
        trace_due.size() != 0 || load_values.size() != 0) begin
      $display("ERROR %s: %0d core operations, %0d passes, %0d traces not seen", name,
               core_expect.size(), pass_expect.size(), trace_expect.size() + trace_due.size());
      errors++;
    end
    core_expect  = {};
    pass_expect  = {};
    trace_expect = {};
    load_values  = {};
`ifdef BABAI_UNITS
    // a depth takes the same count whatever the parity of its start cycle
    if (aligned_count.exists(name) && aligned_count[name] != now - started) begin
      $display("ERROR %s: %0d cycles, %0d in an earlier run", name, now - started,
               aligned_count[name]);
      errors++;
    end
    aligned_count[name] = now - started;
`endif
    $write("case %s: result %0d, %0d cycles, prologue %0d (passes %0d), steps", name, done_result,
           now - started, prologue_end - started,
           prologue_end - started - prologue_core - PROLOGUE_OWN);
    foreach (step_cycles[i]) $write(" %0d", step_cycles[i]);
    $write(", passes");
    foreach (step_passes[i]) $write(" %0d", step_passes[i]);
    $write("\n");
  endtask

  // start a case and flush it after `at` cycles
  task automatic start_and_flush(string name, string dir, int unsigned at);
    read_case({dir, "/", name, ".txt"});
    load_case();
    @(negedge clk);
    start = start_cmd;
    start_valid = 1'b1;
    #2;
    while (!start_ready) begin
      @(negedge clk);
      #2;
    end
    @(negedge clk);
    start_valid = 1'b0;
    repeat (at) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  // a case cut off by a flush after `at` cycles: nothing is issued after the flush cycle and no
  // completion follows
  task automatic flush_case(string name, string dir, int unsigned at);
    int unsigned quiet;
    start_and_flush(name, dir, at);
    quiet = 0;
    repeat (200) begin
      #2;
      checks++;
      if (pass_valid || core_cmd_valid || row_valid || done_valid || trace_valid || !start_ready) begin
        $display("ERROR %s: request or completion %0d cycles after the flush", name, quiet);
        errors++;
      end
      quiet++;
      @(negedge clk);
    end
    forget_case();
    $display("case %s: flushed after %0d cycles", name, at);
  endtask

  function automatic void forget_case();
    core_expect = {};
    pass_expect = {};
    trace_expect = {};
    trace_due = {};
    trace_at = {};
    load_values = {};
    k_values = {};
    core_inflight = {};
    pass_inflight = {};
    case_done = 1'b0;
  endfunction

  // a case flushed after each count of cycles from first to last and run again from the cycle
  // after the flush, so that a request or completion left over from the flushed run meets the next
  task automatic sweep_case(string name, string dir, int unsigned first, int unsigned last);
    for (int unsigned at = first; at <= last; at++) begin
      start_and_flush(name, dir, at);
      forget_case();
      run_case(name, dir, 1'b1);
    end
    $display("case %s: flushed after %0d to %0d cycles, each run again", name, first, last);
  endtask

  initial begin
    string dir;
    string name;
    int fd;
    int cases = 0;
    if (!$value$plusargs("cases=%s", dir)) dir = "cases";
    void'($value$plusargs("stall=%d", stall_percent));
    start = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no case list %s/cases.txt", dir);
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      int unsigned at;
      int unsigned last;
      if (name == "flush") begin
        void'($fscanf(fd, "%s %d", name, at));
        flush_case(name, dir, at);
      end else if (name == "sweep") begin
        void'($fscanf(fd, "%s %d %d", name, at, last));
        sweep_case(name, dir, at, last);
      end else begin
        run_case(name, dir);
      end
      cases++;
    end
    $fclose(fd);
    if (cases == 0) $fatal(1, "TEST FAILED: empty case list");
    foreach (approx_hold[key]) $display("approximation cycles beyond op_cycles at %s", key);
    $display("%0d cases, %0d checks, %0d errors", cases, checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
