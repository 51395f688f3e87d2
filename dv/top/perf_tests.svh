function automatic bit perf_test_known(string name);
  return name == "perf_sign" || name == "perf_load_key";
endfunction

// one line per opcode and logn, summed over the jobs that completed OK, for the run to merge across chunks
task automatic perf_report();
  longint total[string];
  longint port_total[string];
  longint low[string];
  longint high[string];
  int count[string];
  int waited[string];
  int mismatch[string];
  for (int id = 0; id < job_count; id++) begin
    string key;
    longint port;
    if (!j_done[id]) continue;
    if (j_status_seen[id] != 0) begin
      fail($sformatf("job %0d (%s at logn %0d) completed %s", id, op_name(j_op[id]), j_key_logn[id],
                     status_name(j_status_seen[id])));
      continue;
    end
    key = $sformatf("%s %0d", op_name(j_op[id]), j_key_logn[id]);
    port = j_aw_cycle[id] - j_ar_cycle[id];
    if (!count.exists(key)) begin
      total[key] = 0;
      port_total[key] = 0;
      low[key] = j_cycles_seen[id];
      high[key] = j_cycles_seen[id];
      count[key] = 0;
      waited[key] = 0;
      mismatch[key] = 0;
    end
    total[key] += j_cycles_seen[id];
    port_total[key] += port;
    count[key]++;
    if (j_cycles_seen[id] < low[key]) low[key] = j_cycles_seen[id];
    if (j_cycles_seen[id] > high[key]) high[key] = j_cycles_seen[id];
    if (j_waited[id]) waited[key]++;
    else if (port != j_cycles_seen[id]) mismatch[key]++;
  end
  foreach (count[key]) begin
    $display("PERF %s count=%0d sum=%0d min=%0d max=%0d port_sum=%0d waited=%0d mismatch=%0d", key, count[key],
             total[key], low[key], high[key], port_total[key], waited[key], mismatch[key]);
  end
endtask

task automatic run_perf_test();
  if (params.exists("unsupported")) begin
    fail("the performance targets are stated for the default build only, and this case was written for another");
    return;
  end

  // keys resident and one job at a time
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + 64'(job_count) * 700_000;
  for (int id = 0; id < job_count; id++) begin
    step = $sformatf("job %0d %s", id, op_name(j_op[id]));

    // the next F job would otherwise wait in its head buffer for the wipe after the last one
    poll(RF_REG_STATUS, 32'h1 << RF_STATUS_IDLE, 32'h1 << RF_STATUS_IDLE, 20_000, "idle before the next job");
    post(id);
    wait_done(id, 2_000_000);
    if (id % 20 == 19) $display("perf: %0d of %0d jobs done at cycle %0d", id + 1, job_count, cycle);
  end
  check_heads();
  if (trng_taken != TRNG_BLOCK * int'(test_name == "perf_sign" ? param("messages") * 2 : 0)) begin
    fail($sformatf("%0d TRNG words taken, expected %0d per SIGN", trng_taken, TRNG_BLOCK));
  end
  perf_report();
endtask
