function automatic bit cutoff_test_known(string name);
  return name inside {"keygen_cutoff_handover", "keygen_cutoff_lift", "keygen_cutoff_points",
                      "keygen_cutoff_sweep"};
endfunction

localparam int CUTOFF_ANCHORS = 10;
localparam int CUTOFF_HANDOVER = 9;
localparam longint CUTOFF_DELTA_BIAS = longint'(1) << 24;

// reference run, every cycle counted from the KEYGEN's last descriptor beat
longint cutoff_anchor[CUTOFF_ANCHORS];
longint cutoff_handover_last = 0;
longint cutoff_entry = 0;
longint cutoff_fetch = 0;
int cutoff_failed = 0;

// posts a KEYGEN on an idle engine and returns its last descriptor beat
task automatic cutoff_start(int keygen, output longint r0);
  longint start;
  wait_f_wipe();
  probe_sample(1'b1);
  keygen_watch(keygen);
  start = cycle;
  post(keygen);
  zeroize_wait_arrived(keygen, 100_000);
  r0 = j_rlast_cycle[keygen];
  cutoff_fetch = r0 - start;
endtask

// the ZEROIZE's entry after the KEYGEN's, its stores at that entry, then a SIGN_DET that finds the region empty
task automatic cutoff_finish(int keygen, string what);
  wait_done(keygen + 1, keygen_wait_limit);
  zeroize_check_order(keygen, keygen + 1, what);
  check_zeroize_stores(keygen + 1, what);
  probe_sample(1'b0);
  aborted_job = -1;
  post(keygen + 2);
  wait_done(keygen + 2);
endtask

task automatic cutoff_reference(int keygen);
  longint r0;
  longint handover_rise;
  int last;
  int now;
  step = $sformatf("reference KEYGEN job %0d", keygen);
  for (int k = 0; k < CUTOFF_ANCHORS; k++) cutoff_anchor[k] = -1;
  cutoff_start(keygen, r0);
  cutoff_anchor[0] = 0;
  handover_rise = wiperule_done_cycle;
  last = -1;
  while (!j_done[keygen]) begin
    now = keygen_phase();
    if (now != last && now > 0 && now < CUTOFF_HANDOVER && cutoff_anchor[now] < 0) cutoff_anchor[now] = cycle - r0;
    last = now;
    @(negedge clk);
  end
  if (wiperule_done_cycle == handover_rise) fail("the F context handed over no entry for the reference KEYGEN");
  cutoff_anchor[CUTOFF_HANDOVER] = wiperule_done_cycle - r0;
  cutoff_handover_last = f_done_cycle - r0;
  cutoff_entry = j_aw_cycle[keygen] - r0;
  if (j_status_seen[keygen] != 0) fail("the reference KEYGEN did not complete OK");

  post(keygen + 1);
  cutoff_finish(keygen, step);

  $display("CUTOFF timeline logn %0d SEED %0d SAMPLE %0d CHECK %0d SOLVE %0d EXPAND %0d OUT_H %0d OUT_IMAGE %0d FINISH %0d HANDOVER %0d to %0d ENTRY %0d FETCH %0d",
           j_logn[keygen], cutoff_anchor[1], cutoff_anchor[2], cutoff_anchor[3], cutoff_anchor[4],
           cutoff_anchor[5], cutoff_anchor[6], cutoff_anchor[7], cutoff_anchor[8], cutoff_anchor[CUTOFF_HANDOVER],
           cutoff_handover_last, cutoff_entry, cutoff_fetch);
  for (int k = 1; k < CUTOFF_ANCHORS; k++) begin
    if (cutoff_anchor[k] < 0) fail($sformatf("the reference KEYGEN never showed anchor %0d", k));
  end
endtask

// a ZEROIZE of the KEYGEN's region whose last descriptor beat lands offset cycles after the KEYGEN's. The
// ZEROIZE is dispatched by t0 + 6, so it must cut the job off when that is ahead of the reference hand-over and
// must not when t0 + 1 is at or after its end; between the two either outcome is accepted.
task automatic cutoff_point(int number, bit exact);
  int keygen;
  int anchor;
  int errors_before;
  int phase;
  longint offset;
  longint r0;
  longint t0;
  longint landed;
  string what;
  string outcome;
  keygen = int'(param($sformatf("point_%0d", number)));
  anchor = int'(param($sformatf("anchor_%0d", number)));
  offset = cutoff_anchor[anchor] + param($sformatf("delta_%0d", number)) - CUTOFF_DELTA_BIAS;
  what = $sformatf("ZEROIZE job %0d at offset %0d of logn %0d KEYGEN job %0d", keygen + 1, offset, j_logn[keygen],
                   keygen);
  step = what;
  errors_before = errors;
  $display("CUTOFF start %0d offset %0d", number, offset);

  // the descriptor fetch of an idle queue takes as long as the KEYGEN's own, whose post is timed alike
  cutoff_start(keygen, r0);
  wait_until(r0 + offset - cutoff_fetch);
  post(keygen + 1);
  zeroize_wait_arrived(keygen + 1, 100_000);
  t0 = j_rlast_cycle[keygen + 1];
  landed = t0 - r0;
  phase = keygen_phase_seen[int'(t0 % 64)];
  if (!j_entry_seen[keygen]) begin
    abort_stop_after = t0 + STOP_START_ZEROIZE;
    abort_zero_from = t0 + ZERO_DATA_FROM_ZEROIZE;
    stop_watch(t0, STOP_ADDRESS_LATEST_ZEROIZE);
  end
  if (exact && landed != offset) fail($sformatf("the ZEROIZE landed at offset %0d, not %0d", landed, offset));

  wait_done(keygen, keygen_wait_limit);
  outcome = "either";
  if (t0 + ZEROIZE_DISPATCH_LATEST < r0 + cutoff_anchor[CUTOFF_HANDOVER]) begin
    // the hand-over of this run may lie a cycle off the reference, and an OK one must come by t0 + 6
    outcome = "ABORTED";
    if (j_status_seen[keygen] == 0 && wiperule_done_cycle <= t0 + ZEROIZE_DISPATCH_LATEST) begin
      outcome = $sformatf("ABORTED, or OK after a hand-over at offset %0d", wiperule_done_cycle - r0);
    end else if (j_status_seen[keygen] != 3) begin
      fail($sformatf("the KEYGEN completed %s, not ABORTED", status_name(j_status_seen[keygen])));
    end
  end else if (t0 + 1 > r0 + cutoff_handover_last) begin
    outcome = "OK";
    if (j_status_seen[keygen] != 0) fail($sformatf("the KEYGEN completed %s after its hand-over, not OK",
                                                   status_name(j_status_seen[keygen])));
  end
  if (j_status_seen[keygen] == 3) keygen_check_stopped(keygen, t0, STOP_ADDRESS_LATEST_ZEROIZE, 1'b1, what);
  cutoff_finish(keygen, what);

  if (errors != errors_before) cutoff_failed++;
  $display("CUTOFF point %0d logn %0d offset %0d landed %0d phase %0d expected %s status %s errors %0d", number,
           j_logn[keygen], offset, landed, phase, outcome,
           status_name(j_status_seen[keygen]), errors - errors_before);
endtask

// memory always ready, with the first R beat and the B response in the cycle after the handshake, and no wait
// on the register port, so every run of the KEYGEN takes the same cycles
task automatic run_cutoff_test();
  int count;
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + 400_000_000;
  keygen_wait_limit = 4_000_000;
  u_mem.set_traffic(100, 0, 0);
  u_lite.delay_max = 0;
  count = int'(param("points"));
  cutoff_reference(int'(param("reference")));
  for (int k = 0; k < count; k++) cutoff_point(k, param("exact") != 0);
  check_heads();
  $display("CUTOFF done %0d points, %0d failed", count, cutoff_failed);
endtask
