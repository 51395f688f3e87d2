function automatic bit zeroize_test_known(string name);
  return name inside {"zeroize_during_load_key", "zeroize_max_logn_key", "zeroize_after_rejected_key",
                      "zeroize_during_f_wipe"};
endfunction

localparam int ZEROIZE_FIRST_WIPE = 0;

// a region wipe writes one row a cycle, so the first wipe of a LOAD_KEY lasts at least this long
localparam longint ZEROIZE_REGION_WIPE = longint'(1) << (MAX_LOGN + 1);

// the stimulus needs the ZEROIZE's descriptor well inside the F wipe
localparam longint ZEROIZE_WIPE_MARGIN = 100;

// with the writer idle, AWVALID rises for the INVALID entry of a rejected key this long after context F hands
// it over, once its regions are wiped, or this long after a ZEROIZE that takes the regions is dispatched
localparam longint REJECTED_ENTRY_AFTER_HANDOVER = (longint'(1) << (MAX_LOGN + 1)) + 9;
localparam longint REJECTED_ENTRY_AFTER_ZEROIZE = 8;

function automatic bit zeroize_arrived(int id);
  return j_fetched[id] && j_rlast_cycle[id] > j_ar_cycle[id];
endfunction

task automatic zeroize_wait_arrived(int id, longint limit);
  longint give_up;
  give_up = cycle + limit;
  while (!zeroize_arrived(id) && cycle < give_up) @(negedge clk);
  if (!zeroize_arrived(id)) fail($sformatf("job %0d (%s) did not arrive within %0d cycles", id, op_name(j_op[id]),
                                          limit));
endtask

task automatic zeroize_wait_entry(int id, longint limit);
  longint give_up;
  give_up = cycle + limit;
  while (!j_entry_seen[id] && cycle < give_up) @(negedge clk);
  if (!j_entry_seen[id]) fail($sformatf("job %0d (%s) wrote no entry within %0d cycles", id, op_name(j_op[id]),
                                       limit));
endtask

function automatic int zeroize_entry_position(int id);
  foreach (completion_order[k]) if (completion_order[k] == id) return k;
  return -1;
endfunction

function automatic void zeroize_check_order(int first, int second, string what);
  if (zeroize_entry_position(first) < 0 || zeroize_entry_position(second) < zeroize_entry_position(first)) begin
    fail($sformatf("%s: the entry of job %0d (%s) was not written before the entry of job %0d (%s)", what, first,
                   op_name(j_op[first]), second, op_name(j_op[second])));
  end
endfunction

function automatic void check_zeroize_stores(int zeroize, string what);
  if (!job_wipe_seen[zeroize]) begin
    fail($sformatf("%s: the wipe probe was not sampled at the entry of ZEROIZE job %0d", what, zeroize));
  end else if ((job_wipe_flags[zeroize] & F_STORES) != F_STORES) begin
    fail($sformatf("%s: at the entry of ZEROIZE job %0d these stores are not zero:%s", what, zeroize,
                   flag_names(job_wipe_flags[zeroize] | ~F_STORES)));
  end
endfunction

// a ZEROIZE of the LOAD_KEY's region, landed in its first wipe or in its expansion. rf_fctx takes the job only
// once the first wipe is over, and an idle engine dispatches the LOAD_KEY as its descriptor arrives, so the
// first wipe is timed from that arrival and the expansion from the handshake into rf_fctx.
task automatic zeroize_cut(int id);
  int ref_id;
  int permille;
  int phase;
  int zeroize;
  int ids[$];
  longint length;
  longint start;
  longint target;
  longint t0;
  longint give_up;
  string what;
  ref_id = int'(param($sformatf("ref_%0d", id)));
  permille = int'(param($sformatf("land_%0d", id)));
  phase = int'(param($sformatf("phase_%0d", id)));
  zeroize = int'(param($sformatf("zeroize_%0d", id)));
  what = $sformatf("ZEROIZE job %0d in the %s of logn %0d LOAD_KEY job %0d", zeroize,
                   phase == ZEROIZE_FIRST_WIPE ? "first wipe" : $sformatf("expansion at %0d per mille", permille),
                   j_logn[id], id);
  step = what;
  length = j_aw_cycle[ref_id] - job_dispatch[ref_id];
  if (j_status_seen[ref_id] != 0 || job_dispatch[ref_id] == 0 || length <= 0) begin
    fail($sformatf("reference job %0d gives no interval (status %s, %0d cycles from rf_fctx taking it to its entry)",
                   ref_id, status_name(j_status_seen[ref_id]), length));
    return;
  end

  wait_f_wipe();
  aborted_job = id;
  abort_t0 = 0;
  abort_stop_after = 0;
  abort_zero_from = 0;
  post(id);
  give_up = cycle + 4 * length + 100_000;
  if (phase == ZEROIZE_FIRST_WIPE) begin
    zeroize_wait_arrived(id, 100_000);
    start = j_rlast_cycle[id];
    target = start;
  end else begin
    while (job_dispatch[id] == 0 && !j_entry_seen[id] && cycle < give_up) @(negedge clk);
    if (job_dispatch[id] == 0) begin
      fail("rf_fctx never took the LOAD_KEY");
      wait_done(id);
      return;
    end
    start = job_dispatch[id];
    target = start + length * permille / 1000;
  end
  probe_sample(1'b1);

  // the descriptor arrives about a fetch after the tail write
  wait_until(target - 24);
  ids.push_back(zeroize);
  ids.push_back(zeroize + 1);
  post_group(ids);
  zeroize_wait_arrived(zeroize, 100_000);
  t0 = j_rlast_cycle[zeroize];
  abort_stop_after = t0 + STOP_START_ZEROIZE;
  abort_zero_from = t0 + ZERO_DATA_FROM_ZEROIZE;
  stop_watch(t0, STOP_ADDRESS_LATEST_ZEROIZE);
  if (phase == ZEROIZE_FIRST_WIPE) begin
    $display("%s: t0 %0d cycles after the LOAD_KEY arrived, rf_fctx %s", what, t0 - start,
             job_dispatch[id] == 0 ? "never took it" : $sformatf("took it %0d cycles after it arrived",
                                                                 job_dispatch[id] - start));
    if (t0 - start >= ZEROIZE_REGION_WIPE || (job_dispatch[id] != 0 && job_dispatch[id] <= t0)) begin
      fail($sformatf("t0 lies %0d cycles after the LOAD_KEY arrived, outside its first wipe of %0d rows",
                     t0 - start, ZEROIZE_REGION_WIPE));
    end
  end else begin
    $display("%s: t0 %0d cycles after rf_fctx took the LOAD_KEY, whose reference took %0d cycles from there",
             what, t0 - start, length);
    if (t0 <= start || j_entry_seen[id]) begin
      fail($sformatf("t0 lies %0d cycles after rf_fctx took the LOAD_KEY, outside the expansion", t0 - start));
    end
  end

  wait_done(id);
  wait_done(zeroize);
  wait_done(zeroize + 1);
  probe_sample(1'b0);
  zeroize_check_order(id, zeroize, what);
  check_stopped(id, t0, STOP_ADDRESS_LATEST_ZEROIZE, 1'b1, what);
  aborted_job = -1;
endtask

// a ZEROIZE of a region the LOAD_KEY does not use, dispatched in the LOAD_KEY's first wipe
task automatic zeroize_other_region(int load);
  int zeroize;
  string what;
  zeroize = int'(param($sformatf("other_%0d", load)));
  what = $sformatf("ZEROIZE job %0d of slot %0d half %0d in the first wipe of LOAD_KEY job %0d", zeroize,
                   j_slot[zeroize], j_half[zeroize], load);
  step = what;
  wait_f_wipe();
  post(load);
  zeroize_wait_arrived(load, 100_000);
  post(zeroize);
  zeroize_wait_arrived(zeroize, 100_000);
  if (j_rlast_cycle[zeroize] - j_rlast_cycle[load] >= ZEROIZE_REGION_WIPE ||
      (job_dispatch[load] != 0 && job_dispatch[load] <= j_rlast_cycle[zeroize])) begin
    fail("the ZEROIZE did not arrive within the first wipe of the LOAD_KEY");
  end
  wait_done(load);
  wait_done(zeroize);
  $display("%s: arrived %0d cycles after the LOAD_KEY, entry written %0d cycles after it arrived, rf_fctx took the LOAD_KEY %0d cycles after the LOAD_KEY arrived, LOAD_KEY %s",
           what, j_rlast_cycle[zeroize] - j_rlast_cycle[load], j_aw_cycle[zeroize] - j_rlast_cycle[zeroize],
           job_dispatch[load] - j_rlast_cycle[load], status_name(j_status_seen[load]));
endtask

// a ZEROIZE of the region of a rejected key, dispatched during the F wipe after the LOAD_KEY
task automatic zeroize_rejected(int load);
  int zeroize;
  longint handover;
  longint wipe_end;
  longint earliest;
  longint latest;
  longint give_up;
  string what;
  zeroize = int'(param($sformatf("rejected_%0d", load)));
  what = $sformatf("ZEROIZE job %0d after rejected logn %0d LOAD_KEY job %0d", zeroize, j_logn[load], load);
  step = what;
  wait_f_wipe();
  handover = f_done_cycle;
  post(load);
  give_up = cycle + 2_000_000;
  while (f_done_cycle == handover && cycle < give_up) @(negedge clk);
  handover = f_done_cycle;
  probe_sample(1'b1);
  post(zeroize);
  zeroize_wait_arrived(zeroize, 100_000);
  give_up = cycle + 100_000;
  while (f_idle_cycle <= handover && cycle < give_up) @(negedge clk);
  wipe_end = f_idle_cycle;
  wait_done(load);
  wait_done(zeroize);
  wait_cycles(4);
  probe_sample(1'b0);

  if (wipe_end <= handover) begin
    fail("context F did not hand over an entry and leave its wipe after the LOAD_KEY");
  end else if (j_rlast_cycle[zeroize] <= handover || j_rlast_cycle[zeroize] + ZEROIZE_WIPE_MARGIN >= wipe_end) begin
    fail($sformatf("the ZEROIZE arrived %0d cycles after the hand-over, not inside the wipe of %0d cycles",
                   j_rlast_cycle[zeroize] - handover, wipe_end - handover));
  end
  if (j_aw_cycle[zeroize] <= wipe_end) begin
    fail($sformatf("the entry of the ZEROIZE was written %0d cycles before context F left its wipe",
                   wipe_end - j_aw_cycle[zeroize]));
  end
  check_zeroize_stores(zeroize, what);

  // the ZEROIZE arrives with its queue and context Z free, so it is dispatched between its last R beat and
  // ZEROIZE_DISPATCH_LATEST cycles later, and the LOAD_KEY's entry follows that dispatch
  earliest = j_rlast_cycle[zeroize] + 1 + REJECTED_ENTRY_AFTER_ZEROIZE;
  latest = j_rlast_cycle[zeroize] + ZEROIZE_DISPATCH_LATEST + REJECTED_ENTRY_AFTER_ZEROIZE +
           cpl_ahead_time(j_cpl_slot[load], j_rlast_cycle[zeroize]);
  if (j_aw_cycle[load] < earliest || j_aw_cycle[load] > latest) begin
    fail($sformatf("the INVALID entry was written %0d cycles after the ZEROIZE arrived, outside %0d to %0d",
                   j_aw_cycle[load] - j_rlast_cycle[zeroize], earliest - j_rlast_cycle[zeroize],
                   latest - j_rlast_cycle[zeroize]));
  end
  $display("%s: LOAD_KEY %s with its entry written %0d cycles after the hand-over, wipe of %0d cycles, ZEROIZE arrived %0d cycles into it, entry written %0d cycles after it ended and %0d after the arrival",
           what, status_name(j_status_seen[load]), j_aw_cycle[load] - handover, wipe_end - handover,
           j_rlast_cycle[zeroize] - handover, j_aw_cycle[zeroize] - wipe_end,
           j_aw_cycle[zeroize] - j_rlast_cycle[zeroize]);
endtask

// a rejected key with nothing behind it, whose entry waits for the wipe of its region
task automatic zeroize_rejected_alone(int load);
  longint handover;
  longint latest;
  longint give_up;
  step = $sformatf("rejected logn %0d LOAD_KEY job %0d alone", j_logn[load], load);
  wait_f_wipe();
  handover = f_done_cycle;
  post(load);
  give_up = cycle + 2_000_000;
  while (f_done_cycle == handover && cycle < give_up) @(negedge clk);
  handover = f_done_cycle;
  wait_done(load);
  latest = handover + REJECTED_ENTRY_AFTER_HANDOVER + cpl_ahead_time(j_cpl_slot[load], handover);
  if (j_aw_cycle[load] < handover + REJECTED_ENTRY_AFTER_HANDOVER || j_aw_cycle[load] > latest) begin
    fail($sformatf("the INVALID entry was written %0d cycles after the hand-over, stated %0d and %0d for the entries ahead",
                   j_aw_cycle[load] - handover, REJECTED_ENTRY_AFTER_HANDOVER,
                   latest - handover - REJECTED_ENTRY_AFTER_HANDOVER));
  end
  $display("%s: %s with its entry written %0d cycles after the hand-over", step, status_name(j_status_seen[load]),
           j_aw_cycle[load] - handover);
endtask

// a ZEROIZE of the SIGN's key in another queue during the wipe after the SIGN, and a LOAD_KEY of that region
// in a third queue behind it
task automatic zeroize_f_wipe(int sign);
  int zeroize;
  int load;
  longint handover;
  longint wipe_end;
  longint formed;
  longint dispatched;
  longint give_up;
  string what;
  zeroize = int'(param($sformatf("wipe_zeroize_%0d", sign)));
  load = zeroize + 1;
  what = $sformatf("ZEROIZE job %0d in the wipe after logn %0d SIGN job %0d", zeroize, j_key_logn[sign], sign);
  step = what;
  wait_f_wipe();
  post(sign);
  zeroize_wait_entry(sign, 2_000_000);
  handover = f_done_cycle;
  probe_sample(1'b1);
  post(zeroize);
  zeroize_wait_arrived(zeroize, 100_000);
  post(load);
  give_up = cycle + 100_000;
  while (f_idle_cycle <= handover && cycle < give_up) @(negedge clk);
  wipe_end = f_idle_cycle;
  wait_done(sign);
  wait_done(zeroize);
  wait_cycles(4);
  probe_sample(1'b0);
  wait_done(load);

  if (wipe_end <= handover) begin
    fail("context F did not leave its wipe after the SIGN");
  end else if (j_rlast_cycle[zeroize] <= handover || j_rlast_cycle[zeroize] + ZEROIZE_WIPE_MARGIN >= wipe_end) begin
    fail($sformatf("the ZEROIZE arrived %0d cycles after the hand-over, not inside the wipe of %0d cycles",
                   j_rlast_cycle[zeroize] - handover, wipe_end - handover));
  end
  if (j_aw_cycle[zeroize] <= wipe_end) begin
    fail($sformatf("the entry of the ZEROIZE was written %0d cycles before context F left its wipe",
                   wipe_end - j_aw_cycle[zeroize]));
  end
  check_zeroize_stores(zeroize, what);

  // dispatched at once, so the wait in context Z is counted and none of it is a waiting cycle
  if (j_cycles_seen[zeroize] != j_aw_cycle[zeroize] - j_ar_cycle[zeroize]) begin
    fail($sformatf("the ZEROIZE counted %0d cycles, the interval at the ports is %0d", j_cycles_seen[zeroize],
                   j_aw_cycle[zeroize] - j_ar_cycle[zeroize]));
  end

  // the LOAD_KEY arrives after the ZEROIZE's dispatch and is held until the ZEROIZE's entry is formed, which
  // with the writer idle is WRITER_START cycles before AWVALID rises for it, less the entries written ahead.
  // The ports do not show the LOAD_KEY's dispatch, but every cycle from its arrival to its dispatch is a waiting
  // cycle, so its cycles field places the dispatch within the HEAD_COMPLETE_LATEST cycles it may take to be
  // complete in the head buffer.
  formed = j_aw_cycle[zeroize] - WRITER_START - cpl_ahead_time(j_cpl_slot[zeroize], j_rlast_cycle[zeroize]);
  dispatched = j_aw_cycle[load] - j_ar_cycle[load] - j_cycles_seen[load] + j_rlast_cycle[load];
  if (j_rlast_cycle[load] <= j_rlast_cycle[zeroize]) fail("the LOAD_KEY arrived before the ZEROIZE");
  if (dispatched + HEAD_COMPLETE_LATEST < formed) begin
    fail($sformatf("the cycles field of the LOAD_KEY (%0d) puts its dispatch %0d to %0d cycles after its arrival, before the ZEROIZE's entry was formed (%0d cycles after that arrival at the earliest)",
                   j_cycles_seen[load], dispatched - j_rlast_cycle[load],
                   dispatched + HEAD_COMPLETE_LATEST - j_rlast_cycle[load], formed - j_rlast_cycle[load]));
  end
  if (job_dispatch[load] == 0 || job_dispatch[load] < formed) begin
    fail($sformatf("rf_fctx took the LOAD_KEY %0d cycles before the ZEROIZE's entry was formed",
                   formed - job_dispatch[load]));
  end
  zeroize_check_order(zeroize, load, what);
  $display("%s: wipe of %0d cycles after the hand-over, ZEROIZE arrived %0d cycles into it and counted %0d cycles, entry written %0d cycles after the wipe ended, LOAD_KEY dispatched %0d to %0d cycles after that entry's AWVALID by its cycles field and taken by rf_fctx %0d cycles after it",
           what, wipe_end - handover, j_rlast_cycle[zeroize] - handover, j_cycles_seen[zeroize],
           j_aw_cycle[zeroize] - wipe_end, dispatched - j_aw_cycle[zeroize],
           dispatched + HEAD_COMPLETE_LATEST - j_aw_cycle[zeroize], job_dispatch[load] - j_aw_cycle[zeroize]);
endtask

task automatic run_zeroize_test();
  int id;
  int signs_ok;
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + 6_000_000;
  id = 0;
  while (id < job_count) begin
    if (params.exists($sformatf("land_%0d", id))) begin
      zeroize_cut(id);
      id = int'(param($sformatf("zeroize_%0d", id))) + 2;
    end else if (params.exists($sformatf("other_%0d", id))) begin
      zeroize_other_region(id);
      id += 2;
    end else if (params.exists($sformatf("rejected_%0d", id))) begin
      zeroize_rejected(id);
      id += 2;
    end else if (params.exists($sformatf("wipe_zeroize_%0d", id))) begin
      zeroize_f_wipe(id);
      id += 3;
    end else if (params.exists("rejected_alone") && id == int'(params["rejected_alone"])) begin
      zeroize_rejected_alone(id);
      id++;
    end else begin
      step = $sformatf("job %0d %s", id, op_name(j_op[id]));
      if (params.exists("alone") && id == int'(params["alone"])) wait_f_wipe();
      post(id);
      wait_done(id);
      if (params.exists("alone") && id == int'(params["alone"])) begin
        $display("ZEROIZE job %0d of an empty region with context F idle: entry written %0d cycles after it arrived",
                 id, j_aw_cycle[id] - j_rlast_cycle[id]);
      end
      id++;
    end
  end
  check_heads();

  signs_ok = 0;
  for (int k = 0; k < job_count; k++) if (j_op[k] == 2 && j_status_seen[k] == 0) signs_ok++;
  if (trng_taken != TRNG_BLOCK * signs_ok) begin
    fail($sformatf("%0d TRNG words taken for %0d SIGN jobs that completed OK", trng_taken, signs_ok));
  end
endtask
