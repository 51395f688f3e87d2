function automatic bit abort_test_known(string name);
  case (name)
    "abort_latency", "abort_signature_write", "abort_signature_write_logn9", "zeroize_mid_sampling",
    "zeroize_mid_sampling_logn9", "abort_mid_sampling", "abort_mid_sampling_logn9", "bus_fault_sign",
    "bus_fault_verify", "abort_unknown_opcode": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

localparam int ORIGIN_DISPATCH = 0;
localparam int ORIGIN_READ_END = 1;
localparam int CHANNEL_W = 3;
localparam longint STOP_START = 4;
localparam longint STOP_START_ZEROIZE = 12;
localparam int STOP_BURSTS = 2;
localparam longint ZERO_DATA_FROM = 2;
localparam longint ZERO_DATA_FROM_ZEROIZE = 9;
localparam longint TRNG_STOP_FROM = 1;
localparam longint TRNG_STOP_FROM_ZEROIZE = 8;
localparam longint DRAIN_START = 96;
localparam longint SIGN_STOP_BOUND = (longint'(1) << (MAX_LOGN + 1)) + 192;
localparam longint LOAD_KEY_STOP_BOUND = (longint'(1) << (MAX_LOGN + 2)) + 192;
localparam longint FAULT_WIPE_BOUND = (longint'(1) << (MAX_LOGN + 1)) + 256;

// per-job record of the traffic the stop bounds speak of
longint job_rise[MAX_JOBS];
longint job_response[MAX_JOBS];
longint job_read_end[MAX_JOBS];
longint job_first_write[MAX_JOBS];
int job_read_beats[MAX_JOBS];
int job_write_beats[MAX_JOBS];
int job_late_data[MAX_JOBS];
int job_late_reads[MAX_JOBS];
int job_late_writes[MAX_JOBS];
longint job_late_rise[MAX_JOBS];
longint job_dispatch[MAX_JOBS];
logic [15:0] job_wipe_flags[MAX_JOBS];
bit job_wipe_seen[MAX_JOBS];

int abort_read_owner[ID_COUNT][$];
int abort_write_owner[ID_COUNT][$];
int abort_w_owner[$];
int abort_w_left[$];
bit abort_w_cpl[$];
bit abort_w_waiting = 1'b0;
longint abort_w_rise = 0;

// beats taken ahead of their address, counted against the address now presented or held until it is
int abort_ahead_beats = 0;
logic [127:0] abort_early_data[$];
longint abort_early_rise[$];

// t0 of the last ABORT write, the first cycle of its write response, and the cycles from which the stopped
// job may present at most STOP_BURSTS bursts per direction and its write beats must carry zeros
bit abort_write_open = 1'b0;
longint abort_t0 = 0;
longint abort_stop_after = 0;
longint abort_zero_from = 0;
int aborted_job = -1;

// t0 and stated latest address of the stop now watched, and the refused address cycles up to the cycle
// before the stopped context can no longer queue an address
longint stop_t0 = 0;
longint stop_latest = 0;
longint stop_ar_base = -1;
longint stop_aw_base = -1;

function automatic void stop_watch(longint t0, longint latest);
  stop_t0 = t0;
  stop_latest = latest;
  stop_ar_base = -1;
  stop_aw_base = -1;
endfunction

// how far past its stated latest cycle, less the refused cycles since, a stopped job presented an address
function automatic void stop_rise(int owner, longint stalls, longint base);
  longint excess;
  if (owner != aborted_job || abort_stop_after == 0 || base < 0 || cycle <= stop_t0 + stop_latest) return;
  excess = cycle - stop_t0 - stop_latest - (stalls - base);
  if (excess > job_late_rise[owner]) job_late_rise[owner] = excess;
endfunction

int capture_job[$];
longint capture_at[$];

initial begin
  for (int id = 0; id < MAX_JOBS; id++) begin
    job_rise[id] = 0;
    job_response[id] = 0;
    job_read_end[id] = 0;
    job_first_write[id] = 0;
    job_read_beats[id] = 0;
    job_write_beats[id] = 0;
    job_late_data[id] = 0;
    job_late_reads[id] = 0;
    job_late_writes[id] = 0;
    job_late_rise[id] = 0;
    job_dispatch[id] = 0;
    job_wipe_seen[id] = 1'b0;
  end
end

function automatic logic [15:0] wipe_flags();
  return {u_dut.u_wipe_probe.work_memory_zero, u_dut.u_wipe_probe.ntt_f_zero, u_dut.u_wipe_probe.ntt_v_zero,
          u_dut.u_wipe_probe.sponge0_zero, u_dut.u_wipe_probe.sponge1_zero, u_dut.u_wipe_probe.sponge2_zero,
          u_dut.u_wipe_probe.tree_stack_zero, u_dut.u_wipe_probe.leaf_registers_zero,
          u_dut.u_wipe_probe.tape_buffer_zero, u_dut.u_wipe_probe.sampler_registers_zero,
          u_dut.u_wipe_probe.fp_pipes_zero, u_dut.u_wipe_probe.fft_registers_zero, u_dut.u_wipe_probe.norm_zero,
          u_dut.u_wipe_probe.sampler_lanes_zero, u_dut.u_wipe_probe.flow_registers_zero,
          u_dut.u_wipe_probe.dma_read_buffer_zero};
endfunction

function automatic void probe_sample(bit on);
  u_dut.u_wipe_probe.sample = on;
endfunction

// flag order as wipe_flags returns them
localparam logic [15:0] F_STORES = 16'b1101_0111_1111_1111;
localparam logic [15:0] V_STORES = 16'b0010_1000_0000_0000;
localparam logic [15:0] ALL_STORES = 16'b1111_1111_1111_1111;

function automatic string flag_names(logic [15:0] flags);
  string names[16] = '{"work_memory", "ntt_f", "ntt_v", "sponge0", "sponge1", "sponge2", "tree_stack",
                       "leaf_registers", "tape_buffer", "sampler_registers", "fp_pipes", "fft_registers", "norm",
                       "sampler_lanes", "flow_registers", "dma_read_buffer"};
  string text;
  text = "";
  for (int k = 0; k < 16; k++) if (!flags[15 - k]) text = {text, " ", names[k]};
  return text;
endfunction

function automatic void abort_w_beat(int owner, bit cpl, logic [127:0] data, longint rise);
  if (cpl) begin
    int q;
    int index;
    q = int'(data[15:8]);
    index = int'(data[23:16]);
    if (q < QUEUES && index < RING && ring_job[q][index] >= 0) begin
      capture_job.push_back(ring_job[q][index]);
      capture_at.push_back(cycle + 3);
    end
  end else if (owner != NO_OWNER) begin
    job_write_beats[owner]++;
    if (owner == aborted_job && abort_zero_from != 0 && rise >= abort_zero_from && data != '0) begin
      job_late_data[owner]++;
    end
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int k = 0; k < ID_COUNT; k++) begin
      abort_read_owner[k].delete();
      abort_write_owner[k].delete();
    end
    abort_w_owner.delete();
    abort_w_left.delete();
    abort_w_cpl.delete();
    abort_early_data.delete();
    abort_early_rise.delete();
    abort_ahead_beats = 0;
    abort_w_waiting <= 1'b0;
    abort_write_open = 1'b0;
    capture_job.delete();
    capture_at.delete();
  end else begin
    int range;
    int owner;

    // context F takes one job at a time in these tests, the last one posted
    if (u_dut.u_fctx.job_valid && u_dut.u_fctx.job_ready) begin
      for (int id = job_count - 1; id >= 0; id--) begin
        if (j_posted[id] && j_op[id] inside {1, 2, 3}) begin
          job_dispatch[id] = cycle;
          break;
        end
      end
    end

    // address rises and handshakes
    if (m_axi_arvalid && !ar_waiting && ring_queue_of(m_axi_araddr) < 0) begin
      owner = range_owner(m_axi_araddr, (int'(m_axi_arlen) + 1) * 16, 1'b0, range);
      if (owner != NO_OWNER) job_rise[owner] = cycle;
      stop_rise(owner, ar_stalls, stop_ar_base);
      if (owner != NO_OWNER && owner == aborted_job && abort_stop_after != 0 && cycle > abort_stop_after) begin
        job_late_reads[owner]++;
      end
    end
    if (m_axi_awvalid && !aw_waiting && !in_cpl_ring(m_axi_awaddr)) begin
      owner = range_owner(m_axi_awaddr, (int'(m_axi_awlen) + 1) * 16, 1'b1, range);
      if (owner != NO_OWNER) begin
        job_rise[owner] = cycle;
        stop_rise(owner, aw_stalls, stop_aw_base);
        if (job_first_write[owner] == 0) job_first_write[owner] = cycle;
        if (owner == aborted_job && abort_stop_after != 0 && cycle > abort_stop_after) job_late_writes[owner]++;
      end
    end
    if (m_axi_arvalid && m_axi_arready) begin
      owner = NO_OWNER;
      if (ring_queue_of(m_axi_araddr) < 0) owner = range_owner(m_axi_araddr, (int'(m_axi_arlen) + 1) * 16, 1'b0, range);
      abort_read_owner[m_axi_arid].push_back(owner);
    end
    if (m_axi_awvalid && m_axi_awready) begin
      owner = NO_OWNER;
      if (!in_cpl_ring(m_axi_awaddr)) owner = range_owner(m_axi_awaddr, (int'(m_axi_awlen) + 1) * 16, 1'b1, range);
      abort_write_owner[m_axi_awid].push_back(owner);
      if (abort_ahead_beats <= int'(m_axi_awlen)) begin
        abort_w_owner.push_back(owner);
        abort_w_left.push_back(int'(m_axi_awlen) + 1 - abort_ahead_beats);
        abort_w_cpl.push_back(in_cpl_ring(m_axi_awaddr));
      end
      abort_ahead_beats = 0;
      while (abort_early_data.size() != 0 && abort_w_owner.size() != 0) begin
        abort_w_beat(abort_w_owner[0], abort_w_cpl[0], abort_early_data.pop_front(), abort_early_rise.pop_front());
        abort_w_left[0]--;
        if (abort_w_left[0] == 0) begin
          void'(abort_w_owner.pop_front());
          void'(abort_w_left.pop_front());
          void'(abort_w_cpl.pop_front());
        end
      end
    end

    // responses
    if (m_axi_rvalid && m_axi_rready && abort_read_owner[m_axi_rid].size() != 0) begin
      owner = abort_read_owner[m_axi_rid][0];
      if (owner != NO_OWNER) begin
        job_response[owner] = cycle;
        job_read_end[owner] = cycle;
        job_read_beats[owner]++;
      end
      if (m_axi_rlast) void'(abort_read_owner[m_axi_rid].pop_front());
    end
    if (m_axi_bvalid && m_axi_bready && abort_write_owner[m_axi_bid].size() != 0) begin
      owner = abort_write_owner[m_axi_bid].pop_front();
      if (owner != NO_OWNER) job_response[owner] = cycle;
    end

    // write beats, where a beat first presented well after an abort must carry zeros
    if (m_axi_wvalid && !abort_w_waiting) abort_w_rise = cycle;
    abort_w_waiting <= m_axi_wvalid && !m_axi_wready;
    if (m_axi_wvalid && m_axi_wready) begin
      if (abort_w_owner.size() != 0) begin
        abort_w_beat(abort_w_owner[0], abort_w_cpl[0], m_axi_wdata, abort_w_rise);
        abort_w_left[0]--;
        if (abort_w_left[0] == 0) begin
          void'(abort_w_owner.pop_front());
          void'(abort_w_left.pop_front());
          void'(abort_w_cpl.pop_front());
        end
      end else if (m_axi_awvalid && !m_axi_awready && abort_early_data.size() == 0 &&
                   abort_ahead_beats <= int'(m_axi_awlen)) begin
        owner = NO_OWNER;
        if (!in_cpl_ring(m_axi_awaddr)) owner = range_owner(m_axi_awaddr, (int'(m_axi_awlen) + 1) * 16, 1'b1, range);
        abort_w_beat(owner, in_cpl_ring(m_axi_awaddr), m_axi_wdata, abort_w_rise);
        abort_ahead_beats++;
      end else begin
        abort_early_data.push_back(m_axi_wdata);
        abort_early_rise.push_back(abort_w_rise);
      end
    end

    // the flags trail the stores by up to two cycles, so they are read three cycles after the entry's data
    while (capture_job.size() != 0 && cycle >= capture_at[0]) begin
      job_wipe_flags[capture_job[0]] = wipe_flags();
      job_wipe_seen[capture_job[0]] = u_dut.u_wipe_probe.sample;
      void'(capture_job.pop_front());
      void'(capture_at.pop_front());
    end

    // ABORT register writes
    if (s_axil_awvalid && s_axil_awready && {s_axil_awaddr[15:2], 2'b00} == RF_REG_ABORT) abort_write_open = 1'b1;
    if (abort_write_open && s_axil_bvalid) begin
      abort_t0 = cycle;
      abort_stop_after = cycle + STOP_START;
      abort_zero_from = cycle + ZERO_DATA_FROM;
      abort_write_open = 1'b0;
      stop_watch(cycle, STOP_ADDRESS_LATEST);
    end
    if (stop_t0 != 0 && stop_ar_base < 0 && cycle >= stop_t0 + stop_latest - 2) begin
      stop_ar_base = ar_stalls_through();
      stop_aw_base = aw_stalls_through();
    end
  end
end

// the beats a job reads for its own data: the message of a SIGN, the key source of a LOAD_KEY
function automatic int data_beats(int id);
  if (j_op[id] == 1) return (8 << j_logn[id]) / 16;
  if (j_msg_len[id] == 0) return 0;
  return int'(((j_msg_addr[id] & 64'hF) + 64'(j_msg_len[id]) + 15) >> 4);
endfunction

function automatic longint reference_length(int ref_id, int origin);
  if (origin == ORIGIN_DISPATCH && j_op[ref_id] inside {1, 2, 3}) return j_aw_cycle[ref_id] - job_dispatch[ref_id];
  if (origin == ORIGIN_DISPATCH) return j_aw_cycle[ref_id] - j_rlast_cycle[ref_id];
  if (j_op[ref_id] == 1) return j_aw_cycle[ref_id] - job_read_end[ref_id];
  return job_first_write[ref_id] - job_read_end[ref_id];
endfunction

task automatic wait_until(longint target);
  while (cycle < target) @(negedge clk);
endtask

task automatic set_trng(int id);
  string name;
  name = $sformatf("trng_%0d", id);
  if (params.exists(name)) trng_pos = int'(params[name]);
endtask

// wipe, stop and completion bounds of one stopped job
task automatic check_stopped(int id, longint t0, longint latest, bit by_zeroize, string what);
  longint drain;
  longint bound;
  longint ahead;
  longint taken;
  longint trng_from;
  int late_words;
  if (!j_done[id]) return;
  if (job_late_rise[id] > 0) begin
    fail($sformatf("job %0d (%s) presented a burst address %0d cycles after t0 + %0d and the address cycles the slave refused since, its last at t0 + %0d",
                   id, op_name(j_op[id]), job_late_rise[id], latest, job_rise[id] - t0));
  end
  if (job_late_reads[id] > STOP_BURSTS || job_late_writes[id] > STOP_BURSTS) begin
    fail($sformatf("job %0d (%s) presented %0d read and %0d write bursts after t0 + %0d, at most %0d each", id,
                   op_name(j_op[id]), job_late_reads[id], job_late_writes[id],
                   by_zeroize ? STOP_START_ZEROIZE : STOP_START, STOP_BURSTS));
  end
  drain = job_response[id] > t0 ? job_response[id] : t0;
  if (t0 + DRAIN_START > drain) drain = t0 + DRAIN_START;
  bound = j_op[id] == 1 ? LOAD_KEY_STOP_BOUND : SIGN_STOP_BOUND;
  ahead = cpl_ahead_time(j_cpl_slot[id], drain);
  taken = j_aw_cycle[id] - drain;
  if (taken > bound + ahead) begin
    fail($sformatf("job %0d (%s) completion write %0d cycles after max(t0 + 96, td), the bound is %0d and %0d for the entries ahead",
                   id, op_name(j_op[id]), taken, bound, ahead));
  end
  if (job_late_data[id] != 0) begin
    fail($sformatf("job %0d wrote %0d beats of nonzero data presented from t0 + %0d on", id, job_late_data[id],
                   by_zeroize ? ZERO_DATA_FROM_ZEROIZE : ZERO_DATA_FROM));
  end

  // every job of these tests runs alone in context F, so a TRNG word taken after the stop is this job's
  trng_from = t0 + (by_zeroize ? TRNG_STOP_FROM_ZEROIZE : TRNG_STOP_FROM);
  late_words = 0;
  foreach (trng_cycles[k]) if (trng_cycles[k] >= trng_from && trng_cycles[k] <= j_aw_cycle[id]) late_words++;
  if (j_op[id] == 2 && j_status_seen[id] == 3 && late_words != 0) begin
    fail($sformatf("aborted SIGN job %0d took %0d TRNG words from t0 + %0d on", id, late_words, trng_from - t0));
  end
  // the wipe is stated for a job that was stopped, and a job that completed normally is judged by its status
  if (j_status_seen[id] != 3) begin
    $display("%s: job %0d completed %s, so its wipe is not checked", what, id, status_name(j_status_seen[id]));
  end else if (!job_wipe_seen[id]) begin
    fail($sformatf("the wipe probe was not sampled at the entry of job %0d", id));
  end else begin
    logic [15:0] want;
    want = j_op[id] == 4 ? V_STORES : F_STORES;
    if ((job_wipe_flags[id] & want) != want) begin
      fail($sformatf("at the entry of job %0d (%s) these stores are not zero:%s", id, op_name(j_op[id]),
                     flag_names(job_wipe_flags[id] | ~want)));
    end
  end
  $display("%s: job %0d %s %s, stop %0d cycles after t0, completion %0d cycles after max(t0 + 96, td)", what, id,
           op_name(j_op[id]), status_name(j_status_seen[id]), job_rise[id] > t0 ? job_rise[id] - t0 : 0, taken);
endtask

// start of the landing interval of a job, once it has been reached
function automatic longint landing_start(int id, int origin);
  if (origin == ORIGIN_READ_END) begin
    return (job_read_beats[id] >= data_beats(id) && data_beats(id) != 0) ? job_read_end[id] : 0;
  end
  // an F job may wait for the wipe after the job before it, so its interval starts at its dispatch
  if (j_op[id] inside {1, 2, 3}) return job_dispatch[id];
  return (j_fetched[id] && j_rlast_cycle[id] > j_ar_cycle[id]) ? j_rlast_cycle[id] : 0;
endfunction

task automatic landed_job(int id);
  int ref_id;
  int origin;
  int permille;
  int zeroize;
  longint length;
  longint start;
  longint target;
  longint t0;
  longint landed;
  longint give_up;
  string what;
  ref_id = int'(param($sformatf("ref_%0d", id)));
  origin = int'(param($sformatf("origin_%0d", id)));
  permille = int'(param($sformatf("land_%0d", id)));
  zeroize = params.exists($sformatf("zeroize_%0d", id)) ? int'(params[$sformatf("zeroize_%0d", id)]) : -1;
  length = reference_length(ref_id, origin);
  what = $sformatf("abort of %s job %0d at %0d per mille", op_name(j_op[id]), id, permille);
  if (zeroize >= 0) what = $sformatf("ZEROIZE of the region of %s job %0d at %0d per mille", op_name(j_op[id]), id,
                                     permille);
  step = what;
  if (j_status_seen[ref_id] != 0 || length <= 0) begin
    fail($sformatf("reference job %0d gives no interval (status %s, %0d cycles)", ref_id,
                   status_name(j_status_seen[ref_id]), length));
    return;
  end

  // the landing interval starts at the fetch, so the job must not wait there for the wipe of context F
  set_trng(id);
  wait_f_wipe();
  aborted_job = id;
  abort_t0 = 0;
  abort_stop_after = 0;
  abort_zero_from = 0;
  post(id);
  give_up = cycle + 4 * length + 100_000;
  start = 0;
  while (start == 0 && !j_entry_seen[id] && cycle < give_up) begin
    @(negedge clk);
    start = landing_start(id, origin);
  end
  if (start == 0) begin
    fail("the start of the landing interval was never seen");
    wait_done(id);
    return;
  end
  target = start + length * permille / 1000;
  probe_sample(1'b1);

  // a ZEROIZE lands when its descriptor arrives, about a fetch after the tail write
  if (zeroize >= 0) begin
    int ids[$];
    wait_until(target - 24);
    ids.push_back(zeroize);
    ids.push_back(zeroize + 1);
    post_group(ids);
    while (!(j_fetched[zeroize] && j_rlast_cycle[zeroize] > j_ar_cycle[zeroize]) && cycle < give_up) @(negedge clk);
    t0 = j_rlast_cycle[zeroize];
    abort_stop_after = t0 + STOP_START_ZEROIZE;
    abort_zero_from = t0 + ZERO_DATA_FROM_ZEROIZE;
    stop_watch(t0, STOP_ADDRESS_LATEST_ZEROIZE);
  end else begin
    wait_until(target - 4);
    abort_write(j_queue[id], j_index[id]);
    t0 = abort_t0;
  end
  landed = (t0 - start) * 1000 / length;
  $display("%s: landed %0d cycles after the interval start, %0d per mille of %0d", what, t0 - start, landed, length);
  if (landed < longint'(permille) - 100 || landed > longint'(permille) + 100) begin
    fail($sformatf("landed at %0d per mille, outside the intended window", landed));
  end

  wait_done(id);
  if (zeroize >= 0) begin
    wait_done(zeroize);
    wait_done(zeroize + 1);
    begin
      int victim_at;
      int zeroize_at;
      victim_at = -1;
      zeroize_at = -1;
      foreach (completion_order[k]) begin
        if (completion_order[k] == id) victim_at = k;
        if (completion_order[k] == zeroize) zeroize_at = k;
      end
      if (victim_at > zeroize_at) fail($sformatf("the ZEROIZE entry was written before the entry of job %0d", id));
    end
  end
  probe_sample(1'b0);
  check_stopped(id, t0, zeroize >= 0 ? STOP_ADDRESS_LATEST_ZEROIZE : STOP_ADDRESS_LATEST, zeroize >= 0, what);
  aborted_job = -1;
  if (zeroize < 0) reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED, 32'h0, "abort not dropped");
endtask

// abort while one beat of the signature write is held on the bus
task automatic beat_job(int id);
  int beat;
  addr_t at;
  longint give_up;
  string what;
  beat = int'(param($sformatf("beat_%0d", id)));
  at = j_sig_addr[id] + addr_t'(16 * beat);
  what = $sformatf("abort of %s job %0d on signature beat %0d", op_name(j_op[id]), id, beat);
  step = what;
  set_trng(id);
  u_mem.clear_injections();
  u_mem.add_hang(at, at, CHANNEL_W);
  aborted_job = id;
  abort_t0 = 0;
  abort_stop_after = 0;
  abort_zero_from = 0;
  post(id);
  give_up = cycle + 2_000_000;
  while (!(job_write_beats[id] == beat && m_axi_wvalid && job_first_write[id] != 0) && !j_entry_seen[id] &&
         cycle < give_up) begin
    @(negedge clk);
  end
  wait_cycles(3);
  if (job_write_beats[id] != beat || !m_axi_wvalid) begin
    fail($sformatf("the write did not hold on that beat (%0d beats written)", job_write_beats[id]));
    u_mem.clear_injections();
    wait_done(id);
    return;
  end
  probe_sample(1'b1);
  abort_write(j_queue[id], j_index[id]);
  wait_until(abort_t0 + 24);
  u_mem.clear_injections();
  wait_done(id);
  probe_sample(1'b0);
  check_stopped(id, abort_t0, STOP_ADDRESS_LATEST, 1'b0, what);
  aborted_job = -1;
endtask

task automatic run_landed_jobs();
  int id;
  id = 0;
  while (id < job_count) begin
    if (params.exists($sformatf("land_%0d", id))) begin
      landed_job(id);
      id = params.exists($sformatf("zeroize_%0d", id)) ? int'(params[$sformatf("zeroize_%0d", id)]) + 2 : id + 1;
    end else if (params.exists($sformatf("beat_%0d", id))) begin
      beat_job(id);
      id++;
    end else begin
      step = $sformatf("job %0d %s", id, op_name(j_op[id]));
      set_trng(id);
      wait_f_wipe();
      post(id);
      wait_done(id);
      id++;
    end
  end
  check_heads();
endtask

// one boot per channel, because a bus fault holds until reset
task automatic run_bus_fault();
  int timeout;
  bit verify_test;
  string running;
  timeout = int'(param("timeout"));
  verify_test = test_name == "bus_fault_verify";
  running = "SIGN";
  if (verify_test) running = "VERIFY";
  for (int channel = 0; channel < 5; channel++) begin
    int first;
    int last;
    int victim;
    int verify;
    int bystander;
    addr_t lo;
    addr_t hi;
    addr_t burst;
    longint give_up;
    logic [15:0] flags;
    string what;
    first = int'(param($sformatf("phase_%0d", channel)));
    last = channel < 4 ? int'(param($sformatf("phase_%0d", channel + 1))) : job_count;
    victim = int'(param($sformatf("victim_%0d", channel)));
    verify = verify_test ? int'(param($sformatf("verify_%0d", channel))) : -1;
    bystander = last - 1;
    what = $sformatf("timeout on channel %0d in mid-%s", channel, running);
    if (channel != 0) boot();
    reg_write(RF_REG_DMA_TIMEOUT, 32'(timeout));
    run_serial(first, first + 1);
    step = what;

    // the stalled burst: the message or public key read, or the signature write
    if (channel == 0 || (channel == 1 && !verify_test)) begin
      lo = j_msg_addr[victim] & ~addr_t'(15);
      hi = lo + 15;
    end else if (channel == 1) begin
      lo = j_key_addr[victim];
      hi = lo + 15;
    end else begin
      lo = j_sig_addr[victim];
      hi = lo + addr_t'(j_sig_len[victim] - 1);
    end
    burst = lo;
    quiet_service();
    reg_write(RF_REG_IRQ_ENABLE, 32'h1 << RF_IRQ_FAULT);
    u_mem.clear_injections();
    u_mem.add_hang(lo, channel == CHANNEL_W ? lo : hi, channel);
    irq_rise_cycle = 0;
    if (verify >= 0) post(verify);
    if (verify != victim) begin
      if (verify >= 0) begin
        while (j_data_reads[verify] == 0 && cycle < longint'(100_000) + j_ar_cycle[verify]) @(negedge clk);
      end
      post(victim);
    end
    give_up = cycle + 200_000;
    while (irq_rise_cycle == 0 && cycle < give_up) @(negedge clk);
    if (irq_rise_cycle == 0) begin
      fail("no bus fault within 200000 cycles");
      dump_live();
      for (int id = first; id < last; id++) if (job_live(id)) j_dropped[id] = 1'b1;
      continue;
    end
    fault_seen = 1'b1;
    fault_cycle = irq_rise_cycle;
    if (verify >= 0 && (j_entry_seen[verify] || !j_fetched[verify])) begin
      fail("the VERIFY was not in flight at the fault");
    end

    // the internal wipe is due within its bound of the count expiring, which is before the interrupt
    wait_until(irq_rise_cycle + FAULT_WIPE_BOUND - 4);
    probe_sample(1'b1);
    wait_until(irq_rise_cycle + FAULT_WIPE_BOUND + 3);
    flags = wipe_flags();
    probe_sample(1'b0);
    if (flags != ALL_STORES) begin
      fail($sformatf("%0d cycles after the fault interrupt these stores are not zero:%s", FAULT_WIPE_BOUND,
                     flag_names(flags)));
    end

    reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_FAULT, 32'h1 << RF_STATUS_FAULT, "STATUS.FAULT");
    reg_expect(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_FAULT, 32'h1 << RF_IRQ_FAULT, "IRQ_STATUS.FAULT");
    if (!irq) fail("irq low with IRQ_STATUS.FAULT set and enabled");
    reg_expect(RF_REG_FAULT, 32'h003F_0371, {10'h0, 6'(j_index[victim]), 6'h0, 2'(j_queue[victim]), 1'b0,
               3'(channel), 3'h0, 1'b1}, "FAULT record");
    reg_expect(RF_REG_FAULT_ADDR_LO, '1, burst[31:0], "FAULT_ADDR_LO");
    reg_expect(RF_REG_FAULT_ADDR_HI, '1, burst[63:32], "FAULT_ADDR_HI");

    // nothing completes and nothing new is fetched until reset
    post(bystander);
    wait_cycles(3000);
    for (int id = first + 1; id < last; id++) begin
      if (j_entry_seen[id]) fail($sformatf("job %0d completed after the bus fault", id));
    end
    if (j_fetched[bystander]) fail("a descriptor was fetched after the bus fault");
    reg_expect(RF_REG_CPL_TAIL, 32'hFF, 32'(cpl_read), "CPL_TAIL after the fault");
    for (int id = first; id < last; id++) if (job_live(id)) j_dropped[id] = 1'b1;
    u_mem.clear_injections();
  end
  fault_seen = 1'b0;
endtask

// unknown opcodes aborted in their head buffers while dispatch stays off, so none can reach a context
task automatic run_unknown_opcode();
  int after;
  longint head_t0;
  after = int'(param("after"));
  hold_off();
  for (int id = 0; id < after; id++) begin
    step = $sformatf("abort of opcode %0h in the head buffer of queue %0d", j_op[id], j_queue[id]);
    post(id);
    wait_fetched(id, 20_000);

    // a few waiting cycles ahead of the abort, which the count must leave out
    wait_cycles(40);
    if (j_entry_seen[id]) fail($sformatf("job %0d completed before its abort", id));
    abort_write(j_queue[id], j_index[id]);
    head_t0 = abort_t0;
    wait_done(id, 20_000);
    check_head_abort(id, head_t0, 0, 0);
  end
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED, 32'h0, "aborts in the window not dropped");

  step = "unaborted unknown opcodes and F jobs";
  enable_dispatch();
  run_serial(after, job_count);
  check_heads();
  if (trng_taken != 0) fail($sformatf("%0d TRNG words taken without a SIGN", trng_taken));
endtask

task automatic run_abort_test();
  longint budget;
  budget = test_name.substr(test_name.len() - 5, test_name.len() - 1) == "logn9" ? 12_000_000 : 4_000_000;
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + budget;
  if (test_name == "bus_fault_sign" || test_name == "bus_fault_verify") run_bus_fault();
  else if (test_name == "abort_unknown_opcode") run_unknown_opcode();
  else run_landed_jobs();
endtask
