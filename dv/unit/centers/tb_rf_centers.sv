module tb_rf_centers #(
  parameter int unsigned FP_PIPES = rf_pkg::RF_CFG_DEFAULT.fp_pipes,
  parameter int unsigned LANES = rf_pkg::RF_CFG_DEFAULT.sampler_lanes,
  parameter int unsigned SLOTS = rf_pkg::RF_CFG_DEFAULT.key_slots,
  parameter int unsigned MAX_LOGN = rf_pkg::RF_CFG_DEFAULT.max_logn
);
  import rf_pkg::*;

  localparam rf_cfg_t CFG = '{sampler_lanes: LANES, fp_pipes: FP_PIPES, key_slots: SLOTS, max_logn: MAX_LOGN};
  localparam int unsigned P = CFG.fp_pipes;
  localparam int unsigned REGIONS = rf_regions(CFG);
  localparam longint unsigned KEY_BASE = 64'h1_0000_0000;
  localparam longint unsigned MSG_BASE = 64'h2_0000_0000;
  localparam longint unsigned SIG_BASE = 64'h3_0000_0000;
  localparam longint unsigned STRIDE = 64'h1_0000;
  localparam int unsigned CONST_WORDS = 8192;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  string dir;
  int unsigned job_timeout;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // cycle watchdog over the whole run, so a hang outside a job is a failure too
  longint unsigned watchdog_cycles = 2_000_000;
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    wait (cycle >= watchdog_cycles);
    $display("ERROR: cycle watchdog expired after %0d cycles", watchdog_cycles);
    $fatal(1, "TEST FAILED rf_fctx centers: watchdog");
  end

  `include "rf_fctx_bench.svh"

  assign region_valid_all = region_valid;
  assign region_req_all = region_req;
  assign region_rsp_valid = region_rsp_all;

  // every job is a LOAD_KEY or a SIGN_DET, so the TRNG stays silent
  assign trng_valid = 1'b0;
  assign trng_data = '0;

  // crafted target of the current job, as work-memory entries (t0 from entry 0, t1 from n/2)
  localparam int unsigned TARGET_MAX = 1 << MAX_LOGN;

  int target_count;
  rf_cplx_t target_old[TARGET_MAX];
  rf_cplx_t target_new[TARGET_MAX];
  int unsigned target_entry[TARGET_MAX];
  logic [1:0] target_bank[TARGET_MAX];
  int unsigned target_lane[TARGET_MAX];
  int unsigned target_addr[TARGET_MAX];
  logic target_placed[TARGET_MAX];
  logic target_watch;

  // the target passes and the copies for the walker are chained without a gap, so each entry
  // is replaced in the cycle in which the engine writes the model's value, before a later pass reads it
  for (genvar b = 0; b < 4; b++) begin : g_target_bank
    for (genvar p = 0; p < P; p++) begin : g_target_lane
      always @(negedge clk) begin
        if (target_watch) begin
          for (int k = 0; k < target_count; k++) begin
            if (!target_placed[k] && target_bank[k] == 2'(b) && target_lane[k] == p &&
                dut.u_fft.u_mem.g_bank[b].g_lane[p].g_ram.u_ram.g_flops.array[target_addr[k]] === target_old[k]) begin
              dut.u_fft.u_mem.g_bank[b].g_lane[p].g_ram.u_ram.g_flops.array[target_addr[k]] = target_new[k];
              target_placed[k] = 1'b1;
            end
          end
        end
      end
    end
  end

  // pairs at the sampler port
  rf_pair_req_t pair_reqs[$];
  rf_pair_rsp_t pair_rsps[$];

  always @(posedge clk) begin
    if (dut.pair_valid && dut.pair_ready) pair_reqs.push_back(dut.pair_req);
    if (dut.pair_rsp_valid) pair_rsps.push_back(dut.pair_rsp);
  end

  // helpers
  function automatic int read_bytes(string name, ref logic [7:0] data[$]);
    int fd;
    int value;
    data.delete();
    if (name == "-") return 0;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", dir, name);
    while ($fscanf(fd, "%h", value) == 1) data.push_back(8'(value));
    $fclose(fd);
    return data.size();
  endfunction

  function automatic void read_target(string name);
    int fd;
    int unsigned entry;
    logic [63:0] old_re;
    logic [63:0] old_im;
    logic [63:0] new_re;
    logic [63:0] new_im;
    int unsigned row;
    target_count = 0;
    if (name == "-") return;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", dir, name);
    while ($fscanf(fd, "%d %h %h %h %h", entry, old_re, old_im, new_re, new_im) == 5) begin
      if (target_count == int'(TARGET_MAX)) $fatal(1, "%s holds more than %0d entries", name, TARGET_MAX);
      // entry e is lane e % FP_PIPES of row e / FP_PIPES, and a row sits in bank {^row, row[0]} at row >> 2
      row = entry / P;
      target_entry[target_count] = entry;
      target_old[target_count] = '{re: old_re, im: old_im};
      target_new[target_count] = '{re: new_re, im: new_im};
      target_bank[target_count] = rf_fft_pkg::rf_fft_bank(rf_fft_pkg::ROW_W'(row));
      target_lane[target_count] = entry % P;
      target_addr[target_count] = row >> 2;
      target_placed[target_count] = 1'b0;
      target_count++;
    end
    $fclose(fd);
    if (target_count == 0) $fatal(1, "%s holds no entries", name);
  endfunction

  task automatic check_signature(string name, longint unsigned addr);
    logic [7:0] want[$];
    int count;
    int bad;
    count = read_bytes(name, want);
    bad = 0;
    for (int k = 0; k < count; k++) begin
      if (u_mem.read_byte(addr + longint'(k)) !== want[k]) begin
        if (bad < 6) $display("  byte %0d: got %02h expected %02h", k, u_mem.read_byte(addr + longint'(k)), want[k]);
        bad++;
      end
    end
    if (bad != 0) begin
      $display("ERROR: %s: %0d of %0d signature bytes differ", name, bad, count);
      errors++;
    end else begin
      $display("  signature %s matches (%0d bytes)", name, count);
    end
  endtask

  task automatic check_pairs(string name);
    int fd;
    logic [63:0] center0;
    logic [63:0] center1;
    logic [63:0] leaf;
    int z0;
    int z1;
    int rounds;
    int count;
    int bad;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", dir, name);
    count = 0;
    bad = 0;
    while ($fscanf(fd, "%h %h %h %d %d %d", center0, center1, leaf, z0, z1, rounds) == 6) begin
      if (count < pair_reqs.size() && count < pair_rsps.size()) begin
        if (pair_reqs[count].center0 !== center0 || pair_reqs[count].center1 !== center1 ||
            pair_reqs[count].leaf !== leaf || pair_rsps[count].z0 !== 32'(z0) || pair_rsps[count].z1 !== 32'(z1) ||
            pair_rsps[count].rounds !== 7'(rounds) || pair_rsps[count].limit !== 1'b0) begin
          if (bad < 6) begin
            $display("  pair %0d: centers %016h %016h leaf %016h gave %0d %0d in %0d rounds", count,
                     pair_reqs[count].center0, pair_reqs[count].center1, pair_reqs[count].leaf,
                     pair_rsps[count].z0, pair_rsps[count].z1, pair_rsps[count].rounds);
            $display("  pair %0d: expected %016h %016h leaf %016h giving %0d %0d in %0d rounds", count,
                     center0, center1, leaf, z0, z1, rounds);
          end
          bad++;
        end
      end
      count++;
    end
    $fclose(fd);
    if (pair_reqs.size() != count || pair_rsps.size() != count) begin
      $display("ERROR: %s: %0d pair requests and %0d results, expected %0d", name, pair_reqs.size(),
               pair_rsps.size(), count);
      errors++;
    end else if (bad != 0) begin
      $display("ERROR: %s: %0d of %0d pairs differ", name, bad, count);
      errors++;
    end else begin
      $display("  %0d pairs match, first centers %016h %016h, last centers %016h %016h", count,
               pair_reqs[0].center0, pair_reqs[0].center1, pair_reqs[count-1].center0, pair_reqs[count-1].center1);
    end
  endtask

  // job script
  initial begin
    int fd;
    int fields;
    int opcode;
    int logn;
    int case_id;
    int msg_len;
    int status;
    int restarts;
    string key_file;
    string msg_file;
    string sig_file;
    string target_file;
    string pairs_file;
    logic got_done;
    int placed;
    rf_f_done_t result;
    logic [7:0] bytes[$];
    int jobs;
    longint unsigned start_cycle;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "missing +vectors=<dir>");
    if (!$value$plusargs("timeout=%d", job_timeout)) job_timeout = 400000;
    job_valid = 1'b0;
    job = '0;
    job_abort = 1'b0;
    fault = 1'b0;
    restart_limit = 16'hffff;
    f_region = '0;
    const_wr_valid = 1'b0;
    const_wr_addr = '0;
    const_wr_data = '0;
    const_set = 1'b0;
    const_lock = 1'b0;
    target_count = 0;
    target_watch = 1'b0;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    load_constants({dir, "/const_words.hex"});

    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/jobs.txt", dir);
    jobs = 0;
    while (1) begin
      fields = $fscanf(fd, "%d %d %d %d %d %d %s %s %s %s %s\n", opcode, logn, case_id, msg_len, status,
                       restarts, key_file, msg_file, sig_file, target_file, pairs_file);
      if (fields <= 0) break;
      if (fields != 11) $fatal(1, "jobs.txt line %0d has %0d fields", jobs + 1, fields);
      jobs++;

      // memory images of the job
      if (read_bytes(key_file, bytes) != 0) begin
        foreach (bytes[k]) u_mem.write_byte(KEY_BASE + STRIDE * longint'(case_id) + longint'(k), bytes[k]);
      end
      if (read_bytes(msg_file, bytes) != msg_len) $fatal(1, "%s does not hold %0d bytes", msg_file, msg_len);
      foreach (bytes[k]) u_mem.write_byte(MSG_BASE + STRIDE * longint'(case_id) + longint'(k), bytes[k]);
      for (int k = 0; k < 4096; k++) u_mem.write_byte(SIG_BASE + STRIDE * longint'(case_id) + longint'(k), 8'h00);
      read_target(target_file);
      pair_reqs.delete();
      pair_rsps.delete();

      // dispatch as rf_seq would
      @(negedge clk);
      job = '0;
      job.desc.opcode = rf_opcode_e'(opcode);
      job.desc.logn = 8'(logn);
      job.desc.key_addr = KEY_BASE + STRIDE * longint'(case_id);
      job.desc.msg_addr = MSG_BASE + STRIDE * longint'(case_id);
      job.desc.sig_addr = SIG_BASE + STRIDE * longint'(case_id);
      job.desc.msg_len = 32'(msg_len);
      job.desc.tag = 32'(jobs);
      job.region = '0;
      job.logn = 4'(logn);
      job_valid = 1'b1;
      @(posedge clk);
      while (!job_ready) @(posedge clk);
      @(negedge clk);
      job_valid = 1'b0;
      start_cycle = cycle;
      target_watch = target_count != 0;
      while (!done_valid && cycle - start_cycle < longint'(job_timeout)) @(negedge clk);
      target_watch = 1'b0;
      got_done = done_valid;
      result = done;
      if (!got_done) begin
        $display("ERROR: job %0d (opcode %0d, logn %0d) timed out after %0d cycles (sign state %0d, key state %0d)",
                 jobs, opcode, logn, job_timeout, dut.u_sign.state, dut.u_keyx.state);
        errors++;
        break;
      end
      $display("job %0d: opcode %0d logn %0d status %0d restarts %0d in %0d cycles (expected %0d, %0d)",
               jobs, opcode, logn, result.status, result.restarts, cycle - start_cycle, status, restarts);
      if (int'(result.status) != status || int'(result.restarts) != restarts) begin
        $display("ERROR: job %0d: status %0d restarts %0d, expected %0d and %0d", jobs, result.status,
                 result.restarts, status, restarts);
        errors++;
      end
      placed = 0;
      for (int k = 0; k < target_count; k++) begin
        if (target_placed[k]) begin
          placed++;
        end else if (k - placed < 6) begin
          $display("  target entry %0d never held the model value %032h", target_entry[k], target_old[k]);
        end
      end
      if (placed != target_count) begin
        $display("ERROR: job %0d: %0d of %0d target entries never held the model value, so the crafted target is incomplete",
                 jobs, target_count - placed, target_count);
        errors++;
      end else if (target_count != 0) begin
        $display("  target equal to the model and replaced (%0d entries)", target_count);
      end
      repeat (4) @(posedge clk);
      // every F job leaves its sponges cleared
      if (u_keccak.g_sponge[0].u_sponge.state != '0 || u_keccak.g_sponge[2].u_sponge.state != '0) begin
        $display("ERROR: job %0d left sponge state behind", jobs);
        errors++;
      end
      if (sig_file != "-") check_signature(sig_file, SIG_BASE + STRIDE * longint'(case_id));
      if (pairs_file != "-") check_pairs(pairs_file);
    end
    $fclose(fd);

    if (jobs == 0) begin
      $display("ERROR: no jobs in the script");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED: %0d crafted-center jobs", jobs);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 20000000);
    $display("TEST FAILED: global time-out");
    $finish;
  end

endmodule
