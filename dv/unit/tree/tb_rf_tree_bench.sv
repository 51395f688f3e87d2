module tb_rf_tree_bench #(
  parameter int unsigned PIPES = 2,
  parameter int unsigned LANES = 2
) (
  input  logic clk,
  input  logic rst_n,
  output logic finished,
  output int unsigned errors
);

  import rf_pkg::*;

  localparam rf_cfg_t CFG = '{sampler_lanes: LANES, fp_pipes: PIPES, key_slots: 2, max_logn: 10};
  localparam int unsigned REGION_ROWS = 4096;
  localparam int unsigned JOB_TIMEOUT = 400_000;

  logic flush = 1'b0;

  // walker
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  rf_tree_cmd_t cmd;
  logic done_valid;
  rf_tree_done_t done;
  logic pass_valid;
  logic pass_ready;
  rf_pass_cmd_t pass_cmd;
  logic pass_done_valid;
  rf_pass_done_t pass_done;
  logic tree_mem_valid;
  logic tree_mem_ready;
  rf_leaf_mem_req_t tree_mem_req;
  logic mem_valid;
  logic mem_ready;
  rf_leaf_mem_req_t mem_req;
  logic mem_rsp_valid;
  rf_cplx_t mem_rsp;
  logic [PIPES-1:0] leaf_valid;
  logic [PIPES-1:0] leaf_ready;
  rf_fpu_req_t leaf_req[PIPES];
  logic [PIPES-1:0] rsp_valid;
  logic [PIPES-1:0] rsp_leaf;
  rf_fpu_rsp_t rsp[PIPES];
  logic pair_valid;
  logic pair_ready;
  rf_pair_req_t pair_req;
  logic pair_rsp_valid;
  rf_pair_rsp_t pair_rsp;
  logic [63:0] invsqrt2;

  rf_tree #(
    .CFG(CFG)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .invsqrt2(invsqrt2),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd(cmd),
    .done_valid(done_valid),
    .done(done),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass_cmd(pass_cmd),
    .pass_done_valid(pass_done_valid),
    .pass_done(pass_done),
    .leaf_mem_valid(tree_mem_valid),
    .leaf_mem_ready(tree_mem_ready),
    .leaf_mem_req(tree_mem_req),
    .leaf_mem_rsp_valid(mem_rsp_valid),
    .leaf_mem_rsp(mem_rsp),
    .leaf_valid(leaf_valid),
    .leaf_ready(leaf_ready),
    .leaf_req(leaf_req),
    .rsp_valid(rsp_valid),
    .rsp_leaf(rsp_leaf),
    .rsp(rsp),
    .pair_valid(pair_valid),
    .pair_ready(pair_ready),
    .pair_req(pair_req),
    .pair_rsp_valid(pair_rsp_valid),
    .pair_rsp(pair_rsp)
  );

  // samplers
  logic tape_valid;
  logic tape_ready;
  rf_tape_rec_t tape;
  logic [63:0] sigma_min;
  logic [63:0] scalars[3];
  rf_exp_coefs_t exp_coefs;
  rf_cdt_t cdt;

  rf_sampz #(
    .CFG(CFG)
  ) u_sampz (
    .clk(clk),
    .rst_n(rst_n),
    .clear(1'b0),
    .flush(flush),
    .pair_valid(pair_valid),
    .pair_ready(pair_ready),
    .pair_req(pair_req),
    .pair_rsp_valid(pair_rsp_valid),
    .pair_rsp(pair_rsp),
    .tape_valid(tape_valid),
    .tape_ready(tape_ready),
    .tape(tape),
    .sigma_min(sigma_min),
    .inv_2sigma2_max(scalars[0]),
    .inv_ln2(scalars[1]),
    .ln2(scalars[2]),
    .exp_coefs(exp_coefs),
    .cdt(cdt)
  );

  // the testbench owns the leaf memory port while the walker is idle
  logic tb_port = 1'b1;
  logic tb_mem_valid = 1'b0;
  rf_leaf_mem_req_t tb_mem_req;

  assign mem_valid = tb_port ? tb_mem_valid : tree_mem_valid;
  assign mem_req = tb_port ? tb_mem_req : tree_mem_req;
  assign tree_mem_ready = !tb_port && mem_ready;

  rf_cplx_t gm[1024];

`ifdef RF_TREE_REAL_FFT
  localparam string MODE = "rf_fft and rf_fpu";
  logic [PIPES-1:0] pass_pipe_valid;
  logic [PIPES-1:0] pass_pipe_ready;
  rf_fpu_req_t pass_pipe_req[PIPES];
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
  logic coef_in_ready;
  logic coef_out_valid;
  rf_coef_beat_t coef_out;
  logic f64_in_ready;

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
    .pass_valid(pass_pipe_valid),
    .pass_ready(pass_pipe_ready),
    .pass_req(pass_pipe_req),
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
    .leaf_mem_valid(mem_valid),
    .leaf_mem_ready(mem_ready),
    .leaf_mem_req(mem_req),
    .leaf_mem_rsp_valid(mem_rsp_valid),
    .leaf_mem_rsp(mem_rsp),
    .coef_in_valid(1'b0),
    .coef_in_ready(coef_in_ready),
    .coef_in('0),
    .coef_out_valid(coef_out_valid),
    .coef_out_ready(1'b1),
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
    .pass_valid(pass_pipe_valid),
    .pass_ready(pass_pipe_ready),
    .pass_req(pass_pipe_req),
    .leaf_valid(leaf_valid),
    .leaf_ready(leaf_ready),
    .leaf_req(leaf_req),
    .rsp_valid(rsp_valid),
    .rsp_leaf(rsp_leaf),
    .rsp(rsp),
    .div_valid(div_valid),
    .div_ready(div_ready),
    .div_req(div_req),
    .div_rsp_valid(div_rsp_valid),
    .div_rsp(div_rsp)
  );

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

  // key region with a random ready and an in-order latency
  logic [255:0] region_mem[REGION_ROWS];
  logic [255:0] region_queue[$];
  int unsigned region_due[$];
  int unsigned region_now = 0;

  always @(posedge clk) begin
    region_now <= region_now + 1;
    region_rsp_valid <= 1'b0;
    if (region_req_valid && region_req_ready) begin
      if (region_req.write) begin
        region_mem[region_req.row] <= region_req.wdata;
      end else begin
        region_queue.push_back(region_mem[region_req.row]);
        region_due.push_back(region_now + $urandom_range(6, 1));
      end
    end
    if (region_due.size() != 0 && region_due[0] <= region_now) begin
      void'(region_due.pop_front());
      region_rsp_valid <= 1'b1;
      region_rsp.rdata <= region_queue.pop_front();
    end
  end

  always @(negedge clk) region_req_ready = ($urandom_range(99) < 70);

  task automatic region_write(int unsigned row, logic [255:0] data);
    region_mem[row] = data;
  endtask

  task automatic set_twiddles();
  endtask
`else
  localparam string MODE = "testbench models of rf_fft and rf_fpu";

  tb_tree_fft_model u_fft (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .cmd_valid(pass_valid),
    .cmd_ready(pass_ready),
    .cmd(pass_cmd),
    .done_valid(pass_done_valid),
    .done(pass_done),
    .leaf_mem_valid(mem_valid),
    .leaf_mem_ready(mem_ready),
    .leaf_mem_req(mem_req),
    .leaf_mem_rsp_valid(mem_rsp_valid),
    .leaf_mem_rsp(mem_rsp)
  );

  tb_tree_fpu_model #(
    .PIPES(PIPES)
  ) u_fpu (
    .clk(clk),
    .rst_n(rst_n),
    .leaf_valid(leaf_valid),
    .leaf_ready(leaf_ready),
    .leaf_req(leaf_req),
    .rsp_valid(rsp_valid),
    .rsp_leaf(rsp_leaf),
    .rsp(rsp)
  );

  task automatic region_write(int unsigned row, logic [255:0] data);
    u_fft.region[row] = data;
  endtask

  task automatic set_twiddles();
    for (int k = 0; k < 1024; k++) u_fft.gm[k] = gm[k];
  endtask
