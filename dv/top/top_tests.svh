task automatic test_verify_good_and_tampered();
  run_serial(0, int'(param("serial")));
  check_heads();
  run_group(int'(param("serial")), job_count);
  check_heads();
endtask

task automatic test_zeroize_then_sign_invalid();
  run_serial(0, job_count);
  check_heads();
  if (trng_taken != 0) fail($sformatf("%0d TRNG words taken by SIGN jobs that were INVALID", trng_taken));
endtask

task automatic test_invalid_descriptors();
  run_serial(0, job_count);
  check_heads();
  if (trng_taken != 0) fail($sformatf("%0d TRNG words taken by INVALID SIGN jobs", trng_taken));
endtask

task automatic test_load_key_regions();
  run_serial(0, job_count);
endtask

task automatic test_sign_det_messages();
  run_serial(0, int'(param("serial")));
  run_group(int'(param("serial")), job_count);
  check_heads();
  for (int id = int'(param("serial")); id < job_count; id++) begin
    for (int other = 0; other < int'(param("serial")); other++) begin
      // a repeat of an earlier message on the same key gives the same bytes
      if (j_out_len[id] != 0 && j_out_len[other] == j_out_len[id] && j_slot[other] == j_slot[id] &&
          j_half[other] == j_half[id] && j_msg_len[other] == j_msg_len[id]) begin
        bit same;
        same = 1'b1;
        for (int k = 0; k < j_out_len[id]; k++) begin
          if (out_bytes[j_out_first[id] + k] != out_bytes[j_out_first[other] + k]) same = 1'b0;
        end
        if (same && j_status_seen[id] != j_status_seen[other]) begin
          fail($sformatf("jobs %0d and %0d sign one message and key but completed differently", other, id));
        end
      end
    end
  end
endtask

task automatic test_sign_trng();
  int signs;
  trng_stall_pct = 45;
  run_serial(0, int'(param("serial")));
  run_group(int'(param("serial")), job_count);
  signs = 0;
  for (int id = 0; id < job_count; id++) if (j_op[id] == 2 && j_status_seen[id] == 0) signs++;
  if (trng_taken != TRNG_BLOCK * signs) begin
    fail($sformatf("%0d TRNG words taken for %0d SIGN jobs, expected %0d", trng_taken, signs, TRNG_BLOCK * signs));
  end
endtask

task automatic test_bad_key_invalid();
  run_serial(0, job_count);
  if (trng_taken != 0) fail($sformatf("%0d TRNG words taken by a SIGN on an empty region", trng_taken));
endtask

task automatic test_restart_limit_one();
  for (int id = 0; id < job_count; id++) begin
    string name;
    name = $sformatf("limit_%0d", id);
    if (params.exists(name)) begin
      reg_write(RF_REG_RESTART_LIMIT, 32'(params[name]));
      reg_expect(RF_REG_RESTART_LIMIT, 32'hFFFF, 32'(params[name]), "RESTART_LIMIT");
    end
    run_serial(id, id + 1);
  end
endtask

task automatic test_two_degrees();
  int f_job;
  int v_job;
  run_serial(0, int'(param("serial")));
  run_group(int'(param("serial")), job_count);
  f_job = int'(param("overlap_f"));
  v_job = int'(param("overlap_v"));
  if (!(j_ar_cycle[v_job] < j_aw_cycle[f_job] && j_ar_cycle[f_job] < j_aw_cycle[v_job])) begin
    fail($sformatf("SIGN_DET job %0d and VERIFY job %0d were not in flight together", f_job, v_job));
  end
  $display("two_degrees: squared norms of the shifted signatures %0d (logn 2) and %0d (logn 3)",
           param("norm_far2"), param("norm_far3"));
endtask

task automatic test_reset_mid_traffic();
  int first;
  int after;
  longint start;
  first = int'(param("serial"));
  after = int'(param("after_reset"));
  run_serial(0, first);
  reg_write(RF_REG_RESTART_LIMIT, 32'h1234);
  reg_write(RF_REG_IRQ_ENABLE, 32'hF);
  begin
    int ids[$];
    for (int id = first; id < after; id++) ids.push_back(id);
    step = "traffic before reset";
    post_group(ids);
  end

  // reset while the jobs run and bursts are outstanding on the master
  start = cycle;
  while (!(j_fetched[first + 2] && j_data_reads[first + 2] != 0 && u_mem.reads_in_flight != 0) &&
         cycle - start < 50_000) begin
    @(negedge clk);
  end
  if (u_mem.reads_in_flight == 0 && u_mem.writes_in_flight == 0) fail("no burst in flight at the reset");
  begin
    int live;
    live = 0;
    for (int id = first; id < after; id++) if (!j_done[id]) live++;
    if (live == 0) fail("every job finished before the reset");
  end
  step = "reset";
  apply_reset(5, 1'b1, RF_REG_RESTART_LIMIT, 32'hFFFF);
  check_reset_values();
  reg_expect(RF_REG_CONST_VALID, '1, 32'h0, "CONST_VALID after reset");
  poll(RF_REG_STATUS, 32'h3, 32'h3, 200_000, "wipe and idle after reset");

  // the constant store keeps its contents, so firmware only sets CONST_VALID
  setup_rings();
  enable_dispatch();
  service_on = 1'b1;
  trng_pos = int'(param("trng_after_reset"));
  trng_taken = 0;
  run_serial(after, job_count);
  check_heads();
  if (trng_taken != TRNG_BLOCK) fail($sformatf("%0d TRNG words taken after the reset, expected 13", trng_taken));
endtask

task automatic abort_write(int q, int index);
  reg_write(RF_REG_ABORT, (32'(q) << 8) | 32'(index));
endtask

task automatic wait_fetched(int id, int limit);
  longint start;
  start = cycle;
  while (!(j_fetched[id] && j_rlast_cycle[id] >= j_ar_cycle[id] && j_rlast_cycle[id] != 0) &&
         cycle - start < limit) begin
    @(negedge clk);
  end
  if (!j_fetched[id]) fail($sformatf("job %0d was not fetched within %0d cycles", id, limit));
endtask

// reads the abort helpers, which the gate-level build leaves out with the abort tests
`ifndef RF_GATE_LEVEL
task automatic test_abort_cases();
  int id;
  longint head_t0;
  run_serial(0, int'(param("serial")));

  // in the head buffer, dispatch held off
  step = "abort in the head buffer";
  id = int'(param("head"));
  hold_off();
  post(id);
  wait_fetched(id, 20_000);
  abort_write(j_queue[id], j_index[id]);
  head_t0 = abort_t0;
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED, 32'h0, "abort in the window not dropped");
  enable_dispatch();
  wait_done(id);

  // the queue was idle, so ta is t0 or the cycle the descriptor was complete in its head buffer
  check_head_abort(id, head_t0, 0, 0);
  run_serial(int'(param("after_head")), int'(param("flight")));

  // in flight, after the job has started reading its message
  step = "abort in flight";
  id = int'(param("flight"));
  post(id);
  begin
    longint start;
    start = cycle;
    while (j_msg_beats[id] == 0 && !j_done[id] && cycle - start < 100_000) @(negedge clk);
  end
  abort_write(j_queue[id], j_index[id]);
  wait_done(id);
  if (j_status_seen[id] != 3 && job_response[id] > abort_t0 + 2) begin
    fail($sformatf("job %0d completed %s, but its last response came at t0 + %0d, after the abort reached it", id,
                   status_name(j_status_seen[id]), job_response[id] - abort_t0));
  end
  if (j_status_seen[id] != 3) begin
    // the abort may then have arrived after the entry and been dropped
    $display("abort_cases: job %0d finished before a safe point", id);
    reg_write(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED);
    reg_write(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_ABORT_DROPPED);
  end
  run_serial(id + 1, int'(param("unfetched")));

  // posted while the queue's fetch is disabled
  step = "abort before the fetch";
  id = int'(param("unfetched"));
  reg_write(qreg(j_queue[id], RF_REG_Q_ENABLE), 32'h0);
  post(id);
  wait_cycles(300);
  if (j_fetched[id]) fail("a disabled queue fetched a descriptor");
  abort_write(j_queue[id], j_index[id]);
  reg_write(qreg(j_queue[id], RF_REG_Q_ENABLE), 32'h1);
  wait_done(id);

  // ZEROIZE ignores abort, before dispatch and in flight
  step = "abort of a ZEROIZE in the head buffer";
  id = int'(param("zeroize_head"));
  hold_off();
  post(id);
  wait_fetched(id, 20_000);
  abort_write(j_queue[id], j_index[id]);
  abort_write(j_queue[id], j_index[id]);
  enable_dispatch();
  wait_done(id);
  run_serial(id + 1, int'(param("zeroize_flight")));
  step = "abort of a ZEROIZE in flight";
  id = int'(param("zeroize_flight"));
  post(id);
  wait_fetched(id, 20_000);
  abort_write(j_queue[id], j_index[id]);
  wait_done(id);
  run_serial(id + 1, int'(param("outside")));
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED, 32'h0, "aborts inside the window are not dropped");
  reg_expect(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_ABORT_DROPPED, 32'h0, "no ABORT_DROPPED interrupt yet");

  // outside the window: an empty queue, and an index that has completed
  step = "abort outside the window";
  quiet_service();
  reg_write(RF_REG_IRQ_ENABLE, 32'h1 << RF_IRQ_ABORT_DROPPED);
  abort_write(3, 5);
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED, 32'h1 << RF_STATUS_ABORT_DROPPED,
             "abort of an empty queue dropped");
  reg_expect(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_ABORT_DROPPED, 32'h1 << RF_IRQ_ABORT_DROPPED,
             "ABORT_DROPPED interrupt");
  wait_cycles(2);
  if (!irq) fail("irq low with IRQ_STATUS.ABORT_DROPPED set and enabled");
  reg_write(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED);
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED, 32'h0, "STATUS.ABORT_DROPPED write-one-to-clear");
  reg_write(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_ABORT_DROPPED);
  wait_cycles(2);
  if (irq) fail("irq high after IRQ_STATUS was cleared");
  abort_write(0, 0);
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED, 32'h1 << RF_STATUS_ABORT_DROPPED,
             "abort of a completed index dropped");
  reg_write(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED);
  reg_write(RF_REG_IRQ_STATUS, 32'hF);
  reg_write(RF_REG_IRQ_ENABLE, 32'h1 << RF_IRQ_CPL);
  wait_cycles(200);
  reg_expect(RF_REG_CPL_TAIL, 32'hFF, 32'(cpl_read), "a dropped abort writes no completion");
  service_on = 1'b1;
  check_heads();
endtask
`endif

task automatic test_const_write_wipes_keys();
  int id;
  logic [31:0] data;
  id = int'(param("after_write"));
  run_serial(0, id);

  step = "constant write with keys resident";
  hold_off();
  poll(RF_REG_STATUS, 32'h1 << RF_STATUS_IDLE, 32'h1 << RF_STATUS_IDLE, 20_000, "idle before the window write");
  reg_write_resp(RF_REG_CONST_WINDOW + 16'(RF_CW_Q * 4), 32'd12289, 2'b00, "window write while idle");
  reg_expect(RF_REG_CONST_VALID, '1, 32'h0, "CONST_VALID cleared by a window write");
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_WIPE_DONE, 32'h0, "WIPE_DONE cleared by a window write");
  reg_write(RF_REG_CONST_VALID, 32'h0);
  reg_expect(RF_REG_CONST_VALID, '1, 32'h0, "CONST_VALID write of 0");

  // with dispatch on, the window is locked
  reg_write(RF_REG_CTRL, 32'h1 << RF_CTRL_DISPATCH);
  reg_write_resp(RF_REG_CONST_WINDOW + 16'(RF_CW_QINV * 4), 32'h0, 2'b10, "window write with dispatch on");
  reg_read_resp(RF_REG_CONST_WINDOW + 16'(RF_CW_QINV * 4), 2'b10, "window read with dispatch on", data);
  if (data != 0) fail($sformatf("window read with SLVERR returned %h", data));

  // nothing is dispatched while CONST_VALID is clear
  post(id);
  wait_cycles(3000);
  if (j_entry_seen[id]) fail("a job completed while CONST_VALID was clear");
  poll(RF_REG_STATUS, 32'h1 << RF_STATUS_WIPE_DONE, 32'h1 << RF_STATUS_WIPE_DONE, 200_000, "wipe after the window write");
  wait_cycles(500);
  if (j_entry_seen[id]) fail("a job completed while CONST_VALID was clear");

  step = "constant reload";
  reg_write(RF_REG_CTRL, 32'h0);
  poll(RF_REG_STATUS, 32'h1 << RF_STATUS_IDLE, 32'h1 << RF_STATUS_IDLE, 20_000, "idle before the reload");
  load_constants();
  reg_expect(RF_REG_CONST_WINDOW + 16'(RF_CW_QINV * 4), '1, 32'd12287, "constant read back");
  poll(RF_REG_STATUS, 32'h1 << RF_STATUS_WIPE_DONE, 32'h1 << RF_STATUS_WIPE_DONE, 200_000, "wipe after the reload");
  enable_dispatch();
  wait_done(id);
  run_serial(id + 1, job_count);
  if (trng_taken != 0) fail($sformatf("%0d TRNG words taken by a SIGN on a wiped key", trng_taken));
endtask

task automatic test_slave_error_on_signature_write();
  run_serial(0, int'(param("serial")));
  for (int id = int'(param("serial")); id < int'(param("clean")); id++) begin
    u_mem.clear_injections();
    u_mem.add_error(j_sig_addr[id], j_sig_addr[id] + addr_t'(j_sig_len[id] - 1), 1'b1,
                    2'(param($sformatf("error_%0d", id))));
    run_serial(id, id + 1);
    if (!j_wrote[id]) fail($sformatf("job %0d never wrote the signature that took the slave error", id));
  end
  u_mem.clear_injections();
  run_serial(int'(param("clean")), job_count);
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_CPL_ERROR, 32'h0, "a job's slave error is not a completion error");
endtask

task automatic test_full_completion_ring();
  int fillers;
  int stalled;
  int queued;
  int ids[$];
  int writes_before;
  fillers = int'(param("fillers"));
  stalled = int'(param("stalled"));
  queued = int'(param("queued"));
  cpl_hold = 1'b1;

  step = "fill the completion ring";
  for (int id = 0; id < fillers; id++) ids.push_back(id);
  post_group(ids);
  foreach (ids[k]) wait_done(ids[k]);
  run_serial(fillers, stalled);
  reg_expect(RF_REG_CPL_TAIL, 32'hFF, 32'd255, "completion ring full");

  // no job behind the ring may wait in its head buffer for the wipe after the LOAD_KEY, so that each one
  // reports every cycle of the hold
  step = "jobs behind a full ring";
  wait_f_wipe();
  ids.delete();
  for (int id = stalled; id < queued; id++) ids.push_back(id);
  post_group(ids);
  foreach (ids[k]) wait_fetched(ids[k], 20_000);
  ids.delete();
  for (int id = queued; id < job_count; id++) ids.push_back(id);
  post_group(ids);
  writes_before = aw_count;
  wait_cycles(40_000);
  for (int id = stalled; id < job_count; id++) begin
    if (j_entry_seen[id]) fail($sformatf("job %0d's entry was written into a full ring", id));
  end
  reg_expect(RF_REG_CPL_TAIL, 32'hFF, 32'd255, "CPL_TAIL while the ring is full");
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_IDLE, 32'h0, "not idle with completions waiting");

  step = "release the ring";
  cpl_hold = 1'b0;
  quiet_service();
  reg_write(RF_REG_CPL_HEAD, 32'(cpl_read));
  service_on = 1'b1;
  for (int id = stalled; id < job_count; id++) wait_done(id);
  for (int id = stalled; id < queued; id++) begin
    if (j_cycles_seen[id] < 40_000) begin
      fail($sformatf("job %0d reports %0d cycles, less than the %0d it waited behind the full ring", id,
                     j_cycles_seen[id], 40_000));
    end
  end
  check_heads();
  if (writes_before == aw_count) fail("no write at all after the ring was released");
endtask

task automatic test_bus_timeout();
  int timeout;
  timeout = int'(param("timeout"));
  for (int phase = 0; phase < 8; phase++) begin
    int channel;
    bit on_entry;
    string transfer;
    int first;
    int victim;
    int bystander;
    addr_t buffer;
    longint start_low;
    longint start_high;
    longint fault_at;
    longint give_up;
    logic [31:0] data;
    first = int'(param($sformatf("phase_%0d", phase)));
    channel = phase < 5 ? phase : phase - 3;
    on_entry = phase >= 5;
    transfer = "job transfer";
    if (on_entry) transfer = "completion write";
    if (phase != 0) boot();
    reg_write(RF_REG_DMA_TIMEOUT, 32'(timeout));
    step = $sformatf("bus timeout on channel %0d of a %s", channel, transfer);
    if (channel < 2) begin
      victim = first;
      buffer = j_key_addr[victim];
    end else if (on_entry) begin
      victim = first;
      buffer = CPL_BASE + addr_t'(16 * cpl_read);
    end else begin
      run_serial(first, first + 1);
      victim = first + 1;
      buffer = j_sig_addr[victim];
      if (j_status_seen[first] != 0) begin
        fail($sformatf("channel %0d not tested, it needs a key and LOAD_KEY completed %s", channel,
                       status_name(j_status_seen[first])));
        continue;
      end
    end
    bystander = victim + 1;
    quiet_service();
    reg_write(RF_REG_IRQ_ENABLE, 32'h1 << RF_IRQ_FAULT);
    u_mem.clear_injections();
    u_mem.add_hang(buffer, buffer + addr_t'(channel < 2 ? (8 << j_logn[victim]) - 1 :
                                            on_entry ? 15 : j_sig_len[victim] - 1), channel);
    irq_rise_cycle = 0;
    post(victim);

    // the fault is due DMA_TIMEOUT cycles after the last progress on the stalled channel
    start_low = 0;
    start_high = 0;
    give_up = cycle + 100_000;
    while (irq_rise_cycle == 0 && cycle < give_up) begin
      @(posedge clk);
      #1;
      case (channel)
        0: if (start_low == 0 && m_axi_arvalid && m_axi_araddr == buffer) start_low = cycle;
        1: if (start_low == 0 && j_data_reads[victim] != 0) start_low = cycle;
        2: if (start_low == 0 && m_axi_awvalid && m_axi_awaddr == buffer) start_low = cycle;
        3: if (start_low == 0 && m_axi_wvalid) start_low = cycle;
        default: if (start_low == 0 && m_axi_awvalid && m_axi_awaddr == buffer) start_low = cycle;
      endcase
    end
    if (channel == 4) start_high = last_w_cycle;
    step = $sformatf("bus timeout on channel %0d of a %s", channel, transfer);
    if (irq_rise_cycle == 0) begin
      if (j_entry_seen[victim] && !on_entry) begin
        fail($sformatf("channel %0d not exercised, job %0d completed without the stalled transfer", channel,
                       victim));
      end else begin
        fail($sformatf("no bus fault within 100000 cycles of a stall on channel %0d", channel));
      end
      dump_live();
      j_dropped[victim] = 1'b1;
      continue;
    end
    fault_at = irq_rise_cycle;
    fault_seen = 1'b1;
    fault_cycle = fault_at;
    if (start_high == 0) start_high = start_low;
    if (start_low == 0) begin
      fail($sformatf("the stalled transfer on channel %0d was never seen", channel));
    end else if (fault_at < start_low + timeout - 1 || fault_at > start_high + timeout + 10) begin
      fail($sformatf("fault raised at cycle %0d, the stall began at %0d to %0d with a timeout of %0d", fault_at,
                     start_low, start_high, timeout));
    end
    reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_FAULT, 32'h1 << RF_STATUS_FAULT, "STATUS.FAULT");
    reg_expect(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_FAULT, 32'h1 << RF_IRQ_FAULT, "IRQ_STATUS.FAULT");
    reg_expect(RF_REG_FAULT, 32'h003F_0371, {10'h0, 6'(j_index[victim]), 6'h0, 2'(j_queue[victim]), 1'b0,
               3'(channel), 3'h0, 1'b1}, "FAULT record");
    reg_expect(RF_REG_FAULT_ADDR_LO, '1, buffer[31:0], "FAULT_ADDR_LO");
    reg_expect(RF_REG_FAULT_ADDR_HI, '1, buffer[63:32], "FAULT_ADDR_HI");

    // dispatch has stopped, and only a reset ends the fault
    post(bystander);
    wait_cycles(3000);
    if ((j_entry_seen[victim] && !on_entry) || j_entry_seen[bystander]) fail("a completion was written after the bus fault");
    reg_expect(RF_REG_CPL_TAIL, 32'hFF, 32'(cpl_read), "no completion entry counts as written after the fault");
    if (j_fetched[bystander]) fail("a descriptor was fetched after the bus fault");
    reg_read_resp(RF_REG_CONST_WINDOW, 2'b10, "window read after a bus fault", data);
    reg_expect(RF_REG_ID, '1, RF_ID_VALUE, "register read after a bus fault");
    reg_write(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_FAULT);
    wait_cycles(2);
    if (irq) fail("irq high after IRQ_STATUS.FAULT was cleared");
    reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_FAULT, 32'h1 << RF_STATUS_FAULT, "STATUS.FAULT is sticky");
    reg_expect(RF_REG_FAULT, 32'h1, 32'h1, "FAULT.VALID is sticky");
    u_mem.clear_injections();
  end
  // jobs stuck behind the last fault never complete
  for (int id = 0; id < job_count; id++) if (job_live(id)) j_dropped[id] = 1'b1;
  u_mem.clear_injections();
  fault_seen = 1'b0;
endtask

// cycle budget of each test, counted from the end of the first boot
function automatic longint budget(string name);
  case (name)
    "sign_det_messages", "full_completion_ring": return 3_000_000;
    "reset_mid_traffic", "bus_timeout", "const_write_wipes_keys": return 1_500_000;
    default: return 2_000_000;
  endcase
endfunction

// a fork branch per test, because verilator compiles each branch as its own coroutine and the tests
// inlined into one function take the compiler many minutes
task automatic run_test();
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + budget(test_name);
  case (test_name)
    "verify_good_and_tampered": fork test_verify_good_and_tampered(); join
    "zeroize_then_sign_invalid": fork test_zeroize_then_sign_invalid(); join
    "invalid_descriptors": fork test_invalid_descriptors(); join
    "load_key_regions": fork test_load_key_regions(); join
    "sign_det_messages": fork test_sign_det_messages(); join
    "sign_trng": fork test_sign_trng(); join
    "bad_key_invalid": fork test_bad_key_invalid(); join
    "restart_limit_one": fork test_restart_limit_one(); join
    "two_degrees": fork test_two_degrees(); join
    "reset_mid_traffic": fork test_reset_mid_traffic(); join
`ifndef RF_GATE_LEVEL
    "abort_cases": fork test_abort_cases(); join
`endif
    "const_write_wipes_keys": fork test_const_write_wipes_keys(); join
    "slave_error_on_signature_write": fork test_slave_error_on_signature_write(); join
    "full_completion_ring": fork test_full_completion_ring(); join
    "bus_timeout": fork test_bus_timeout(); join
    default: begin
      bit found;
      fork
        run_group_test(found);
      join
      if (!found) begin
        $display("TEST FAILED %s: no such test", test_name);
        $fatal(1, "unknown test");
      end
    end
  endcase
endtask
