function automatic bit keygen_test_known(string name);
  return name inside {"keygen_memory_seed", "keygen_trng_seed", "keygen_abort", "keygen_zeroize_during_solve",
                      "keygen_slave_errors", "keygen_bus_timeout", "keygen_limit", "keygen_invalid_descriptors",
                      "keygen_slots", "keygen_beside_verify", "keygen_expansion_fail", "keygen_build",
                      "keygen_logn9", "keygen_logn10"};
endfunction

// phases of rf_kgen, as cases_keygen.py names them
localparam int KG_PHASE_SAMPLE = 2;
localparam int KG_PHASE_SOLVE = 4;
localparam int KG_PHASE_EXPAND = 5;
localparam int KG_PHASE_OUT_H = 6;

localparam longint KEYGEN_STOP_BOUND = (longint'(1) << (MAX_LOGN + 3)) + 192;
localparam int KEYGEN_TRNG_WORDS = 6;
longint keygen_wait_limit = 3_000_000;
localparam longint KEYGEN_FAULT_TIMEOUT = 16;
localparam int CHANNEL_AR = 0;

`ifdef RF_KGEN_FLOW
function automatic int keygen_phase();
  return int'(u_dut.u_fctx.u_kgen.phase);
endfunction
`else
// rf_kgen is not in this build of rf_falcon, so no phase can be waited for
function automatic int keygen_phase();
  return -1;
endfunction
`endif

// the phase of the last 64 cycles, for the cycle in which a timeout count expired
int keygen_phase_seen[64];
always @(posedge clk) keygen_phase_seen[int'(cycle % 64)] = keygen_phase();

function automatic int keygen_trng_expected(int id);
  if (j_op[id] == 2 && j_status[id] != 4) return int'(TRNG_BLOCK);
  if (j_op[id] == OP_KEYGEN && takes_trng(id) && j_status[id] != 4) return KEYGEN_TRNG_WORDS;
  return 0;
endfunction

task automatic keygen_limits(int id);
  string name;
  name = $sformatf("klimit_%0d", id);
  if (params.exists(name)) reg_write(RF_REG_KEYGEN_LIMIT, 32'(params[name]));
  name = $sformatf("rlimit_%0d", id);
  if (params.exists(name)) reg_write(RF_REG_RESTART_LIMIT, 32'(params[name]));
endtask

// one job alone, with the TRNG words it must take
task automatic keygen_one(int id);
  int words_before;
  step = $sformatf("job %0d %s", id, op_name(j_op[id]));
  keygen_limits(id);
  words_before = trng_taken;
  post(id);
  wait_done(id, keygen_wait_limit);
  if (trng_taken - words_before != keygen_trng_expected(id) && j_status_seen[id] == j_status[id]) begin
    fail($sformatf("job %0d (%s) took %0d TRNG words, expected %0d", id, op_name(j_op[id]), trng_taken - words_before,
                   keygen_trng_expected(id)));
  end
endtask

task automatic keygen_serial(int first, int last);
  for (int id = first; id < last; id++) keygen_one(id);
endtask

// waits for rf_kgen to reach a phase; 0 when the job ended or the phase never came
task automatic keygen_wait_phase(int id, int phase, output bit reached);
  longint give_up;
  give_up = cycle + keygen_wait_limit;
  while (keygen_phase() != phase && !j_entry_seen[id] && cycle < give_up) @(negedge clk);
  reached = keygen_phase() == phase;
  if (!reached) begin
    fail($sformatf("KEYGEN job %0d never reached phase %0d (phase signal %0d, entry written %0d)", id, phase,
                   keygen_phase(), j_entry_seen[id]));
  end
endtask

// the stores of context F, and with no VERIFY running every store of the probe, once the stopped job's entry
// is in
task automatic keygen_check_wipe(int id, string what);
  if (!job_wipe_seen[id]) begin
    fail($sformatf("%s: the wipe probe was not sampled at the entry of job %0d", what, id));
  end else if ((job_wipe_flags[id] & F_STORES) != F_STORES) begin
    fail($sformatf("%s: at the entry of job %0d these stores are not zero:%s", what, id,
                   flag_names(job_wipe_flags[id] | ~F_STORES)));
  end
  wait_cycles(4);
  if (!u_dut.u_wipe_probe.all_zero) begin
    fail($sformatf("%s: after the entry of job %0d the probe finds a store that is not zero:%s", what, id,
                   flag_names(wipe_flags())));
  end
endtask

// stop and completion bounds of a KEYGEN stopped by an abort or a ZEROIZE
task automatic keygen_check_stopped(int id, longint t0, longint latest, bit by_zeroize, string what);
  longint drain;
  longint ahead;
  longint taken;
  longint trng_from;
  int late_words;
  if (!j_done[id]) return;
  if (job_late_rise[id] > 0) begin
    fail($sformatf("%s: job %0d presented a burst address %0d cycles after t0 + %0d and the refused address cycles",
                   what, id, job_late_rise[id], latest));
  end
  if (job_late_reads[id] > STOP_BURSTS || job_late_writes[id] > STOP_BURSTS) begin
    fail($sformatf("%s: job %0d presented %0d read and %0d write bursts after the stop start, at most %0d each",
                   what, id, job_late_reads[id], job_late_writes[id], STOP_BURSTS));
  end
  drain = job_response[id] > t0 ? job_response[id] : t0;
  if (t0 + DRAIN_START > drain) drain = t0 + DRAIN_START;
  ahead = cpl_ahead_time(j_cpl_slot[id], drain);
  taken = j_aw_cycle[id] - drain;
  if (taken > KEYGEN_STOP_BOUND + ahead) begin
    fail($sformatf("%s: completion write %0d cycles after max(t0 + 96, td), the bound is %0d and %0d for the entries ahead",
                   what, taken, KEYGEN_STOP_BOUND, ahead));
  end
  if (job_late_data[id] != 0) begin
    fail($sformatf("%s: job %0d wrote %0d beats of nonzero data after the zero-data cycle", what, id,
                   job_late_data[id]));
  end
  trng_from = t0 + (by_zeroize ? TRNG_STOP_FROM_ZEROIZE : TRNG_STOP_FROM);
  late_words = 0;
  foreach (trng_cycles[k]) if (trng_cycles[k] >= trng_from && trng_cycles[k] <= j_aw_cycle[id]) late_words++;
  if (late_words != 0) fail($sformatf("%s: job %0d took %0d TRNG words after its stop", what, id, late_words));
  if (j_status_seen[id] == 3) keygen_check_wipe(id, what);
  $display("%s: job %0d %s, completion %0d cycles after max(t0 + 96, td)", what, id, status_name(j_status_seen[id]),
           taken);
endtask

function automatic void keygen_watch(int id);
  aborted_job = id;
  abort_t0 = 0;
  abort_stop_after = 0;
  abort_zero_from = 0;
endfunction

// an abort in a phase of rf_kgen, or once the first output write is on the bus
task automatic keygen_abort_in(int id, int phase);
  string what;
  bit reached;
  longint give_up;
  what = $sformatf("abort of KEYGEN job %0d in phase %0d", id, phase);
  step = what;
  keygen_limits(id);
  keygen_watch(id);
  probe_sample(1'b1);
  if (phase == KG_PHASE_OUT_H) u_mem.set_traffic(75, 30, 40);
  post(id);
  if (phase == KG_PHASE_OUT_H) begin
    // the slow responses keep the entry unformed while the abort arrives
    give_up = cycle + keygen_wait_limit;
    while (job_first_write[id] == 0 && !j_entry_seen[id] && cycle < give_up) @(negedge clk);
    reached = job_first_write[id] != 0 && !j_entry_seen[id];
    if (!reached) fail($sformatf("%s: no output write was seen", what));
  end else begin
    keygen_wait_phase(id, phase, reached);
  end
  if (reached) abort_write(j_queue[id], j_index[id]);
  wait_done(id, keygen_wait_limit);
  u_mem.set_traffic(75, 2, 40);
  if (reached) keygen_check_stopped(id, abort_t0, STOP_ADDRESS_LATEST, 1'b0, what);
  probe_sample(1'b0);
  aborted_job = -1;
endtask

task automatic keygen_test_abort();
  int id;
  id = 0;
  while (id < job_count) begin
    string name;
    name = $sformatf("abort_%0d", id);
    if (params.exists(name)) keygen_abort_in(id, int'(params[name]));
    else keygen_one(id);
    id++;
  end
  check_heads();
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED, 32'h0, "aborts not dropped");
endtask

// a ZEROIZE of the KEYGEN's region, or of another one, posted once the solve runs
task automatic keygen_zeroize_in_solve(int id, int zeroize, bit cuts);
  string what;
  bit reached;
  int ids[$];
  longint t0;
  what = $sformatf("ZEROIZE job %0d during the solve of KEYGEN job %0d%s", zeroize, id,
                   cuts ? "" : " on another region");
  step = what;
  keygen_limits(id);
  keygen_watch(id);
  probe_sample(1'b1);
  post(id);
  keygen_wait_phase(id, KG_PHASE_SOLVE, reached);
  ids.push_back(zeroize);
  if (cuts) ids.push_back(zeroize + 1);
  post_group(ids);
  zeroize_wait_arrived(zeroize, 100_000);
  t0 = j_rlast_cycle[zeroize];
  if (cuts) begin
    abort_stop_after = t0 + STOP_START_ZEROIZE;
    abort_zero_from = t0 + ZERO_DATA_FROM_ZEROIZE;
    stop_watch(t0, STOP_ADDRESS_LATEST_ZEROIZE);
  end
  foreach (ids[k]) wait_done(ids[k], keygen_wait_limit);
  wait_done(id, keygen_wait_limit);
  if (cuts) begin
    zeroize_check_order(id, zeroize, what);
    if (reached) keygen_check_stopped(id, t0, STOP_ADDRESS_LATEST_ZEROIZE, 1'b1, what);
    check_zeroize_stores(zeroize, what);
  end
  probe_sample(1'b0);
  aborted_job = -1;
endtask

task automatic keygen_test_zeroize();
  int id;
  id = 0;
  while (id < job_count) begin
    if (params.exists($sformatf("cut_%0d", id))) begin
      keygen_zeroize_in_solve(id, int'(params[$sformatf("cut_%0d", id)]), 1'b1);
      id += 3;
    end else if (params.exists($sformatf("beside_%0d", id))) begin
      keygen_zeroize_in_solve(id, int'(params[$sformatf("beside_%0d", id)]), 1'b0);
      id += 2;
    end else begin
      keygen_one(id);
      id++;
    end
  end
  check_heads();
endtask

// a slave error on the seed read, the public key write or the image write
task automatic keygen_test_errors();
  for (int id = 0; id < job_count; id++) begin
    string name;
    name = $sformatf("error_%0d", id);
    if (params.exists(name)) begin
      int kind;
      logic [1:0] resp;
      kind = int'(params[name]) & 8'hFF;
      resp = 2'(params[name] >> 8);
      step = $sformatf("slave error %0d on part %0d of KEYGEN job %0d", resp, kind, id);
      u_mem.clear_injections();
      case (kind)
        0: u_mem.add_error(j_msg_addr[id] & ~addr_t'(15), j_msg_addr[id] + 47, 1'b0, resp);
        1: u_mem.add_error(j_key_addr[id], j_key_addr[id] + 15, 1'b1, resp);
        default: u_mem.add_error(j_export_addr[id], j_export_addr[id] + 15, 1'b1, resp);
      endcase
      keygen_limits(id);
      probe_sample(1'b1);
      post(id);
      wait_done(id, keygen_wait_limit);
      u_mem.clear_injections();
      if (j_status_seen[id] == 2) keygen_check_wipe(id, step);
      probe_sample(1'b0);
    end else begin
      keygen_one(id);
    end
  end
  check_heads();
endtask

// a timeout while the solve runs: the KEYGEN is dropped without an entry and context F wipes the solver
task automatic keygen_test_bus_timeout();
  int victim;
  int stalled;
  int rebooted;
  int q;
  bit reached;
  addr_t ring_entry;
  longint give_up;
  logic [15:0] flags;
  victim = int'(param("victim"));
  stalled = int'(param("stalled"));
  rebooted = int'(param("after_reset"));
  keygen_serial(0, victim);
  step = $sformatf("timeout during the solve of KEYGEN job %0d", victim);
  quiet_service();
  reg_write(RF_REG_IRQ_ENABLE, 32'h1 << RF_IRQ_FAULT);
  irq_rise_cycle = 0;
  post(victim);
  keygen_wait_phase(victim, KG_PHASE_SOLVE, reached);

  // the only transfer is then the fetch of a descriptor that the slave refuses
  q = j_queue[stalled];
  ring_entry = RING_BASE + RING_STRIDE * q + addr_t'(64 * q_tail[q]);
  u_mem.clear_injections();
  u_mem.add_hang(ring_entry, ring_entry + 63, CHANNEL_AR);
  port_arm();
  set_dma_timeout(KEYGEN_FAULT_TIMEOUT);
  post(stalled);
  give_up = cycle + 100_000;
  while (irq_rise_cycle == 0 && cycle < give_up) @(negedge clk);
  if (irq_rise_cycle == 0) begin
    fail("no bus fault within 100000 cycles");
  end else begin
    fault_seen = 1'b1;
    fault_cycle = irq_rise_cycle;
    if (port_expiry == 0 || cycle - port_expiry >= 64) begin
      fail("the timeout count expiry was not seen at the ports");
    end else if (keygen_phase_seen[int'(port_expiry % 64)] != KG_PHASE_SOLVE) begin
      fail($sformatf("the count expired in phase %0d, not in the solve", keygen_phase_seen[int'(port_expiry % 64)]));
    end

    wait_until(irq_rise_cycle + FAULT_WIPE_BOUND - 4);
    probe_sample(1'b1);
    wait_until(irq_rise_cycle + FAULT_WIPE_BOUND + 3);
    flags = wipe_flags();
    if (flags != ALL_STORES || !u_dut.u_wipe_probe.all_zero) begin
      fail($sformatf("%0d cycles after the fault interrupt these stores are not zero:%s", FAULT_WIPE_BOUND,
                     flag_names(flags)));
    end
    probe_sample(1'b0);
    reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_FAULT, 32'h1 << RF_STATUS_FAULT, "STATUS.FAULT");
    reg_expect(RF_REG_FAULT, 32'h003F_0371, {10'h0, 6'(j_index[stalled]), 6'h0, 2'(q), 1'b0, 3'(CHANNEL_AR), 3'h0,
               1'b1}, "FAULT record");
    reg_expect(RF_REG_FAULT_ADDR_LO, '1, ring_entry[31:0], "FAULT_ADDR_LO");
    reg_expect(RF_REG_FAULT_ADDR_HI, '1, ring_entry[63:32], "FAULT_ADDR_HI");
    wait_cycles(3000);
    if (j_entry_seen[victim]) fail("the KEYGEN wrote a completion entry after the bus fault");
    reg_expect(RF_REG_CPL_TAIL, 32'hFF, 32'(cpl_read), "CPL_TAIL after the fault");
  end
  for (int id = victim; id < rebooted; id++) if (job_live(id)) j_dropped[id] = 1'b1;
  u_mem.clear_injections();
  fault_seen = 1'b0;

  // reset wipes every region
  boot();
  keygen_serial(rebooted, job_count);
  check_heads();
endtask

task automatic keygen_test_limit();
  reg_expect(RF_REG_KEYGEN_LIMIT, '1, 32'(param("limit_reset")), "KEYGEN_LIMIT reset");
  keygen_serial(0, job_count);
  check_heads();
endtask

// a SIGN_DET from another queue, posted once the KEYGEN of its region has read its seed
task automatic keygen_test_slots();
  int id;
  id = 0;
  while (id < job_count) begin
    string name;
    name = $sformatf("queued_%0d", id + 1);
    if (params.exists(name) && int'(params[name]) == id) begin
      longint give_up;
      step = $sformatf("SIGN_DET job %0d queued on the region of KEYGEN job %0d", id + 1, id);
      keygen_limits(id);
      post(id);
      give_up = cycle + keygen_wait_limit;
      while (j_data_reads[id] == 0 && !j_entry_seen[id] && cycle < give_up) @(negedge clk);
      if (j_entry_seen[id] || j_data_reads[id] == 0) fail("the KEYGEN was not running when the SIGN_DET was posted");
      post(id + 1);
      wait_done(id, keygen_wait_limit);
      wait_done(id + 1, keygen_wait_limit);
      zeroize_check_order(id, id + 1, step);
      id += 2;
    end else begin
      keygen_one(id);
      id++;
    end
  end
  check_heads();
endtask

task automatic keygen_test_beside_verify();
  int keygen;
  int next;
  int last;
  int overlapped;
  keygen = int'(param("keygen"));
  next = int'(param("first"));
  last = int'(param("end"));
  keygen_serial(0, keygen);
  step = $sformatf("VERIFY jobs beside KEYGEN job %0d", keygen);
  post(keygen);
  while (j_data_reads[keygen] == 0 && !j_entry_seen[keygen]) @(negedge clk);
  overlapped = 0;
  while (!j_done[keygen] && next < last) begin
    longint target;
    longint measured;
    post(next);
    wait_done(next);
    target = param($sformatf("target_%0d", j_logn[next]));
    measured = j_aw_cycle[next] - j_ar_cycle[next];
    if (j_cycles_seen[next] > target || measured > target) begin
      fail($sformatf("VERIFY job %0d at logn %0d took %0d cycles by its entry and %0d at the ports, target %0d", next,
                     j_logn[next], j_cycles_seen[next], measured, target));
    end
    if (!j_entry_seen[keygen]) overlapped++;
    next++;
  end
  wait_done(keygen, keygen_wait_limit);
  $display("keygen_beside_verify: %0d VERIFY jobs completed inside KEYGEN job %0d", overlapped, keygen);
  if (overlapped == 0) fail("no VERIFY completed while the KEYGEN ran");
  keygen_serial(last, job_count);
  check_heads();
endtask

// KG-3: a leaf of the expansion forced out of range, so the generated key fails the checks of LOAD_KEY. The
// macro RF_KG_LEAF names the leaf register and +keygen_leaf=<hex> the forced value (zero by default).
task automatic keygen_test_expansion_fail();
  int victim;
  victim = int'(param("force"));
  keygen_serial(0, victim);
  step = $sformatf("KEYGEN job %0d with a leaf of its expansion forced", victim);
`ifdef RF_KG_LEAF
  begin
    logic [63:0] value;
    bit reached;
    if (!$value$plusargs("keygen_leaf=%h", value)) value = '0;
    keygen_limits(victim);
    post(victim);
    keygen_wait_phase(victim, KG_PHASE_EXPAND, reached);
    if (reached) force `RF_KG_LEAF = value;
    wait_done(victim, keygen_wait_limit);
    if (reached) release `RF_KG_LEAF;
  end
`else
  $display("TEST FAILED %s: the testbench was built without RF_KG_LEAF, so no leaf can be forced", test_name);
  $fatal(1, "no force path");
`endif
  keygen_serial(victim + 1, job_count);
  check_heads();
endtask

task automatic run_keygen_test();
  longint budget;
  budget = 8_000_000;
  if (test_name == "keygen_logn9") budget = 20_000_000;
  if (test_name == "keygen_logn10") budget = 60_000_000;
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + budget;
  keygen_wait_limit = budget;
  case (test_name)
    "keygen_abort": keygen_test_abort();
    "keygen_zeroize_during_solve": keygen_test_zeroize();
    "keygen_slave_errors": keygen_test_errors();
    "keygen_bus_timeout": keygen_test_bus_timeout();
    "keygen_limit": keygen_test_limit();
    "keygen_slots": keygen_test_slots();
    "keygen_beside_verify": keygen_test_beside_verify();
    "keygen_expansion_fail": keygen_test_expansion_fail();
    default: begin
      keygen_serial(0, job_count);
      check_heads();
    end
  endcase
endtask