`endif

  // tape feed
  rf_tape_rec_t tape_queue[$];

  assign tape_valid = rst_n && !flush && (tape_queue.size() != 0);

  always @(posedge clk) begin
    if (tape_valid && tape_ready) void'(tape_queue.pop_front());
  end

  always_comb tape = (tape_queue.size() != 0) ? tape_queue[0] : '0;

  // records consumed by rf_sampz
  int unsigned consumed = 0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (flush) consumed <= 0;
    else consumed <= consumed + 32'($bits(u_sampz.head)'(u_sampz.head_next - u_sampz.head));
  end

  int unsigned checks = 0;

  // every write of a job must land in its z0, z1 or scratch window
  int unsigned win_z0 = 0;
  int unsigned win_z1 = 0;
  int unsigned win_scratch = 0;
  int unsigned win_half = 0;
  int unsigned stray_writes = 0;

  function automatic bit inside_windows(int unsigned base, int unsigned count);
    if (base >= win_z0 && base + count <= win_z0 + win_half) return 1'b1;
    if (base >= win_z1 && base + count <= win_z1 + win_half) return 1'b1;
    if (base >= win_scratch && base + count <= win_scratch + 2 * win_half) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    int unsigned size;
    if (rst_n && pass_valid && pass_ready) begin
      size = 1 << (pass_cmd.logn - 1);
      if (pass_cmd.op == RF_PASS_SPLIT) begin
        if (!inside_windows(pass_cmd.y0, size / 2) || !inside_windows(pass_cmd.y1, size / 2)) begin
          stray_writes <= stray_writes + 1;
        end
      end else if (!inside_windows(pass_cmd.y0, size)) begin
        stray_writes <= stray_writes + 1;
      end
    end
    if (rst_n && !tb_port && mem_valid && mem_ready && mem_req.write &&
        !inside_windows(mem_req.addr, 1)) begin
      stray_writes <= stray_writes + 1;
    end
  end

  task automatic port_write(int unsigned addr, rf_cplx_t value);
    @(negedge clk);
    tb_mem_valid = 1'b1;
    tb_mem_req = '{write: 1'b1, src: RF_SRC_WORK, addr: RF_WADDR_W'(addr), data: value};
    do @(posedge clk); while (!mem_ready);
    @(negedge clk);
    tb_mem_valid = 1'b0;
  endtask

  task automatic port_read(int unsigned addr, output rf_cplx_t value);
    @(negedge clk);
    tb_mem_valid = 1'b1;
    tb_mem_req = '{write: 1'b0, src: RF_SRC_WORK, addr: RF_WADDR_W'(addr), data: '0};
    do @(posedge clk); while (!mem_ready);
    @(negedge clk);
    tb_mem_valid = 1'b0;
    while (!mem_rsp_valid) @(posedge clk);
    value = mem_rsp;
  endtask

  initial begin
    string dir;
    string line;
    int fd;
    int code;
    int unsigned logn;
    int unsigned tree_row;
    int unsigned bases[5];
    logic [63:0] job_sigma_min;
    int unsigned want_limit;
    int unsigned want_used;
    int unsigned records;
    int unsigned row;
    logic [255:0] row_data;
    int unsigned addr;
    logic [63:0] re;
    logic [63:0] im;
    logic [71:0] base;
    logic [3:0] sign;
    logic [63:0] accept;
    rf_cplx_t got;
    rf_cplx_t expected[$];
    int unsigned expected_addr[$];
    int unsigned job;
    int unsigned start_cycle;
    int unsigned cycles;
    int unsigned waited;
    int unsigned abort_after;

    finished = 1'b0;
    errors = 0;
    if (!$value$plusargs("cases=%s", dir)) $fatal(1, "no +cases directory");
    fd = $fopen({dir, "/tree_consts.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open tree_consts.txt");
    if ($fscanf(fd, "%h\n", invsqrt2) != 1) $fatal(1, "bad constants");
    for (int i = 0; i < 3; i++) if ($fscanf(fd, "%h\n", scalars[i]) != 1) $fatal(1, "bad constants");
    for (int i = 0; i < 13; i++) if ($fscanf(fd, "%h\n", exp_coefs[i]) != 1) $fatal(1, "bad constants");
    for (int i = 0; i < 18; i++) if ($fscanf(fd, "%h\n", cdt[i]) != 1) $fatal(1, "bad constants");
    for (int i = 0; i < 1024; i++) begin
      if ($fscanf(fd, "%h %h\n", re, im) != 2) $fatal(1, "bad twiddles");
      gm[i] = '{re: re, im: im};
    end
    $fclose(fd);
    set_twiddles();

    @(posedge rst_n);
    repeat (4) @(posedge clk);

    fd = $fopen({dir, "/tree_jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open tree_jobs.txt");
    job = 0;
    while ($fgets(line, fd) > 0) begin
      case (line[0])
        "J": begin
          code = $sscanf(line, "J %d %d %d %d %d %d %d %h %d %d %d", logn, tree_row, bases[0],
                         bases[1], bases[2], bases[3], bases[4], job_sigma_min, want_limit,
                         want_used, records);
          if (code != 11) $fatal(1, "unparsed job line: %s", line);
          @(negedge clk);
          flush = 1'b1;
          tape_queue.delete();
          @(negedge clk);
          flush = 1'b0;
          sigma_min = job_sigma_min;
          expected.delete();
          expected_addr.delete();
        end
        "G": begin
          if ($sscanf(line, "G %d %h", row, row_data) != 2) $fatal(1, "unparsed line: %s", line);
          region_write(row, row_data);
        end
        "W": begin
          if ($sscanf(line, "W %d %h %h", addr, re, im) != 3) $fatal(1, "unparsed line: %s", line);
          port_write(addr, '{re: re, im: im});
        end
        "T": begin
          if ($sscanf(line, "T %h %h %h", base, sign, accept) != 3) $fatal(1, "unparsed line: %s", line);
          tape_queue.push_back('{base: base, sign: sign[0], accept: accept});
        end
        "R": begin
          if ($sscanf(line, "R %d %h %h", addr, re, im) != 3) $fatal(1, "unparsed line: %s", line);
          expected.push_back('{re: re, im: im});
          expected_addr.push_back(addr);
        end
        "E": begin
          if ($sscanf(line, "E %d", abort_after) != 1) $fatal(1, "unparsed line: %s", line);
          @(negedge clk);
          win_z0 = bases[2];
          win_z1 = bases[3];
          win_scratch = bases[4];
          win_half = 1 << (logn - 1);
          tb_port = 1'b0;
          cmd_valid = 1'b1;
          cmd = '{logn: 4'(logn), t0: RF_WADDR_W'(bases[0]), t1: RF_WADDR_W'(bases[1]),
                  z0: RF_WADDR_W'(bases[2]), z1: RF_WADDR_W'(bases[3]),
                  scratch: RF_WADDR_W'(bases[4]), tree_row: RF_RADDR_W'(tree_row)};
          do @(posedge clk); while (!cmd_ready);
          start_cycle = cycle;
          @(negedge clk);
          cmd_valid = 1'b0;
          waited = 0;
          if (abort_after != 0) begin
            // abort in mid-job, after which the next job must run as if nothing happened
            repeat (abort_after) begin
              @(posedge clk);
              if (done_valid) begin
                $display("pipes %0d lanes %0d job %0d: finished before its abort", PIPES, LANES, job);
                errors++;
              end
            end
            @(negedge clk);
            flush = 1'b1;
            @(negedge clk);
            flush = 1'b0;
            tb_port = 1'b1;
            $display("pipes %0d lanes %0d job %0d logn %0d: aborted after %0d cycles", PIPES, LANES,
                     job, logn, abort_after);
            job++;
            continue;
          end
          while (!done_valid) begin
            @(posedge clk);
            waited++;
            if (waited > JOB_TIMEOUT) $fatal(1, "pipes %0d lanes %0d job %0d: time-out", PIPES, LANES, job);
          end
          cycles = cycle - start_cycle;
          @(negedge clk);
          tb_port = 1'b1;
          checks++;
          if (32'(done.limit) != want_limit) begin
            $display("pipes %0d lanes %0d job %0d logn %0d: limit %0d, want %0d", PIPES, LANES, job, logn, done.limit, want_limit);
            errors++;
          end
          if (consumed != want_used) begin
            $display("pipes %0d lanes %0d job %0d logn %0d: %0d records consumed, want %0d", PIPES, LANES, job, logn, consumed, want_used);
            errors++;
          end
          foreach (expected[i]) begin
            port_read(expected_addr[i], got);
            checks++;
            if (got !== expected[i]) begin
              errors++;
              if (errors < 20) begin
                $display("pipes %0d lanes %0d job %0d logn %0d entry %0d: got %h %h, want %h %h", PIPES, LANES, job, logn,
                         expected_addr[i], got.re, got.im, expected[i].re, expected[i].im);
              end
            end
          end
          $display("pipes %0d lanes %0d job %0d logn %0d: %0d cycles, %0d records, limit %0d, %0d z entries checked",
                   PIPES, LANES, job, logn, cycles, consumed, done.limit, expected.size());
          job++;
        end
        default: ;
      endcase
    end
    $fclose(fd);
    if (job == 0) $fatal(1, "no jobs run");
    if (stray_writes != 0) begin
      $display("pipes %0d lanes %0d: %0d writes outside z0, z1 and scratch", PIPES, LANES,
               stray_writes);
      errors += stray_writes;
    end
    $display("rf_tree with %s, pipes %0d, lanes %0d: %0d jobs, %0d checks, %0d errors", MODE, PIPES,
             LANES, job, checks, errors);
    finished = 1'b1;
  end

endmodule
