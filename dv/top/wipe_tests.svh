function automatic bit wipe_test_known(string name);
  return name == "wipe_after_jobs" || name == "wipe_after_jobs_logn9";
endfunction

// F context entry of its last job and the end of the wipe after it
longint f_done_cycle = 0;
longint f_idle_cycle = 0;

always @(posedge clk) begin
  if (rst_n) begin
    if (u_dut.u_fctx.done_valid) f_done_cycle <= cycle;
    if ($fell(u_dut.u_fctx.busy)) f_idle_cycle <= cycle;
  end
end

task automatic check_f_stores(string what);
  logic [15:0] flags;
  flags = wipe_flags();
  if ((flags & F_STORES) != F_STORES) begin
    fail($sformatf("%s: these stores are not zero:%s", what, flag_names(flags | ~F_STORES)));
  end
endtask

// one F job, then the stores once the context has left its wipe
task automatic wipe_checked_job(int id);
  longint give_up;
  string what;
  what = $sformatf("after %s job %0d", op_name(j_op[id]), id);
  step = what;
  post(id);
  wait_done(id);
  probe_sample(1'b1);
  give_up = cycle + 100_000;
  while (u_dut.u_fctx.busy && cycle < give_up) @(negedge clk);
  if (u_dut.u_fctx.busy) fail($sformatf("%s: the F context is still busy", what));
  wait_cycles(3);
  check_f_stores(what);
  probe_sample(1'b0);
  $display("%s: %s, wipe of %0d cycles after the entry left the F context", what,
           status_name(j_status_seen[id]), f_idle_cycle - f_done_cycle);
endtask

// a ZEROIZE of the job's region posted as the job's entry is written, checked at its own entry
task automatic wipe_zeroize_job(int id, int zeroize);
  string what;
  what = $sformatf("ZEROIZE job %0d after %s job %0d", zeroize, op_name(j_op[id]), id);
  step = what;
  post(id);
  wait_done(id);
  probe_sample(1'b1);
  if (!u_dut.u_fctx.busy) fail($sformatf("%s: the F context had finished its wipe before the ZEROIZE", what));
  post(zeroize);
  wait_done(zeroize);
  wait_cycles(4);
  probe_sample(1'b0);
  if (!job_wipe_seen[zeroize]) begin
    fail($sformatf("%s: the wipe probe was not sampled at its entry", what));
  end else if ((job_wipe_flags[zeroize] & F_STORES) != F_STORES) begin
    fail($sformatf("%s: at its entry these stores are not zero:%s", what,
                   flag_names(job_wipe_flags[zeroize] | ~F_STORES)));
  end
  if (j_aw_cycle[zeroize] <= f_idle_cycle) fail($sformatf("%s: its entry was written during the F wipe", what));
endtask

// two jobs of one queue posted together
task automatic wipe_pair(int id);
  int ids[$];
  ids.push_back(id);
  ids.push_back(id + 1);
  step = $sformatf("%s jobs %0d and %0d back to back", op_name(j_op[id]), id, id + 1);
  post_group(ids);
  wait_done(id);
  wait_done(id + 1);
  $display("%s jobs %0d and %0d back to back: entries %0d cycles apart, %0d and %0d cycles counted",
           op_name(j_op[id]), id, id + 1, j_aw_cycle[id + 1] - j_aw_cycle[id], j_cycles_seen[id],
           j_cycles_seen[id + 1]);
endtask

task automatic run_wipe_test();
  int id;
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + (test_name == "wipe_after_jobs" ? 3_000_000 : 20_000_000);
  id = 0;
  while (id < job_count) begin
    if (params.exists($sformatf("check_%0d", id))) begin
      wipe_checked_job(id);
      id++;
    end else if (params.exists($sformatf("zeroize_%0d", id))) begin
      wipe_zeroize_job(id, int'(param($sformatf("zeroize_%0d", id))));
      id += 2;
    end else if (params.exists($sformatf("pair_%0d", id))) begin
      wipe_pair(id);
      id += 2;
    end else begin
      step = $sformatf("job %0d %s", id, op_name(j_op[id]));
      post(id);
      wait_done(id);
      id++;
    end
  end
  check_heads();
endtask
