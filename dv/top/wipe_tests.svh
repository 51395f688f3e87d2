function automatic bit wipe_test_known(string name);
  return name inside {"wipe_after_jobs", "wipe_after_jobs_logn9", "reset_wipe", "reset_wipe_logn9"};
endfunction

// F context entry of its last job and the end of the wipe after it
longint f_done_cycle = 0;
longint f_idle_cycle = 0;

// stores that must still hold words when a reset cuts ffSampling or the wipe after a job, in the order of
// wipe_flags, and the cut into that wipe, about half its length at the default build
localparam logic [15:0] WIPE_LIVE_SAMPLING = 16'b1110_0000_0000_0000;
localparam logic [15:0] WIPE_LIVE_WIPE = 16'b0010_0000_0000_0000;
localparam longint WIPE_CUT = longint'(1) << (MAX_LOGN - 1);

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
  if (f_idle_cycle - f_done_cycle != param("f_wipe")) begin
    fail($sformatf("%s: wipe of %0d cycles after the entry left the F context, stated %0d", what,
                   f_idle_cycle - f_done_cycle, param("f_wipe")));
  end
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

// rise of rst_n, the first rise of WIPE_DONE and the end of the V-context wipe after it, and the last
// run of ffSampling
longint reset_rise_cycle = 0;
longint wipe_done_cycle = 0;
longint v_wipe_cycle = 0;
longint tree_start_cycle = 0;
longint tree_done_cycle = 0;

always @(posedge rst_n) reset_rise_cycle <= cycle;

always @(posedge clk) begin
  if (rst_n) begin
    if ($rose(u_dut.u_seq.wipe_done) && wipe_done_cycle < reset_rise_cycle) wipe_done_cycle <= cycle;
    if ($fell(u_dut.u_seq.v_wiping)) v_wipe_cycle <= cycle;
    if (u_dut.u_fctx.u_tree.cmd_valid && u_dut.u_fctx.u_tree.cmd_ready) tree_start_cycle <= cycle;
    if (u_dut.u_fctx.u_tree.done_valid) tree_done_cycle <= cycle;
  end
end

// reset with the words of the cut job in the engine, then every store once WIPE_DONE is set. The
// probe flags settle two cycles after sampling starts, and a read at a clock edge sees the flags
// of the edge before.
task automatic reset_checked(string what, logic [15:0] want_live);
  logic [15:0] flags;
  longint give_up;
  probe_sample(1'b1);
  wait_cycles(4);
  flags = wipe_flags();
  probe_sample(1'b0);
  $display("%s: stores not zero at the reset:%s", what, flag_names(flags));
  if ((flags & want_live) != '0) begin
    fail($sformatf("%s: these stores were already zero at the reset:%s", what, flag_names(~(flags & want_live))));
  end

  step = {what, ", wipe after reset"};
  apply_reset(5, 1'b0, '0, '0);
  probe_sample(1'b1);
  give_up = cycle + 200_000;
  while (!u_dut.u_seq.wipe_done && cycle < give_up) @(posedge clk);
  wait_cycles(3);
  flags = wipe_flags();
  probe_sample(1'b0);
  if (wipe_done_cycle <= reset_rise_cycle) begin
    fail($sformatf("%s: WIPE_DONE not set within 200000 cycles of the reset", what));
  end else begin
    $display("%s: WIPE_DONE set %0d cycles after rst_n rose, context F free after %0d and context V after %0d",
             what, wipe_done_cycle - reset_rise_cycle, f_idle_cycle - reset_rise_cycle,
             v_wipe_cycle - reset_rise_cycle);
    if (f_idle_cycle <= reset_rise_cycle || v_wipe_cycle <= reset_rise_cycle) begin
      fail($sformatf("%s: context F or V did not wipe after the reset", what));
    end
    if (wipe_done_cycle - reset_rise_cycle != param("reset_wipe")) begin
      fail($sformatf("%s: WIPE_DONE set %0d cycles after rst_n rose, stated %0d", what,
                     wipe_done_cycle - reset_rise_cycle, param("reset_wipe")));
    end
  end
  if (flags != ALL_STORES) begin
    fail($sformatf("%s: once WIPE_DONE was set these stores are not zero:%s", what, flag_names(flags)));
  end
  check_reset_values();
  resume_after_reset();
endtask

// a SIGN cut by reset halfway through ffSampling, as long as the last run took
task automatic reset_in_sampling(int id);
  longint length;
  longint last_start;
  longint give_up;
  string what;
  what = $sformatf("reset in the ffSampling of %s job %0d", op_name(j_op[id]), id);
  step = what;
  length = tree_done_cycle - tree_start_cycle;
  if (length <= 0) begin
    fail($sformatf("%s: no earlier ffSampling run to time it by", what));
    length = 0;
  end
  last_start = tree_start_cycle;
  set_trng(id);
  post(id);
  give_up = cycle + 2_000_000;
  while (tree_start_cycle == last_start && !j_entry_seen[id] && cycle < give_up) @(negedge clk);
  wait_until(tree_start_cycle + length / 2);
  if (j_entry_seen[id] || tree_done_cycle > tree_start_cycle || tree_start_cycle == last_start) begin
    fail($sformatf("%s: ffSampling was not running at the reset", what));
  end
  $display("%s: reset %0d cycles into ffSampling, which ran %0d cycles in the job before", what,
           cycle - tree_start_cycle, length);
  reset_checked(what, WIPE_LIVE_SAMPLING);
endtask

// a SIGN whose entry is written, then a reset halfway through the wipe after it
task automatic reset_in_wipe(int id);
  string what;
  what = $sformatf("reset in the wipe after %s job %0d", op_name(j_op[id]), id);
  step = what;
  set_trng(id);
  post(id);
  wait_done(id);
  wait_until(f_done_cycle + WIPE_CUT);
  if (!u_dut.u_fctx.u_job.wiping) fail($sformatf("%s: the F context was not wiping at the reset", what));
  $display("%s: reset %0d cycles after the entry left the F context", what, cycle - f_done_cycle);
  reset_checked(what, WIPE_LIVE_WIPE);
endtask

task automatic run_reset_wipe_test();
  int id;
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + (test_name == "reset_wipe" ? 3_000_000 : 20_000_000);
  id = 0;
  while (id < job_count) begin
    if (params.exists($sformatf("sampling_cut_%0d", id))) begin
      reset_in_sampling(id);
    end else if (params.exists($sformatf("wipe_cut_%0d", id))) begin
      reset_in_wipe(id);
    end else begin
      step = $sformatf("job %0d %s", id, op_name(j_op[id]));
      set_trng(id);
      post(id);
      wait_done(id);
    end
    id++;
  end
  check_heads();
endtask

task automatic run_jobs_wipe_test();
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

task automatic run_wipe_test();
  if (test_name inside {"reset_wipe", "reset_wipe_logn9"}) run_reset_wipe_test();
  else run_jobs_wipe_test();
endtask
