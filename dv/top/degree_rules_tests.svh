function automatic bit degree_rules_test_known(string name);
  return name inside {"tape_flush_between_jobs", "verify_bound_between_degrees", "verify_over_bound_across_sign_end"};
endfunction

// ffSampling runs, F-context handovers and wipes, and the t0 of the last ABORT write
longint rule_tree_start = 0;
longint rule_tree_done = 0;
longint rule_f_done = 0;
longint rule_f_idle = 0;
longint rule_abort_t0 = 0;
bit rule_abort_open = 1'b0;

always @(posedge clk) begin
  if (rst_n) begin
    if (u_dut.u_fctx.u_tree.cmd_valid && u_dut.u_fctx.u_tree.cmd_ready) rule_tree_start <= cycle;
    if (u_dut.u_fctx.u_tree.done_valid) rule_tree_done <= cycle;
    if (u_dut.u_fctx.done_valid) rule_f_done <= cycle;
    if ($fell(u_dut.u_fctx.busy)) rule_f_idle <= cycle;
    if (s_axil_awvalid && s_axil_awready && {s_axil_awaddr[15:2], 2'b00} == RF_REG_ABORT) rule_abort_open = 1'b1;
    if (rule_abort_open && s_axil_bvalid) begin
      rule_abort_t0 = cycle;
      rule_abort_open = 1'b0;
    end
  end
end

function automatic int rule_signs_posted();
  int count;
  count = 0;
  for (int id = 0; id < job_count; id++) if (j_posted[id] && j_op[id] == 2) count++;
  return count;
endfunction

task automatic rule_check_trng(string what);
  if (trng_taken != TRNG_BLOCK * rule_signs_posted()) begin
    fail($sformatf("%s: %0d TRNG words taken by %0d SIGN jobs, expected %0d", what, trng_taken, rule_signs_posted(),
                   TRNG_BLOCK * rule_signs_posted()));
  end
endtask

task automatic rule_wait_until(longint target);
  while (cycle < target) @(negedge clk);
endtask

task automatic rule_wait_f_idle(string what);
  longint give_up;
  give_up = cycle + 100_000;
  while (u_dut.u_fctx.busy && cycle < give_up) @(negedge clk);
  if (u_dut.u_fctx.busy) fail($sformatf("%s: context F still busy 100000 cycles later", what));

  // the monitor sees the fall of busy one edge after this loop does
  wait_cycles(2);
endtask

// tape flush

task automatic rule_pair(int id);
  int ids[$];
  ids.push_back(id);
  ids.push_back(id + 1);
  step = $sformatf("%s job %0d with SIGN_DET job %0d behind it", op_name(j_op[id]), id, id + 1);
  post_group(ids);
  wait_done(id);
  wait_done(id + 1);
endtask

// the SIGN is aborted halfway through its ffSampling, timed by the run of the job before
task automatic rule_abort_pair(int id);
  longint length;
  longint last_start;
  longint start;
  longint give_up;
  int ids[$];
  string what;
  what = $sformatf("SIGN job %0d aborted in ffSampling, SIGN_DET job %0d behind it", id, id + 1);
  step = what;
  length = rule_tree_done > rule_tree_start ? rule_tree_done - rule_tree_start : 0;
  last_start = rule_tree_start;
  ids.push_back(id);
  ids.push_back(id + 1);
  post_group(ids);
  give_up = cycle + 1_000_000;
  while (rule_tree_start == last_start && !j_entry_seen[id] && cycle < give_up) @(negedge clk);
  start = rule_tree_start;
  if (start == last_start) begin
    fail($sformatf("%s: the SIGN never started ffSampling", what));
  end else begin
    rule_wait_until(start + length / 2 - 8);
    abort_write(j_queue[id], j_index[id]);
    rule_wait_until(rule_abort_t0 + 3);
    if (rule_tree_done >= start && rule_tree_done <= rule_abort_t0 + 2) begin
      fail($sformatf("%s: ffSampling ended at t0 + %0d, before the abort reached it at t0 + 2", what,
                     rule_tree_done - rule_abort_t0));
    end
    $display("%s: abort t0 %0d cycles into ffSampling, which ran %0d cycles in the job before", what,
             rule_abort_t0 - start, length);
  end
  wait_done(id);
  wait_done(id + 1);
endtask

task automatic rule_tape_flush();
  int id;
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + 2_000_000;
  id = 0;
  while (id < job_count) begin
    if (params.exists($sformatf("pair_%0d", id))) begin
      rule_pair(id);
      id += 2;
    end else if (params.exists($sformatf("abort_%0d", id))) begin
      rule_abort_pair(id);
      id += 2;
    end else begin
      run_serial(id, id + 1);
      id++;
    end
  end
  check_heads();
  rule_check_trng("tape_flush_between_jobs");
endtask

// bound of the VERIFY's own logn beside a SIGN at MAX_LOGN

task automatic rule_bound_between_degrees();
  int sign;
  int first;
  int last;
  int ids[$];
  longint give_up;
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + 3_000_000;
  run_serial(0, int'(param("serial")));
  sign = int'(param("sign"));
  first = int'(param("verify_first"));
  last = int'(param("verify_end"));

  // the VERIFY jobs are posted once the SIGN reads its message, and all must end before it does
  step = $sformatf("SIGN job %0d at logn %0d with VERIFY jobs %0d to %0d at logn %0d", sign, j_key_logn[sign], first,
                   last - 1, j_logn[first]);
  ids.push_back(sign);
  ids.push_back(sign + 1);
  post_group(ids);
  give_up = cycle + 1_000_000;
  while (j_msg_beats[sign] == 0 && !j_entry_seen[sign] && cycle < give_up) @(negedge clk);
  ids.delete();
  for (int id = first; id < last; id++) ids.push_back(id);
  post_group(ids);
  for (int id = sign; id < last; id++) wait_done(id);
  for (int id = first; id < last; id++) begin
    if (!(j_ar_cycle[id] > j_ar_cycle[sign] && j_aw_cycle[id] < j_aw_cycle[sign])) begin
      fail($sformatf("VERIFY job %0d ran from %0d to %0d, outside SIGN job %0d (%0d to %0d)", id, j_ar_cycle[id],
                     j_aw_cycle[id], sign, j_ar_cycle[sign], j_aw_cycle[sign]));
    end
    $display("%s: VERIFY job %0d at logn %0d %s", step, id, j_logn[id], status_name(j_status_seen[id]));
  end
  $display("%s: squared norms %0d and %0d around the logn %0d bound %0d (logn %0d bound %0d)", step,
           param("norm_under"), param("norm_over"), j_logn[first], param("bound_below"), j_key_logn[sign],
           param("bound_top"));
  check_heads();
  rule_check_trng("verify_bound_between_degrees");
endtask

// over-bound VERIFY jobs across the end of a SIGN and the F wipe after it

longint rule_sign_tail = 0;
longint rule_wipe_length = 0;
longint rule_verify_length = 0;

task automatic rule_timing_sign(int id);
  longint last_done;
  step = $sformatf("SIGN job %0d timed alone", id);
  last_done = rule_tree_done;
  post(id);
  wait_done(id);
  rule_wait_f_idle(step);
  if (rule_tree_done == last_done) fail($sformatf("%s: no ffSampling run seen", step));
  rule_sign_tail = rule_f_done - rule_tree_done;
  rule_wipe_length = rule_f_idle - rule_f_done;
  $display("%s: entry handed over %0d cycles after ffSampling ended, wipe of %0d cycles", step, rule_sign_tail,
           rule_wipe_length);
endtask

task automatic rule_timing_verify(int id);
  longint posted;
  step = $sformatf("VERIFY job %0d timed alone", id);
  posted = cycle;
  post(id);
  wait_done(id);
  rule_verify_length = j_aw_cycle[id] - posted;
  $display("%s: completion write %0d cycles after the post", step, rule_verify_length);
endtask

// the stream is posted so that its first VERIFY ends about one VERIFY before the SIGN hands over its entry
task automatic rule_stream(int sign, int count, int round);
  longint last_done;
  longint post_at;
  longint give_up;
  longint first_end;
  longint last_end;
  int during_wipe;
  int ids[$];
  string ends;
  step = $sformatf("SIGN job %0d with %0d VERIFY jobs across its end", sign, count);
  last_done = rule_tree_done;
  post(sign);
  give_up = cycle + 1_000_000;
  while (rule_tree_done == last_done && !j_entry_seen[sign] && cycle < give_up) @(negedge clk);
  if (rule_tree_done == last_done) fail($sformatf("%s: no ffSampling run seen", step));
  post_at = rule_tree_done + rule_sign_tail - 2 * rule_verify_length + round * rule_verify_length / 2;
  rule_wait_until(post_at);
  for (int id = sign + 1; id <= sign + count; id++) ids.push_back(id);
  post_group(ids);
  wait_done(sign);
  for (int id = sign + 1; id <= sign + count; id++) wait_done(id);
  rule_wait_f_idle(step);

  // the stream must cover the handover and the whole wipe, each VERIFY starting as the one before ends
  first_end = j_aw_cycle[sign + 1];
  last_end = j_aw_cycle[sign + count];
  during_wipe = 0;
  ends = "";
  for (int id = sign + 1; id <= sign + count; id++) begin
    if (j_aw_cycle[id] > rule_f_done && j_aw_cycle[id] <= rule_f_idle) during_wipe++;
    ends = {ends, $sformatf(" %0d", j_aw_cycle[id] - rule_f_done)};
  end
  $display("%s: VERIFY completion writes at handover +%s, wipe ends at handover + %0d", step, ends,
           rule_f_idle - rule_f_done);
  if (rule_f_idle <= rule_f_done) fail($sformatf("%s: the end of the F wipe after the SIGN was not seen", step));
  if (first_end > rule_f_done) begin
    fail($sformatf("%s: the first VERIFY ended %0d cycles after the SIGN handed over its entry", step,
                   first_end - rule_f_done));
  end
  if (last_end <= rule_f_idle) begin
    fail($sformatf("%s: the last VERIFY ended %0d cycles before the F wipe did", step, rule_f_idle - last_end));
  end
  if (during_wipe == 0) fail($sformatf("%s: no VERIFY ended during the F wipe", step));
endtask

task automatic rule_over_bound_across_sign_end();
  int id;
  int round;
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + 2_000_000;
  id = 0;
  round = 0;
  while (id < job_count) begin
    if (params.exists($sformatf("timing_sign_%0d", id))) begin
      rule_timing_sign(id);
      round = 0;
      id++;
    end else if (params.exists($sformatf("timing_verify_%0d", id))) begin
      rule_timing_verify(id);
      id++;
    end else if (params.exists($sformatf("stream_%0d", id))) begin
      rule_stream(id, int'(param($sformatf("stream_%0d", id))), round);
      id += int'(param($sformatf("stream_%0d", id))) + 1;
      round++;
    end else begin
      run_serial(id, id + 1);
      id++;
    end
  end
  check_heads();
  rule_check_trng("verify_over_bound_across_sign_end");
endtask

task automatic run_degree_rules_test();
  case (test_name)
    "tape_flush_between_jobs": fork rule_tape_flush(); join
    "verify_bound_between_degrees": fork rule_bound_between_degrees(); join
    default: fork rule_over_bound_across_sign_end(); join
  endcase
endtask
