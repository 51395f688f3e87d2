localparam int RANDOM_NO_ALT = 'hFF;
localparam int AXI_W_FIRST = 1;
localparam int RANDOM_AFTER_POST = 0;
localparam int RANDOM_AFTER_FETCH = 1;
localparam int RANDOM_AFTER_READ = 2;
localparam int RANDOM_AFTER_WRITE = 3;
localparam int RANDOM_OK = 0;
localparam int RANDOM_VERIFY_FAIL = 1;
localparam int RANDOM_ABORTED = 3;
localparam int RANDOM_INVALID = 4;
localparam int RANDOM_LIMIT = 5;

localparam int ORDER_NONE = 0;
localparam int ORDER_ZEROIZE_FIRST = 1;
localparam int ORDER_CUT = 2;
localparam int ORDER_FORMED = 3;
localparam int ORDER_OPEN = 4;

// key versions each region may hold, bit 0 for empty
int random_region[2][2];
bit random_rotation_known;
int random_rotation;

// TRNG words are handed to SIGN jobs in completion order: 13 to one that was not stopped, to a stopped one those
// taken before its stop; while the place in the stream is lost, random_trng_used is its lowest value and each
// SIGN of unknown count since may have taken up to 13 more
int random_trng_used = 0;
int random_trng_unknown = 0;

int random_ahead[MAX_JOBS];
int random_last[QUEUES];
int random_queue_prev[MAX_JOBS];
int random_queue_last[QUEUES];
longint random_first_rise[MAX_JOBS];
longint random_hold_start[$];
longint random_hold_end[$];
bit random_abort_issued[MAX_JOBS];
bit random_abort_strict[MAX_JOBS];
longint random_abort_t0[MAX_JOBS];
int random_abort_target = -1;
longint random_abort_base[MAX_JOBS];
int random_abort_plan[$];
bit random_block[QUEUES][RING];
bit random_abort_busy = 1'b0;
bit random_abort_pause = 1'b0;
int random_maybe_dropped = 0;
bit random_stop = 1'b0;
bit random_service_busy = 1'b0;
bit random_aborter_busy = 1'b0;
bit random_weighted = 1'b0;
longint random_pause_until[QUEUES];
longint random_hold_until = 0;

// bursts of each job on the master: when an address was last presented and when a response last arrived
int random_read_owner[ID_COUNT][$];
int random_write_owner[ID_COUNT][$];
longint random_last_response[MAX_JOBS];
int random_late_reads[MAX_JOBS];
int random_late_writes[MAX_JOBS];
logic random_bvalid_q;

// refused address cycles on each channel up to t0 of the job's abort, how far past t0 + STOP_ADDRESS_LATEST and
// those refused cycles the job presented an address, and the dispatch of each ZEROIZE
longint random_abort_ar_base[MAX_JOBS];
longint random_abort_aw_base[MAX_JOBS];
longint random_late_rise[MAX_JOBS];
longint random_zeroize_dispatch[MAX_JOBS];

function automatic void random_rise(int owner, longint rise, longint stalls, longint base, string channel,
                                    longint run_start, int run_stalls);
  longint excess;
  if (owner < 0 || random_abort_t0[owner] == 0) return;
  excess = rise - random_abort_t0[owner] - STOP_ADDRESS_LATEST - (stalls - base);
  if (excess > random_late_rise[owner]) begin
    random_late_rise[owner] = excess;
    random_late_note[owner] = random_late_text(channel, rise, random_abort_t0[owner], run_start, run_stalls);
  end
endfunction

// how a burst presented late after an abort got there: the cycle since which VALID had been high without a
// break on its channel, and the cycles in that run with READY low
logic random_arvalid_q;
logic random_awvalid_q;
longint random_ar_run_start;
longint random_aw_run_start;
int random_ar_run_stalls;
int random_aw_run_stalls;
string random_late_note[MAX_JOBS];

