module tb_rf_sampz_bench #(
  parameter int unsigned LANES = 2,
  parameter int unsigned MAX_CASES = 1024,
  parameter int unsigned MAX_RECORDS = 100000
) (
  input  logic clk,
  input  logic rst_n,
  output logic done,
  output int unsigned errors,
  output real mean_random
);

  localparam rf_pkg::rf_cfg_t CFG = '{
    sampler_lanes: LANES,
    fp_pipes: 2,
    key_slots: 2,
    max_logn: 10
  };
  localparam int unsigned TRIAL_LATENCY = rf_sampz_pkg::TRIAL_LATENCY;
  // a limit pair at one lane with a third of the tape rate takes about 4,000 cycles
  localparam int unsigned PAIR_TIMEOUT = 20_000;

  typedef rf_pkg::rf_tape_rec_t rec_t;

  logic flush;
  logic pair_valid;
  logic pair_ready;
  rf_pkg::rf_pair_req_t pair_req;
  logic pair_rsp_valid;
  rf_pkg::rf_pair_rsp_t pair_rsp;
  logic tape_valid;
  logic tape_ready;
  rec_t tape;
  logic [63:0] scalars[4];
  rf_pkg::rf_exp_coefs_t exp_coefs;
  rf_pkg::rf_cdt_t cdt;

  rf_sampz #(
    .CFG(CFG)
  ) dut (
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
    .sigma_min(scalars[0]),
    .inv_2sigma2_max(scalars[1]),
    .inv_ln2(scalars[2]),
    .ln2(scalars[3]),
    .exp_coefs(exp_coefs),
    .cdt(cdt)
  );

  // stimulus and expected results from sampz_cases.py
  rec_t tape_mem[MAX_RECORDS];
  int unsigned records;
  int unsigned case_job[MAX_CASES];
  int unsigned case_start[MAX_CASES];
  logic [63:0] case_c0[MAX_CASES];
  logic [63:0] case_c1[MAX_CASES];
  logic [63:0] case_leaf[MAX_CASES];
  int signed case_z0[MAX_CASES];
  int signed case_z1[MAX_CASES];
  int unsigned case_rounds[MAX_CASES];
  int unsigned case_limit[MAX_CASES];
  int unsigned case_used[MAX_CASES];
  string case_kind[MAX_CASES];
  int unsigned cases;

  task automatic load(string dir);
    int fd;
    int code;
    logic [71:0] base;
    logic [3:0] sign;
    logic [63:0] accept;
    fd = $fopen({dir, "/consts.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/consts.txt", dir);
    for (int i = 0; i < 4; i++) if ($fscanf(fd, "%h\n", scalars[i]) != 1) $fatal(1, "bad consts");
    for (int i = 0; i < 13; i++) if ($fscanf(fd, "%h\n", exp_coefs[i]) != 1) $fatal(1, "bad consts");
    for (int i = 0; i < 18; i++) if ($fscanf(fd, "%h\n", cdt[i]) != 1) $fatal(1, "bad consts");
    $fclose(fd);
    fd = $fopen({dir, "/tape.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/tape.txt", dir);
    records = 0;
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h %h %h\n", base, sign, accept);
      if (code != 3) break;
      if (records >= MAX_RECORDS) $fatal(1, "tape too long");
      tape_mem[records] = '{base: base, sign: sign[0], accept: accept};
      records++;
    end
    $fclose(fd);
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cases.txt", dir);
    cases = 0;
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%d %d %h %h %h %d %d %d %d %d %s\n", case_job[cases], case_start[cases],
                     case_c0[cases], case_c1[cases], case_leaf[cases], case_z0[cases],
                     case_z1[cases], case_rounds[cases], case_limit[cases], case_used[cases],
                     case_kind[cases]);
      if (code == 11) cases++;
      else if (code > 0) $fatal(1, "unparsed case line %0d", cases + 1);
      else break;
    end
    $fclose(fd);
    if (cases == 0 || records == 0) $fatal(1, "no cases or no tape");
  endtask

  // tape feed, restarted at each job
  int unsigned tape_index;
  int unsigned tape_restart;
  logic tape_restart_req;

  // the record is copied into a variable, so assertions on it never sample the whole tape
  int unsigned tape_next;

  // after the first job the tape arrives at a third of the rate, so lanes run dry and wait
  logic throttle = 1'b0;
  logic tape_gate = 1'b1;

  logic tape_pending = 1'b0;

  always @(posedge clk) tape_pending <= tape_valid && !tape_ready;

  always @(negedge clk) begin
    if (!tape_pending) tape_gate = !throttle || ($urandom_range(99) < 33);
  end

  assign tape_valid = rst_n && !flush && tape_gate && (tape_index < records);

  always_comb begin
    tape_next = tape_index;
    if (tape_restart_req) tape_next = tape_restart;
    else if (tape_valid && tape_ready) tape_next = tape_index + 1;
  end

  always @(posedge clk) begin
    tape_index <= tape_next;
    tape <= tape_mem[tape_next];
  end

  // records consumed, counted from the buffer head
  int unsigned consumed;

  always @(posedge clk) begin
    if (flush) consumed <= 0;
    else consumed <= consumed + 32'($bits(dut.head)'(dut.head_next - dut.head));
  end

  // trial latency seen on lane 0
  int unsigned cycle = 0;
  int unsigned lane_starts[$];
  int unsigned latency_checked = 0;
  int unsigned latency_errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (dut.g_lane[0].u_lane.kill) begin
      lane_starts.delete();
    end else begin
      if (dut.g_lane[0].u_lane.start) lane_starts.push_back(cycle);
      if (dut.g_lane[0].u_lane.result_valid) begin
        if (lane_starts.size() == 0) begin
          $display("lanes %0d: trial result without a start", LANES);
          latency_errors++;
        end else begin
          if (cycle - lane_starts[0] != TRIAL_LATENCY) begin
            $display("lanes %0d: trial latency %0d, not %0d", LANES, cycle - lane_starts[0],
                     TRIAL_LATENCY);
            latency_errors++;
          end
          latency_checked++;
          void'(lane_starts.pop_front());
        end
      end
    end
  end

  // sampler data registers, all zero in the cycle after a flush
  logic [LANES-1:0] lane_zero;
  logic sampler_zero;

  for (genvar l = 0; l < LANES; l++) begin : g_wipe_check
    always_comb begin
      lane_zero[l] = dut.g_lane[l].u_lane.z_q == '0 && dut.g_lane[l].u_lane.isigma_q == '0 &&
        dut.g_lane[l].u_lane.base_count_q == '0 && dut.g_lane[l].u_lane.z_float_q == '0 &&
        dut.g_lane[l].u_lane.base_square_q == '0 && dut.g_lane[l].u_lane.dss_q == '0 &&
        dut.g_lane[l].u_lane.tail_q == '0 && dut.g_lane[l].u_lane.x_q == '0 &&
        dut.g_lane[l].u_lane.ccs_fixed_q == '0 && dut.g_lane[l].u_lane.si_float_q == '0 &&
        dut.g_lane[l].u_lane.zz_q == '0 && dut.g_lane[l].u_lane.u_horner.loop_y == '0 &&
        dut.g_lane[l].u_lane.u_horner.b_high == '0 && dut.g_lane[l].u_lane.u_horner.a_ctx == '0;
      for (int s = 0; s < rf_sampz_pkg::SLOTS; s++) begin
        if (dut.g_lane[l].u_lane.slot_info[s] != '0) lane_zero[l] = 1'b0;
      end
    end
  end

  assign sampler_zero = dut.calls[0] == '0 && dut.calls[1] == '0 && dut.isigma == '0 &&
    dut.offset[0] == '0 && dut.offset[1] == '0 && dut.pair_rsp == '0 && (&lane_zero);

  // pairs
  initial begin
    string dir;
    int unsigned job;
    int unsigned t_start;
    real sum_random;
    int unsigned count_random;
    int unsigned limits;
    int unsigned waited;
    done = 1'b0;
    errors = 0;
    flush = 1'b0;
    pair_valid = 1'b0;
    pair_req = '0;
    tape_index = 0;
    tape_restart = 0;
    tape_restart_req = 1'b0;
    sum_random = 0.0;
    count_random = 0;
    limits = 0;
    if (!$value$plusargs("cases=%s", dir)) $fatal(1, "no +cases directory");
    load(dir);
    job = 32'hFFFF_FFFF;
    @(posedge rst_n);
    for (int unsigned i = 0; i < cases; i++) begin
      if (case_job[i] != job) begin
        job = case_job[i];
        @(negedge clk);
        throttle = (job != 0);
        flush = 1'b1;
        tape_restart = case_start[i];
        tape_restart_req = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        tape_restart_req = 1'b0;
        repeat (4) @(negedge clk);
      end
      repeat ($urandom_range(0, 3)) @(negedge clk);
      pair_valid = 1'b1;
      pair_req.center0 = case_c0[i];
      pair_req.center1 = case_c1[i];
      pair_req.leaf = case_leaf[i];
      pair_req.tag = 8'(i);
      t_start = cycle;
      do @(posedge clk); while (!pair_ready);
      @(negedge clk);
      pair_valid = 1'b0;
      if (case_kind[i] == "abort") begin
        // a flush in mid-pair leaves no response and no state for the next job
        repeat (30) begin
          @(posedge clk);
          if (pair_rsp_valid) begin
            $display("lanes %0d case %0d: response before the abort", LANES, i);
            errors++;
          end
        end
        @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        if (!sampler_zero) begin
          $display("lanes %0d case %0d: sampler data left after the flush", LANES, i);
          errors++;
        end
        repeat (20) begin
          @(posedge clk);
          if (pair_rsp_valid) begin
            $display("lanes %0d case %0d: response after the abort", LANES, i);
            errors++;
          end
        end
        continue;
      end
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > PAIR_TIMEOUT) $fatal(1, "lanes %0d case %0d: no response in %0d cycles", LANES, i, waited);
      end while (!pair_rsp_valid);
      if (case_kind[i] == "random") begin
        sum_random += real'(cycle - t_start);
        count_random++;
      end
      if (pair_rsp.limit) limits++;
      if (pair_rsp.z0 !== case_z0[i] || pair_rsp.z1 !== case_z1[i] ||
          32'(pair_rsp.rounds) != case_rounds[i] || 32'(pair_rsp.limit) != case_limit[i] ||
          pair_rsp.tag != 8'(i)) begin
        errors++;
        if (errors < 10) begin
          $display("lanes %0d case %0d (%s): got z %0d %0d rounds %0d limit %0d, want %0d %0d %0d %0d",
                   LANES, i, case_kind[i], pair_rsp.z0, pair_rsp.z1, pair_rsp.rounds,
                   pair_rsp.limit, case_z0[i], case_z1[i], case_rounds[i], case_limit[i]);
        end
      end
      @(negedge clk);
      if (consumed != case_used[i]) begin
        errors++;
        if (errors < 10) begin
          $display("lanes %0d case %0d: consumed %0d records, want %0d", LANES, i, consumed,
                   case_used[i]);
        end
      end
    end
    errors += latency_errors;
    if (latency_checked == 0) begin
      $display("lanes %0d: no trial latency was checked", LANES);
      errors++;
    end
    if (limits == 0) begin
      $display("lanes %0d: the round limit was never reached", LANES);
      errors++;
    end
    mean_random = (count_random != 0) ? sum_random / real'(count_random) : 1.0e9;
    $display("lanes %0d: %0d pairs, %0d trials timed at %0d cycles, mean pair %0.1f cycles over %0d random pairs",
             LANES, cases, latency_checked, TRIAL_LATENCY, mean_random, count_random);
    done = 1'b1;
  end

endmodule
