function automatic bit corner_test_known(string name);
  case (name)
    "restart_during_verify", "leaf_out_of_range", "fetch_and_completion_errors", "lite_read_write_together",
    "load_key_queued_sign", "weighted_dispatch", "strict_dispatch", "reset_first_cycle", "max_logn_half_one",
    "verify_during_f_jobs", "message_shapes", "sign_limit", "zeroize_every_degree",
    "read_slave_errors", "const_table_bounds":
      return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic addr_t ring_entry(int q);
  return RING_BASE + RING_STRIDE * q + addr_t'(64 * q_tail[q]);
endfunction

task automatic test_restart_during_verify();
  run_serial(0, int'(param("serial")));
  for (int k = 0; k < int'(param("pairs")); k++) begin
    int verify;
    int sign;
    verify = int'(param($sformatf("verify_%0d", k)));
    sign = int'(param($sformatf("sign_%0d", k)));
    step = $sformatf("%s job %0d inside VERIFY job %0d", op_name(j_op[sign]), sign, verify);
    post(verify);
    wait_fetched(verify, 20_000);
    post(sign);
    wait_done(sign);
    wait_done(verify);
    if (!(j_ar_cycle[verify] < j_ar_cycle[sign] && j_aw_cycle[sign] < j_aw_cycle[verify])) begin
      fail($sformatf("job %0d ran from %0d to %0d, outside VERIFY job %0d (%0d to %0d)", sign, j_ar_cycle[sign],
                     j_aw_cycle[sign], verify, j_ar_cycle[verify], j_aw_cycle[verify]));
    end
    $display("restart_during_verify: %s job %0d with %0d restarts inside VERIFY job %0d", op_name(j_op[sign]), sign,
             j_restarts[sign], verify);
  end
  check_heads();
endtask

task automatic test_leaf_out_of_range();
  run_serial(0, job_count);
  check_heads();
endtask

task automatic expect_fetch_fault(int id, int channel, longint timeout);
  addr_t entry;
  longint start_low;
  longint start_high;
  longint give_up;
  entry = ring_entry(j_queue[id]);
  quiet_service();
  reg_write(RF_REG_DMA_TIMEOUT, 32'(timeout));
  reg_write(RF_REG_IRQ_ENABLE, 32'h1 << RF_IRQ_FAULT);
  u_mem.clear_injections();
  u_mem.add_hang(entry, entry + 63, channel);
  irq_rise_cycle = 0;
  post(id);
  start_low = 0;
  start_high = 0;
  give_up = cycle + 100_000;
  while (irq_rise_cycle == 0 && cycle < give_up) begin
    @(posedge clk);
    #1;
    if (channel == 0 && start_low == 0 && m_axi_arvalid && m_axi_araddr == entry) start_low = cycle;
    if (channel == 1 && start_low == 0 && j_fetched[id]) start_low = cycle;
    if (channel == 1 && start_low != 0 && m_axi_rvalid) start_high = cycle;
  end
  if (irq_rise_cycle == 0) begin
    fail($sformatf("no bus fault within 100000 cycles of a descriptor fetch stalled on channel %0d", channel));
  end else if (start_low == 0) begin
    fail($sformatf("the descriptor fetch stalled on channel %0d was never seen", channel));
  end else begin
    if (start_high == 0) start_high = start_low;
    fault_seen = 1'b1;
    fault_cycle = irq_rise_cycle;
    if (irq_rise_cycle < start_low + timeout - 1 || irq_rise_cycle > start_high + timeout + 10) begin
      fail($sformatf("fault raised at cycle %0d, the stall began at %0d to %0d with a timeout of %0d",
                     irq_rise_cycle, start_low, start_high, timeout));
    end
  end
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_FAULT, 32'h1 << RF_STATUS_FAULT, "STATUS.FAULT");
  reg_expect(RF_REG_FAULT, 32'h003F_0371, {10'h0, 6'(j_index[id]), 6'h0, 2'(j_queue[id]), 1'b0, 3'(channel), 3'h0,
             1'b1}, "FAULT record of a descriptor fetch");
  reg_expect(RF_REG_FAULT_ADDR_LO, '1, entry[31:0], "FAULT_ADDR_LO");
  reg_expect(RF_REG_FAULT_ADDR_HI, '1, entry[63:32], "FAULT_ADDR_HI");
  wait_cycles(2000);
  if (j_done[id]) fail($sformatf("job %0d completed after its descriptor fetch hung", id));
  j_dropped[id] = 1'b1;
endtask

task automatic test_fetch_and_completion_errors();
  int id;
  int behind;
  logic [31:0] tail;
  logic [31:0] head;
  run_serial(0, int'(param("serial")));

  // slave errors on descriptor fetches
  for (int k = 0; k < 2; k++) begin
    string name;
    addr_t entry;
    name = k == 0 ? "fetch_slverr" : "fetch_decerr";
    id = int'(param(name));
    step = $sformatf("%s on the descriptor fetch of job %0d", k == 0 ? "SLVERR" : "DECERR", id);
    entry = ring_entry(j_queue[id]);
    u_mem.clear_injections();
    u_mem.add_error(entry, entry + 63, 1'b0, k == 0 ? 2'b10 : 2'b11);
    run_serial(id, id + 1);
    u_mem.clear_injections();
    run_serial(id + 1, id + 2);
  end
  check_heads();
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_CPL_ERROR, 32'h0, "a fetch error is not a completion error");

  // slave error on a completion write
  step = "SLVERR on a completion write";
  id = int'(param("cpl_error"));
  behind = int'(param("cpl_behind"));
  quiet_service();
  reg_write(RF_REG_IRQ_ENABLE, 32'h1 << RF_IRQ_CPL_ERROR);
  reg_read(RF_REG_CPL_TAIL, tail);
  if (int'(tail[7:0]) != cpl_read) fail($sformatf("CPL_TAIL %0d, firmware has read up to %0d", tail, cpl_read));
  u_mem.clear_injections();
  u_mem.add_error(CPL_BASE + addr_t'(16 * tail[7:0]), CPL_BASE + addr_t'(16 * tail[7:0] + 15), 1'b1, 2'b10);
  post(id);
  poll(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_CPL_ERROR, 32'h1 << RF_IRQ_CPL_ERROR, 50_000, "IRQ_STATUS.CPL_ERROR");
  if (!j_entry_seen[id]) fail("CPL_ERROR set before the completion write was seen");
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_CPL_ERROR, 32'h1 << RF_STATUS_CPL_ERROR, "STATUS.CPL_ERROR");
  reg_expect(RF_REG_CPL_TAIL, 32'hFF, tail, "CPL_TAIL after a failed completion write");
  reg_expect(qreg(j_queue[id], RF_REG_Q_HEAD), 32'h3F, 32'(j_index[id]), "queue HEAD after a failed completion write");
  wait_cycles(2);
  if (!irq) fail("irq low with IRQ_STATUS.CPL_ERROR set and enabled");
  u_mem.clear_injections();
  post(behind);
  wait_cycles(5000);
  reg_expect(RF_REG_CPL_TAIL, 32'hFF, tail, "CPL_TAIL with the completion writer stopped");
  reg_read(qreg(j_queue[behind], RF_REG_Q_HEAD), head);
  if (int'(head[5:0]) != j_index[behind]) fail($sformatf("queue %0d HEAD %0d moved past job %0d with the writer stopped",
                                                         j_queue[behind], head[5:0], behind));
  reg_write(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_CPL_ERROR);
  wait_cycles(2);
  if (irq) fail("irq high after IRQ_STATUS.CPL_ERROR was cleared");
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_CPL_ERROR, 32'h1 << RF_STATUS_CPL_ERROR, "STATUS.CPL_ERROR is sticky");
  cpl_read = int'(tail[7:0]);

  // hung descriptor fetches, each ended by a reset, with the hang lifted only after the reset so that the
  // held address is never accepted for a job the testbench has dropped
  step = "descriptor fetch hung on AR";
  boot();
  expect_fetch_fault(int'(param("fetch_hang_ar")), 0, param("timeout"));
  step = "descriptor fetch hung on R";
  boot();
  u_mem.clear_injections();
  expect_fetch_fault(int'(param("fetch_hang_r")), 1, param("timeout"));
  step = "reset after the faults";
  boot();
  u_mem.clear_injections();
  reg_expect(RF_REG_FAULT, '1, 32'h0, "FAULT after reset");
endtask

task automatic pair_access(logic [15:0] write_addr, logic [31:0] write_value, logic [15:0] read_addr,
                           output logic [1:0] write_resp, output logic [31:0] data, output logic [1:0] read_resp);
  u_lite.write_and_read(write_addr, write_value, read_addr, write_resp, data, read_resp);
endtask

task automatic pair_expect(logic [15:0] write_addr, logic [31:0] write_value, logic [1:0] write_want,
                           logic [15:0] read_addr, logic [31:0] read_want, logic [1:0] read_resp_want, string what);
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  logic [31:0] data;
  pair_access(write_addr, write_value, read_addr, write_resp, data, read_resp);
  if (write_resp != write_want) fail($sformatf("%s: write of %h got response %0d, expected %0d", what, write_addr,
                                               write_resp, write_want));
  if (read_resp != read_resp_want || data != read_want) begin
    fail($sformatf("%s: read of %h returned %h with response %0d, expected %h with %0d", what, read_addr, data,
                   read_resp, read_want, read_resp_want));
  end
endtask

// a write takes effect in the cycle after the later of its AW and W handshakes, with BVALID one cycle later, and
// a read returns the value held in the cycle after its AR handshake, so it sees the old value when that
// handshake is no later than the write's later one
task automatic pair_same_register(logic [15:0] addr, logic [31:0] old_value, logic [31:0] new_value, string what);
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  logic [31:0] data;
  longint written;
  logic [31:0] want;
  pair_access(addr, new_value, addr, write_resp, data, read_resp);
  written = lite_aw_cycle > lite_w_cycle ? lite_aw_cycle : lite_w_cycle;
  want = lite_ar_cycle <= written ? old_value : new_value;
  if (write_resp != 2'b00 || read_resp != 2'b00) begin
    fail($sformatf("%s: responses %0d and %0d", what, write_resp, read_resp));
  end else if (data != want) begin
    fail($sformatf("%s: read %h with its AR handshake at %0d and the write's last at %0d, expected the %s value %h",
                   what, data, lite_ar_cycle, written, want == old_value ? "old" : "new", want));
  end else begin
    $display("lite_read_write_together: %s read the %s value, AR at %0d, write handshakes at %0d", what,
             data == new_value ? "new" : "old", lite_ar_cycle, written);
  end
  if (lite_b_rise != written + 2) begin
    fail($sformatf("%s: BVALID rose at %0d, the write's last handshake was at %0d", what, lite_b_rise, written));
  end
  reg_expect(addr, '1, new_value, {what, ", value after the pair"});
endtask

// a refused or unrelated access must leave the constants valid and start no wipe
task automatic expect_keys_kept(string what);
  reg_expect(RF_REG_CONST_VALID, '1, 32'h1, {"CONST_VALID after ", what});
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_WIPE_DONE, 32'h1 << RF_STATUS_WIPE_DONE, {"WIPE_DONE after ", what});
endtask

task automatic register_pairs();
  pair_expect(RF_REG_RESTART_LIMIT, 32'h0123, 2'b00, RF_REG_ID, RF_ID_VALUE, 2'b00, "RESTART_LIMIT and ID");
  reg_expect(RF_REG_RESTART_LIMIT, '1, 32'h0123, "RESTART_LIMIT after the pair");
  pair_same_register(RF_REG_WEIGHTS, 32'h0101_0101, 32'h0403_0201, "WEIGHTS written and read");
  pair_expect(16'h0040, 32'hFFFF_FFFF, 2'b10, 16'h0044, 32'h0, 2'b10, "unmapped offsets");
  pair_expect(RF_REG_CONST_WINDOW + 16'(RF_CW_Q * 4), 32'h1, 2'b10, RF_REG_CONST_WINDOW, 32'h0, 2'b10,
              "constant window with dispatch on");
  pair_expect(RF_REG_IRQ_ENABLE, 32'h1 << RF_IRQ_CPL, 2'b00, RF_REG_BUILD, BUILD_VALUE, 2'b00,
              "IRQ_ENABLE and BUILD");
  pair_expect(qreg(3, RF_REG_Q_BASE_HI), 32'h1, 2'b00, qreg(3, RF_REG_Q_ENABLE), 32'h1, 2'b00,
              "queue 3 base and enable");
  pair_same_register(RF_REG_RESTART_LIMIT, 32'h0123, 32'hFFFF, "RESTART_LIMIT written and read");
  pair_same_register(RF_REG_WEIGHTS, 32'h0403_0201, 32'h0101_0101, "WEIGHTS restored");
endtask

task automatic test_lite_read_write_together();
  logic [31:0] data;
  for (int round = 0; round < int'(param("rounds")); round++) begin
    int first;
    int ids[$];
    first = int'(param($sformatf("round_%0d", round)));
    for (int id = first; id < first + 3; id++) ids.push_back(id);
    step = $sformatf("register accesses %0d cycles into a LOAD_KEY", param($sformatf("delay_%0d", round)));
    post_group(ids);
    wait_cycles(int'(param($sformatf("delay_%0d", round))));

    // the first round keeps the pairs back to back, the others check after each refused access
    if (round != 0) begin
      reg_write_resp(RF_REG_CONST_WINDOW + 16'(RF_CW_Q * 4), 32'h1, 2'b10, "window write alone with dispatch on");
      expect_keys_kept("a refused window write");
      reg_read_resp(RF_REG_CONST_WINDOW, 2'b10, "window read alone with dispatch on", data);
      expect_keys_kept("a refused window read");
    end
    register_pairs();
    expect_keys_kept("the pairs");
    foreach (ids[k]) wait_done(ids[k]);
  end
  step = "jobs after the pairs";
  run_serial(int'(param("after")), job_count);
  check_heads();
endtask

task automatic test_load_key_queued_sign();
  int signs_ok;
  run_serial(0, int'(param("serial")));
  signs_ok = 0;
  for (int k = 0; k < int'(param("rounds")); k++) begin
    int sign;
    int load;
    int ids[$];
    string seen;
    sign = int'(param($sformatf("sign_%0d", k)));
    load = sign + 1;
    step = $sformatf("%s in queue %0d and LOAD_KEY in queue %0d", op_name(j_op[sign]), j_queue[sign], j_queue[load]);
    hold_off();
    ids.push_back(sign);
    ids.push_back(load);
    post_group(ids);
    wait_fetched(sign, 20_000);
    wait_fetched(load, 20_000);
    enable_dispatch();
    wait_done(sign);
    wait_done(load);
    if (j_status_seen[sign] != 0) seen = status_name(j_status_seen[sign]);
    else seen = j_alt_used[sign] ? "the new key" : "the old key";
    if (j_op[sign] == 2 && j_status_seen[sign] == 0) signs_ok++;
    $display("load_key_queued_sign: %s, which used %s", step, seen);
  end
  check_heads();
  if (trng_taken != TRNG_BLOCK * signs_ok) begin
    fail($sformatf("%0d TRNG words taken for %0d SIGN jobs that completed OK", trng_taken, signs_ok));
  end
endtask

function automatic string queue_sequence(int first, int count);
  string text;
  text = "";
  for (int k = first; k < first + count && k < completion_order.size(); k++) begin
    text = {text, $sformatf("%0d", j_queue[completion_order[k]])};
  end
  return text;
endfunction

task automatic run_backlog(bit weighted);
  int per_queue;
  int ids[$];
  per_queue = int'(param("per_queue"));
  hold_off();
  if (weighted) reg_write(RF_REG_WEIGHTS, 32'(param("weights")));
  for (int id = 0; id < job_count; id++) ids.push_back(id);
  step = "backlog in four queues";
  post_group(ids);
  for (int q = 0; q < QUEUES; q++) wait_fetched(q * per_queue, 20_000);
  completion_order.delete();
  reg_write(RF_REG_CONST_VALID, 32'h1);
  reg_write(RF_REG_CTRL, (32'h1 << RF_CTRL_DISPATCH) | (32'(weighted) << RF_CTRL_WEIGHTED));
  hold_dispatch = 1'b0;
  foreach (ids[k]) wait_done(ids[k]);
  $display("%s: completions by queue %s", test_name, queue_sequence(0, job_count));
endtask

task automatic test_weighted_dispatch();
  int weight[QUEUES];
  int turn;
  int used;
  int span;
  int count[QUEUES];
  int per_queue;
  string expected;
  per_queue = int'(param("per_queue"));
  run_backlog(1'b1);
  for (int q = 0; q < QUEUES; q++) begin
    weight[q] = int'((param("weights") >> (8 * q)) & 8'hFF);
    if (weight[q] == 0) weight[q] = 1;
  end

  // while every queue still waits, the turn moves on after exactly WEIGHT_q dispatches
  span = per_queue / weight[0] * (weight[0] + weight[1] + weight[2] + weight[3]);
  turn = j_queue[completion_order[0]];
  used = 0;
  expected = "";
  for (int k = 0; k < span; k++) begin
    if (used == weight[turn]) begin
      turn = (turn + 1) % QUEUES;
      used = 0;
    end
    expected = {expected, $sformatf("%0d", turn)};
    used++;
  end
  if (queue_sequence(0, span) != expected) begin
    fail($sformatf("dispatch order %s, weights %0d %0d %0d %0d give %s", queue_sequence(0, span), weight[0],
                   weight[1], weight[2], weight[3], expected));
  end
  for (int q = 0; q < QUEUES; q++) count[q] = 0;
  for (int k = 0; k < span; k++) count[j_queue[completion_order[k]]]++;
  $display("weighted_dispatch: shares of the first %0d dispatches %0d %0d %0d %0d, weights %0d %0d %0d %0d", span,
           count[0], count[1], count[2], count[3], weight[0], weight[1], weight[2], weight[3]);
  check_heads();
endtask

task automatic test_strict_dispatch();
  string expected;
  int per_queue;
  per_queue = int'(param("per_queue"));
  run_backlog(1'b0);
  expected = "";
  for (int q = 0; q < QUEUES; q++) for (int k = 0; k < per_queue; k++) expected = {expected, $sformatf("%0d", q)};
  if (queue_sequence(0, job_count) != expected) begin
    fail($sformatf("dispatch order %s under strict priority, expected %s", queue_sequence(0, job_count), expected));
  end
  check_heads();
endtask

task automatic resume_after_reset();
  poll(RF_REG_STATUS, 32'h3, 32'h3, 200_000, "wipe and idle after reset");
  setup_rings();
  enable_dispatch();
  service_on = 1'b1;
endtask

task automatic test_reset_first_cycle();
  int final_sign;
  run_serial(0, int'(param("serial")));
  for (int phase = 0; phase < 3; phase++) begin
    int traffic;
    int resume;
    int next;
    int ids[$];
    longint start;
    traffic = int'(param($sformatf("traffic_%0d", phase)));
    resume = int'(param($sformatf("resume_%0d", phase)));
    next = phase < 2 ? int'(param($sformatf("traffic_%0d", phase + 1))) : int'(param("end")) - 1;
    step = $sformatf("traffic before reset %0d", phase);
    for (int id = traffic; id < resume; id++) ids.push_back(id);
    post_group(ids);
    start = cycle;
    while (!(j_fetched[traffic + 1] && u_mem.reads_in_flight != 0) && cycle - start < 50_000) @(negedge clk);
    if (u_mem.reads_in_flight == 0 && u_mem.writes_in_flight == 0) fail("no burst in flight at the reset");

    step = $sformatf("reset %0d", phase);
    case (phase)
      0: begin
        reset_with_probe(5, PROBE_WRITE, RF_REG_RESTART_LIMIT, 32'h1234, '0, '0);
        reg_expect(RF_REG_RESTART_LIMIT, '1, 32'h1234, "RESTART_LIMIT written in the first cycle");
      end
      1: begin
        reset_with_probe(5, PROBE_BOTH, RF_REG_IRQ_ENABLE, 32'h5, RF_REG_RESTART_LIMIT, 32'hFFFF);
        reg_expect(RF_REG_IRQ_ENABLE, '1, 32'h5, "IRQ_ENABLE written in the first cycle");
      end
      default: begin
        int taken;
        trng_restart = int'(param("trng_final"));
        reset_with_probe(5, PROBE_TRNG, '0, '0, '0, '0);
        taken = trng_taken;
        for (int k = 0; k < 64; k++) begin
          @(posedge clk);
          if (trng_ready) fail("trng_ready high after reset with no SIGN posted");
        end
        if (trng_taken != taken) fail("a TRNG word was taken after reset with no SIGN posted");
      end
    endcase
    resume_after_reset();
    run_serial(resume, next);
  end

  // the word offered since the last reset is the first one the next SIGN takes
  step = "SIGN after the TRNG probe";
  final_sign = int'(param("end")) - 1;
  trng_taken = 0;
  run_serial(final_sign, final_sign + 1);
  if (trng_taken != TRNG_BLOCK) fail($sformatf("%0d TRNG words taken by the SIGN, expected 13", trng_taken));
  check_heads();
endtask

task automatic test_max_logn_half_one();
  watchdog_limit = cycle + 3_000_000;
  $display("max_logn_half_one: MAX_LOGN %0d", MAX_LOGN);
  run_serial(0, job_count);
  check_heads();
  if (trng_taken != 0) fail($sformatf("%0d TRNG words taken by a SIGN naming half 1 of a MAX_LOGN key", trng_taken));
endtask

task automatic test_const_table_bounds();
  logic [31:0] data;
  step = "window words past the NTT tables";
  hold_off();
  poll(RF_REG_STATUS, 32'h1 << RF_STATUS_IDLE, 32'h1 << RF_STATUS_IDLE, 20_000, "idle before the window accesses");
  reg_expect(RF_REG_CONST_PAGE, '1, 32'h0, "CONST_PAGE after boot");
  for (int k = 0; k < int'(param("outside")); k++) begin
    int word;
    logic [15:0] addr;
    word = int'(param($sformatf("outside_%0d", k)));
    addr = RF_REG_CONST_WINDOW + 16'(4 * word);
    reg_read_resp(addr, 2'b00, "window read past a table", data);
    if (data != 0) fail($sformatf("word %0d (offset %h) reads %h after the image", word, addr, data));
    reg_write_resp(addr, 32'h0000_5A5A, 2'b00, "window write past a table");
    reg_read_resp(addr, 2'b00, "window read past a table", data);
    if (data != 0) fail($sformatf("word %0d (offset %h) reads %h after a write of 00005a5a", word, addr, data));
  end
  reg_expect(RF_REG_CONST_VALID, '1, 32'h0, "CONST_VALID after the window writes");

  step = "NTT twiddles after the writes";
  for (int k = 0; k < int'(param("tables")); k++) begin
    int word;
    logic [31:0] want;
    word = int'(param($sformatf("table_%0d", k)));
    want = 32'(param($sformatf("table_value_%0d", k)));
    reg_read_resp(RF_REG_CONST_WINDOW + 16'(4 * word), 2'b00, "window read of a table word", data);
    if (data != want) fail($sformatf("word %0d reads %h, the image wrote %h", word, data, want));
  end

  step = "VERIFY at MAX_LOGN after the writes";
  poll(RF_REG_STATUS, 32'h1 << RF_STATUS_WIPE_DONE, 32'h1 << RF_STATUS_WIPE_DONE, 200_000, "wipe after the writes");
  enable_dispatch();
  run_serial(0, job_count);
  check_heads();
endtask

task automatic test_verify_during_f_jobs();
  int next;
  int covered[2];
  watchdog_limit = cycle + 4_000_000;
  next = int'(param("verify_load"));
  for (int phase = 0; phase < 2; phase++) begin
    int f_job;
    int first;
    int last;
    f_job = phase == 0 ? int'(param("load")) : int'(param("sign"));
    first = phase == 0 ? int'(param("verify_load")) : int'(param("verify_sign"));
    last = phase == 0 ? int'(param("sign")) : int'(param("verify_end"));
    next = first;
    step = $sformatf("VERIFY jobs during %s job %0d", op_name(j_op[f_job]), f_job);
    post(f_job);
    wait_fetched(f_job, 20_000);
    while (!j_done[f_job]) begin
      longint target;
      longint measured;
      if (next >= last) begin
        fail($sformatf("%s job %0d outlasted %0d VERIFY jobs", op_name(j_op[f_job]), f_job, last - first));
        break;
      end
      post(next);
      wait_done(next);
      target = param($sformatf("target_%0d", j_logn[next]));
      measured = j_aw_cycle[next] - j_ar_cycle[next];
      if (j_cycles_seen[next] > target || measured > target) begin
        fail($sformatf("VERIFY job %0d at logn %0d took %0d cycles by its entry and %0d at the ports, target %0d",
                       next, j_logn[next], j_cycles_seen[next], measured, target));
      end
      next++;
    end
    wait_done(f_job);
    covered[0] = 0;
    covered[1] = 0;
    for (int id = first; id < next; id++) begin
      if (j_ar_cycle[id] > j_rlast_cycle[f_job] && j_aw_cycle[id] < j_aw_cycle[f_job]) covered[j_logn[id] - 9]++;
    end
    $display("verify_during_f_jobs: %0d logn 9 and %0d logn 10 VERIFY jobs inside %s job %0d", covered[0], covered[1],
             op_name(j_op[f_job]), f_job);
    if (covered[0] == 0 || covered[1] == 0) fail($sformatf("a VERIFY degree did not run inside %s job %0d",
                                                         op_name(j_op[f_job]), f_job));
  end
  check_heads();
endtask

task automatic check_sign_words();
  if (trng_taken != TRNG_BLOCK * int'(param("signs"))) begin
    fail($sformatf("%0d TRNG words taken for %0d SIGN jobs", trng_taken, int'(param("signs"))));
  end
endtask

task automatic test_read_slave_errors();
  for (int id = 0; id < job_count; id++) begin
    string name;
    name = $sformatf("error_%0d", id);
    u_mem.clear_injections();
    if (params.exists(name)) begin
      addr_t first;
      longint length;
      case (params[name] >> 4)
        0: begin
          first = j_msg_addr[id];
          length = longint'(j_msg_len[id]);
        end
        1: begin
          first = j_key_addr[id];
          length = j_op[id] == 1 ? 8 << j_logn[id] : 2 << j_logn[id];
        end
        default: begin
          first = j_sig_addr[id];
          length = j_sig_len[id];
        end
      endcase
      u_mem.add_error(first, first + addr_t'(length - 1), 1'b0, 2'(params[name]));
    end
    run_serial(id, id + 1);
  end
  u_mem.clear_injections();
  check_heads();
  check_sign_words();
endtask

task automatic test_serial_jobs();
  run_serial(0, job_count);
  check_heads();
endtask

task automatic test_sign_limit();
  for (int id = 0; id < job_count; id++) begin
    string name;
    name = $sformatf("limit_%0d", id);
    if (params.exists(name)) begin
      reg_write(RF_REG_RESTART_LIMIT, 32'(params[name]));
      reg_expect(RF_REG_RESTART_LIMIT, 32'hFFFF, 32'(params[name]), "RESTART_LIMIT");
    end
    run_serial(id, id + 1);
  end
  check_heads();
  check_sign_words();
endtask

task automatic run_corner_test();
  case (test_name)
    "message_shapes", "zeroize_every_degree": fork test_serial_jobs(); join
    "sign_limit": fork test_sign_limit(); join
    "read_slave_errors": fork test_read_slave_errors(); join
    "restart_during_verify": fork test_restart_during_verify(); join
    "leaf_out_of_range": fork test_leaf_out_of_range(); join
    "fetch_and_completion_errors": fork test_fetch_and_completion_errors(); join
    "lite_read_write_together": fork test_lite_read_write_together(); join
    "load_key_queued_sign": fork test_load_key_queued_sign(); join
    "weighted_dispatch": fork test_weighted_dispatch(); join
    "strict_dispatch": fork test_strict_dispatch(); join
    "reset_first_cycle": fork test_reset_first_cycle(); join
    "max_logn_half_one": fork test_max_logn_half_one(); join
    "const_table_bounds": fork test_const_table_bounds(); join
    default: fork test_verify_during_f_jobs(); join
  endcase
endtask