function automatic string random_late_text(string channel, longint rise, longint t0, longint run_start, int stalls);
  return $sformatf("%s presented at t0 + %0d, %sVALID high without a break from t0 + %0d with %0d cycles of READY low",
                   channel, rise - t0, channel, run_start - t0, stalls);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int k = 0; k < ID_COUNT; k++) begin
      random_read_owner[k].delete();
      random_write_owner[k].delete();
    end
  end else begin
    int range;
    int owner;
    if (m_axi_arvalid && !random_arvalid_q) begin
      random_ar_run_start = cycle;
      random_ar_run_stalls = 0;
    end
    if (m_axi_arvalid && !m_axi_arready) random_ar_run_stalls++;
    if (m_axi_awvalid && !random_awvalid_q) begin
      random_aw_run_start = cycle;
      random_aw_run_stalls = 0;
    end
    if (m_axi_awvalid && !m_axi_awready) random_aw_run_stalls++;
    if (m_axi_arvalid && m_axi_arready) begin
      owner = ring_queue_of(m_axi_araddr) >= 0 ? NO_OWNER :
        range_owner(m_axi_araddr, (int'(m_axi_arlen) + 1) * 16, 1'b0, range);
      random_read_owner[m_axi_arid].push_back(owner);
      if (owner >= 0 && random_abort_t0[owner] != 0 && longint'(ar_issue_cycle()) > random_abort_t0[owner] + 4) begin
        random_late_reads[owner]++;
      end
      random_rise(owner, longint'(ar_issue_cycle()), ar_issue_stalls(), owner >= 0 ? random_abort_ar_base[owner] : 0,
                  "AR", random_ar_run_start, random_ar_run_stalls);
      if (owner >= 0 && random_first_rise[owner] == 0) random_first_rise[owner] = longint'(ar_issue_cycle());
    end
    if (m_axi_rvalid && m_axi_rready && random_read_owner[m_axi_rid].size() != 0) begin
      owner = random_read_owner[m_axi_rid][0];
      if (owner >= 0) random_last_response[owner] = cycle;
      if (m_axi_rlast) void'(random_read_owner[m_axi_rid].pop_front());
    end
    if (m_axi_awvalid && m_axi_awready) begin
      owner = in_cpl_ring(m_axi_awaddr) ? NO_OWNER :
        range_owner(m_axi_awaddr, (int'(m_axi_awlen) + 1) * 16, 1'b1, range);
      random_write_owner[m_axi_awid].push_back(owner);
      if (owner >= 0 && random_abort_t0[owner] != 0 && longint'(aw_issue_cycle()) > random_abort_t0[owner] + 4) begin
        random_late_writes[owner]++;
      end
      random_rise(owner, longint'(aw_issue_cycle()), aw_issue_stalls(), owner >= 0 ? random_abort_aw_base[owner] : 0,
                  "AW", random_aw_run_start, random_aw_run_stalls);
      if (owner >= 0 && random_first_rise[owner] == 0) random_first_rise[owner] = longint'(aw_issue_cycle());
    end
    if (m_axi_bvalid && m_axi_bready && random_write_owner[m_axi_bid].size() != 0) begin
      owner = random_write_owner[m_axi_bid].pop_front();
      if (owner >= 0) random_last_response[owner] = cycle;
    end
    // t0 of an abort is the first cycle of its write response
    if (s_axil_bvalid && !random_bvalid_q && random_abort_target >= 0 && u_lite.write_addr == RF_REG_ABORT) begin
      random_abort_t0[random_abort_target] = cycle;
      random_abort_ar_base[random_abort_target] = ar_stalls_through();
      random_abort_aw_base[random_abort_target] = aw_stalls_through();
    end
    if (u_dut.u_seq.take[2]) begin
      int q;
      int index;
      q = int'(u_dut.u_seq.job[2].queue_id);
      index = int'(u_dut.u_seq.job[2].index);
      if (ring_job[q][index] >= 0) random_zeroize_dispatch[ring_job[q][index]] = cycle;
    end
  end
  random_bvalid_q <= s_axil_bvalid;
  random_arvalid_q <= rst_n && m_axi_arvalid;
  random_awvalid_q <= rst_n && m_axi_awvalid;
end

// summary counts
int random_seen[6];
int random_aborts_sent = 0;
int random_aborts_strict = 0;
int random_aborts_forced = 0;
int random_aborts_open = 0;
int random_zeroize_races = 0;
int random_rotation_lost = 0;
int random_trng_full = 0;
int random_trng_partial = 0;
int random_drop_checks = 0;
int random_versions_open = 0;
int random_bounds_checked = 0;
int random_order_open = 0;
int random_order_exact = 0;
int random_head_cycles_checked = 0;

function automatic bit random_test_known(string name);
  return name.len() > 8 && name.substr(0, 7) == "random_s";
endfunction

function automatic longint random_param(string name, longint fallback);
  return params.exists(name) ? params[name] : fallback;
endfunction

function automatic bit random_has_region(int id);
  return j_slot[id] < 2 && j_half[id] < 2;
endfunction

function automatic int random_padded(int length);
  return (length + 15) / 16 * 16;
endfunction

function automatic string random_status_names(int mask);
  string text;
  text = "";
  for (int s = 0; s < 6; s++) begin
    if (mask[s]) text = {text, text == "" ? "" : " or ", status_name(s)};
  end
  return text;
endfunction

// a ZEROIZE of the job's region can only have cut the job off, or made its region invalid at dispatch, if it
// was fetched before the job's entry was written, has not completed, and the job ahead of it in its queue had
// completed before this job
function automatic int random_zeroize_near(int id, int slot);
  for (int z = 0; z < job_count; z++) begin
    if (z != id && j_op[z] == 5 && j_posted[z] && !j_done[z] && j_slot[z] == j_slot[id] &&
        j_half[z] == j_half[id] && j_fetched[z] && j_ar_cycle[z] <= longint'(cpl_aw_cycle[slot]) &&
        (random_ahead[z] < 0 || j_done[random_ahead[z]])) begin
      return z;
    end
  end
  return -1;
endfunction

// the window in which the job's queue stopped having a job in flight, that is, in which the entry ahead of it
// entered the completion FIFO: no earlier than the last response of the job ahead, and no later than the rise
// of AWVALID for that entry; 0 for a queue that was idle, -1 while the job ahead has not completed
function automatic longint random_queue_free(int id);
  int prev;
  longint low;
  prev = random_queue_prev[id];
  if (prev < 0 || j_dropped[prev]) return 0;
  if (!j_done[prev]) return -1;
  low = random_last_response[prev];
  if (j_rlast_cycle[prev] > low) low = j_rlast_cycle[prev];
  return low;
endfunction

// a lower bound of that window that also holds for a job ahead whose last response came long before its entry,
// as a VERIFY's does: a writer with nothing ahead raises AWVALID 4 cycles after the entry enters the FIFO, and
// each entry written ahead delays it by no more than its write time and turnaround
function automatic longint random_queue_busy_until(int id);
  int prev;
  longint low;
  longint entered;
  prev = random_queue_prev[id];
  low = random_queue_free(id);
  if (low <= 0) return low;
  entered = longint'(cpl_aw_cycle[j_cpl_slot[prev]]) - WRITER_START - cpl_ahead_time(j_cpl_slot[prev], low);
  return entered > low ? entered : low;
endfunction

function automatic longint random_queue_free_latest(int id);
  int prev;
  prev = random_queue_prev[id];
  if (prev < 0 || j_dropped[prev]) return 0;
  if (!j_done[prev]) return -1;
  return longint'(cpl_aw_cycle[j_cpl_slot[prev]]);
endfunction

function automatic bit random_held_during(longint first, longint last);
  foreach (random_hold_start[k]) begin
    if (last >= random_hold_start[k] && (k >= random_hold_end.size() || first <= random_hold_end[k])) return 1'b1;
  end
  return 1'b0;
endfunction

// the order in which a ZEROIZE of the job's region and the job itself were dispatched, from the window each
// dispatch must lie in; first_use is the job's first burst or TRNG word, or 0 when it had none
function automatic int random_zeroize_order(int id, int z, int slot, longint first_use);
  longint z_low;
  longint z_high;
  longint x_low;
  longint x_high;
  bit at_once;
  if (z < 0) return ORDER_NONE;
  z_low = j_rlast_cycle[z];
  if (random_queue_free(z) > z_low) z_low = random_queue_free(z);
  at_once = random_queue_free_latest(z) >= 0 && random_queue_free_latest(z) <= j_rlast_cycle[z] &&
            !random_held_during(j_rlast_cycle[z], j_rlast_cycle[z] + ZEROIZE_DISPATCH_LATEST);
  for (int w = 0; w < job_count; w++) begin
    if (w != z && j_op[w] == 5 && j_fetched[w] && j_rlast_cycle[w] <= j_rlast_cycle[z] &&
        !(j_done[w] && j_aw_cycle[w] < j_rlast_cycle[z])) begin
      at_once = 1'b0;
    end
  end
  z_high = at_once ? j_rlast_cycle[z] + ZEROIZE_DISPATCH_LATEST : longint'(cpl_aw_cycle[slot]) + 1_000_000;
  if (at_once && random_zeroize_dispatch[z] > z_high) begin
    fail($sformatf("ZEROIZE job %0d, posted with its queue and context Z free, was dispatched at t0 + %0d, later than t0 + %0d",
                   z, random_zeroize_dispatch[z] - j_rlast_cycle[z], ZEROIZE_DISPATCH_LATEST));
  end
  x_low = j_rlast_cycle[id];
  if (random_queue_free(id) > x_low) x_low = random_queue_free(id);
  x_high = first_use != 0 ? first_use : longint'(cpl_aw_cycle[slot]);
  if (at_once && z_high < x_low) return ORDER_ZEROIZE_FIRST;
  if (x_high < z_low) begin
    if (longint'(cpl_aw_cycle[slot]) <= z_low) return ORDER_FORMED;
    if (at_once && random_last_response[id] > z_high) return ORDER_CUT;
  end
  return ORDER_OPEN;
endfunction

// what an abort may do to the job: 0 nothing, 1 either outcome, 2 ABORTED only; the abort reaches the
// context two cycles after t0, a job whose entry was formed by then keeps its status, and an entry is formed
// only after the job's last response
function automatic int random_abort_effect(int id, int slot);
  longint t0;
  if (!random_abort_issued[id] || j_op[id] == 5) return 0;
  if (random_abort_strict[id]) return 2;
  t0 = random_abort_t0[id];
  if (t0 == 0 || longint'(cpl_aw_cycle[slot]) <= t0 + 2) return 0;
  if (random_last_response[id] > t0 + 2) return 2;
  if (random_needs_bus(id, slot) && (random_first_rise[id] == 0 || random_first_rise[id] > t0 + 2)) return 2;
  return 1;
endfunction

// a job that cannot reach its normal status without a burst, so one with no burst by t0 + 2 formed no entry by then
function automatic bit random_needs_bus(int id, int slot);
  case (j_op[id])
    1, 6: return params.exists($sformatf("v%0x", id));
    2, 3: return params.exists($sformatf("n%0x", id)) && j_msg_len[id] != 0 && !random_region[j_slot[id]][j_half[id]][0] &&
                 random_zeroize_near(id, slot) < 0;
    4: return j_status[id] != RANDOM_INVALID;
    default: return 1'b0;
  endcase
endfunction

function automatic bit random_bytes_match(int id, longint addr, int length);
  for (int k = 0; k < length; k++) begin
    if (u_mem.read_byte(j_sig_addr[id] + addr_t'(k)) !== u_mem.read_byte(addr_t'(addr) + addr_t'(k))) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic void random_take_bytes(int id, longint addr, int length);
  j_out_first[id] = out_bytes.size();
  j_out_len[id] = length;
  for (int k = 0; k < length; k++) out_bytes.push_back(u_mem.read_byte(addr_t'(addr) + addr_t'(k)));
endfunction

function automatic int random_words_before(longint at);
  int count;
  count = 0;
  while (count < trng_cycles.size() && trng_cycles[count] < at) count++;
  return count;
endfunction

// TRNG words the SIGN took: the next 13 of the log for one that was not stopped, for a stopped one those of
// the next 13 taken before its stop; returns the count and the index of the first, or -1 for a count that
// cannot be told from the ports
function automatic int random_trng_claim(int id, int status, int z, output int first);
  longint stop;
  int count;
  first = random_trng_used;
  if (j_op[id] != 2 || status == RANDOM_INVALID || random_abort_strict[id]) return 0;

  // a SIGN takes its 13 words before any other step, so one with a burst took the last 13 before its first
  if (random_first_rise[id] != 0) begin
    first = random_words_before(random_first_rise[id]) - int'(TRNG_BLOCK);
    return TRNG_BLOCK;
  end
  if (status != RANDOM_ABORTED) return TRNG_BLOCK;
  if (z >= 0 || random_abort_t0[id] == 0 || !random_rotation_known) return -1;
  stop = random_abort_t0[id] + 1;

  // a SIGN without a burst may have been completed in its head buffer while another SIGN, whose entry comes
  // later, took words
  if (random_first_rise[id] == 0) begin
    for (int other = 0; other < job_count; other++) begin
      if (other != id && j_op[other] == 2 && j_posted[other] && !j_done[other] && !j_dropped[other] &&
          j_fetched[other] && j_rlast_cycle[other] != 0 && j_rlast_cycle[other] < stop) begin
        return -1;
      end
    end
  end
  count = 0;
  while (count < int'(TRNG_BLOCK) && first + count < trng_cycles.size() && trng_cycles[first + count] < stop) count++;
  return count;
endfunction

// SIGN and SIGN_DET: the outcome of every key version the region may hold, at the TRNG rotation the words
// handed out so far give
function automatic int random_resolve_sign(int id, int slot, int status, int restarts);
  int accepted;
  int region;
  int count;
  int pick;
  int z;
  int order;
  int words;
  int first;
  longint first_use;
  bit good;
  int effect;
  region = random_region[j_slot[id]][j_half[id]];
  effect = random_abort_effect(id, slot);
  z = random_zeroize_near(id, slot);
  words = random_trng_claim(id, status, z, first);

  // the place in the stream, found again from the words before the first burst
  if (j_op[id] == 2 && words == int'(TRNG_BLOCK) && random_first_rise[id] != 0) begin
    if (random_rotation_known ? first != random_trng_used : first < random_trng_used) begin
      fail($sformatf("job %0d (SIGN) took words %0d to %0d of the stream before its first burst at %0d, but %0d are accounted for%s",
                     id, first, first + int'(TRNG_BLOCK) - 1, random_first_rise[id], random_trng_used,
                     random_rotation_known ? "" : $sformatf(" with %0d SIGN jobs of unknown count", random_trng_unknown)));
    end else if (!random_rotation_known) begin
      random_rotation_known = 1'b1;
      random_trng_used = first;
      random_rotation = first % int'(TRNG_BLOCK);
      random_trng_unknown = 0;
    end
  end
  first_use = random_first_rise[id];
  if (j_op[id] == 2 && first >= 0 && first < trng_cycles.size() && (first_use == 0 || trng_cycles[first] < first_use)) begin
    first_use = trng_cycles[first];
  end
  order = random_zeroize_order(id, z, slot, first_use);
  if (z >= 0) random_zeroize_races++;
  if (order == ORDER_OPEN) random_order_open++;
  if (order == ORDER_ZEROIZE_FIRST || order == ORDER_CUT) random_order_exact++;
  if ($countones(region) > 1) random_versions_open++;
  accepted = 0;
  if (region[0] || order == ORDER_OPEN) accepted |= 1 << RANDOM_INVALID;
  if (order == ORDER_OPEN || effect != 0) accepted |= 1 << RANDOM_ABORTED;
  count = int'(random_param($sformatf("n%0x", id), 0));
  pick = -1;
  good = 1'b0;
  for (int k = 0; k < count; k++) begin
    longint word;
    int version;
    int rotation;
    int cand_status;
    int cand_restarts;
    int length;
    bit fits;
    word = param($sformatf("c%0x_%0x", id, k));
    cand_status = int'(word & 'hFF);
    cand_restarts = int'((word >> 8) & 'hFFFF);
    version = int'((word >> 24) & 'hFF);
    rotation = int'((word >> 32) & 'hFF);
    length = random_padded(40 + (2 << ((word >> 40) & 'hFF)));
    if (!region[version]) continue;
    if (j_op[id] == 2 && random_rotation_known && rotation != random_rotation) continue;
    accepted |= 1 << cand_status;
    if (cand_status != status || good) continue;
    if (status == RANDOM_OK) fits = random_bytes_match(id, param($sformatf("a%0x_%0x", id, k)), length);
    else fits = cand_restarts == restarts;
    if (fits || pick < 0) begin
      pick = k;
      good = fits;
    end
  end

  // a ZEROIZE dispatched first leaves the region invalid, and one that cut the job off stops it
  if (order == ORDER_ZEROIZE_FIRST) accepted = 1 << RANDOM_INVALID;
  if (order == ORDER_CUT || effect == 2) accepted = 1 << RANDOM_ABORTED;
  if (pick >= 0 && accepted[status]) begin
    longint word;
    word = param($sformatf("c%0x_%0x", id, pick));
    j_restarts[id] = int'((word >> 8) & 'hFFFF);
    if (status == RANDOM_OK) begin
      random_take_bytes(id, param($sformatf("a%0x_%0x", id, pick)), random_padded(40 + (2 << ((word >> 40) & 'hFF))));
      if (good) random_region[j_slot[id]][j_half[id]] = 1 << ((word >> 24) & 'hFF);
    end
  end
  if (status == RANDOM_INVALID && order != ORDER_OPEN && accepted[RANDOM_INVALID]) begin
    random_region[j_slot[id]][j_half[id]] = 1;
  end

  // hand out the words, and check that a SIGN that was not stopped took all 13 before its entry
  if (j_op[id] == 2) begin
    $display("RANDOM %s: SIGN job %0d %s takes %0d TRNG words from word %0d (%0d taken so far)", test_name, id,
             status_name(status), words, first, trng_cycles.size());
    if (words < 0) begin
      random_trng_partial++;
      if (random_rotation_known) random_rotation_lost++;
      random_rotation_known = 1'b0;
      random_trng_unknown++;
    end else begin
      if (words == int'(TRNG_BLOCK) && status != RANDOM_ABORTED && random_trng_used + words > trng_cycles.size()) begin
        fail($sformatf("job %0d (SIGN) completed %s after taking %0d of its 13 TRNG words", id, status_name(status),
                       trng_cycles.size() - random_trng_used));
      end
      if (words == int'(TRNG_BLOCK) && status != RANDOM_ABORTED) random_trng_full++;
      if (status == RANDOM_ABORTED && !random_abort_strict[id]) random_trng_partial++;
      random_trng_used += words;
      if (random_rotation_known) random_rotation = random_trng_used % int'(TRNG_BLOCK);
    end
  end
  return accepted;
endfunction

function automatic int random_resolve_load(int id, int slot, int status);
  int accepted;
  int version;
  int z;
  int order;
  int effect;
  version = int'(param($sformatf("v%0x", id)));
  effect = random_abort_effect(id, slot);
  z = random_zeroize_near(id, slot);
  order = random_zeroize_order(id, z, slot, random_first_rise[id]);
  if (z >= 0) random_zeroize_races++;
  if (order == ORDER_OPEN) random_order_open++;
  if (order == ORDER_ZEROIZE_FIRST || order == ORDER_CUT) random_order_exact++;
  accepted = version != 0 ? 1 << RANDOM_OK : 1 << RANDOM_INVALID;
  if (order == ORDER_OPEN || effect != 0) accepted |= 1 << RANDOM_ABORTED;
  if (order == ORDER_CUT || effect == 2) accepted = 1 << RANDOM_ABORTED;

  // a LOAD_KEY held behind the ZEROIZE runs after it, so the ZEROIZE entry, still unread here, had to come first
  if (order == ORDER_ZEROIZE_FIRST) begin
    fail($sformatf("job %0d (LOAD_KEY) was held behind ZEROIZE job %0d but its entry was written first", id, z));
  end
  if (accepted[status] && !(status == RANDOM_ABORTED && random_abort_strict[id])) begin
    case (status)
      RANDOM_OK: random_region[j_slot[id]][j_half[id]] = 1 << version;
      RANDOM_INVALID: random_region[j_slot[id]][j_half[id]] = 1;
      default: random_region[j_slot[id]][j_half[id]] |= 1;
    endcase
  end
  return accepted;
endfunction

// the verdict every job may reach, from the entry about to be processed; returns the job or -1
function automatic int random_resolve(int slot);
  logic [127:0] entry;
  int q;
  int index;
  int id;
  int status;
  int accepted;
  for (int k = 0; k < 16; k++) entry[8*k+:8] = u_mem.read_byte(CPL_BASE + addr_t'(16 * slot + k));
  status = int'(entry[3:0]);
  q = int'(entry[15:8]);
  index = int'(entry[23:16]);
  if (q >= QUEUES || index >= RING || ring_job[q][index] < 0) return -1;
  id = ring_job[q][index];
  if (j_done[id]) return -1;

  if (j_op[id] == 5 && random_has_region(id)) begin
    accepted = 1 << RANDOM_OK;
    if (status == RANDOM_OK) random_region[j_slot[id]][j_half[id]] = 1;
  end else if ((j_op[id] == 2 || j_op[id] == 3) && params.exists($sformatf("n%0x", id))) begin
    accepted = random_resolve_sign(id, slot, status, int'(entry[47:32]));
  end else if (j_op[id] inside {1, 6} && params.exists($sformatf("v%0x", id))) begin
    accepted = random_resolve_load(id, slot, status);
  end else begin
    case (random_abort_effect(id, slot))
      0: accepted = 1 << j_status[id];
      1: accepted = (1 << j_status[id]) | (1 << RANDOM_ABORTED);
      default: accepted = 1 << RANDOM_ABORTED;
    endcase
  end

  if (status < 6) random_seen[status]++;
  j_alt[id] = RANDOM_NO_ALT;
  if (status < 6 && accepted[status]) begin
    j_status[id] = status;
  end else begin
    fail($sformatf("job %0d (%s, queue %0d, index %0d, slot %0d half %0d): status %s, accepted %s", id,
                   op_name(j_op[id]), q, index, j_slot[id], j_half[id], status_name(status),
                   random_status_names(accepted)));
    j_status[id] = status;
  end
  return id;
endfunction

function automatic void random_process(int slot);
  int id;
  id = random_resolve(slot);
  if (id >= 0 && !random_abort_strict[id]) begin
    case (random_abort_effect(id, slot))
      1: random_aborts_open++;
      2: random_aborts_forced++;
      default: ;
    endcase
  end
  process_entry(slot);
  if (id < 0 || !j_done[id]) return;
  if (random_late_reads[id] > 2 || random_late_writes[id] > 2) begin
    fail($sformatf("job %0d (%s): %0d read and %0d write bursts presented after t0 + 4 of its abort, at most 2 each",
                   id, op_name(j_op[id]), random_late_reads[id], random_late_writes[id]));
  end
  if (random_late_rise[id] > 0) begin
    fail($sformatf("job %0d (%s): a burst address was presented %0d cycles after t0 + %0d of its abort and the address cycles the slave refused since, latest %s, %0d read and %0d write bursts after t0 + 4",
                   id, op_name(j_op[id]), random_late_rise[id], STOP_ADDRESS_LATEST, random_late_note[id],
                   random_late_reads[id], random_late_writes[id]));
  end
  if (random_abort_strict[id] || (j_status_seen[id] == RANDOM_ABORTED && random_not_dispatched(id))) begin
    if (j_status_seen[id] == RANDOM_ABORTED) random_check_head_cycles(id, slot);
  end else begin
    random_check_stop(id, slot);
  end
  random_check_queue_order(id);

  // INVALID makes no memory access, except the key read of a LOAD_KEY whose key fails its checks,
  // and a descriptor aborted before dispatch does not run
  if ((j_status_seen[id] == RANDOM_INVALID && !(j_op[id] == 1 && params.exists($sformatf("v%0x", id)))) ||
      random_abort_strict[id]) begin
    if (j_data_reads[id] != 0 || j_wrote[id]) begin
      fail($sformatf("job %0d (%s) completed %s after %0d data reads%s", id, op_name(j_op[id]),
                     status_name(j_status_seen[id]), j_data_reads[id], j_wrote[id] ? " and a write" : ""));
    end
  end
endfunction

// completion bound of a job stopped in flight, counted from the later of t0 + 96 and its last response, and
// grown by the entries written ahead of its own
function automatic void random_check_stop(int id, int slot);
  longint t0;
  longint from;
  longint limit;
  longint ahead;
  t0 = random_abort_t0[id];
  if (t0 == 0 || random_abort_strict[id] || j_status_seen[id] != RANDOM_ABORTED || !(j_op[id] inside {1, 2, 3, 4, 6})) return;
  from = t0 + 96;
  if (random_last_response[id] > from) from = random_last_response[id];
  limit = j_op[id] == 1 ? (longint'(1) << (MAX_LOGN + 2)) + 192 : (longint'(1) << (MAX_LOGN + 1)) + 192;
  if (j_op[id] == 6) limit = (longint'(1) << (MAX_LOGN + 3)) + 192;
  ahead = cpl_ahead_time(slot, from);
  random_bounds_checked++;
  if (longint'(cpl_aw_cycle[slot]) - from > limit + ahead) begin
    fail($sformatf("job %0d (%s): entry write began %0d cycles after the later of t0 + 96 and its last response, bound %0d and %0d for the entries ahead",
                   id, op_name(j_op[id]), longint'(cpl_aw_cycle[slot]) - from, limit, ahead));
  end
endfunction

// the next descriptor of a queue is dispatched no earlier than the cycle in which the entry ahead enters the
// completion FIFO, and the entries of a queue are written in descriptor order
function automatic void random_check_queue_order(int id);
  int prev;
  longint free;
  free = random_queue_free(id);
  prev = random_queue_prev[id];
  if (free <= 0) return;
  if (random_first_rise[id] != 0 && random_first_rise[id] <= free) begin
    fail($sformatf("job %0d (%s) presented a burst at cycle %0d, by the last response at %0d of job %0d ahead of it in its queue",
                   id, op_name(j_op[id]), random_first_rise[id], free, prev));
  end
  if (cpl_aw_cycle[j_cpl_slot[id]] <= cpl_aw_cycle[j_cpl_slot[prev]]) begin
    fail($sformatf("job %0d (%s) began its entry write at %0d, not after that of job %0d ahead of it in its queue at %0d",
                   id, op_name(j_op[id]), cpl_aw_cycle[j_cpl_slot[id]], prev, cpl_aw_cycle[j_cpl_slot[prev]]));
  end
endfunction

// an aborted job that cannot have been dispatched by t0 - 1, because its queue still had a job in flight or its
// context ran another queue's job, was completed in its head buffer
function automatic bit random_not_dispatched(int id);
  longint t0;
  t0 = random_abort_t0[id];
  if (t0 == 0) return 1'b0;
  if (random_queue_busy_until(id) > t0 - 1) return 1'b1;
  if (random_first_rise[id] != 0 && random_first_rise[id] < t0) return 1'b0;
  for (int other = 0; other < job_count; other++) begin
    if (other != id && j_posted[other] && context_of(j_op[other]) == context_of(j_op[id]) &&
        j_queue[other] != j_queue[id] && random_first_rise[other] != 0 && random_first_rise[other] < t0 - 1 &&
        random_last_response[other] >= t0 - 1) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic void random_check_head_cycles(int id, int slot);
  if (random_abort_t0[id] == 0) return;
  random_head_cycles_checked++;
  check_head_abort(id, random_abort_t0[id], random_queue_free(id) > 0 ? random_queue_free(id) : 0,
                   random_queue_free_latest(id) > 0 ? random_queue_free_latest(id) : 0);
endfunction

// firmware completion handler
task automatic random_service();
  logic [31:0] irq_status;
  logic [31:0] tail;
  random_service_busy = 1'b1;
  while (!random_stop) begin
    @(posedge clk);
    if (!irq) continue;
    wait_cycles($urandom_range(60, 0));
    reg_read(RF_REG_IRQ_STATUS, irq_status);
    if (irq_status[RF_IRQ_CPL]) reg_write(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_CPL);
    reg_read(RF_REG_CPL_TAIL, tail);
    while (cpl_read != int'(tail[7:0])) begin
      random_process(cpl_read);
      cpl_read = (cpl_read + 1) % CPL_RING;
    end
    reg_write(RF_REG_CPL_HEAD, 32'(cpl_read));
  end
  random_service_busy = 1'b0;
endtask

task automatic random_abort(int id);
  int q;
  int index;
  if (j_done[id]) return;
  q = j_queue[id];
  index = j_index[id];
  random_block[q][index] = 1'b1;
  random_abort_busy = 1'b1;
  random_abort_issued[id] = 1'b1;
  random_abort_target = id;
  reg_write(RF_REG_ABORT, (32'(q) << 8) | 32'(index));
  random_abort_target = -1;
  random_aborts_sent++;
  if (j_entry_seen[id]) begin
    random_maybe_dropped++;
  end else if (j_op[id] != 5 && !(j_fetched[id] && j_rlast_cycle[id] != 0 && j_rlast_cycle[id] >= j_ar_cycle[id])) begin
    // the bit was set before the descriptor had arrived, so the job cannot have run
    random_abort_strict[id] = 1'b1;
    random_aborts_strict++;
  end
  random_block[q][index] = 1'b0;
  random_abort_busy = 1'b0;
endtask

function automatic bit random_abort_due(int id);
  longint word;
  int mode;
  bit reached;
  word = param($sformatf("abort%0x", id));
  mode = int'(word & 'hFF);
  case (mode)
    RANDOM_AFTER_POST: reached = 1'b1;
    RANDOM_AFTER_FETCH: reached = j_fetched[id];
    RANDOM_AFTER_READ: reached = j_data_reads[id] != 0;
    RANDOM_AFTER_WRITE: reached = j_wrote[id];
    default: reached = 1'b1;
  endcase
  if ((reached || j_entry_seen[id]) && random_abort_base[id] == 0) random_abort_base[id] = cycle;
  return random_abort_base[id] != 0 && cycle >= random_abort_base[id] + (word >> 8);
endfunction

task automatic random_aborter();
  random_aborter_busy = 1'b1;
  while (!random_stop) begin
    int due;
    @(negedge clk);
    if (random_abort_pause) continue;
    due = -1;
    for (int k = 0; k < random_abort_plan.size(); k++) begin
      if (j_done[random_abort_plan[k]] || random_abort_due(random_abort_plan[k])) begin
        due = k;
        break;
      end
    end
    if (due >= 0) begin
      int id;
      id = random_abort_plan[due];
      random_abort_plan.delete(due);
      random_abort(id);
    end
  end
  random_aborter_busy = 1'b0;
endtask

// post_group, except that an index with an abort write in progress is not reused
task automatic random_post(int ids[$]);
  bit pending[QUEUES];
  for (int q = 0; q < QUEUES; q++) pending[q] = 1'b0;
  foreach (ids[k]) begin
    int id;
    int q;
    id = ids[k];
    q = j_queue[id];
    if (q_open[q] >= RING - 1 || random_block[q][q_tail[q]]) begin
      for (int p = 0; p < QUEUES; p++) begin
        if (pending[p]) reg_write(qreg(p, RF_REG_Q_TAIL), 32'(q_tail[p]));
        pending[p] = 1'b0;
      end
      while (q_open[q] >= RING - 1 || random_block[q][q_tail[q]]) @(negedge clk);
    end
    random_ahead[id] = random_last[q] >= 0 && !j_done[random_last[q]] ? random_last[q] : -1;
    random_last[q] = id;
    random_queue_prev[id] = random_queue_last[q];
    random_queue_last[q] = id;
    put_descriptor(id);
    ring_job[q][q_tail[q]] = id;
    j_index[id] = q_tail[q];
    j_posted[id] = 1'b1;
    q_tail[q] = (q_tail[q] + 1) % RING;
    q_open[q]++;
    q_busy[q]++;
    ctx_busy[context_of(j_op[id])]++;
    if (j_op[id] == 2) signs_live++;
    pending[q] = 1'b1;
  end
  for (int q = 0; q < QUEUES; q++) if (pending[q]) reg_write(qreg(q, RF_REG_Q_TAIL), 32'(q_tail[q]));
  foreach (ids[k]) if (params.exists($sformatf("abort%0x", ids[k]))) random_abort_plan.push_back(ids[k]);
endtask

function automatic logic [31:0] random_ctrl(bit dispatch);
  return (32'(dispatch) << RF_CTRL_DISPATCH) | (32'(random_weighted) << RF_CTRL_WEIGHTED);
endfunction

// paused queues and held dispatch come back on time
task automatic random_housekeeping();
  for (int q = 0; q < QUEUES; q++) begin
    if (random_pause_until[q] != 0 && cycle >= random_pause_until[q]) begin
      reg_write(qreg(q, RF_REG_Q_ENABLE), 32'h1);
      random_pause_until[q] = 0;
    random_last[q] = -1;
    end
  end
  if (random_hold_until != 0 && cycle >= random_hold_until) begin
    reg_write(RF_REG_CTRL, random_ctrl(1'b1));
    hold_dispatch = 1'b0;
    random_hold_until = 0;
    random_hold_end.push_back(cycle);
  end
endtask

task automatic random_wait(longint count);
  longint deadline;
  deadline = cycle + count;
  while (cycle < deadline) begin
    @(negedge clk);
    if (cycle % 64 == 0) random_housekeeping();
  end
endtask

// an abort of the free entry at TAIL is always outside the window
task automatic random_drop_check();
  logic [31:0] data;
  int q;
  random_abort_pause = 1'b1;
  while (random_abort_busy) @(negedge clk);
  reg_read(RF_REG_STATUS, data);
  if (data[RF_STATUS_ABORT_DROPPED] && random_maybe_dropped == 0) begin
    fail("STATUS.ABORT_DROPPED is set, but every abort so far was written before its entry");
  end
  reg_write(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED);
  reg_write(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_ABORT_DROPPED);
  random_maybe_dropped = 0;
  q = $urandom_range(QUEUES - 1, 0);
  random_block[q][q_tail[q]] = 1'b1;
  reg_write(RF_REG_ABORT, (32'(q) << 8) | 32'(q_tail[q]));
  reg_expect(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED, 32'h1 << RF_STATUS_ABORT_DROPPED,
             $sformatf("abort of queue %0d index %0d at TAIL dropped", q, q_tail[q]));
  reg_expect(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_ABORT_DROPPED, 32'h1 << RF_IRQ_ABORT_DROPPED,
             "IRQ_STATUS.ABORT_DROPPED after a dropped abort");
  reg_write(RF_REG_STATUS, 32'h1 << RF_STATUS_ABORT_DROPPED);
  reg_write(RF_REG_IRQ_STATUS, 32'h1 << RF_IRQ_ABORT_DROPPED);
  random_block[q][q_tail[q]] = 1'b0;
  random_drop_checks++;
  random_abort_pause = 1'b0;
endtask

// a TRNG that stops for a while, and the limit of the final wait for IDLE
localparam longint RANDOM_TRNG_STOP = 1500;
localparam int RANDOM_FINAL_POLL = 20_000;

task automatic random_events(int id);
  longint value;
  if (params.exists($sformatf("traffic%0x", id))) begin
    value = params[$sformatf("traffic%0x", id)];
    u_mem.set_traffic(int'(value & 'hFF), int'((value >> 8) & 'hFF), int'((value >> 16) & 'hFF));
    for (int c = 0; c < 5; c++) begin
      int pct;
      pct = int'(value & 'hFF) - $urandom_range(20, 0);
      u_mem.ready_pct[c] = pct < 10 ? 10 : pct;
    end
    u_mem.interleave = value[24];
  end
  if (params.exists($sformatf("weights%0x", id))) reg_write(RF_REG_WEIGHTS, 32'(params[$sformatf("weights%0x", id)]));
  if (params.exists($sformatf("mode%0x", id))) begin
    random_weighted = params[$sformatf("mode%0x", id)] != 0;
    reg_write(RF_REG_CTRL, random_ctrl(random_hold_until == 0));
  end
  if (params.exists($sformatf("stall%0x", id))) begin
    value = params[$sformatf("stall%0x", id)];
    if (value >= 100) begin
      // a TRNG that stops for a while, then resumes at the old rate
      int saved;
      saved = trng_stall_pct;
      trng_stall_pct = 100;
      random_wait(RANDOM_TRNG_STOP);
      trng_stall_pct = saved;
    end else begin
      trng_stall_pct = int'(value);
    end
  end
  if (params.exists($sformatf("pause%0x", id))) begin
    value = params[$sformatf("pause%0x", id)];
    reg_write(qreg(int'(value & 3), RF_REG_Q_ENABLE), 32'h0);
    random_pause_until[int'(value & 3)] = cycle + (value >> 8);
  end
  if (params.exists($sformatf("hold%0x", id)) && random_hold_until == 0) begin
    hold_dispatch = 1'b1;
    random_hold_start.push_back(cycle);
    reg_write(RF_REG_CTRL, random_ctrl(1'b0));
    random_hold_until = cycle + params[$sformatf("hold%0x", id)];
  end
  if (params.exists($sformatf("drop%0x", id))) random_drop_check();
endtask

// cycle bound of one job for the drain limit, as doc/test_plan.rst gives it: the architecture's target at logn 10
// halved per step of logn, for a SIGN or SIGN_DET once per norm restart and at the largest of its candidates,
// plus the completion bound of a stopped LOAD_KEY for the fetch, the wipes and the entry
localparam longint RANDOM_LOAD_KEY_TARGET = 600_000;
localparam longint RANDOM_SIGN_TARGET = 320_000;
localparam longint RANDOM_VERIFY_TARGET = 18_000;

// a KEYGEN is given the logn 10 mean target scaled down, and each candidate a sampling of its 2,048 words
localparam longint RANDOM_KEYGEN_TARGET = 10_000_000;
localparam longint RANDOM_KEYGEN_CANDIDATE = 8_192;
localparam longint RANDOM_JOB_OVERHEAD = (longint'(1) << (MAX_LOGN + 2)) + 192;

function automatic longint random_scaled(longint target, int logn);
  if (logn < 2 || logn > MAX_LOGN) return 0;
  return target >> (10 - logn);
endfunction

function automatic longint random_job_bound(int id);
  longint bound;
  longint run;
  longint word;
  bound = RANDOM_JOB_OVERHEAD;
  case (j_op[id])
    1: bound += random_scaled(RANDOM_LOAD_KEY_TARGET, j_logn[id]);
    2, 3: begin
      run = random_scaled(RANDOM_SIGN_TARGET, j_key_logn[id]) * (1 + longint'(j_restarts[id]));
      for (int k = 0; k < int'(random_param($sformatf("n%0x", id), 0)); k++) begin
        word = param($sformatf("c%0x_%0x", id, k));
        if (random_scaled(RANDOM_SIGN_TARGET, int'(word[47:40])) * (1 + longint'(word[23:8])) > run) begin
          run = random_scaled(RANDOM_SIGN_TARGET, int'(word[47:40])) * (1 + longint'(word[23:8]));
        end
      end
      bound += run;
    end
    4: bound += random_scaled(RANDOM_VERIFY_TARGET, j_logn[id]);
    6: bound += random_scaled(RANDOM_KEYGEN_TARGET, j_logn[id]) + RANDOM_KEYGEN_CANDIDATE * (1 + longint'(j_restarts[id]));
    default: ;
  endcase
  return bound;
endfunction

// the whole test may run as if every job ran alone after the waits the case schedules, and then the final checks
function automatic longint random_watchdog();
  longint total;
  total = RANDOM_FINAL_POLL;
  for (int id = 0; id < job_count; id++) begin
    total += random_job_bound(id) + random_param($sformatf("gap%0x", id), 0) +
             random_param($sformatf("hold%0x", id), 0) + (random_param($sformatf("pause%0x", id), 0) >> 8);
    if (random_param($sformatf("stall%0x", id), 0) >= 100) total += RANDOM_TRNG_STOP;
  end
  return total;
endfunction

task automatic run_random_test();
  int id;
  int live;
  logic [31:0] data;
  longint start;
  longint drain_limit;
  longint watchdog;
  quiet_service();
  watchdog = random_watchdog();
  $display("RANDOM %s: watchdog %0d cycles for the %0d jobs of the case", test_name, watchdog, job_count);
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycle + watchdog;
  for (int slot = 0; slot < 2; slot++) for (int half = 0; half < 2; half++) random_region[slot][half] = 1;
  random_rotation_known = 1'b1;
  random_rotation = 0;
  for (int q = 0; q < QUEUES; q++) begin
    random_pause_until[q] = 0;
    random_last[q] = -1;
    random_queue_last[q] = -1;
    for (int k = 0; k < RING; k++) random_block[q][k] = 1'b0;
  end
  for (int k = 0; k < MAX_JOBS; k++) begin
    random_abort_issued[k] = 1'b0;
    random_abort_strict[k] = 1'b0;
    random_abort_base[k] = 0;
    random_abort_t0[k] = 0;
    random_last_response[k] = 0;
    random_first_rise[k] = 0;
    random_late_reads[k] = 0;
    random_late_writes[k] = 0;
    random_late_rise[k] = 0;
    random_abort_ar_base[k] = 0;
    random_abort_aw_base[k] = 0;
    random_zeroize_dispatch[k] = 0;
    random_queue_prev[k] = -1;
  end
  random_trng_used = trng_cycles.size();
  random_trng_unknown = 0;
  for (int s = 0; s < 6; s++) random_seen[s] = 0;
  fork
    random_service();
    random_aborter();
  join_none

  // post with gaps, groups and episodes
  step = "random traffic";
  id = 0;
  while (id < job_count) begin
    int ids[$];
    random_events(id);
    random_wait(random_param($sformatf("gap%0x", id), 0));
    ids.push_back(id);
    id++;
    while (id < job_count && params.exists($sformatf("group%0x", id))) begin
      ids.push_back(id);
      id++;
    end
    random_post(ids);
  end

  step = "drain";
  start = cycle;
  drain_limit = 0;
  for (int k = 0; k < job_count; k++) if (job_live(k)) drain_limit += random_job_bound(k);
  $display("RANDOM %s: drain limit %0d cycles for the jobs still without a completion", test_name, drain_limit);
  do begin
    random_wait(200);
    live = 0;
    for (int k = 0; k < job_count; k++) if (job_live(k)) live++;
  end while (live != 0 && cycle - start < drain_limit);
  if (live != 0) begin
    fail($sformatf("%0d jobs still without a completion %0d cycles after the last post", live, cycle - start));
    dump_live();
  end
  $display("RANDOM %s: drained %0d cycles after the last post", test_name, cycle - start);
  random_stop = 1'b1;
  while (random_service_busy || random_aborter_busy) @(negedge clk);

  step = "final state";
  check_heads();
  reg_expect(RF_REG_CPL_TAIL, 32'hFF, 32'(cpl_read), "CPL_TAIL after the last entry");
  poll(RF_REG_STATUS, 32'h1 << RF_STATUS_IDLE, 32'h1 << RF_STATUS_IDLE, RANDOM_FINAL_POLL, "idle after the traffic");
  reg_expect(RF_REG_STATUS, (32'h1 << RF_STATUS_FAULT) | (32'h1 << RF_STATUS_CPL_ERROR), 32'h0,
             "no bus fault and no completion error");
  reg_read(RF_REG_STATUS, data);
  if (data[RF_STATUS_ABORT_DROPPED] && random_maybe_dropped == 0) begin
    fail("STATUS.ABORT_DROPPED is set, but every abort since the last check was written before its entry");
  end
  if (random_rotation_known && trng_cycles.size() != random_trng_used) begin
    fail($sformatf("%0d TRNG words taken, but %0d finished and %0d stopped SIGN jobs account for %0d", trng_cycles.size(),
                   random_trng_full, random_trng_partial, random_trng_used));
  end else if (!random_rotation_known && (trng_cycles.size() < random_trng_used ||
                                          trng_cycles.size() > random_trng_used + random_trng_unknown * TRNG_BLOCK)) begin
    fail($sformatf("%0d TRNG words taken, expected %0d to %0d after %0d stopped SIGN jobs whose words the ports do not show",
                   trng_cycles.size(), random_trng_used, random_trng_used + random_trng_unknown * TRNG_BLOCK,
                   random_trng_unknown));
  end
  if (u_mem.write_order == AXI_W_FIRST) begin
    $display("RANDOM %s: write data ahead of its address, %0d beats, %0d address cycles held for data", test_name,
             w_ahead_count, u_mem.aw_waits_for_w);
    if (w_ahead_count == 0 || u_mem.aw_waits_for_w == 0) fail("the memory model held AWREADY for data, but no beat came ahead of its address");
  end
  $display("RANDOM %s: OK %0d, VERIFY_FAIL %0d, DMA_ERROR %0d, ABORTED %0d, INVALID %0d, LIMIT %0d", test_name,
           random_seen[0], random_seen[1], random_seen[2], random_seen[3], random_seen[4], random_seen[5]);
  $display("RANDOM %s: %0d aborts written, %0d before the fetch, %0d in flight with ABORTED required, %0d with either outcome, %0d possibly dropped since the last check",
           test_name, random_aborts_sent, random_aborts_strict, random_aborts_forced, random_aborts_open,
           random_maybe_dropped);
  $display("RANDOM %s: %0d ZEROIZE races, %0d F jobs with more than one key possible, %0d rotations lost", test_name,
           random_zeroize_races, random_versions_open, random_rotation_lost);
  $display("RANDOM %s: %0d TRNG words, %0d drop checks, %0d completion bounds of stopped jobs checked", test_name,
           trng_cycles.size(), random_drop_checks, random_bounds_checked);
  $display("RANDOM %s: ZEROIZE against its region's job decided %0d times, open %0d times, %0d head-buffer cycle counts checked",
           test_name, random_order_exact, random_order_open, random_head_cycles_checked);
endtask
